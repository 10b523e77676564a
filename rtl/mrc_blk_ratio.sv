// Stages 6 to 10 of the block pipeline: complexity, share and cap ratios, QP bounds and QP key.
module mrc_blk_ratio
  import mrc_pkg::*;
  import mrc_blk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Stage control
    /* verilator lint_off UNUSEDSIGNAL */
    // Each group reads the valids and slots of its own stages only.
    input logic [  BLK_LATENCY:1]             stage_valid_q,
    input logic [BLK_LATENCY-1:1][SLOT_W-1:0] stage_slot_q,
    /* verilator lint_on UNUSEDSIGNAL */

    // Stage 6 registers
    input logic [CPROD_W-1:0] cprod_s6,
    input logic [2*ROOT_W-1:0] sigma_sv_s6,
    input logic [2*C_W-1:0] cprev_blocks_s6,
    input logic [C_W-1:0] cprev_s6,
    input logic cprev_valid_s6,
    input logic [BLOCK_W-1:0] blocks_s6,
    input logic [BLOCK_W-1:0] block_s6,
    input logic [BLOCK_W-1:0] remaining_s6,
    input logic [BLOCK_W-1:0] rest_s6,
    input logic [SUMC_W-1:0] sum_c_s6,
    input logic [ROOT_W-1:0] sm_s6,
    input logic above_high_s6,
    input logic below_low_s6,
    input logic [QP_W-1:0] frame_qp_s6,
    input logic [QP_W-1:0] qp_min_s6,
    input logic [QP_W-1:0] qp_max_s6,
    input logic [STEP_W-1:0] buf_step_s6,
    input logic [CAP_W-1:0] block_cap_s6,
    /* verilator lint_off UNUSEDSIGNAL */
    input blk_record_t record_s9,  // log2_xi1 only
    /* verilator lint_on UNUSEDSIGNAL */

    // Divider result and carried flags
    output logic [RATIO_W-1:0] div_out_quotient,
    output logic [SHIFT_W-1:0] cap_shift_s11,
    output logic cap_active_s13,
    output logic cap_zero_s13,
    output logic [SHIFT_W-1:0] share_shift_s13,
    output logic num_zero_s15,

    // Table reads of later stages
    output logic [SUMC_W-1:0] sum_c_s18,
    output blk_qp_key_t qp_key_s18
);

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
      .index(log2_index(SCAN_W'(nm_s8), MSB_W'(nm_msb_s8))),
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
  /* verilator lint_off UNUSEDSIGNAL */
  // The divider's valid is compared with the stage valids by the checker.
  logic div_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [KEY_W-1:0] key_s9;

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


  assign cap_shift_s11 = cap_shift_q[11];
  assign cap_active_s13 = cap_active_q[13];
  assign cap_zero_s13 = cap_zero_q[13];
  assign share_shift_s13 = share_shift_q[13];
  assign num_zero_s15 = num_zero_q[15];

  // TABLE READS
  assign sum_c_s18 = sum_c_table_q[stage_slot_q[18][SHORT_SLOT_W-1:0]];
  assign qp_key_s18 = qp_key_table_q[stage_slot_q[18][SHORT_SLOT_W-1:0]];

endmodule
