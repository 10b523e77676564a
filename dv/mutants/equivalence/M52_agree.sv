module mrc_alloc_m52_agree
  import mrc_pkg::*;
#(
    parameter int unsigned TARGET_W = 32
) (
    input logic                       clk,
    input logic                       rst_n,
    input mrc_fparam_t                record,
    input logic        [ FRAME_W-1:0] record_frame_q,
    input logic        [TARGET_W-1:0] budget_target,
    input logic        [    QP_W-1:0] qp_frame_qp,
    input mrc_scfg_t                  cfg,
    input logic        [ LEVEL_W-1:0] record_level_q,
    input mrc_level_t                 level_word_q,
    input logic signed [  LOG2_W-1:0] qp_log2_xi1
);

  logic started_q = 1'b0;
  mrc_fparam_t mutant_record;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ROW TEXT
  // The design's record is the block with the old default. This is the same
  // block with the new one.
  always_comb begin
    mutant_record                = '1;
    mutant_record.valid          = 1'b1;
    mutant_record.frame          = record_frame_q;
    mutant_record.target         = FBITS_W'(budget_target);
    mutant_record.frame_qp       = qp_frame_qp;
    mutant_record.qp_min         = cfg.qp_min;
    mutant_record.qp_max         = cfg.qp_max;
    mutant_record.blocks         = cfg.blocks;
    mutant_record.level          = record_level_q;
    mutant_record.model          = level_word_q.model;
    mutant_record.model.log2_xi1 = qp_log2_xi1;
    mutant_record.cprev_valid    = level_word_q.cavg_valid;
    mutant_record.cprev          = level_word_q.cavg;
    mutant_record.buf_high       = cfg.buf_high;
    mutant_record.buf_low        = cfg.buf_low;
    mutant_record.buf_step       = cfg.buf_step;
  end

  // AGREEMENT IN EVERY CYCLE
  always_comb begin
    if (started_q) begin
      assert (mutant_record == record);
    end
  end

endmodule

bind mrc_alloc mrc_alloc_m52_agree #(
    .TARGET_W(TARGET_W)
) u_m52_agree (
    .clk           (clk),
    .rst_n         (rst_n),
    .record        (record),
    .record_frame_q(record_frame_q),
    .budget_target (budget_target),
    .qp_frame_qp   (qp_frame_qp),
    .cfg           (cfg),
    .record_level_q(record_level_q),
    .level_word_q  (level_word_q),
    .qp_log2_xi1   (qp_log2_xi1)
);
