// Charge, intra-period and HGOP budgets, and the frame target of one record.
module mrc_alloc_budget
  import mrc_pkg::*;
  import mrc_alloc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Record start, inputs held by the caller until done
    input logic                         start_valid,
    input logic                         start_charge,
    input logic signed    [FBITS_W-1:0] start_bits,
    input logic                         start_parity,
    input mrc_budget_lo_t               start_lo,
    input mrc_budget_hi_t               start_hi,

    // Configuration in force for the record
    input logic [   FBITS_W-1:0]               bits_per_frame,
    input logic [GOP_LOG2_W-1:0]               gop_log2,
    input logic [   HGOPS_W-1:0]               hgops,
    input logic [           5:0][WEIGHT_W-1:0] weight,

    // Sensitivity of the record's level
    input logic                     sens_valid,
    input logic signed [SENS_W-1:0] sens,

    // Even shares of the levels, Tmid, and the target bound
    input  logic [NUM_LEVELS-1:0][TARGET_W-1:0] even,
    input  logic [           3:0]               target_spread,  // b
    output logic                                even_clear,
    output logic                                even_write,
    output logic [   LEVEL_W-1:0]               even_level,
    output logic [  TARGET_W-1:0]               even_value,

    output logic                          target_valid,
    output logic           [TARGET_W-1:0] target,
    output logic                          done_valid,
    output mrc_budget_lo_t                done_lo,
    output mrc_budget_hi_t                done_hi
);

  localparam int unsigned SPAN_W = FBITS_W + HGOPS_W;
  localparam int unsigned UNIFORM_DIV_W = 46;
  localparam int unsigned RATIO_DIV_W = 76;
  localparam int unsigned RATIO_DEN_W = 32;
  localparam int unsigned RATIO_QUOTIENT_W = 32;
  localparam int unsigned EXP_W = 16;  // EXP2_TAB stays below 2^16
  localparam int unsigned RATIO_MAG_W = 45;  // a positive Rem
  localparam int unsigned DIFF_W = SENS_W + 1;
  localparam int unsigned RATIO_LOG_W = 12;
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned SPREAD_PRODUCT_W = TARGET_W + 4;
  localparam logic [TARGET_W-1:0] TARGET_MAX = '1;

  typedef enum logic [4:0] {
    BUDGET_IDLE,
    BUDGET_PREPARE,
    BUDGET_CHARGE,
    BUDGET_NEGATE,
    BUDGET_CLAMP,
    BUDGET_REFILL,
    BUDGET_HGOP,
    BUDGET_SPLIT_START,
    BUDGET_SPLIT,
    BUDGET_FIRST_LEVEL,
    BUDGET_SELECT,
    BUDGET_UNIFORM,
    BUDGET_RATIO_CLAMP,
    BUDGET_RATIO_EXP,
    BUDGET_RATIO_MUL,
    BUDGET_RATIO_SUM,
    BUDGET_RATIO_START,
    BUDGET_RATIO,
    BUDGET_LIMITS,
    BUDGET_BOUND,
    BUDGET_SPEND,
    BUDGET_ADVANCE,
    BUDGET_FINISH
  } budget_state_e;

  budget_state_e state_q;

  // RECORD CONTEXT
  mrc_budget_lo_t lo_q;
  logic signed [BUDGET_W-1:0] remaining_q[NUM_LEVELS];
  logic charge_q;
  logic parity_q;
  logic signed [FBITS_W-1:0] bits_q;
  logic hgop_start_q;
  logic period_start_q;
  logic [LEVEL_W-1:0] level_q;
  logic [LEVEL_W-1:0] charge_level_q;
  logic charge_level_valid_q;
  logic [LEVEL_W-1:0] top_level;

  assign top_level = LEVEL_W'(gop_log2);

  always_ff @(posedge clk) begin
    if (start_valid) begin
      charge_q             <= start_charge;
      parity_q             <= start_parity;
      bits_q               <= start_bits;
      hgop_start_q         <= (start_lo.position == '0);
      period_start_q       <= (start_lo.position == '0) && (start_lo.hgop == '0);
      level_q              <= level_of_position(gop_log2, start_lo.position);
      charge_level_q       <= level_of_position(gop_log2, start_lo.position - 4'd2);
      charge_level_valid_q <= (start_lo.position >= 4'd2);
    end
  end

  // LEVEL WEIGHTS
  logic [NUM_LEVELS-1:0][LEVEL_WEIGHT_W-1:0] level_weight_q;  // W[l] = max(w, 1) * N_l
  logic [NUM_LEVELS-1:0][WEIGHT_SUM_W-1:0] weight_tail_q;  // W[l] + ... + W[L]
  logic [NUM_LEVELS-1:0][LEFT_W-1:0] level_frames;

  always_comb begin
    for (int l = 0; l < NUM_LEVELS; l++) begin
      if (l == 0) begin
        level_frames[l] = LEFT_W'(1);
      end else if (LEVEL_W'(l) <= top_level) begin
        level_frames[l] = LEFT_W'(1) << (l - 1);
      end else begin
        level_frames[l] = '0;
      end
    end
  end

  logic [NUM_LEVELS-1:0][LEVEL_WEIGHT_W-1:0] level_weight;
  logic [NUM_LEVELS-1:0][  WEIGHT_SUM_W-1:0] weight_tail;

  always_comb begin
    for (int l = 0; l < NUM_LEVELS; l++) begin
      logic [WEIGHT_W-1:0] code;
      if (l == 0) begin
        code = (lo_q.hgop == '0) ? weight[0] : weight[1];
      end else begin
        code = weight[l+1];
      end
      if (code == '0) begin
        code = WEIGHT_W'(1);
      end
      level_weight[l] = LEVEL_WEIGHT_W'(code) * LEVEL_WEIGHT_W'(level_frames[l]);
    end
  end

  always_comb begin
    weight_tail[NUM_LEVELS-1] = WEIGHT_SUM_W'(level_weight_q[NUM_LEVELS-1]);
    for (int l = NUM_LEVELS - 2; l >= 0; l--) begin
      weight_tail[l] = weight_tail[l+1] + WEIGHT_SUM_W'(level_weight_q[l]);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == BUDGET_PREPARE) begin
      level_weight_q <= level_weight;
    end
    if (state_q == BUDGET_CHARGE) begin
      weight_tail_q <= weight_tail;
    end
  end

  // PERIOD BUDGET TERMS
  logic signed [BUDGET_W-1:0] diff_q;  // D = Tpend - S
  logic [SPAN_W-1:0] span_q;  // BITS_PER_FRAME * hgops
  logic signed [BUDGET_W-1:0] limit_q;  // A
  logic signed [BUDGET_W-1:0] limit_neg_q;

  always_ff @(posedge clk) begin
    if (state_q == BUDGET_PREPARE) begin
      diff_q <= BUDGET_W'(lo_q.pending[parity_q]) - BUDGET_W'(bits_q);
      span_q <= SPAN_W'(bits_per_frame) * SPAN_W'(hgops);
    end
    if (state_q == BUDGET_CHARGE) begin
      limit_q <= BUDGET_W'(span_q) << gop_log2;
    end
    if (state_q == BUDGET_NEGATE) begin
      limit_neg_q <= -limit_q;
    end
  end

  // HGOP SPLIT
  logic split_busy;
  logic split_idle;
  logic first_share_done;
  logic share_write;
  logic [LEVEL_W-1:0] share_level;
  logic signed [BUDGET_W-1:0] share_value;
  logic share_negative;
  logic [BUDGET_W-1:0] share_magnitude;

  mrc_alloc_split u_split (
      .clk            (clk),
      .rst_n          (rst_n),
      .record_start   (start_valid),
      .hgop_valid     (state_q == BUDGET_HGOP),
      .split_start    (state_q == BUDGET_SPLIT_START),
      .split_wait     (state_q == BUDGET_SPLIT),
      .period         (lo_q.period),
      .hgop           (lo_q.hgop),
      .hgops          (hgops),
      .top_level      (top_level),
      .level_weight   (level_weight_q),
      .weight_tail    (weight_tail_q),
      .busy           (split_busy),
      .idle           (split_idle),
      .first_done     (first_share_done),
      .share_write    (share_write),
      .share_level    (share_level),
      .share_value    (share_value),
      .share_negative (share_negative),
      .share_magnitude(share_magnitude)
  );

  // EVEN SHARES
  // Tmid[l] = clamp(sdiv(F, N_l), 0, 2^31 - 1), where N_l is a power of two
  logic [BUDGET_W-1:0] even_quotient;

  assign even_quotient = (share_level == '0) ? share_magnitude :
                                               share_magnitude >> (share_level - 1'b1);
  assign even_clear = (state_q == BUDGET_HGOP) && hgop_start_q;
  assign even_write = share_write;
  assign even_level = share_level;
  assign even_value = share_negative ? '0 :
                      (even_quotient >> TARGET_W) != '0 ? TARGET_MAX : TARGET_W'(even_quotient);

  // FRAME TARGET
  logic signed [BUDGET_W-1:0] record_remaining;
  logic [LEFT_W-1:0] level_left;
  logic [TARGET_W-1:0] level_even;  // Tmid of the level
  logic level_seeded;
  logic [SENS_W-1:0] level_sens_avg;
  logic [LEFT_W-1:0] frames_left;
  logic signed [DIFF_W-1:0] sens_diff_q;  // J - Javg[l]
  logic signed [RATIO_LOG_W-1:0] ratio_log_q;  // d
  logic [EXP_W:0] exp_value;
  logic [EXP_W-1:0] exp_q;
  logic [3:0] exp_shift_q;  // (d >> 8) + 8
  logic [2:0][CHUNK_W+EXP_W-1:0] ratio_partial_q;
  logic [RATIO_DEN_W-1:0] ratio_weight_q;  // w
  logic [RATIO_DIV_W-1:0] ratio_product_q;
  logic [RATIO_DEN_W-1:0] ratio_den_q;
  logic [RATIO_MAG_W-1:0] ratio_remaining;
  logic [RATIO_MAG_W-1:0] ratio_remaining_q;
  logic uniform_start;
  logic uniform_busy;
  logic [UNIFORM_DIV_W-1:0] uniform_quotient;
  logic ratio_start;
  logic ratio_busy;
  logic [RATIO_DIV_W-1:0] ratio_dividend;
  logic ratio_saturate_q;  // quotient of 2^32 or more
  logic [RATIO_QUOTIENT_W-1:0] ratio_quotient;
  logic [TARGET_W-1:0] target_q;
  logic target_valid_q;

  // Levels 5 to 7 never occur, and they read zero so that no read runs off
  // the five-entry arrays.
  always_comb begin
    record_remaining = '0;
    level_left       = '0;
    level_seeded     = 1'b0;
    level_sens_avg   = '0;
    level_even       = '0;
    for (int l = 0; l < NUM_LEVELS; l++) begin
      if (level_q == LEVEL_W'(l)) begin
        record_remaining = remaining_q[l];
        level_left       = lo_q.left[l];
        level_seeded     = lo_q.seeded[l];
        level_sens_avg   = lo_q.sens_avg[l];
        level_even       = even[l];
      end
    end
  end

  assign frames_left = (level_left == '0) ? LEFT_W'(1) : level_left;
  assign ratio_remaining = RATIO_MAG_W'(record_remaining);

  assign uniform_start = (state_q == BUDGET_SELECT) && sens_valid && !record_remaining[BUDGET_W-1] &&
                         (record_remaining != '0) &&
                         (lo_q.hgops_begun <= BEGUN_W'(2) || !level_seeded);

  mrc_div_iter #(
      .DIVIDEND_W(UNIFORM_DIV_W),
      .DIVISOR_W (LEFT_W)
  ) u_uniform_div (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (uniform_start),
      .start_dividend(UNIFORM_DIV_W'(record_remaining)),
      .start_divisor (frames_left),
      .busy          (uniform_busy),
      .quotient      (uniform_quotient)
  );

  mrc_exp2_rom u_exp2 (
      .index(ratio_log_q[7:0]),
      .value(exp_value)
  );

  always_ff @(posedge clk) begin
    if (state_q == BUDGET_SELECT) begin
      sens_diff_q <= DIFF_W'(sens) - DIFF_W'($signed(level_sens_avg));
    end
    // The level's budget is registered ahead of the multiply, so the level
    // select no longer precedes the partial products. No write reaches the
    // level budgets between the select and the multiply.
    if (state_q == BUDGET_RATIO_CLAMP) begin
      ratio_remaining_q <= ratio_remaining;
      if (sens_diff_q > DIFF_W'(2047)) begin
        ratio_log_q <= RATIO_LOG_W'(2047);
      end else if (sens_diff_q < -DIFF_W'(2048)) begin
        ratio_log_q <= -RATIO_LOG_W'(2048);
      end else begin
        ratio_log_q <= RATIO_LOG_W'(sens_diff_q);
      end
    end
    if (state_q == BUDGET_RATIO_EXP) begin
      exp_q       <= exp_value[EXP_W-1:0];
      exp_shift_q <= {~ratio_log_q[11], ratio_log_q[10:8]};
    end
    if (state_q == BUDGET_RATIO_MUL) begin
      for (int chunk = 0; chunk < 3; chunk++) begin
        ratio_partial_q[chunk] <= (CHUNK_W + EXP_W)'(
            (ratio_remaining_q >> (CHUNK_W * chunk)) & RATIO_MAG_W'({CHUNK_W{1'b1}})) *
            (CHUNK_W + EXP_W)'(exp_q);
      end
      ratio_weight_q <= RATIO_DEN_W'(exp_q) << exp_shift_q;
    end
    if (state_q == BUDGET_RATIO_SUM) begin
      ratio_product_q <= RATIO_DIV_W'(ratio_partial_q[0]) +
                         (RATIO_DIV_W'(ratio_partial_q[1]) << CHUNK_W) +
                         (RATIO_DIV_W'(ratio_partial_q[2]) << (2 * CHUNK_W));
      ratio_den_q <= ratio_weight_q + (RATIO_DEN_W'(frames_left - 1'b1) << 23);
    end
  end

  // Bit 16 of the table is always zero, since 2^(255/256) is below 2.
  logic unused_bits;
  assign unused_bits = exp_value[EXP_W];

  // RATIO DIVIDE
  // The target saturates below 2^31, so only the low 32 quotient bits are
  // formed. A dividend whose bits above them reach the divisor gives a
  // quotient of 2^32 or more. That test only goes into a register, to keep it
  // off the divider's start, so the divider still runs on such a dividend and
  // its quotient is not used.
  assign ratio_start = (state_q == BUDGET_RATIO_START);
  assign ratio_dividend = ratio_product_q << exp_shift_q;

  always_ff @(posedge clk) begin
    if (ratio_start) begin
      ratio_saturate_q <= (ratio_dividend >> RATIO_QUOTIENT_W) >= RATIO_DIV_W'(ratio_den_q);
    end
  end

  mrc_div_iter #(
      .DIVIDEND_W(RATIO_DIV_W),
      .DIVISOR_W (RATIO_DEN_W),
      .QUOTIENT_W(RATIO_QUOTIENT_W)
  ) u_ratio_div (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (ratio_start),
      .start_dividend(ratio_dividend),
      .start_divisor (ratio_den_q),
      .busy          (ratio_busy),
      .quotient      (ratio_quotient)
  );

  // TARGET BOUND
  // T = min(clamp(Tr, M - e, M + e), 2^31 - 1) with e = (M * b) >> 4. Tr is
  // saturated first, which gives the same T because M - e <= 2^31 - 1.
  logic [SPREAD_PRODUCT_W-1:0] spread_product;
  logic [TARGET_W-1:0] spread_q;  // e
  logic [TARGET_W:0] bound_sum;
  logic [TARGET_W-1:0] bound_low_q;
  logic [TARGET_W-1:0] bound_high_q;

  assign spread_product = SPREAD_PRODUCT_W'(level_even) * SPREAD_PRODUCT_W'(target_spread);
  assign bound_sum = {1'b0, level_even} + {1'b0, spread_q};

  // The bounds follow the spread one cycle later, well before any target
  // is ready except that of an empty budget, which waits in BUDGET_LIMITS.
  always_ff @(posedge clk) begin
    if (state_q == BUDGET_SELECT) begin
      spread_q <= TARGET_W'(spread_product >> 4);
    end
    bound_low_q  <= level_even - spread_q;
    bound_high_q <= bound_sum[TARGET_W] ? TARGET_MAX : bound_sum[TARGET_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (state_q == BUDGET_SELECT) begin
      target_q <= '0;
    end else if (state_q == BUDGET_UNIFORM && !uniform_busy) begin
      target_q <= (uniform_quotient > UNIFORM_DIV_W'(TARGET_MAX)) ? TARGET_MAX :
                                                                   TARGET_W'(uniform_quotient);
    end else if (state_q == BUDGET_RATIO && !ratio_busy) begin
      target_q <= (ratio_saturate_q || ratio_quotient > RATIO_QUOTIENT_W'(TARGET_MAX)) ?
          TARGET_MAX : TARGET_W'(ratio_quotient);
    end else if (state_q == BUDGET_BOUND) begin
      if (target_q < bound_low_q) begin
        target_q <= bound_low_q;
      end else if (target_q > bound_high_q) begin
        target_q <= bound_high_q;
      end
    end
  end

  // SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BUDGET_IDLE;
    end else begin
      case (state_q)
        BUDGET_IDLE: begin
          if (start_valid) begin
            state_q <= BUDGET_PREPARE;
          end
        end
        BUDGET_PREPARE: begin
          state_q <= BUDGET_CHARGE;
        end
        BUDGET_CHARGE: begin
          state_q <= BUDGET_NEGATE;
        end
        BUDGET_NEGATE: begin
          state_q <= BUDGET_CLAMP;
        end
        BUDGET_CLAMP: begin
          state_q <= BUDGET_REFILL;
        end
        BUDGET_REFILL: begin
          state_q <= BUDGET_HGOP;
        end
        BUDGET_HGOP: begin
          state_q <= hgop_start_q ? BUDGET_SPLIT_START : BUDGET_SELECT;
        end
        BUDGET_SPLIT_START: begin
          state_q <= BUDGET_SPLIT;
        end
        BUDGET_SPLIT: begin
          if (!split_busy) begin
            state_q <= BUDGET_FIRST_LEVEL;
          end
        end
        BUDGET_FIRST_LEVEL: begin
          if (first_share_done) begin
            state_q <= BUDGET_SELECT;
          end
        end
        BUDGET_SELECT: begin
          if (sens_valid) begin
            if (record_remaining[BUDGET_W-1] || record_remaining == '0) begin
              state_q <= BUDGET_LIMITS;
            end else if (uniform_start) begin
              state_q <= BUDGET_UNIFORM;
            end else begin
              state_q <= BUDGET_RATIO_CLAMP;
            end
          end
        end
        BUDGET_UNIFORM: begin
          if (!uniform_busy) begin
            state_q <= BUDGET_BOUND;
          end
        end
        BUDGET_RATIO_CLAMP: begin
          state_q <= BUDGET_RATIO_EXP;
        end
        BUDGET_RATIO_EXP: begin
          state_q <= BUDGET_RATIO_MUL;
        end
        BUDGET_RATIO_MUL: begin
          state_q <= BUDGET_RATIO_SUM;
        end
        BUDGET_RATIO_SUM: begin
          state_q <= BUDGET_RATIO_START;
        end
        BUDGET_RATIO_START: begin
          state_q <= BUDGET_RATIO;
        end
        BUDGET_RATIO: begin
          if (!ratio_busy) begin
            state_q <= BUDGET_BOUND;
          end
        end
        BUDGET_LIMITS: begin
          state_q <= BUDGET_BOUND;
        end
        BUDGET_BOUND: begin
          state_q <= BUDGET_SPEND;
        end
        BUDGET_SPEND: begin
          state_q <= BUDGET_ADVANCE;
        end
        BUDGET_ADVANCE: begin
          state_q <= BUDGET_FINISH;
        end
        BUDGET_FINISH: begin
          if (split_idle && !split_busy) begin
            state_q <= BUDGET_IDLE;
          end
        end
        default: begin
          state_q <= BUDGET_IDLE;
        end
      endcase
    end
  end

  // REMAINING LEVEL BUDGETS
  // One adder serves the charge of frame f and the spend of the record. The
  // HGOP split writes other levels while the record's own level is spent.
  logic adjust_valid;
  logic [LEVEL_W-1:0] adjust_level;
  logic signed [BUDGET_W-1:0] adjust_amount;
  logic signed [BUDGET_W-1:0] adjust_remaining;
  logic signed [BUDGET_W-1:0] adjust_sum;

  always_comb begin
    adjust_valid  = 1'b0;
    adjust_level  = level_q;
    adjust_amount = -BUDGET_W'(target_q);
    if (state_q == BUDGET_CHARGE) begin
      adjust_valid  = charge_q && charge_level_valid_q;
      adjust_level  = charge_level_q;
      adjust_amount = diff_q;
    end else if (state_q == BUDGET_SPEND) begin
      adjust_valid = 1'b1;
    end
  end

  always_comb begin
    adjust_remaining = '0;
    for (int l = 0; l < NUM_LEVELS; l++) begin
      if (adjust_level == LEVEL_W'(l)) begin
        adjust_remaining = remaining_q[l];
      end
    end
  end

  assign adjust_sum = adjust_remaining + adjust_amount;

  for (genvar l = 0; l < NUM_LEVELS; l++) begin : g_remaining
    always_ff @(posedge clk) begin
      if (start_valid) begin
        remaining_q[l] <= start_hi.remaining[l];
      end else if (state_q == BUDGET_HGOP && hgop_start_q) begin
        remaining_q[l] <= '0;
      end else if (share_write && share_level == LEVEL_W'(l)) begin
        remaining_q[l] <= share_value;
      end else if (adjust_valid && adjust_level == LEVEL_W'(l)) begin
        remaining_q[l] <= adjust_sum;
      end
    end
  end

  // PERIOD, LEVEL COUNTS AND AVERAGES
  logic signed [SENS_W-1:0] sens_step;

  // The sum stays between Javg and J, so the step may drop its top bit.
  always_comb begin
    if (level_q == '0) begin
      sens_step = SENS_W'(sens_diff_q);
    end else begin
      sens_step = SENS_W'(sens_diff_q >>> (level_q - 1'b1));
    end
  end

  always_ff @(posedge clk) begin
    if (start_valid) begin
      lo_q <= start_lo;
    end else begin
      case (state_q)
        BUDGET_CHARGE: begin
          if (charge_q) begin
            lo_q.period <= lo_q.period + diff_q;
          end
        end
        BUDGET_CLAMP: begin
          if (period_start_q && lo_q.period > limit_q) begin
            lo_q.period <= limit_q;
          end else if (period_start_q && lo_q.period < limit_neg_q) begin
            lo_q.period <= limit_neg_q;
          end
        end
        BUDGET_REFILL: begin
          if (period_start_q) begin
            lo_q.period <= lo_q.period + limit_q;
          end
        end
        BUDGET_HGOP: begin
          if (hgop_start_q) begin
            if (lo_q.hgops_begun != '1) begin
              lo_q.hgops_begun <= lo_q.hgops_begun + 1'b1;
            end
            lo_q.left <= level_frames;
          end
        end
        BUDGET_SPEND: begin
          lo_q.period <= lo_q.period - BUDGET_W'(target_q);
          if (level_left != '0) begin
            lo_q.left[level_q] <= level_left - 1'b1;
          end
          lo_q.pending[parity_q] <= target_q;
          lo_q.seeded[level_q]   <= 1'b1;
          if (level_seeded) begin
            lo_q.sens_avg[level_q] <= level_sens_avg + sens_step;
          end else begin
            lo_q.sens_avg[level_q] <= sens;
          end
        end
        BUDGET_ADVANCE: begin
          if (lo_q.position == POSITION_W'((1 << gop_log2) - 1)) begin
            lo_q.position <= '0;
            if (lo_q.hgop == hgops - 1'b1) begin
              lo_q.hgop <= '0;
            end else begin
              lo_q.hgop <= lo_q.hgop + 1'b1;
            end
          end else begin
            lo_q.position <= lo_q.position + 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  // OUTPUTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_valid_q <= 1'b0;
    end else begin
      target_valid_q <= (state_q == BUDGET_SPEND);
    end
  end

  assign target_valid = target_valid_q;
  assign target       = target_q;
  assign done_valid   = (state_q == BUDGET_FINISH) && split_idle && !split_busy;
  assign done_lo      = lo_q;

  always_comb begin
    for (int l = 0; l < NUM_LEVELS; l++) begin
      done_hi.remaining[l] = remaining_q[l];
    end
  end

endmodule
