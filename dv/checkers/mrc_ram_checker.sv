// Address range checks bound into the RAM wrappers.
module mrc_ram_checker #(
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              read_enable,
    input logic [ADDR_W-1:0] read_addr,
    input logic              write_enable,
    input logic [ADDR_W-1:0] write_addr
);

  a_read_in_range :
  assert property (@(posedge clk) read_enable |-> 32'(read_addr) < DEPTH)
  else $error("mrc_ram_checker: read of row %0d beyond depth %0d", read_addr, DEPTH);

  a_write_in_range :
  assert property (@(posedge clk) write_enable |-> 32'(write_addr) < DEPTH)
  else $error("mrc_ram_checker: write of row %0d beyond depth %0d", write_addr, DEPTH);

endmodule

bind mrc_ram_sp mrc_ram_checker #(
    .DEPTH(DEPTH)
) u_mrc_ram_checker (
    .clk         (clk),
    .read_enable (ce && !we),
    .read_addr   (addr),
    .write_enable(ce && we),
    .write_addr  (addr)
);

bind mrc_ram_1r1w mrc_ram_checker #(
    .DEPTH(DEPTH)
) u_mrc_ram_checker (
    .clk         (clk),
    .read_enable (re),
    .read_addr   (raddr),
    .write_enable(we),
    .write_addr  (waddr)
);
