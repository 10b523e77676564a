module mrc_md_inv_m70_agree #(
    parameter int unsigned COL_SUM_W     = 24,
    parameter int unsigned COL_SHIFTED_W = 17,
    parameter int unsigned COL_SHIFT     = 7
) (
    input logic clk,
    input logic rst_n,
    input logic signed [COL_SUM_W-1:0] col_sum[4][4],
    input logic signed [COL_SHIFTED_W-1:0] col_shifted[4][4]
);

  logic started_q = 1'b0;
  logic signed [COL_SHIFTED_W-1:0] original_value[4][4];
  logic signed [COL_SHIFTED_W-1:0] mutant_value[4][4];

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ROW TEXT
  // Both shifts are taken at the width of the sum, and the cast keeps only the bits below the
  // seven that the two fill differently.
  always_comb begin
    for (int row = 0; row < 4; row++) begin
      for (int l = 0; l < 4; l++) begin
        original_value[row][l] = COL_SHIFTED_W'(col_sum[row][l] >>> COL_SHIFT);
        mutant_value[row][l] = COL_SHIFTED_W'(col_sum[row][l] >> COL_SHIFT);
      end
    end
  end

  // AGREEMENT IN EVERY CYCLE
  // The stage 1 clip reads the value whenever an input is valid, so it is compared in every
  // cycle, and the old text is tied to the design's own value.
  always_comb begin
    if (started_q) begin
      for (int row = 0; row < 4; row++) begin
        for (int l = 0; l < 4; l++) begin
          assert (original_value[row][l] == col_shifted[row][l]);
          assert (mutant_value[row][l] == original_value[row][l]);
        end
      end
    end
  end

endmodule

bind mrc_md_inv mrc_md_inv_m70_agree #(
    .COL_SUM_W    (COL_SUM_W),
    .COL_SHIFTED_W(COL_SHIFTED_W),
    .COL_SHIFT    (COL_SHIFT)
) u_m70_agree (
    .clk        (clk),
    .rst_n      (rst_n),
    .col_sum    (col_sum),
    .col_shifted(col_shifted)
);
