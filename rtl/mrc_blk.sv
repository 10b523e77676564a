// Block QP pipeline with a fixed latency of BLK_LATENCY cycles from issue to response.
module mrc_blk
  import mrc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Issue from the arbiter
    input logic                     arb_blk_issue_valid,
    input mrc_issue_t               arb_blk_issue,
    input logic       [FBITS_W-1:0] ledger_blk_alloc_total, // cycle after issue

    // Context frame banks
    input  logic      [       1:0] ctx_phase,
    /* verilator lint_off UNUSEDSIGNAL */
    // The words are wider than their records, and only part of the configuration is used here.
    input  logic      [WORD_W-1:0] ctx_blk_fparam,
    input  logic      [WORD_W-1:0] ctx_blk_fsum,
    output logic                   blk_ctx_rd_valid,
    output logic      [       6:0] blk_ctx_rd_addr,
    output logic                   blk_ctx_wr_valid,
    output logic      [       6:0] blk_ctx_wr_addr,
    output logic      [WORD_W-1:0] blk_ctx_wr_data,
    input  mrc_gcfg_t              regs_gcfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Results
    output logic                        blk_arb_rsp_valid,
    output mrc_blk_rsp_t                blk_arb_rsp,
    output logic                        blk_arb_done_valid,
    output logic         [STREAM_W-1:0] blk_arb_done_stream,
    output logic                        blk_ledger_wb_valid,
    output mrc_wb_t                     blk_ledger_wb,
    output mrc_err_vec_t                blk_regs_err
);

  // WIDTHS
  localparam int unsigned SLOTS = 8;  // requests in flight, at most six at one issue per four cycles
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned SHORT_SLOTS = 4;  // tables written at stage 5 or later
  localparam int unsigned SHORT_SLOT_W = $clog2(SHORT_SLOTS);
  localparam int unsigned RECORD_ADDR_W = STREAM_W + 1;
  localparam int unsigned MAD_ROOT_W = (MAD_W + 8) / 2;
  localparam int unsigned SUM_ROOT_W = ROOT_W + 1;
  localparam int unsigned CPROD_W = SUM_ROOT_W + INV1P0_W;
  localparam int unsigned NUM_W = C_W + BLOCK_W;
  localparam int unsigned DEN_W = SUMC_W + BLOCK_W + 1;
  localparam int unsigned HALF_SUMC_W = SUMC_W / 2;
  localparam int unsigned REST_PROD_W = HALF_SUMC_W + BLOCK_W;
  localparam int unsigned SCAN_W = 56;  // leading-one scans, wide enough for the share divisor
  localparam int unsigned MSB_W = $clog2(SCAN_W);
  localparam int unsigned SHIFT_W = 7;
  localparam int unsigned EXP_W = 5;  // log2 integer part of NM and X
  localparam int unsigned LOG_IDX_W = EXP_W + LOG2_FRAC;
  localparam int unsigned KEY_W = 26;  // signed rounding key of the QP, 6 * log2 Q in s.12
  localparam int unsigned X_W = ALLOC_W + XI2_FRAC + 2;  // signed (B << 4) - xi2
  localparam int unsigned LIMIT_W = 8;  // signed QP bounds while the clamps are folded
  localparam logic signed [KEY_W-1:0] KEY_OFFSET = KEY_W'(67584);  // 6 * 8192 + 16384 + 2048

  // IN-FLIGHT TABLE ENTRIES
  typedef struct packed {
    logic [PORT_W-1:0]         port;
    mrc_tag_t                  tag;
    logic [STREAM_W-1:0]       stream;
    logic [FRAME_W-1:0]        frame;
    logic [BLOCK_W-1:0]        block;
    logic [GEN_W-1:0]          gen;
    mrc_status_e               gate;
    logic [QP_W-1:0]           fallback_qp;
    logic [CAP_W-1:0]          block_cap;
    logic [MAD_W-1:0]          mad;
    logic [VOD_W-1:0]          vod;
    logic [P0_W-1:0]           p0;
    logic                      stat_clamped;
    logic signed [FBITS_W-1:0] correction;
  } blk_meta_t;

  typedef struct packed {
    logic                         kill;
    mrc_status_e                  status;
    logic                         bits_positive;
    logic [FBITS_W-1:0]           bits;             // remaining bits R when positive
    logic signed [XI2_W-1:0]      xi2;
    logic signed [LOG2_W-1:0]     log2_xi1;
    logic [FBITS_W-1:0]           alloc;
    logic [QP_W+BLOCK_W-1:0]      sum_qp;
    logic [QP_W+BLOCK_W-QP_W-1:0] sum_qp_high_inc;
    logic [MAD_W+BLOCK_W-1:0]     sum_mad;
    logic [VOD_W+BLOCK_W-1:0]     sum_vod;
    logic [P0_W+BLOCK_W-1:0]      sum_p0;
    logic [BLOCK_W-1:0]           count;
  } blk_record_t;

  typedef struct packed {
    logic signed [KEY_W-1:0] key;
    logic signed [KEY_W-1:0] key_low;
    logic signed [KEY_W-1:0] key_high;
    logic [QP_W-1:0]         qp_low;
    logic [QP_W-1:0]         qp_high;
    logic [QP_W-1:0]         qp_at_min;
    logic [QP_W-1:0]         qp_at_max;
    logic                    nm_zero;
  } blk_qp_key_t;

  typedef struct packed {
    logic [ALLOC_W-1:0] alloc;
    logic [FBITS_W-1:0] alloc_sum;
  } blk_target_t;

  typedef enum logic [1:0] {
    SHARE_BLOCK = 2'd0,  // C * v over C * v + SumC * (N - v - 1)
    SHARE_CPREV = 2'd1,  // first block against the level's previous complexity
    SHARE_EVEN  = 2'd2,  // first block without history, 1 / N
    SHARE_REST  = 2'd3   // zero divisor, 1 / (N - v)
  } blk_share_e;

  // HELPERS
  function automatic logic [MSB_W-1:0] msb_index(input logic [SCAN_W-1:0] value);
    msb_index = '0;
    for (int unsigned bit_index = 0; bit_index < SCAN_W; bit_index++) begin
      if (value[bit_index]) begin
        msb_index = MSB_W'(bit_index);
      end
    end
  endfunction

  // Shifts the highest set bit onto bit 15, dropping the bits shifted out.
  function automatic logic [MANT_W-1:0] norm16(input logic [SCAN_W-1:0] value,
                                               input logic [MSB_W-1:0] msb);
    norm16 = MANT_W'({value, (MANT_W - 1)'(0)} >> msb);
  endfunction

  // The eight bits below the highest set bit, the LOG2_TAB index.
  function automatic logic [7:0] log2_index(input logic [31:0] value, input logic [EXP_W-1:0] msb);
    log2_index = 8'({value, 8'd0} >> msb);
  endfunction

  function automatic logic signed [LIMIT_W-1:0] smax(input logic signed [LIMIT_W-1:0] a,
                                                     input logic signed [LIMIT_W-1:0] b);
    smax = (a > b) ? a : b;
  endfunction

  function automatic logic signed [LIMIT_W-1:0] smin(input logic signed [LIMIT_W-1:0] a,
                                                     input logic signed [LIMIT_W-1:0] b);
    smin = (a < b) ? a : b;
  endfunction

  // STAGE CONTROL
  logic [BLK_LATENCY:1] stage_valid_q;
  logic [SLOT_W-1:0] stage_slot_q[1:BLK_LATENCY-1];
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

  // STAGE 0: ISSUE, STATISTIC CLAMPS, SQUARE ROOTS START
  mrc_req_t req_s0;
  logic mad_over_s0;
  logic vod_over_s0;
  logic p0_over_s0;
  blk_meta_t meta_s0;
  blk_meta_t meta_table_q[SLOTS];
  logic signed [FBITS_W-1:0] fullness_s1;
  logic [FBITS_W-1:0] fb_alloc_s1;

  assign req_s0 = arb_blk_issue.req;
  assign mad_over_s0 = req_s0.mad > regs_gcfg.mad_max;
  assign vod_over_s0 = req_s0.vod > regs_gcfg.vod_max;
  assign p0_over_s0 = req_s0.p0 > regs_gcfg.p0_max;

  always_comb begin
    meta_s0.port         = arb_blk_issue.port;
    meta_s0.tag          = arb_blk_issue.tag;
    meta_s0.stream       = req_s0.stream;
    meta_s0.frame        = req_s0.frame;
    meta_s0.block        = req_s0.block;
    meta_s0.gen          = arb_blk_issue.gen;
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
  // The valid outputs of the arithmetic units are compared with the stage valids by the checker.
  logic sqrt_vod_valid;
  logic sqrt_mad_valid;
  logic div_out_valid;
  logic cap_scale_valid;
  logic share_scale_valid;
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

  // Stage 6 registers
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

  // STAGE 6: COMPLEXITY, SHARE PRODUCTS, FRAME AND BUFFER BOUNDS
  logic [C_W-1:0] c_s6;
  logic block_zero_s6;
  blk_share_e share_s6;
  logic [SUMC_W-1:0] sum_c_table_q[SHORT_SLOTS];
  logic signed [LIMIT_W-1:0] frame_qp_wide_s6;
  logic signed [LIMIT_W-1:0] low_frame_s6;
  logic signed [LIMIT_W-1:0] high_frame_s6;
  logic signed [LIMIT_W-1:0] low_buffer_s6;
  logic signed [LIMIT_W-1:0] high_buffer_s6;
  logic [MSB_W-1:0] cap_msb_s6;
  logic [MSB_W-1:0] remaining_msb_s6;

  assign c_s6 = C_W'(cprod_s6 >> (INV1P0_W - 1));
  assign block_zero_s6 = block_s6 == '0;

  always_comb begin
    if (!block_zero_s6) begin
      share_s6 = (c_s6 == '0 && (sum_c_s6 == '0 || rest_s6 == '0)) ? SHARE_REST : SHARE_BLOCK;
    end else if (cprev_valid_s6) begin
      share_s6 = (c_s6 == '0 && (cprev_s6 == '0 || blocks_s6 == BLOCK_W'(1))) ? SHARE_REST :
          SHARE_CPREV;
    end else begin
      share_s6 = (blocks_s6 == '0) ? SHARE_REST : SHARE_EVEN;
    end
  end

  always_comb begin
    frame_qp_wide_s6 = LIMIT_W'(frame_qp_s6);
    low_frame_s6 = smax('0, frame_qp_wide_s6 - LIMIT_W'(2));
    high_frame_s6 = smin(LIMIT_W'(2 ** QP_W - 1), frame_qp_wide_s6 + LIMIT_W'(2));
    if (above_high_s6) begin
      low_buffer_s6  = smax(low_frame_s6, frame_qp_wide_s6 + LIMIT_W'(buf_step_s6));
      high_buffer_s6 = smax(high_frame_s6, frame_qp_wide_s6 + LIMIT_W'(buf_step_s6));
    end else if (below_low_s6) begin
      low_buffer_s6  = smin(low_frame_s6, frame_qp_wide_s6 - LIMIT_W'(buf_step_s6));
      high_buffer_s6 = smin(high_frame_s6, frame_qp_wide_s6 - LIMIT_W'(buf_step_s6));
    end else begin
      low_buffer_s6  = low_frame_s6;
      high_buffer_s6 = high_frame_s6;
    end
  end

  assign cap_msb_s6 = msb_index(SCAN_W'(block_cap_s6));
  assign remaining_msb_s6 = msb_index(SCAN_W'(remaining_s6));

  // Stage 7 registers
  logic [NUM_W-1:0] cv_s7;
  logic [DEN_W-1:0] den_first_s7;
  logic [REST_PROD_W-1:0] rest_low_s7;
  logic [REST_PROD_W-1:0] rest_high_s7;
  logic [C_W-1:0] c_s7;
  logic [BLOCK_W-1:0] blocks_s7;
  logic [BLOCK_W-1:0] remaining_s7;
  blk_share_e share_s7;
  logic [NM_W-1:0] nm_s7;
  logic signed [LIMIT_W-1:0] low_buffer_s7;
  logic signed [LIMIT_W-1:0] high_buffer_s7;
  logic [QP_W-1:0] qp_min_s7;
  logic [QP_W-1:0] qp_max_s7;
  logic [CAP_W-1:0] block_cap_s7;
  logic [MSB_W-1:0] cap_msb_s7;
  logic [MSB_W-1:0] remaining_msb_s7;
  logic cap_active_s7;

  always_ff @(posedge clk) begin
    if (stage_valid_q[6]) begin
      sum_c_table_q[stage_slot_q[6][SHORT_SLOT_W-1:0]] <= sum_c_s6 + SUMC_W'(c_s6);
      cv_s7 <= c_s6 * block_s6;
      den_first_s7 <= DEN_W'(c_s6) + DEN_W'(cprev_blocks_s6) - DEN_W'(cprev_s6);
      rest_low_s7 <= sum_c_s6[HALF_SUMC_W-1:0] * rest_s6;
      rest_high_s7 <= sum_c_s6[SUMC_W-1:HALF_SUMC_W] * rest_s6;
      c_s7 <= c_s6;
      blocks_s7 <= blocks_s6;
      remaining_s7 <= remaining_s6;
      share_s7 <= share_s6;
      nm_s7 <= NM_W'(sigma_sv_s6 >> SIGMA_FRAC) + NM_W'(sm_s6);
      low_buffer_s7 <= low_buffer_s6;
      high_buffer_s7 <= high_buffer_s6;
      qp_min_s7 <= qp_min_s6;
      qp_max_s7 <= qp_max_s6;
      block_cap_s7 <= block_cap_s6;
      cap_msb_s7 <= cap_msb_s6;
      remaining_msb_s7 <= remaining_msb_s6;
      cap_active_s7 <= BLOCK_W'(block_cap_s6) < remaining_s6;
    end
  end

  // STAGE 7: SHARE OPERANDS, CAP RATIO INTO THE DIVIDER
  logic [NUM_W-1:0] num_s7;
  logic [DEN_W-1:0] den_s7;
  logic num_zero_s7;
  logic [MANT_W-1:0] cap_num_mant_s7;
  logic [MANT_W-1:0] cap_den_mant_s7;
  logic [SHIFT_W-1:0] cap_shift_s7;
  logic signed [LIMIT_W-1:0] low_min_s7;
  logic signed [LIMIT_W-1:0] high_min_s7;
  logic [QP_W-1:0] qp_low_s7;
  logic [QP_W-1:0] qp_high_s7;

  always_comb begin
    case (share_s7)
      SHARE_BLOCK: begin
        num_s7 = cv_s7;
        den_s7 = DEN_W'(cv_s7) + DEN_W'(rest_low_s7) + (DEN_W'(rest_high_s7) << HALF_SUMC_W);
      end
      SHARE_CPREV: begin
        num_s7 = NUM_W'(c_s7);
        den_s7 = den_first_s7;
      end
      SHARE_EVEN: begin
        num_s7 = NUM_W'(1);
        den_s7 = DEN_W'(blocks_s7);
      end
      default: begin
        num_s7 = NUM_W'(1);
        den_s7 = DEN_W'(remaining_s7);
      end
    endcase
  end

  assign num_zero_s7 = (share_s7 == SHARE_BLOCK && cv_s7 == '0) ||
      (share_s7 == SHARE_CPREV && c_s7 == '0);

  assign cap_num_mant_s7 = norm16(SCAN_W'(block_cap_s7), cap_msb_s7);
  assign cap_den_mant_s7 = norm16(SCAN_W'(remaining_s7), remaining_msb_s7);
  assign cap_shift_s7 = SHIFT_W'(RATIO_FRAC) + SHIFT_W'(remaining_msb_s7) - SHIFT_W'(cap_msb_s7);

  always_comb begin
    low_min_s7  = smax(low_buffer_s7, LIMIT_W'(qp_min_s7));
    high_min_s7 = smax(high_buffer_s7, LIMIT_W'(qp_min_s7));
    qp_low_s7   = QP_W'(smin(low_min_s7, LIMIT_W'(qp_max_s7)));
    qp_high_s7  = QP_W'(smin(high_min_s7, LIMIT_W'(qp_max_s7)));
  end

  // Stage 8 registers
  logic [NUM_W-1:0] num_s8;
  logic [DEN_W-1:0] den_s8;
  logic num_zero_s8;
  logic [NM_W-1:0] nm_s8;
  logic [EXP_W-1:0] nm_msb_s8;
  logic [QP_W-1:0] qp_low_s8;
  logic [QP_W-1:0] qp_high_s8;
  logic [QP_W-1:0] qp_min_s8;
  logic [QP_W-1:0] qp_max_s8;
  logic [SHIFT_W-1:0] cap_shift_s8;
  logic cap_active_s8;
  logic cap_zero_s8;

  always_ff @(posedge clk) begin
    if (stage_valid_q[7]) begin
      num_s8 <= num_s7;
      den_s8 <= den_s7;
      num_zero_s8 <= num_zero_s7;
      nm_s8 <= nm_s7;
      nm_msb_s8 <= EXP_W'(msb_index(SCAN_W'(nm_s7)));
      qp_low_s8 <= qp_low_s7;
      qp_high_s8 <= qp_high_s7;
      qp_min_s8 <= qp_min_s7;
      qp_max_s8 <= qp_max_s7;
      cap_shift_s8 <= cap_shift_s7;
      cap_active_s8 <= cap_active_s7;
      cap_zero_s8 <= block_cap_s7 == '0;
    end
  end

  // STAGE 8: LEADING ONES OF THE SHARE, LOG2 OF NM
  logic [LOG2_FRAC-1:0] nm_log_frac_s8;

  mrc_log2_rom u_log2_nm_rom (
      .index(log2_index(32'(nm_s8), nm_msb_s8)),
      .value(nm_log_frac_s8)
  );

  // Stage 9 registers
  logic [NUM_W-1:0] num_s9;
  logic [DEN_W-1:0] den_s9;
  logic [MSB_W-1:0] num_msb_s9;
  logic [MSB_W-1:0] den_msb_s9;
  logic num_zero_s9;
  logic [LOG_IDX_W-1:0] nm_log_s9;
  logic nm_zero_s9;
  logic [QP_W-1:0] qp_low_s9;
  logic [QP_W-1:0] qp_high_s9;
  logic [QP_W-1:0] qp_at_min_s9;
  logic [QP_W-1:0] qp_at_max_s9;
  logic [SHIFT_W-1:0] cap_shift_q[9:11];
  logic cap_active_q[9:13];
  logic cap_zero_q[9:13];

  always_ff @(posedge clk) begin
    if (stage_valid_q[8]) begin
      num_s9 <= num_s8;
      den_s9 <= den_s8;
      num_msb_s9 <= msb_index(SCAN_W'(num_s8));
      den_msb_s9 <= msb_index(SCAN_W'(den_s8));
      num_zero_s9 <= num_zero_s8;
      nm_log_s9 <= {nm_msb_s8, nm_log_frac_s8};
      nm_zero_s9 <= nm_s8 == '0;
      qp_low_s9 <= qp_low_s8;
      qp_high_s9 <= qp_high_s8;
      qp_at_min_s9 <= (qp_min_s8 < qp_low_s8) ? qp_low_s8 :
                      (qp_min_s8 > qp_high_s8) ? qp_high_s8 : qp_min_s8;
      qp_at_max_s9 <= (qp_max_s8 < qp_low_s8) ? qp_low_s8 :
                      (qp_max_s8 > qp_high_s8) ? qp_high_s8 : qp_max_s8;
    end
  end

  // STAGE 9: SHARE RATIO INTO THE DIVIDER, QP KEY
  // The cap ratio enters the divider in stage 7 and the share ratio in stage 9. Issues are at
  // least four cycles apart, so the two never meet.
  logic [MANT_W-1:0] num_mant_s9;
  logic [MANT_W-1:0] den_mant_s9;
  logic div_in_valid;
  logic [MANT_W-1:0] div_in_dividend;
  logic [MANT_W-1:0] div_in_divisor;
  logic [RATIO_W-1:0] div_out_quotient;
  logic signed [KEY_W-1:0] key_s9;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only some fields are read in this stage.
  blk_record_t record_s9;
  /* verilator lint_on UNUSEDSIGNAL */

  assign num_mant_s9 = norm16(SCAN_W'(num_s9), num_msb_s9);
  assign den_mant_s9 = norm16(SCAN_W'(den_s9), den_msb_s9);

  assign div_in_valid = stage_valid_q[7] || stage_valid_q[9];
  assign div_in_dividend = stage_valid_q[9] ? num_mant_s9 : cap_num_mant_s7;
  assign div_in_divisor = stage_valid_q[9] ? den_mant_s9 : cap_den_mant_s7;

  mrc_div #(
      .DIGITS_PER_STAGE(2)
  ) u_div (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (div_in_valid),
      .in_dividend (div_in_dividend),
      .in_divisor  (div_in_divisor),
      .out_valid   (div_out_valid),
      .out_quotient(div_out_quotient)
  );

  // t = 6 * log2 Q + 4 in s.12 plus the rounding half, before the log2 of X is taken off.
  assign record_s9 = record_table_q[stage_slot_q[9][SHORT_SLOT_W-1:0]];
  assign key_s9 = (KEY_W'(nm_log_s9) << 2) + (KEY_W'(nm_log_s9) << 1) +
      (KEY_W'(record_s9.log2_xi1) <<< 3) + (KEY_W'(record_s9.log2_xi1) <<< 2) + KEY_OFFSET;

  // Stage 10 registers
  logic [SHIFT_W-1:0] share_shift_q[10:13];
  logic num_zero_q[10:15];
  logic signed [KEY_W-1:0] key_s10;
  logic nm_zero_s10;
  logic [QP_W-1:0] qp_low_s10;
  logic [QP_W-1:0] qp_high_s10;
  logic [QP_W-1:0] qp_at_min_s10;
  logic [QP_W-1:0] qp_at_max_s10;

  always_ff @(posedge clk) begin
    if (stage_valid_q[9]) begin
      key_s10 <= key_s9;
      nm_zero_s10 <= nm_zero_s9;
      qp_low_s10 <= qp_low_s9;
      qp_high_s10 <= qp_high_s9;
      qp_at_min_s10 <= qp_at_min_s9;
      qp_at_max_s10 <= qp_at_max_s9;
    end
  end

  // STAGE 10: QP KEY BOUNDS
  // qp = t >> 12 lies below qp_low exactly when t < 4096 * qp_low, so the final stage compares
  // the log2 of X against precomputed keys instead of the rounded QP.
  blk_qp_key_t qp_key_s10;
  blk_qp_key_t qp_key_table_q[SHORT_SLOTS];

  always_comb begin
    qp_key_s10.key = key_s10;
    qp_key_s10.key_low = key_s10 - (KEY_W'(qp_low_s10) << LOG2_FRAC);
    qp_key_s10.key_high = key_s10 - ((KEY_W'(qp_high_s10) + KEY_W'(1)) << LOG2_FRAC);
    qp_key_s10.qp_low = qp_low_s10;
    qp_key_s10.qp_high = qp_high_s10;
    qp_key_s10.qp_at_min = qp_at_min_s10;
    qp_key_s10.qp_at_max = qp_at_max_s10;
    qp_key_s10.nm_zero = nm_zero_s10;
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[10]) begin
      qp_key_table_q[stage_slot_q[10][SHORT_SLOT_W-1:0]] <= qp_key_s10;
    end
  end

  // CARRIED FLAGS
  always_ff @(posedge clk) begin
    if (stage_valid_q[8]) begin
      cap_shift_q[9]  <= cap_shift_s8;
      cap_active_q[9] <= cap_active_s8;
      cap_zero_q[9]   <= cap_zero_s8;
    end
    if (stage_valid_q[9]) begin
      share_shift_q[10] <= SHIFT_W'(RATIO_FRAC) + SHIFT_W'(den_msb_s9) - SHIFT_W'(num_msb_s9);
      num_zero_q[10]    <= num_zero_s9;
    end
    for (int unsigned stage = 10; stage <= 11; stage++) begin
      if (stage_valid_q[stage-1]) begin
        cap_shift_q[stage] <= cap_shift_q[stage-1];
      end
    end
    for (int unsigned stage = 10; stage <= 13; stage++) begin
      if (stage_valid_q[stage-1]) begin
        cap_active_q[stage] <= cap_active_q[stage-1];
        cap_zero_q[stage]   <= cap_zero_q[stage-1];
      end
    end
    for (int unsigned stage = 11; stage <= 13; stage++) begin
      if (stage_valid_q[stage-1]) begin
        share_shift_q[stage] <= share_shift_q[stage-1];
      end
    end
    for (int unsigned stage = 11; stage <= 15; stage++) begin
      if (stage_valid_q[stage-1]) begin
        num_zero_q[stage] <= num_zero_q[stage-1];
      end
    end
  end

  // STAGES 11 TO 13: CAP TARGET
  /* verilator lint_off UNUSEDSIGNAL */
  // Only some fields are read in this stage.
  blk_record_t record_s11;
  blk_record_t record_s13;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ALLOC_W-1:0] cap_scale_value;
  logic [ALLOC_W-1:0] bits_capped_s13;
  logic [ALLOC_W-1:0] cap_target_s14;

  assign record_s11 = record_table_q[stage_slot_q[11][SHORT_SLOT_W-1:0]];
  assign record_s13 = record_table_q[stage_slot_q[13][SHORT_SLOT_W-1:0]];

  mrc_blk_scale u_scale_cap (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (stage_valid_q[11]),
      .in_bits    (record_s11.bits),
      .in_mantissa(div_out_quotient),
      .in_shift   (cap_shift_q[11]),
      .out_valid  (cap_scale_valid),
      .out_scaled (cap_scale_value)
  );

  assign bits_capped_s13 = (|record_s13.bits[FBITS_W-1:ALLOC_W]) ? '1 :
      record_s13.bits[ALLOC_W-1:0];

  always_ff @(posedge clk) begin
    if (stage_valid_q[13]) begin
      cap_target_s14 <= !record_s13.bits_positive ? '0 :
                        !cap_active_q[13] ? bits_capped_s13 :
                        cap_zero_q[13] ? '0 : cap_scale_value;
    end
  end

  // STAGE 14: X OF THE CAP TARGET
  /* verilator lint_off UNUSEDSIGNAL */
  // Only some fields are read in this stage.
  blk_record_t record_s14;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ALLOC_W-1:0] cap_target_s15;
  logic signed [X_W-1:0] cap_x_s15;

  assign record_s14 = record_table_q[stage_slot_q[14][SHORT_SLOT_W-1:0]];

  always_ff @(posedge clk) begin
    if (stage_valid_q[14]) begin
      cap_target_s15 <= cap_target_s14;
      cap_x_s15 <= X_W'({cap_target_s14, 4'd0}) - X_W'(record_s14.xi2);
    end
  end

  // STAGES 13 TO 15: SHARE TARGET, BLOCK TARGET B AND X = (B << 4) - xi2
  logic [ALLOC_W-1:0] share_scale_value;
  logic [ALLOC_W-1:0] share_target_s15;
  logic signed [X_W-1:0] share_x_s15;
  logic share_lower_s15;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only some fields are read in this stage.
  blk_record_t record_s15;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ALLOC_W-1:0] target_s16;
  logic signed [X_W-1:0] x_s16;

  mrc_blk_scale u_scale_share (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (stage_valid_q[13]),
      .in_bits    (record_s13.bits),
      .in_mantissa(div_out_quotient),
      .in_shift   (share_shift_q[13]),
      .out_valid  (share_scale_valid),
      .out_scaled (share_scale_value)
  );

  assign record_s15 = record_table_q[stage_slot_q[15][SHORT_SLOT_W-1:0]];
  assign share_target_s15 = num_zero_q[15] ? '0 : share_scale_value;
  assign share_x_s15 = X_W'({share_target_s15, 4'd0}) - X_W'(record_s15.xi2);
  assign share_lower_s15 = share_target_s15 < cap_target_s15;

  always_ff @(posedge clk) begin
    if (stage_valid_q[15]) begin
      target_s16 <= share_lower_s15 ? share_target_s15 : cap_target_s15;
      x_s16 <= share_lower_s15 ? share_x_s15 : cap_x_s15;
    end
  end

  // STAGE 16: LEADING ONE OF X, FRAME ALLOCATION SUM
  /* verilator lint_off UNUSEDSIGNAL */
  // Only some fields are read in this stage.
  blk_record_t record_s16;
  /* verilator lint_on UNUSEDSIGNAL */
  blk_target_t target_table_q[SHORT_SLOTS];
  /* verilator lint_off UNUSEDSIGNAL */
  // The sign of X is known positive wherever its magnitude is used.
  logic signed [X_W-1:0] x_s17;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [EXP_W-1:0] x_msb_s17;
  logic x_positive_s17;

  assign record_s16 = record_table_q[stage_slot_q[16][SHORT_SLOT_W-1:0]];

  always_ff @(posedge clk) begin
    if (stage_valid_q[16]) begin
      target_table_q[stage_slot_q[16][SHORT_SLOT_W-1:0]] <= '{
          alloc: target_s16,
          alloc_sum: record_s16.alloc + FBITS_W'(target_s16)
      };
      x_s17 <= x_s16;
      x_msb_s17 <= EXP_W'(msb_index(SCAN_W'(x_s16[X_W-2:0])));
      x_positive_s17 <= !x_s16[X_W-1] && x_s16 != '0;
    end
  end

  // STAGE 17: LOG2 OF X
  logic [LOG2_FRAC-1:0] x_log_frac_s17;
  logic [LOG_IDX_W-1:0] x_log_s18;
  logic x_positive_s18;

  mrc_log2_rom u_log2_x_rom (
      .index(log2_index(32'(x_s17[X_W-2:0]), x_msb_s17)),
      .value(x_log_frac_s17)
  );

  always_ff @(posedge clk) begin
    if (stage_valid_q[17]) begin
      x_log_s18 <= {x_msb_s17, x_log_frac_s17};
      x_positive_s18 <= x_positive_s17;
    end
  end

  // STAGE 18: QP AND THE NEW FRAME SUMS
  /* verilator lint_off UNUSEDSIGNAL */
  // Only some fields are read in this stage.
  blk_meta_t meta_s18;
  blk_record_t record_s18;
  /* verilator lint_on UNUSEDSIGNAL */
  blk_qp_key_t qp_key_s18;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only some fields are read in this stage.
  blk_target_t target_s18;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [KEY_W-1:0] x_log_wide_s18;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the QP bits of the rounded key are used.
  logic signed [KEY_W-1:0] key_s18;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [KEY_W-1:0] below_diff_s18;
  logic signed [KEY_W-1:0] above_diff_s18;
  logic [QP_W-1:0] qp_s18;
  logic [QP_W:0] sum_qp_low_s18;
  mrc_fsum_t sum_word_s18;

  assign meta_s18 = meta_table_q[stage_slot_q[18]];
  assign record_s18 = record_table_q[stage_slot_q[18][SHORT_SLOT_W-1:0]];
  assign qp_key_s18 = qp_key_table_q[stage_slot_q[18][SHORT_SLOT_W-1:0]];
  assign target_s18 = target_table_q[stage_slot_q[18][SHORT_SLOT_W-1:0]];

  assign x_log_wide_s18 = KEY_W'(x_log_s18);
  assign key_s18 = qp_key_s18.key - (x_log_wide_s18 <<< 3) - (x_log_wide_s18 <<< 2);
  assign below_diff_s18 = qp_key_s18.key_low - (x_log_wide_s18 <<< 3) - (x_log_wide_s18 <<< 2);
  assign above_diff_s18 = qp_key_s18.key_high - (x_log_wide_s18 <<< 3) - (x_log_wide_s18 <<< 2);

  always_comb begin
    if (qp_key_s18.nm_zero) begin
      qp_s18 = qp_key_s18.qp_at_min;
    end else if (!x_positive_s18) begin
      qp_s18 = qp_key_s18.qp_at_max;
    end else if (below_diff_s18[KEY_W-1]) begin
      qp_s18 = qp_key_s18.qp_low;
    end else if (!above_diff_s18[KEY_W-1]) begin
      qp_s18 = qp_key_s18.qp_high;
    end else begin
      qp_s18 = key_s18[LOG2_FRAC+:QP_W];
    end
  end

  assign sum_qp_low_s18 = {1'b0, record_s18.sum_qp[QP_W-1:0]} + {1'b0, qp_s18};

  always_comb begin
    sum_word_s18.valid = 1'b1;
    sum_word_s18.frame = meta_s18.frame;
    sum_word_s18.alloc = target_s18.alloc_sum;
    sum_word_s18.sum_c = sum_c_table_q[stage_slot_q[18][SHORT_SLOT_W-1:0]];
    sum_word_s18.sum_mad = record_s18.sum_mad;
    sum_word_s18.sum_vod = record_s18.sum_vod;
    sum_word_s18.sum_p0 = record_s18.sum_p0;
    sum_word_s18.sum_qp = {
      sum_qp_low_s18[QP_W] ? record_s18.sum_qp_high_inc : record_s18.sum_qp[QP_W+BLOCK_W-1:QP_W],
      sum_qp_low_s18[QP_W-1:0]
    };
    sum_word_s18.count = record_s18.count;
  end

  // CONTEXT WRITE
  // The sum word is ready in stage 19 and goes out in the first write phase from there, which is
  // no later than stage 22.
  logic [QP_W-1:0] qp_q[19:21];
  logic wr_pending_q;
  logic wr_ready_s19;
  logic wr_phase;

  assign wr_phase = ctx_phase == PHASE_BLK_WRITE;
  assign blk_ctx_wr_valid = (wr_ready_s19 || wr_pending_q) && wr_phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ready_s19 <= 1'b0;
      wr_pending_q <= 1'b0;
    end else begin
      wr_ready_s19 <= stage_valid_q[18] && !record_s18.kill;
      wr_pending_q <= (wr_ready_s19 || wr_pending_q) && !wr_phase;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[18]) begin
      qp_q[19] <= qp_s18;
      if (!record_s18.kill) begin
        blk_ctx_wr_addr <= {meta_s18.stream, meta_s18.frame[0]};
        blk_ctx_wr_data <= WORD_W'(sum_word_s18);
      end
    end
    if (stage_valid_q[19]) begin
      qp_q[20] <= qp_q[19];
    end
    if (stage_valid_q[20]) begin
      qp_q[21] <= qp_q[20];
    end
  end

  // STAGE 21: RESPONSE, WRITEBACK AND DONE
  /* verilator lint_off UNUSEDSIGNAL */
  // Only some fields are read in this stage.
  blk_meta_t   meta_s21;
  blk_record_t record_s21;
  blk_target_t target_s21;
  /* verilator lint_on UNUSEDSIGNAL */

  assign meta_s21   = meta_table_q[stage_slot_q[21]];
  assign record_s21 = record_table_q[stage_slot_q[21][SHORT_SLOT_W-1:0]];
  assign target_s21 = target_table_q[stage_slot_q[21][SHORT_SLOT_W-1:0]];

  always_ff @(posedge clk) begin
    if (stage_valid_q[21]) begin
      blk_arb_rsp.port <= meta_s21.port;
      blk_arb_rsp.rsp.qp <= record_s21.kill ? meta_s21.fallback_qp : qp_q[21];
      blk_arb_rsp.rsp.status <= record_s21.status;
      blk_arb_rsp.rsp.tag <= meta_s21.tag;
      blk_arb_rsp.rsp.stream <= meta_s21.stream;
      blk_arb_rsp.rsp.frame <= meta_s21.frame;
      blk_arb_rsp.rsp.block <= meta_s21.block;
      blk_ledger_wb.port <= meta_s21.port;
      blk_ledger_wb.tag <= meta_s21.tag;
      blk_ledger_wb.stream <= meta_s21.stream;
      blk_ledger_wb.gen <= meta_s21.gen;
      blk_ledger_wb.frame <= meta_s21.frame;
      blk_ledger_wb.block <= meta_s21.block;
      blk_ledger_wb.alloc <= record_s21.kill ? '0 : target_s21.alloc;
      blk_ledger_wb.kill <= record_s21.kill;
      blk_arb_done_stream <= meta_s21.stream;
    end
  end

  assign blk_arb_rsp_valid   = stage_valid_q[BLK_LATENCY];
  assign blk_ledger_wb_valid = stage_valid_q[BLK_LATENCY];
  assign blk_arb_done_valid  = stage_valid_q[BLK_LATENCY];

endmodule
