// Two-state proof model of the fakeregfile_128x64 one-read one-write macro.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 6:0] raddr_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  // Only the low rows are stored, as flops. A read of any other row returns a
  // free word, which covers whatever that row could hold, so a proof on this
  // model also holds for the full macro.
  localparam int unsigned STORED_ROWS = 8;
  localparam int unsigned ROW_W = $clog2(STORED_ROWS);

  logic [STORED_ROWS-1:0][63:0] row_q;
  logic write_stored;
  logic read_stored;

  assign write_stored = 32'(waddr_in) < STORED_ROWS;
  assign read_stored  = 32'(raddr_in) < STORED_ROWS;

  // WRITE PORT
  always_ff @(posedge wclk) begin
    if (wen_in && write_stored) begin
      row_q[ROW_W'(waddr_in)] <= (wdata_in & wmask_in) | (row_q[ROW_W'(waddr_in)] & ~wmask_in);
    end
  end

  // READ PORT
  // The X of a read of the row written at the same edge becomes a free value
  // in the proof, so the design may not rely on it.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= (!read_stored || (wen_in && waddr_in == raddr_in)) ? 'x : row_q[ROW_W'(raddr_in)];
    end
  end

endmodule
