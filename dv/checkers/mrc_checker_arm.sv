// Enable of the concurrent assertions in a bound checker.
module mrc_checker_arm (
    input  logic clk,
    input  logic rst_n,
    output logic armed
);

  logic armed_q;

  // Assertions start one cycle after reset release, because at the release
  // edge the sampled values still come from reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else begin
      armed_q <= 1'b1;
    end
  end

  // Under a two-state random start the reset can begin low and never fall,
  // and armed_q then holds its random start value up to the first edge, so
  // the reset itself also holds the assertions off.
  assign armed = armed_q && rst_n;

endmodule
