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

  localparam int unsigned DEPTH = 128;

  logic [63:0] memory[DEPTH];

  // WRITE PORT
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
    end
  end

  // READ PORT
  // The X of a read of the row written at the same edge becomes a free value
  // in the proof, so the design may not rely on it.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= (wen_in && waddr_in == raddr_in) ? 'x : memory[raddr_in];
    end
  end

endmodule
