// Random accesses and an array model around one RAM wrapper.
`timescale 1ns / 1ps
module mrc_ram_harness #(
    parameter int unsigned DEPTH    = 16,
    parameter int unsigned WIDTH    = 32,
    parameter string       MACRO    = "flops",
    parameter bit          TWO_PORT = 1'b0,
    parameter string       LABEL    = "ram"
) (
    input logic clk,
    input logic active
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic read_enable;
  logic write_enable;
  logic [ADDR_W-1:0] read_addr;
  logic [ADDR_W-1:0] write_addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] model[int unsigned];
  logic [WIDTH-1:0] expected;
  bit expected_known;
  int unsigned reads;
  int unsigned checked_reads;
  int unsigned writes;
  int unsigned errors;
  int unsigned hot_span;

  // DUT
  if (TWO_PORT) begin : g_1r1w
    mrc_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk  (clk),
        .re   (read_enable),
        .raddr(read_addr),
        .rdata(rdata),
        .we   (write_enable),
        .waddr(write_addr),
        .wdata(wdata)
    );
  end else begin : g_sp
    mrc_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH),
        .MACRO(MACRO)
    ) u_dut (
        .clk  (clk),
        .ce   (read_enable || write_enable),
        .we   (write_enable),
        .addr (write_enable ? write_addr : read_addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // Most accesses fall in a small window, so reads often find written rows
  // and the two ports often meet. The rest spread over the whole depth,
  // which reaches every macro tile.
  function automatic logic [ADDR_W-1:0] random_addr();
    if ($urandom % 4 == 0) begin
      return ADDR_W'($urandom % DEPTH);
    end
    return ADDR_W'(DEPTH - 1 - ($urandom % hot_span));
  endfunction

  initial begin
    read_enable = 1'b0;
    write_enable = 1'b0;
    read_addr = '0;
    write_addr = '0;
    wdata = '0;
    expected = '0;
    expected_known = 1'b0;
    reads = 0;
    checked_reads = 0;
    writes = 0;
    errors = 0;
    hot_span = (DEPTH < 8) ? DEPTH : 8;
  end

  // STIMULUS
  // The single-port wrapper takes a write or a read in one cycle, never both.
  always @(posedge clk) begin
    logic want_read;
    logic want_write;
    want_read  = active && ($urandom % 100) < 45;
    want_write = active && ($urandom % 100) < 40;
    if (!TWO_PORT && want_read && want_write) begin
      want_read  = 1'($urandom % 2);
      want_write = !want_read;
    end
    read_enable  <= want_read;
    write_enable <= want_write;
    read_addr    <= random_addr();
    write_addr   <= random_addr();
    wdata        <= random_word();
  end

  // CHECK AGAINST THE MODEL
  // Read data is due in the cycle after the read and must then hold through
  // writes and idle cycles until the next read.
  always @(posedge clk) begin
    if (expected_known && rdata !== expected) begin
      $error("%s: rdata %h, expected %h", LABEL, rdata, expected);
      errors++;
    end

    if (read_enable === 1'b1) begin
      reads++;
      expected_known = 1'b0;
      if (model.exists(
              int'(read_addr)
          ) && !(TWO_PORT && write_enable === 1'b1 && write_addr == read_addr)) begin
        expected = model[int'(read_addr)];
        expected_known = 1'b1;
        checked_reads++;
      end
    end

    if (write_enable === 1'b1) begin
      model[int'(write_addr)] = wdata;
      writes++;
    end
  end

endmodule
