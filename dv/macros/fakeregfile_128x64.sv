// Simulation model of the fakeregfile_128x64 one-read one-write macro.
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
  // A mask bit set to one writes its data bit.
  always_ff @(posedge wclk) begin
    if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
      memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (int i = 0; i < DEPTH; i++) begin
        memory[i] <= 'x;
      end
    end
  end

  // READ PORT
  // Reading the row written at the same edge returns X, because the macro
  // gives no read-during-write guarantee.
  always_ff @(posedge rclk) begin
    if (ren_in === 1'b1 && !$isunknown(raddr_in)) begin
      if (wen_in !== 1'b0 && (waddr_in === raddr_in || $isunknown(waddr_in))) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= memory[raddr_in];
      end
    end else if (ren_in !== 1'b0) begin
      rdata_out <= 'x;
    end
  end

endmodule
