// Enable of the concurrent assertions in a bound checker.
module mrc_checker_arm (
    input  logic clk,
    input  logic rst_n,
    output logic armed_q
);

  // Assertions start one cycle after reset release, because at the release
  // edge the sampled values still come from reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else begin
      armed_q <= 1'b1;
    end
  end

endmodule
