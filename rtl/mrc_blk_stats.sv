// Stages 0 to 5 of the block pipeline: statistic clamps, square roots, context read and record check.
module mrc_blk_stats
  import mrc_pkg::*;
  import mrc_blk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Issue and stage control
    input logic                                     arb_blk_issue_valid,
    input mrc_issue_t                               arb_blk_issue,
    input logic       [    FBITS_W-1:0]             ledger_blk_alloc_total,
    /* verilator lint_off UNUSEDSIGNAL */
    // Each group reads the valids and slots of its own stages only.
    input logic       [  BLK_LATENCY:1]             stage_valid_q,
    input logic       [BLK_LATENCY-1:1][SLOT_W-1:0] stage_slot_q,
    input logic       [     SLOT_W-1:0]             slot_next_q,
    /* verilator lint_on UNUSEDSIGNAL */

    // Context read and configuration
    input  logic         [       1:0] ctx_phase,
    /* verilator lint_off UNUSEDSIGNAL */
    // The words are wider than their records, and only part of the configuration is used here.
    input  logic         [WORD_W-1:0] ctx_blk_fparam,
    input  logic         [WORD_W-1:0] ctx_blk_fsum,
    input  mrc_gcfg_t                 regs_gcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      blk_ctx_rd_valid,
    output logic         [       6:0] blk_ctx_rd_addr,
    output mrc_err_vec_t              blk_regs_err,

    // Stage 6 registers
    output logic [ CPROD_W-1:0] cprod_s6,
    output logic [2*ROOT_W-1:0] sigma_sv_s6,
    output logic [   2*C_W-1:0] cprev_blocks_s6,
    output logic [     C_W-1:0] cprev_s6,
    output logic                cprev_valid_s6,
    output logic [ BLOCK_W-1:0] blocks_s6,
    output logic [ BLOCK_W-1:0] block_s6,
    output logic [ BLOCK_W-1:0] remaining_s6,
    output logic [ BLOCK_W-1:0] rest_s6,
    output logic [  SUMC_W-1:0] sum_c_s6,
    output logic [  ROOT_W-1:0] sm_s6,
    output logic                above_high_s6,
    output logic                below_low_s6,
    output logic [    QP_W-1:0] frame_qp_s6,
    output logic [    QP_W-1:0] qp_min_s6,
    output logic [    QP_W-1:0] qp_max_s6,
    output logic [  STEP_W-1:0] buf_step_s6,
    output logic [   CAP_W-1:0] block_cap_s6,

    // Table reads of later stages
    output blk_meta_t   meta_s18,
    output blk_meta_t   meta_s21,
    output blk_record_t record_s9,
    output blk_record_t record_s10,
    output blk_record_t record_s12,
    output blk_record_t record_s13,
    output blk_record_t record_s14,
    output blk_record_t record_s15,
    output blk_record_t record_s16,
    output blk_record_t record_s18,
    output blk_record_t record_s21
);

  // STAGE 0: ISSUE, STATISTIC CLAMPS, SQUARE ROOTS START
  mrc_req_t req_s0;
  logic mad_over_s0;
  logic vod_over_s0;
  logic p0_over_s0;
  blk_meta_t meta_s0;
  blk_meta_t meta_table_q[SLOTS];
  logic signed [FBITS_W-1:0] fullness_s1;
  logic [FBITS_W-1:0] fb_alloc_s1;
  /* verilator lint_off UNUSEDSIGNAL */
  // The issue's generation is read by the ledger checker only.
  logic [GEN_W-1:0] issue_gen;
  /* verilator lint_on UNUSEDSIGNAL */

  assign req_s0 = arb_blk_issue.req;
  assign issue_gen = arb_blk_issue.gen;
  assign mad_over_s0 = req_s0.mad > regs_gcfg.mad_max;
  assign vod_over_s0 = req_s0.vod > regs_gcfg.vod_max;
  assign p0_over_s0 = req_s0.p0 > regs_gcfg.p0_max;

  always_comb begin
    meta_s0.port         = arb_blk_issue.port;
    meta_s0.tag          = arb_blk_issue.tag;
    meta_s0.stream       = req_s0.stream;
    meta_s0.frame        = req_s0.frame;
    meta_s0.block        = req_s0.block;
    meta_s0.gate         = arb_blk_issue.gate;
    meta_s0.fallback_qp  = regs_gcfg.fallback_qp;
    meta_s0.block_cap    = regs_gcfg.block_cap;
    meta_s0.mad          = mad_over_s0 ? regs_gcfg.mad_max : req_s0.mad;
    meta_s0.vod          = vod_over_s0 ? regs_gcfg.vod_max : req_s0.vod;
    meta_s0.p0           = p0_over_s0 ? regs_gcfg.p0_max : req_s0.p0;
    meta_s0.stat_clamped = mad_over_s0 || vod_over_s0 || p0_over_s0;
    meta_s0.correction   = arb_blk_issue.sample.correction;
  end

  always_ff @(posedge clk) begin
    if (arb_blk_issue_valid) begin
      meta_table_q[slot_next_q] <= meta_s0;
      fullness_s1               <= arb_blk_issue.sample.fullness;
      fb_alloc_s1               <= arb_blk_issue.sample.fb_alloc_total;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The valid outputs of the square roots are compared with the stage valids by the checker.
  logic sqrt_vod_valid;
  logic sqrt_mad_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ROOT_W-1:0] sqrt_vod_root;
  logic [MAD_ROOT_W-1:0] sqrt_mad_root;

  mrc_sqrt #(
      .IN_W            (VOD_W + 8),
      .DIGITS_PER_STAGE(2)
  ) u_sqrt_vod (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (arb_blk_issue_valid),
      .in_radicand({meta_s0.vod, 8'd0}),
      .out_valid  (sqrt_vod_valid),
      .out_root   (sqrt_vod_root)
  );

  mrc_sqrt #(
      .IN_W            (MAD_W + 8),
      .DIGITS_PER_STAGE(2)
  ) u_sqrt_mad (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (arb_blk_issue_valid),
      .in_radicand({meta_s0.mad, 8'd0}),
      .out_valid  (sqrt_mad_valid),
      .out_root   (sqrt_mad_root)
  );

  // CONTEXT READ
  // The request goes out in the first read phase among the issue cycle and the three after it, so
  // the words arrive two to five cycles after issue. They are captured and used in stage 5.
  logic rd_pending_q;
  logic [RECORD_ADDR_W-1:0] rd_addr_q;
  logic [CTX_READ_LATENCY-1:0] rd_fire_q;
  logic rd_phase;
  mrc_fparam_t fparam_q;
  mrc_fsum_t fsum_q;

  assign rd_phase = ctx_phase == PHASE_BLK_READ;
  assign blk_ctx_rd_valid = (arb_blk_issue_valid || rd_pending_q) && rd_phase;
  assign blk_ctx_rd_addr = rd_pending_q ? rd_addr_q : {req_s0.stream, req_s0.frame[0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pending_q <= 1'b0;
      rd_fire_q    <= '0;
    end else begin
      rd_pending_q <= (arb_blk_issue_valid || rd_pending_q) && !rd_phase;
      rd_fire_q    <= {rd_fire_q[CTX_READ_LATENCY-2:0], blk_ctx_rd_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (arb_blk_issue_valid) begin
      rd_addr_q <= {req_s0.stream, req_s0.frame[0]};
    end
  end

  always_ff @(posedge clk) begin
    if (rd_fire_q[CTX_READ_LATENCY-1]) begin
      fparam_q <= mrc_fparam_t'(ctx_blk_fparam[$bits(mrc_fparam_t)-1:0]);
      fsum_q   <= mrc_fsum_t'(ctx_blk_fsum[$bits(mrc_fsum_t)-1:0]);
    end
  end

  // STAGES 1 TO 4: PREDICTED FULLNESS, ROOT SUM
  logic [FBITS_W-1:0] inflight_s2;
  logic signed [FBITS_W-1:0] fullness_s2;
  logic signed [FBITS_W+1:0] fullness_pred_q[3:5];
  logic [MAD_ROOT_W-1:0] sm_s4;
  logic [SUM_ROOT_W-1:0] root_sum_s5;
  logic [ROOT_W-1:0] sv_s5;
  logic [ROOT_W-1:0] sm_s5;
  logic [INV1P0_W-1:0] inv_s5;
  logic [INV1P0_W-1:0] inv_s4;

  always_ff @(posedge clk) begin
    if (stage_valid_q[1]) begin
      inflight_s2 <= ledger_blk_alloc_total - fb_alloc_s1;
      fullness_s2 <= fullness_s1;
    end
    if (stage_valid_q[2]) begin
      fullness_pred_q[3] <= (FBITS_W + 2)'(fullness_s2) + (FBITS_W + 2)'({1'b0, inflight_s2});
    end
    if (stage_valid_q[3]) begin
      fullness_pred_q[4] <= fullness_pred_q[3];
      sm_s4              <= sqrt_mad_root;
    end
    if (stage_valid_q[4]) begin
      fullness_pred_q[5] <= fullness_pred_q[4];
      root_sum_s5        <= SUM_ROOT_W'(sqrt_vod_root) + SUM_ROOT_W'(sm_s4);
      sv_s5              <= sqrt_vod_root;
      sm_s5              <= ROOT_W'(sm_s4);
      inv_s5             <= inv_s4;
    end
  end

  mrc_inv1p0_rom u_inv1p0_rom (
      .index(meta_table_q[stage_slot_q[4]].p0),
      .value(inv_s4)
  );

  // STAGE 5: RECORD CHECK, CLAMP OF v, REMAINING BITS
  /* verilator lint_off UNUSEDSIGNAL */
  // Each stage reads only the fields it needs from the records and the in-flight tables.
  mrc_fparam_t fparam_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  mrc_fsum_t fsum_s5;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only some fields are read in this stage.
  mrc_fsum_t sums_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  // Only some fields are read in this stage.
  blk_meta_t meta_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  blk_record_t record_s5;
  blk_record_t record_table_q[SHORT_SLOTS];
  logic record_ok_s5;
  logic gate_ok_s5;
  logic block_over_s5;
  logic [BLOCK_W-1:0] block_s5;
  logic [BLOCK_W-1:0] remaining_s5;
  logic [BLOCK_W-1:0] rest_s5;
  logic signed [REM_W-1:0] bits_s5;

  assign fparam_s5 = rd_fire_q[CTX_READ_LATENCY-1] ? mrc_fparam_t'(ctx_blk_fparam[$bits(
      mrc_fparam_t
  )-1:0]) : fparam_q;
  assign fsum_s5 = rd_fire_q[CTX_READ_LATENCY-1] ? mrc_fsum_t'(ctx_blk_fsum[$bits(
      mrc_fsum_t
  )-1:0]) : fsum_q;
  assign meta_s5 = meta_table_q[stage_slot_q[5]];

  assign gate_ok_s5 = meta_s5.gate == STATUS_OK;
  assign record_ok_s5 = fparam_s5.valid && fparam_s5.frame == meta_s5.frame;
  assign sums_s5 = (fsum_s5.valid && fsum_s5.frame == meta_s5.frame) ? fsum_s5 : '0;

  assign block_over_s5 = meta_s5.block >= fparam_s5.blocks;
  assign block_s5 = block_over_s5 ? fparam_s5.blocks - BLOCK_W'(1) : meta_s5.block;
  assign remaining_s5 = block_over_s5 ? BLOCK_W'(1) : fparam_s5.blocks - meta_s5.block;
  assign rest_s5 = block_over_s5 ? '0 : fparam_s5.blocks + ~meta_s5.block;

  assign bits_s5 = REM_W'(fparam_s5.target) - REM_W'({1'b0, sums_s5.alloc}) -
      REM_W'(meta_s5.correction);

  always_comb begin
    record_s5.kill = !gate_ok_s5 || !record_ok_s5;
    record_s5.status = !gate_ok_s5 ? meta_s5.gate :
                       !record_ok_s5 ? STATUS_NO_RECORD :
                       (meta_s5.stat_clamped || block_over_s5) ? STATUS_CLAMPED : STATUS_OK;
    record_s5.bits_positive = !bits_s5[REM_W-1] && bits_s5 != '0;
    record_s5.bits = FBITS_W'(bits_s5);
    record_s5.xi2 = fparam_s5.model.xi2;
    record_s5.log2_xi1 = fparam_s5.model.log2_xi1;
    record_s5.alloc = sums_s5.alloc;
    record_s5.sum_qp = sums_s5.sum_qp;
    record_s5.sum_qp_high_inc = sums_s5.sum_qp[QP_W+BLOCK_W-1:QP_W] + BLOCK_W'(1);
    record_s5.sum_mad = sums_s5.sum_mad + (MAD_W + BLOCK_W)'(meta_s5.mad);
    record_s5.sum_vod = sums_s5.sum_vod + (VOD_W + BLOCK_W)'(meta_s5.vod);
    record_s5.sum_p0 = sums_s5.sum_p0 + (P0_W + BLOCK_W)'(meta_s5.p0);
    record_s5.count = sums_s5.count + BLOCK_W'(1);
  end

  // Error pulses leave in stage 6, as soon as the record has been checked.
  mrc_err_vec_t err_s5;

  always_comb begin
    err_s5 = '0;
    if (stage_valid_q[5]) begin
      err_s5[ERR_STAT_CLAMPED][meta_s5.stream] = !record_s5.kill &&
          (meta_s5.stat_clamped || block_over_s5);
      err_s5[ERR_NO_RECORD][meta_s5.stream] = gate_ok_s5 && !record_ok_s5;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_regs_err <= '0;
    end else begin
      blk_regs_err <= err_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[5]) begin
      record_table_q[stage_slot_q[5][SHORT_SLOT_W-1:0]] <= record_s5;
      cprod_s6 <= root_sum_s5 * inv_s5;
      sigma_sv_s6 <= fparam_s5.model.sigma * sv_s5;
      cprev_blocks_s6 <= fparam_s5.cprev * fparam_s5.blocks;
      cprev_s6 <= fparam_s5.cprev;
      cprev_valid_s6 <= fparam_s5.cprev_valid;
      blocks_s6 <= fparam_s5.blocks;
      block_s6 <= block_s5;
      remaining_s6 <= remaining_s5;
      rest_s6 <= rest_s5;
      sum_c_s6 <= sums_s5.sum_c;
      sm_s6 <= sm_s5;
      above_high_s6 <= fullness_pred_q[5] > (FBITS_W + 2)'(fparam_s5.buf_high);
      below_low_s6 <= fullness_pred_q[5] < (FBITS_W + 2)'(fparam_s5.buf_low);
      frame_qp_s6 <= fparam_s5.frame_qp;
      qp_min_s6 <= fparam_s5.qp_min;
      qp_max_s6 <= fparam_s5.qp_max;
      buf_step_s6 <= fparam_s5.buf_step;
      block_cap_s6 <= meta_s5.block_cap;
    end
  end

  // TABLE READS
  assign meta_s18   = meta_table_q[stage_slot_q[18]];
  assign meta_s21   = meta_table_q[stage_slot_q[21]];
  assign record_s9  = record_table_q[stage_slot_q[9][SHORT_SLOT_W-1:0]];
  assign record_s10 = record_table_q[stage_slot_q[10][SHORT_SLOT_W-1:0]];
  assign record_s12 = record_table_q[stage_slot_q[12][SHORT_SLOT_W-1:0]];
  assign record_s13 = record_table_q[stage_slot_q[13][SHORT_SLOT_W-1:0]];
  assign record_s14 = record_table_q[stage_slot_q[14][SHORT_SLOT_W-1:0]];
  assign record_s15 = record_table_q[stage_slot_q[15][SHORT_SLOT_W-1:0]];
  assign record_s16 = record_table_q[stage_slot_q[16][SHORT_SLOT_W-1:0]];
  assign record_s18 = record_table_q[stage_slot_q[18][SHORT_SLOT_W-1:0]];
  assign record_s21 = record_table_q[stage_slot_q[21][SHORT_SLOT_W-1:0]];

endmodule
