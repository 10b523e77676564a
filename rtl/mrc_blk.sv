// Block QP pipeline with a fixed latency of BLK_LATENCY cycles from issue to response.
module mrc_blk
  import mrc_pkg::*;
  import mrc_blk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Issue from the arbiter
    input logic                     arb_blk_issue_valid,
    input mrc_issue_t               arb_blk_issue,
    input logic       [FBITS_W-1:0] ledger_blk_alloc_total, // cycle after issue

    // Context frame banks
    input  logic      [       1:0] ctx_phase,
    input  logic      [WORD_W-1:0] ctx_blk_fparam,
    input  logic      [WORD_W-1:0] ctx_blk_fsum,
    output logic                   blk_ctx_rd_valid,
    output logic      [       6:0] blk_ctx_rd_addr,
    output logic                   blk_ctx_wr_valid,
    output logic      [       6:0] blk_ctx_wr_addr,
    output logic      [WORD_W-1:0] blk_ctx_wr_data,
    input  mrc_gcfg_t              regs_gcfg,

    // Results
    output logic                        blk_arb_rsp_valid,
    output mrc_blk_rsp_t                blk_arb_rsp,
    output logic                        blk_arb_done_valid,
    output logic         [STREAM_W-1:0] blk_arb_done_stream,
    output logic                        blk_ledger_wb_valid,
    output mrc_wb_t                     blk_ledger_wb,
    output mrc_err_vec_t                blk_regs_err
);

  // STAGE CONTROL
  logic [BLK_LATENCY:1] stage_valid_q;
  logic [BLK_LATENCY-1:1][SLOT_W-1:0] stage_slot_q;
  logic [SLOT_W-1:0] slot_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
      slot_next_q   <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[BLK_LATENCY-1:1], arb_blk_issue_valid};
      if (arb_blk_issue_valid) begin
        slot_next_q <= slot_next_q + SLOT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (arb_blk_issue_valid) begin
      stage_slot_q[1] <= slot_next_q;
    end
    for (int unsigned stage = 2; stage < BLK_LATENCY; stage++) begin
      if (stage_valid_q[stage-1]) begin
        stage_slot_q[stage] <= stage_slot_q[stage-1];
      end
    end
  end

  // STAGES 0 TO 5
  logic [CPROD_W-1:0] cprod_s6;
  logic [2*ROOT_W-1:0] sigma_sv_s6;
  logic [2*C_W-1:0] cprev_blocks_s6;
  logic [C_W-1:0] cprev_s6;
  logic cprev_valid_s6;
  logic [BLOCK_W-1:0] blocks_s6;
  logic [BLOCK_W-1:0] block_s6;
  logic [BLOCK_W-1:0] remaining_s6;
  logic [BLOCK_W-1:0] rest_s6;
  logic [SUMC_W-1:0] sum_c_s6;
  logic [ROOT_W-1:0] sm_s6;
  logic above_high_s6;
  logic below_low_s6;
  logic [QP_W-1:0] frame_qp_s6;
  logic [QP_W-1:0] qp_min_s6;
  logic [QP_W-1:0] qp_max_s6;
  logic [STEP_W-1:0] buf_step_s6;
  logic [CAP_W-1:0] block_cap_s6;
  blk_meta_t meta_s18;
  blk_meta_t meta_s21;
  blk_record_t record_s9;
  blk_record_t record_s10;
  blk_record_t record_s12;
  blk_record_t record_s13;
  blk_record_t record_s14;
  blk_record_t record_s15;
  blk_record_t record_s16;
  blk_record_t record_s18;
  blk_record_t record_s21;

  mrc_blk_stats u_stats (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .arb_blk_issue_valid   (arb_blk_issue_valid),
      .arb_blk_issue         (arb_blk_issue),
      .ledger_blk_alloc_total(ledger_blk_alloc_total),
      .stage_valid_q         (stage_valid_q),
      .stage_slot_q          (stage_slot_q),
      .slot_next_q           (slot_next_q),
      .ctx_phase             (ctx_phase),
      .ctx_blk_fparam        (ctx_blk_fparam),
      .ctx_blk_fsum          (ctx_blk_fsum),
      .regs_gcfg             (regs_gcfg),
      .blk_ctx_rd_valid      (blk_ctx_rd_valid),
      .blk_ctx_rd_addr       (blk_ctx_rd_addr),
      .blk_regs_err          (blk_regs_err),
      .cprod_s6              (cprod_s6),
      .sigma_sv_s6           (sigma_sv_s6),
      .cprev_blocks_s6       (cprev_blocks_s6),
      .cprev_s6              (cprev_s6),
      .cprev_valid_s6        (cprev_valid_s6),
      .blocks_s6             (blocks_s6),
      .block_s6              (block_s6),
      .remaining_s6          (remaining_s6),
      .rest_s6               (rest_s6),
      .sum_c_s6              (sum_c_s6),
      .sm_s6                 (sm_s6),
      .above_high_s6         (above_high_s6),
      .below_low_s6          (below_low_s6),
      .frame_qp_s6           (frame_qp_s6),
      .qp_min_s6             (qp_min_s6),
      .qp_max_s6             (qp_max_s6),
      .buf_step_s6           (buf_step_s6),
      .block_cap_s6          (block_cap_s6),
      .meta_s18              (meta_s18),
      .meta_s21              (meta_s21),
      .record_s9             (record_s9),
      .record_s10            (record_s10),
      .record_s12            (record_s12),
      .record_s13            (record_s13),
      .record_s14            (record_s14),
      .record_s15            (record_s15),
      .record_s16            (record_s16),
      .record_s18            (record_s18),
      .record_s21            (record_s21)
  );

  // STAGES 6 TO 10
  logic [RATIO_W-1:0] div_out_quotient;
  logic [SHIFT_W-1:0] cap_shift_s11;
  logic cap_active_s13;
  logic cap_zero_s13;
  logic [SHIFT_W-1:0] share_shift_s13;
  logic num_zero_s15;
  logic [SUMC_W-1:0] sum_c_s18;
  blk_qp_key_t qp_key_s18;

  mrc_blk_ratio u_ratio (
      .clk             (clk),
      .rst_n           (rst_n),
      .stage_valid_q   (stage_valid_q),
      .stage_slot_q    (stage_slot_q),
      .cprod_s6        (cprod_s6),
      .sigma_sv_s6     (sigma_sv_s6),
      .cprev_blocks_s6 (cprev_blocks_s6),
      .cprev_s6        (cprev_s6),
      .cprev_valid_s6  (cprev_valid_s6),
      .blocks_s6       (blocks_s6),
      .block_s6        (block_s6),
      .remaining_s6    (remaining_s6),
      .rest_s6         (rest_s6),
      .sum_c_s6        (sum_c_s6),
      .sm_s6           (sm_s6),
      .above_high_s6   (above_high_s6),
      .below_low_s6    (below_low_s6),
      .frame_qp_s6     (frame_qp_s6),
      .qp_min_s6       (qp_min_s6),
      .qp_max_s6       (qp_max_s6),
      .buf_step_s6     (buf_step_s6),
      .block_cap_s6    (block_cap_s6),
      .record_s9       (record_s9),
      .div_out_quotient(div_out_quotient),
      .cap_shift_s11   (cap_shift_s11),
      .cap_active_s13  (cap_active_s13),
      .cap_zero_s13    (cap_zero_s13),
      .share_shift_s13 (share_shift_s13),
      .num_zero_s15    (num_zero_s15),
      .sum_c_s18       (sum_c_s18),
      .qp_key_s18      (qp_key_s18)
  );

  // STAGES 11 TO 17
  logic [LOG_IDX_W-1:0] x_log_s18;
  logic x_positive_s18;
  blk_target_t target_s18;
  blk_target_t target_s21;

  mrc_blk_target u_target (
      .clk             (clk),
      .rst_n           (rst_n),
      .stage_valid_q   (stage_valid_q),
      .stage_slot_q    (stage_slot_q),
      .div_out_quotient(div_out_quotient),
      .cap_shift_s11   (cap_shift_s11),
      .cap_active_s13  (cap_active_s13),
      .cap_zero_s13    (cap_zero_s13),
      .share_shift_s13 (share_shift_s13),
      .num_zero_s15    (num_zero_s15),
      .record_s10      (record_s10),
      .record_s12      (record_s12),
      .record_s13      (record_s13),
      .record_s14      (record_s14),
      .record_s15      (record_s15),
      .record_s16      (record_s16),
      .x_log_s18       (x_log_s18),
      .x_positive_s18  (x_positive_s18),
      .target_s18      (target_s18),
      .target_s21      (target_s21)
  );

  // STAGES 18 TO 22
  mrc_blk_writeback u_writeback (
      .clk                (clk),
      .rst_n              (rst_n),
      .stage_valid_q      (stage_valid_q),
      .x_log_s18          (x_log_s18),
      .x_positive_s18     (x_positive_s18),
      .qp_key_s18         (qp_key_s18),
      .sum_c_s18          (sum_c_s18),
      .meta_s18           (meta_s18),
      .record_s18         (record_s18),
      .target_s18         (target_s18),
      .meta_s21           (meta_s21),
      .record_s21         (record_s21),
      .target_s21         (target_s21),
      .ctx_phase          (ctx_phase),
      .blk_ctx_wr_valid   (blk_ctx_wr_valid),
      .blk_ctx_wr_addr    (blk_ctx_wr_addr),
      .blk_ctx_wr_data    (blk_ctx_wr_data),
      .blk_arb_rsp_valid  (blk_arb_rsp_valid),
      .blk_arb_rsp        (blk_arb_rsp),
      .blk_arb_done_valid (blk_arb_done_valid),
      .blk_arb_done_stream(blk_arb_done_stream),
      .blk_ledger_wb_valid(blk_ledger_wb_valid),
      .blk_ledger_wb      (blk_ledger_wb)
  );

endmodule
