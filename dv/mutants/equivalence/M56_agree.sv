module mrc_alloc_budget_m56_agree #(
    parameter int unsigned DIFF_W      = 13,
    parameter int unsigned RATIO_LOG_W = 12
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     clamp_load,
    input logic signed [DIFF_W-1:0] sens_diff_q
);

  logic started_q = 1'b0;
  logic signed [RATIO_LOG_W-1:0] original_value;
  logic signed [RATIO_LOG_W-1:0] mutant_value;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ROW TEXT
  always_comb begin
    if (sens_diff_q > DIFF_W'(2047)) begin
      original_value = RATIO_LOG_W'(2047);
    end else if (sens_diff_q < -DIFF_W'(2048)) begin
      original_value = -RATIO_LOG_W'(2048);
    end else begin
      original_value = RATIO_LOG_W'(sens_diff_q);
    end
    if (sens_diff_q >= DIFF_W'(2047)) begin
      mutant_value = RATIO_LOG_W'(2047);
    end else if (sens_diff_q < -DIFF_W'(2048)) begin
      mutant_value = -RATIO_LOG_W'(2048);
    end else begin
      mutant_value = RATIO_LOG_W'(sens_diff_q);
    end
  end

  // AGREEMENT WHERE THE REGISTER LOADS
  always_comb begin
    if (started_q && clamp_load) begin
      assert (mutant_value == original_value);
    end
  end

endmodule

bind mrc_alloc_budget mrc_alloc_budget_m56_agree #(
    .DIFF_W     (DIFF_W),
    .RATIO_LOG_W(RATIO_LOG_W)
) u_m56_agree (
    .clk        (clk),
    .rst_n      (rst_n),
    .clamp_load (state_q == BUDGET_RATIO_CLAMP),
    .sens_diff_q(sens_diff_q)
);
