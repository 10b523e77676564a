module mrc_blk_m09_agree
  import mrc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [BLK_LATENCY:1] stage_valid_q,
    input logic [QP_W-1:0] qp_low_s8,
    input logic [QP_W-1:0] qp_high_s8,
    input logic [QP_W-1:0] qp_max_s8
);

  logic started_q = 1'b0;
  logic [QP_W-1:0] original_value;
  logic [QP_W-1:0] mutant_value;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ROW TEXT
  assign original_value = (qp_max_s8 < qp_low_s8) ? qp_low_s8 :
                          (qp_max_s8 > qp_high_s8) ? qp_high_s8 : qp_max_s8;
  assign mutant_value = (qp_max_s8 <= qp_low_s8) ? qp_low_s8 :
                        (qp_max_s8 > qp_high_s8) ? qp_high_s8 : qp_max_s8;

  // AGREEMENT WHERE THE REGISTER LOADS
  always_comb begin
    if (started_q && stage_valid_q[8]) begin
      assert (mutant_value == original_value);
    end
  end

endmodule

bind mrc_blk_ratio mrc_blk_m09_agree u_m09_agree (
    .clk          (clk),
    .rst_n        (rst_n),
    .stage_valid_q(stage_valid_q),
    .qp_low_s8    (qp_low_s8),
    .qp_high_s8   (qp_high_s8),
    .qp_max_s8    (qp_max_s8)
);
