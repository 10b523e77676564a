// One-read one-write RAM tiled from fakeregfile_128x64 macros.
module mrc_ram_1r1w #(
    parameter  int unsigned DEPTH  = 384,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

  // TILE GEOMETRY
  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned TILE_ADDR_W = MACRO_ADDR_W + ROW_W;
  localparam int unsigned TILE_WIDTH = COLUMNS * MACRO_WIDTH;

  logic [TILE_ADDR_W-1:0] tile_raddr;
  logic [TILE_ADDR_W-1:0] tile_waddr;
  logic [ROW_W-1:0] read_row;
  logic [ROW_W-1:0] write_row;
  logic [TILE_WIDTH-1:0] tile_wdata;
  logic [ROWS-1:0] row_re;
  logic [ROWS-1:0] row_we;
  logic [TILE_WIDTH-1:0] row_rdata[ROWS];

  // ADDRESS DECODE
  assign tile_raddr = TILE_ADDR_W'(raddr);
  assign tile_waddr = TILE_ADDR_W'(waddr);
  assign read_row   = tile_raddr[MACRO_ADDR_W+:ROW_W];
  assign write_row  = tile_waddr[MACRO_ADDR_W+:ROW_W];
  assign tile_wdata = TILE_WIDTH'(wdata);

  // MACRO ARRAY
  for (genvar row = 0; row < ROWS; row++) begin : g_row

    assign row_re[row] = re && (read_row == ROW_W'(row));
    assign row_we[row] = we && (write_row == ROW_W'(row));

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (row_re[row]),
          .wen_in   (row_we[row]),
          .raddr_in (tile_raddr[MACRO_ADDR_W-1:0]),
          .waddr_in (tile_waddr[MACRO_ADDR_W-1:0]),
          .wdata_in (tile_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in ({MACRO_WIDTH{1'b1}}),
          .rdata_out(row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end

  end

  // READ ROW SELECT
  if (ROWS > 1) begin : g_select

    logic [ROW_W-1:0] read_row_q;
    logic [WIDTH-1:0] read_row_data;

    always_ff @(posedge clk) begin
      if (re) begin
        read_row_q <= read_row;
      end
    end

    // An AND-OR select, so a row index past the last tile reads zero.
    always_comb begin
      read_row_data = '0;
      for (int row = 0; row < ROWS; row++) begin
        if (read_row_q == ROW_W'(row)) begin
          read_row_data = row_rdata[row][WIDTH-1:0];
        end
      end
    end

    assign rdata = read_row_data;

  end else begin : g_single_row

    assign rdata = row_rdata[0][WIDTH-1:0];

  end

endmodule
