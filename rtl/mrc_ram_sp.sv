// Single-port RAM tiled from one kind of PDK macro, or held in flops when small.
module mrc_ram_sp #(
    parameter  int unsigned DEPTH  = 16,
    parameter  int unsigned WIDTH  = 32,
    parameter  string       MACRO  = "flops",
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // Synthesis refuses inferred memories above this size.
  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  if (MACRO == "flops") begin : g_flops

    logic [WIDTH-1:0] memory_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    if (DEPTH * WIDTH > FLOP_LIMIT_BITS) begin : g_size_check
      $error("mrc_ram_sp: %0d x %0d bits is too large for flops", DEPTH, WIDTH);
    end

    always_ff @(posedge clk) begin
      if (ce && we) begin
        memory_q[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (ce && !we) begin
        rdata_q <= memory_q[addr];
      end
    end

    assign rdata = rdata_q;

  end else begin : g_macro

    // TILE GEOMETRY
    localparam int unsigned MACRO_DEPTH = (MACRO == "fakeram7_64x256") ? 64 :
                                          (MACRO == "fakeram7_256x256") ? 256 : 2048;
    localparam int unsigned MACRO_WIDTH = (MACRO == "fakeram7_2048x39") ? 39 : 256;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned TILE_ADDR_W = MACRO_ADDR_W + ROW_W;
    localparam int unsigned TILE_WIDTH = COLUMNS * MACRO_WIDTH;

    if (MACRO != "fakeram7_64x256" && MACRO != "fakeram7_256x256" &&
        MACRO != "fakeram7_2048x39") begin : g_name_check
      $error("mrc_ram_sp: unknown macro %s", MACRO);
    end

    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [ROW_W-1:0] row_index;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [TILE_WIDTH-1:0] tile_wdata;
    logic [ROWS-1:0] row_ce;
    logic [TILE_WIDTH-1:0] row_rdata[ROWS];

    // ADDRESS DECODE
    assign tile_addr  = TILE_ADDR_W'(addr);
    assign row_index  = tile_addr[MACRO_ADDR_W+:ROW_W];
    assign macro_addr = tile_addr[MACRO_ADDR_W-1:0];
    assign tile_wdata = TILE_WIDTH'(wdata);

    // MACRO ARRAY
    for (genvar row = 0; row < ROWS; row++) begin : g_row

      assign row_ce[row] = ce && (row_index == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO == "fakeram7_64x256") begin : g_fakeram7_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce[row]),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO == "fakeram7_256x256") begin : g_fakeram7_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce[row]),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO == "fakeram7_2048x39") begin : g_fakeram7_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_ce[row]),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

    end

    // READ ROW SELECT
    // The select follows reads only, which keeps rdata steady across writes
    // because the macros leave rd_out alone on a write.
    if (ROWS > 1) begin : g_select

      logic [ROW_W-1:0] read_row_q;
      logic [TILE_WIDTH-1:0] read_row_data;

      always_ff @(posedge clk) begin
        if (ce && !we) begin
          read_row_q <= row_index;
        end
      end

      // An AND-OR select, so a row index past the last tile reads zero.
      always_comb begin
        read_row_data = '0;
        for (int row = 0; row < ROWS; row++) begin
          if (read_row_q == ROW_W'(row)) begin
            read_row_data = row_rdata[row];
          end
        end
      end

      assign rdata = read_row_data[WIDTH-1:0];

    end else begin : g_single_row

      assign rdata = row_rdata[0][WIDTH-1:0];

    end

  end

endmodule
