// Three-step least-squares fit of a level's rate model over its fit buffer.
module mrc_fit_engine
  import mrc_pkg::*;
#(
    parameter int unsigned FIT_S_W = 24,
    parameter int unsigned FIT_A_W = 27,
    parameter int unsigned FIT_B_W = 23
) (
    input logic clk,
    input logic rst_n,

    // Fit buffer fill
    input logic               fill_valid,
    input logic [        4:0] fill_addr,   // {half, entry}
    input logic [FIT_S_W-1:0] fill_bits,   // S, u20.4
    input logic [FIT_A_W-1:0] fill_a,      // sqrt(VOD)/Q, u.16
    input logic [FIT_B_W-1:0] fill_b,      // sqrt(MAD)/Q, u.16
    input logic [  MAD_W-1:0] fill_mad,
    input logic [  VOD_W-1:0] fill_vod,

    // Job
    input logic             start_valid,
    input logic             start_half,
    input logic       [4:0] start_count,
    input mrc_model_t       start_model,
    input logic       [4:0] start_fits,

    // Fit limits of LOOP_CTRL
    input logic [3:0] fit_spread,  // k, near-singular below a spread of 2^(-k/2)
    input logic [3:0] xi2_share,   // m, xi2 at most m/16 of the mean bits

    output logic                     busy,
    output logic                     done_valid,
    output logic                     done_fitted,
    output mrc_model_t               done_model,
    output logic        [       4:0] done_fits,
    output logic        [ MAD_W-1:0] done_mad_pred,
    output logic        [ VOD_W-1:0] done_vod_pred,
    output logic                     done_offset_valid,
    output logic signed [XOFF_W-1:0] done_offset
);

  // REGRESSOR WIDTHS
  localparam int unsigned Z_W = FIT_Z_W;
  localparam int unsigned SZ_W = Z_W + 4;
  localparam int unsigned SS_W = FIT_S_W + 4;
  localparam int unsigned SZZ_W = 2 * Z_W + 4;
  localparam int unsigned SZS_W = Z_W + FIT_S_W + 4;
  localparam int unsigned DET_W = SZZ_W + 5;
  localparam int unsigned NUM_W = SZS_W + 5;
  localparam int unsigned SIGMA_SUM_W = 64;

  // XI2 WIDTHS
  localparam int unsigned P_RAW_W = RATIO_W + SZ_W + 1;  // with the rounding half
  localparam int unsigned P_LIMIT_W = 44;
  localparam int unsigned P_W = P_LIMIT_W + 1;
  localparam int unsigned X_W = P_W + 1;
  localparam int unsigned DIVIDEND_W = 30;
  localparam int unsigned DIVIDEND_LIMIT_W = 28;
  localparam int unsigned BOUND_W = XI2_W - 1;  // XMAX, 0 to 2^23 - 1
  localparam int unsigned BOUND_PRODUCT_W = DIVIDEND_W + 4;
  localparam int unsigned REST_W = SS_W + 1;  // X = SS - n * xi2, signed
  localparam int unsigned FITS_MAX = 31;

  // SIGMA RANGE
  localparam logic [SIGMA_W-1:0] SIGMA_LOW = SIGMA_W'(1024);
  localparam logic [SIGMA_W-1:0] SIGMA_HIGH = SIGMA_W'(16384);

  typedef enum logic [1:0] {
    STEP_FIRST = 2'd0,
    STEP_SIGMA = 2'd1,
    STEP_FINAL = 2'd2
  } fit_step_e;

  typedef enum logic [4:0] {
    ENG_IDLE,
    ENG_PASS,
    ENG_LIN_MULTIPLY,
    ENG_LIN_SUM,
    ENG_LIN_DIFFERENCE,
    ENG_LIN_TEST,
    ENG_LIN_HOLD,
    ENG_LIN_RATIO,
    ENG_LIN_PRODUCT,
    ENG_LIN_PRODUCT_SUM,
    ENG_LIN_SCALE,
    ENG_LIN_OFFSET,
    ENG_LIN_MAGNITUDE,
    ENG_LIN_ADJUST,
    ENG_LIN_DIVIDE_START,
    ENG_LIN_DIVIDE,
    ENG_LIN_XI2,
    ENG_ALONE_PRODUCT,
    ENG_ALONE_REST,
    ENG_ALONE_TEST,
    ENG_SIG_TEST,
    ENG_SIG_RATIO,
    ENG_SIG_SCALE,
    ENG_SIG_CHECK,
    ENG_LOG,
    ENG_LOG_SUM,
    ENG_OFFSET,
    ENG_WAIT_PRED,
    ENG_DONE
  } engine_state_e;

  engine_state_e state_q;
  engine_state_e state_next;
  fit_step_e step_q;
  logic pass_launch;

  // Job registers
  logic half_q;
  logic [4:0] count_q;
  mrc_model_t old_model_q;
  logic [4:0] old_fits_q;
  logic fitted_q;
  logic [SIGMA_W-1:0] pass_sigma_q;
  logic [SIGMA_W-1:0] sigma_new_q;

  // Buffer entries
  logic entry_valid;
  logic entry_last;
  logic [FIT_S_W-1:0] entry_bits;
  logic [FIT_A_W-1:0] entry_a;
  logic [FIT_B_W-1:0] entry_b;
  logic [MAD_W-1:0] entry_mad;
  logic [VOD_W-1:0] entry_vod;
  logic z_pass;
  logic sigma_pass;

  // BUFFER
  mrc_fit_buffer #(
      .FIT_S_W(FIT_S_W),
      .FIT_A_W(FIT_A_W),
      .FIT_B_W(FIT_B_W)
  ) u_buffer (
      .clk        (clk),
      .rst_n      (rst_n),
      .fill_valid (fill_valid),
      .fill_addr  (fill_addr),
      .fill_bits  (fill_bits),
      .fill_a     (fill_a),
      .fill_b     (fill_b),
      .fill_mad   (fill_mad),
      .fill_vod   (fill_vod),
      .launch     (pass_launch),
      .half       (half_q),
      .count      (count_q),
      .entry_valid(entry_valid),
      .entry_last (entry_last),
      .entry_bits (entry_bits),
      .entry_a    (entry_a),
      .entry_b    (entry_b),
      .entry_mad  (entry_mad),
      .entry_vod  (entry_vod)
  );

  assign z_pass     = entry_valid && (step_q != STEP_SIGMA);
  assign sigma_pass = entry_valid && (step_q == STEP_SIGMA);

  // REGRESSOR PASS
  logic z_done;
  logic [SZ_W-1:0] sum_z_q;
  logic [SS_W-1:0] sum_s_q;
  logic [SZZ_W-1:0] sum_zz_q;
  logic [SZS_W-1:0] sum_zs_q;
  logic [Z_W-1:0] last_z;
  logic [FIT_S_W-1:0] last_bits;

  mrc_fit_zpass #(
      .FIT_S_W(FIT_S_W),
      .FIT_A_W(FIT_A_W),
      .FIT_B_W(FIT_B_W)
  ) u_zpass (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (pass_launch),
      .in_valid  (z_pass),
      .in_last   (entry_last),
      .in_sigma  (pass_sigma_q),
      .in_bits   (entry_bits),
      .in_a      (entry_a),
      .in_b      (entry_b),
      .out_done  (z_done),
      .out_sum_z (sum_z_q),
      .out_sum_s (sum_s_q),
      .out_sum_zz(sum_zz_q),
      .out_sum_zs(sum_zs_q),
      .out_z     (last_z),
      .out_bits  (last_bits)
  );

  // SIGMA PASS
  logic signed [XI2_W-1:0] xi2_q;
  logic [RATIO_W-1:0] recip_quotient_q;
  logic signed [7:0] recip_shift_q;
  logic sigma_done;
  logic signed [SIGMA_SUM_W-1:0] sum_n_q;
  logic [SIGMA_SUM_W-1:0] sum_d_q;

  mrc_fit_sigma_pass #(
      .FIT_S_W(FIT_S_W),
      .FIT_A_W(FIT_A_W),
      .FIT_B_W(FIT_B_W)
  ) u_sigma_pass (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (pass_launch),
      .in_valid         (sigma_pass),
      .in_last          (entry_last),
      .in_bits          (entry_bits),
      .in_a             (entry_a),
      .in_b             (entry_b),
      .in_xi2           (xi2_q),
      .in_recip_quotient(recip_quotient_q),
      .in_recip_shift   (recip_shift_q),
      .out_done         (sigma_done),
      .out_sum_n        (sum_n_q),
      .out_sum_d        (sum_d_q)
  );

  // PREDICTORS
  logic predict_clear;
  logic predict_start;
  logic mad_valid;
  logic vod_valid;
  logic [MAD_W-1:0] mad_pred;
  logic [VOD_W-1:0] vod_pred;
  logic mad_done_q;
  logic vod_done_q;
  logic [MAD_W-1:0] mad_pred_q;
  logic [VOD_W-1:0] vod_pred_q;

  assign predict_clear = pass_launch && (state_q == ENG_IDLE);
  assign predict_start = z_pass && entry_last && (step_q == STEP_FIRST);

  mrc_fit_predict #(
      .X_W(MAD_W)
  ) u_mad_predict (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (predict_clear),
      .in_valid (z_pass && step_q == STEP_FIRST),
      .in_x     (entry_mad),
      .start    (predict_start),
      .in_count (count_q),
      .out_valid(mad_valid),
      .out_pred (mad_pred)
  );

  mrc_fit_predict #(
      .X_W(VOD_W)
  ) u_vod_predict (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (predict_clear),
      .in_valid (z_pass && step_q == STEP_FIRST),
      .in_x     (entry_vod),
      .start    (predict_start),
      .in_count (count_q),
      .out_valid(vod_valid),
      .out_pred (vod_pred)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mad_done_q <= 1'b0;
      vod_done_q <= 1'b0;
    end else if (predict_clear) begin
      mad_done_q <= 1'b0;
      vod_done_q <= 1'b0;
    end else begin
      if (mad_valid) begin
        mad_done_q <= 1'b1;
      end
      if (vod_valid) begin
        vod_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mad_valid) begin
      mad_pred_q <= mad_pred;
    end
    if (vod_valid) begin
      vod_pred_q <= vod_pred;
    end
  end

  // LINEAR STEP
  // The products of the entry count are taken in two halves and joined in
  // the sum state, because a whole product missed the clock behind the
  // count's fanout.
  localparam int unsigned COUNT_SPLIT = 24;
  logic [COUNT_SPLIT+4:0] n_zz_low_q;
  logic [SZZ_W-COUNT_SPLIT+4:0] n_zz_high_q;
  logic [COUNT_SPLIT+4:0] n_zs_low_q;
  logic [SZS_W-COUNT_SPLIT+4:0] n_zs_high_q;
  logic [DET_W-1:0] n_zz_q;
  logic [NUM_W-1:0] n_zs_q;
  logic [2*SZ_W-1:0] sz_outer_q;
  logic [2*SZ_W-1:0] sz_cross_q;
  logic [NUM_W-1:0] szs_partial_q[4];
  logic [2*SZ_W-1:0] sz_square_q;
  logic [NUM_W-1:0] sz_ss_q;
  logic [DET_W-1:0] det_q;
  logic signed [NUM_W:0] num_q;
  logic [DET_W-1:0] threshold_q;
  logic [DET_W-1:0] near_threshold_q;  // (SZ * SZ) >> k
  logic lin_singular;
  logic lin_near;
  logic lin_fail;
  logic near_q;  // the step holds xi2
  logic alone_q;  // the step fits xi1 alone
  logic ratio_start;
  logic [SIGMA_SUM_W-1:0] ratio_num;
  logic [SIGMA_SUM_W-1:0] ratio_den;
  logic ratio_valid;
  logic [RATIO_W-1:0] ratio_quotient;
  logic signed [7:0] ratio_shift;
  logic [1:0] ratio_count_q;
  logic [RATIO_W-1:0] xi1_quotient_q;
  logic signed [7:0] xi1_shift_q;
  logic [P_RAW_W-1:0] p_low_q;
  logic [P_RAW_W-1:0] p_high_q;
  logic [P_RAW_W-1:0] p_half;
  logic [P_RAW_W-1:0] p_raw_q;
  logic [P_W-1:0] p_q;
  logic signed [X_W-1:0] offset_q;
  logic offset_negative_q;
  logic [X_W-1:0] offset_mag_q;
  logic [X_W-1:0] offset_adjusted_q;
  logic mean_start;
  logic mean_busy_q;
  logic [BOUND_PRODUCT_W-1:0] bound_product;
  logic [BOUND_W-1:0] xi2_bound_q;  // XMAX
  logic xi2_outside;
  logic x_tie;  // a tie of x that rounded up to an odd value
  logic [DIVIDEND_W-1:0] x_q;
  logic [REST_W-2:0] rest_product_q;  // n * xi2
  logic signed [REST_W-1:0] rest_q;
  logic divide_start;
  logic divide_busy;
  logic [DIVIDEND_W-1:0] divide_dividend;
  logic [DIVIDEND_W-1:0] quotient;
  engine_state_e step_end;

  function automatic logic [P_W-1:0] scale_p(input logic [P_RAW_W-1:0] value,
                                             input logic signed [7:0] shift);
    logic [P_RAW_W+P_LIMIT_W-1:0] wide;
    if (shift >= 0) begin
      scale_p = P_W'(value >> shift);
    end else if (value == '0) begin
      scale_p = '0;
    end else if (-shift > 8'(P_LIMIT_W)) begin
      scale_p = P_W'(1) << P_LIMIT_W;
    end else begin
      wide = (P_RAW_W + P_LIMIT_W)'(value) << (-shift);
      scale_p = (wide >> P_LIMIT_W) != '0 ? P_W'(1) << P_LIMIT_W : P_W'(wide);
    end
  endfunction

  always_ff @(posedge clk) begin
    if (state_q == ENG_LIN_MULTIPLY) begin
      n_zz_low_q <= (COUNT_SPLIT + 5)'(count_q * sum_zz_q[COUNT_SPLIT-1:0]);
      n_zz_high_q <= (SZZ_W - COUNT_SPLIT + 5)'(count_q * sum_zz_q[SZZ_W-1:COUNT_SPLIT]);
      n_zs_low_q <= (COUNT_SPLIT + 5)'(count_q * sum_zs_q[COUNT_SPLIT-1:0]);
      n_zs_high_q <= (SZS_W - COUNT_SPLIT + 5)'(count_q * sum_zs_q[SZS_W-1:COUNT_SPLIT]);
      sz_outer_q <= {
        SZ_W'(sum_z_q[SZ_W-1:12] * sum_z_q[SZ_W-1:12]), SZ_W'(sum_z_q[11:0] * sum_z_q[11:0])
      };
      sz_cross_q <= (2 * SZ_W)'(sum_z_q[SZ_W-1:12] * sum_z_q[11:0]);
      szs_partial_q[0] <= NUM_W'(sum_z_q[SZ_W-1:12] * sum_s_q[SS_W-1:14]);
      szs_partial_q[1] <= NUM_W'(sum_z_q[SZ_W-1:12] * sum_s_q[13:0]);
      szs_partial_q[2] <= NUM_W'(sum_z_q[11:0] * sum_s_q[SS_W-1:14]);
      szs_partial_q[3] <= NUM_W'(sum_z_q[11:0] * sum_s_q[13:0]);
    end
    if (state_q == ENG_LIN_SUM) begin
      n_zz_q <= (DET_W'(n_zz_high_q) << COUNT_SPLIT) + DET_W'(n_zz_low_q);
      n_zs_q <= (NUM_W'(n_zs_high_q) << COUNT_SPLIT) + NUM_W'(n_zs_low_q);
      sz_square_q <= sz_outer_q + (sz_cross_q << 13);
      sz_ss_q <= (szs_partial_q[0] << 26) + (szs_partial_q[1] << 12) + (szs_partial_q[2] << 14) +
                 szs_partial_q[3];
    end
    if (state_q == ENG_LIN_DIFFERENCE) begin
      det_q            <= n_zz_q - DET_W'(sz_square_q);
      num_q            <= $signed({1'b0, n_zs_q}) - $signed({1'b0, sz_ss_q});
      threshold_q      <= n_zz_q >> 10;
      near_threshold_q <= DET_W'(sz_square_q >> fit_spread);
    end
  end

  assign lin_singular = (count_q < 5'd2) || (det_q <= threshold_q);
  assign lin_near = (det_q <= near_threshold_q);
  assign lin_fail = lin_singular || (!lin_near && num_q <= 0);

  always_ff @(posedge clk) begin
    if (state_q == ENG_LIN_TEST) begin
      near_q  <= lin_near;
      alone_q <= 1'b0;
    end else if (state_q == ENG_ALONE_PRODUCT) begin
      alone_q <= 1'b1;
    end
  end

  // Both ratios of a linear step use the same divider one cycle apart: xi1
  // first, then its reciprocal for the sigma step.
  always_comb begin
    ratio_start = 1'b0;
    ratio_num   = '0;
    ratio_den   = '0;
    if (state_q == ENG_LIN_TEST && !lin_fail && !lin_near) begin
      ratio_start = 1'b1;
      ratio_num   = SIGMA_SUM_W'(num_q);
      ratio_den   = SIGMA_SUM_W'(det_q);
    end else if (state_q == ENG_ALONE_TEST && rest_q > 0) begin
      ratio_start = 1'b1;
      ratio_num   = SIGMA_SUM_W'(rest_q);
      ratio_den   = SIGMA_SUM_W'(sum_z_q);
    end else if (state_q == ENG_LIN_RATIO && ratio_count_q == 2'd0) begin
      ratio_start = 1'b1;
      ratio_num   = alone_q ? SIGMA_SUM_W'(sum_z_q) : SIGMA_SUM_W'(det_q);
      ratio_den   = alone_q ? SIGMA_SUM_W'(rest_q) : SIGMA_SUM_W'(num_q);
    end else if (state_q == ENG_SIG_TEST && sum_d_q != '0 && sum_n_q > 0) begin
      ratio_start = 1'b1;
      ratio_num   = SIGMA_SUM_W'(sum_n_q);
      ratio_den   = sum_d_q;
    end
  end

  mrc_fit_ratio #(
      .OPERAND_W(SIGMA_SUM_W),
      .ROUND    (1'b1)
  ) u_ratio (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (ratio_start),
      .in_num      (ratio_num),
      .in_den      (ratio_den),
      .out_valid   (ratio_valid),
      .out_quotient(ratio_quotient),
      .out_shift   (ratio_shift)
  );

  always_ff @(posedge clk) begin
    if (state_q == ENG_LIN_TEST || state_q == ENG_ALONE_TEST || state_q == ENG_SIG_TEST) begin
      ratio_count_q <= '0;
    end else if (state_q == ENG_LIN_RATIO && ratio_count_q == 2'd0) begin
      ratio_count_q <= 2'd1;
    end else if (ratio_valid) begin
      ratio_count_q <= ratio_count_q + 1'b1;
    end
  end

  // The first ratio out is xi1, the second its reciprocal.
  always_ff @(posedge clk) begin
    if (ratio_valid && state_q == ENG_LIN_RATIO && ratio_count_q == 2'd1) begin
      xi1_quotient_q <= ratio_quotient;
      xi1_shift_q    <= ratio_shift;
    end
    if (ratio_valid && state_q == ENG_LIN_RATIO && ratio_count_q == 2'd2 &&
        step_q == STEP_FIRST) begin
      recip_quotient_q <= ratio_quotient;
      recip_shift_q    <= ratio_shift;
    end
  end

  // P is rounded by adding half of its last place before the shift.
  always_comb begin
    p_half = '0;
    if (xi1_shift_q > 0 && xi1_shift_q <= 8'(P_RAW_W)) begin
      p_half = P_RAW_W'(1) << (xi1_shift_q - 1);
    end
  end

  // x = floor((SS - P + floor(n / 2)) / n), with floor of a negative value
  // taken as -floor((|x| + n - 1) / n) because the divider is unsigned.
  always_ff @(posedge clk) begin
    if (state_q == ENG_LIN_PRODUCT) begin
      p_low_q  <= P_RAW_W'(xi1_quotient_q * sum_z_q[11:0]);
      p_high_q <= P_RAW_W'(xi1_quotient_q * sum_z_q[SZ_W-1:12]);
    end
    if (state_q == ENG_LIN_PRODUCT_SUM) begin
      p_raw_q <= (p_high_q << 12) + p_low_q + p_half;
    end
    if (state_q == ENG_LIN_SCALE) begin
      p_q <= scale_p(p_raw_q, xi1_shift_q);
    end
    if (state_q == ENG_LIN_OFFSET) begin
      offset_q <= $signed(X_W'(sum_s_q)) - $signed({1'b0, p_q}) + $signed(X_W'(count_q >> 1));
    end
    if (state_q == ENG_LIN_MAGNITUDE) begin
      offset_negative_q <= offset_q < 0;
      offset_mag_q      <= offset_q < 0 ? X_W'(-offset_q) : X_W'(offset_q);
    end
    if (state_q == ENG_LIN_ADJUST) begin
      offset_adjusted_q <= offset_negative_q ? offset_mag_q + X_W'(count_q) - 1'b1 : offset_mag_q;
    end
  end

  // The divider also forms floor(SS / n) for the bound on xi2. SS is the
  // same in every step, so it is divided once, while the first step's
  // ratios run, and the xi2 divide waits for it to finish.
  assign mean_start = (state_q == ENG_LIN_MULTIPLY) && (step_q == STEP_FIRST);
  assign divide_start = mean_start || (state_q == ENG_LIN_DIVIDE_START);
  assign divide_dividend = mean_start ? DIVIDEND_W'(sum_s_q) :
                           (offset_adjusted_q >> DIVIDEND_LIMIT_W) != '0 ?
                           DIVIDEND_W'(1) << DIVIDEND_LIMIT_W : DIVIDEND_W'(offset_adjusted_q);

  mrc_div_count #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (5)
  ) u_divide (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (divide_start),
      .start_dividend(divide_dividend),
      .start_divisor (count_q),
      .busy          (divide_busy),
      .quotient      (quotient)
  );

  // XMAX = (floor(SS / n) * m) >> 4, kept within s19.4
  assign bound_product = BOUND_PRODUCT_W'(quotient) * BOUND_PRODUCT_W'(xi2_share);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mean_busy_q <= 1'b0;
    end else if (mean_start) begin
      mean_busy_q <= 1'b1;
    end else if (!divide_busy) begin
      mean_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (mean_busy_q && !divide_busy) begin
      xi2_bound_q <= (bound_product >> (BOUND_W + 4)) != '0 ? '1 : BOUND_W'(bound_product >> 4);
    end
  end

  // x rounds its ties to even. A tie is a dividend that n divides, with n
  // even, and only a nonnegative x is kept.
  assign x_tie = !count_q[0] && quotient[0] &&
                 (X_W'(quotient) * X_W'(count_q) == offset_adjusted_q);

  always_ff @(posedge clk) begin
    if (state_q == ENG_LIN_DIVIDE && !divide_busy) begin
      x_q <= quotient - DIVIDEND_W'(x_tie);
    end
  end

  // xi2 = clamp(x, 0, XMAX), or the held value clamped alike. An x outside
  // the bound sends the step on to fit xi1 alone.
  assign xi2_outside = offset_negative_q || (x_q > DIVIDEND_W'(xi2_bound_q));

  always_ff @(posedge clk) begin
    if (state_q == ENG_LIN_HOLD) begin
      if (old_model_q.xi2 < 0) begin
        xi2_q <= '0;
      end else if (old_model_q.xi2 > $signed({1'b0, xi2_bound_q})) begin
        xi2_q <= {1'b0, xi2_bound_q};
      end else begin
        xi2_q <= old_model_q.xi2;
      end
    end else if (state_q == ENG_LIN_XI2) begin
      if (offset_negative_q) begin
        xi2_q <= '0;
      end else if (xi2_outside) begin
        xi2_q <= {1'b0, xi2_bound_q};
      end else begin
        xi2_q <= XI2_W'(x_q);
      end
    end
  end

  // X = SS - n * xi2, for xi1 through the mean of the entries
  always_ff @(posedge clk) begin
    if (state_q == ENG_ALONE_PRODUCT) begin
      rest_product_q <= (REST_W - 1)'(count_q * xi2_q[BOUND_W-1:0]);
    end
    if (state_q == ENG_ALONE_REST) begin
      rest_q <= $signed({1'b0, sum_s_q}) - $signed({1'b0, rest_product_q});
    end
  end

  // A step that holds xi2 in the first pass skips the sigma step.
  always_comb begin
    if (step_q != STEP_FIRST) begin
      step_end = ENG_LOG;
    end else if (near_q) begin
      step_end = ENG_SIG_CHECK;
    end else begin
      step_end = ENG_PASS;
    end
  end

  // SIGMA
  logic [RATIO_W-1:0] sigma_quotient_q;
  logic signed [7:0] sigma_shift_q;
  logic signed [7:0] sigma_left;
  logic [RATIO_W+SIGMA_W-1:0] sigma_wide;
  logic [RATIO_W:0] sigma_half;  // qs shifted to one place below g1's last
  logic [SIGMA_W-1:0] sigma_scaled;

  always_ff @(posedge clk) begin
    if (ratio_valid && state_q == ENG_SIG_RATIO) begin
      sigma_quotient_q <= ratio_quotient;
      sigma_shift_q    <= ratio_shift;
    end
  end

  // g1 = min(rscale(qs, 12 - ss), 65535)
  assign sigma_left = 8'sd12 - sigma_shift_q;

  always_comb begin
    sigma_wide = '0;
    sigma_half = '0;
    if (sigma_left >= 0) begin
      if (sigma_left > 8'sd16) begin
        sigma_scaled = '1;
      end else begin
        sigma_wide   = (RATIO_W + SIGMA_W)'(sigma_quotient_q) << sigma_left;
        sigma_scaled = (sigma_wide >> SIGMA_W) != '0 ? '1 : sigma_wide[SIGMA_W-1:0];
      end
    end else if (-sigma_left > 8'sd16) begin
      sigma_scaled = '0;
    end else begin
      sigma_half   = {1'b0, sigma_quotient_q} >> (-sigma_left - 8'sd1);
      sigma_scaled = (SIGMA_W'(sigma_half) + 1'b1) >> 1;
    end
  end

  // A first step that holds xi2 keeps sigma as SD = 0 does.
  always_ff @(posedge clk) begin
    if ((state_q == ENG_SIG_TEST && sum_d_q == '0) ||
        (state_q == ENG_LIN_HOLD && step_q == STEP_FIRST)) begin
      sigma_new_q <= old_model_q.sigma;
    end else if (state_q == ENG_SIG_SCALE) begin
      sigma_new_q <= sigma_scaled;
    end
  end

  // LOG2 OF XI1 AND MODEL OFFSET
  logic signed [LOG2_W-1:0] log2_xi1;
  logic offset_done;

  mrc_fit_log #(
      .FIT_S_W(FIT_S_W)
  ) u_log (
      .clk          (clk),
      .rst_n        (rst_n),
      .xi1_valid    (state_q == ENG_LOG),
      .xi1_quotient (xi1_quotient_q),
      .xi1_shift    (xi1_shift_q),
      .log2_xi1     (log2_xi1),
      .entry_valid  (z_done),
      .entry_first  (step_q == STEP_FIRST),
      .entry_z      (last_z),
      .entry_bits   (last_bits),
      .offset_start (state_q == ENG_OFFSET),
      .offset_fitted(fitted_q),
      .offset_model (done_model),
      .offset_done  (offset_done),
      .offset_valid (done_offset_valid),
      .offset       (done_offset)
  );

  // SEQUENCE
  always_comb begin
    state_next = state_q;
    case (state_q)
      ENG_IDLE: begin
        if (start_valid) begin
          state_next = ENG_PASS;
        end
      end
      ENG_PASS: begin
        if ((step_q == STEP_SIGMA) ? sigma_done : z_done) begin
          state_next = (step_q == STEP_SIGMA) ? ENG_SIG_TEST : ENG_LIN_MULTIPLY;
        end
      end
      ENG_LIN_MULTIPLY:     state_next = ENG_LIN_SUM;
      ENG_LIN_SUM:          state_next = ENG_LIN_DIFFERENCE;
      ENG_LIN_DIFFERENCE:   state_next = ENG_LIN_TEST;
      ENG_LIN_TEST: begin
        if (lin_fail) begin
          state_next = ENG_OFFSET;
        end else if (lin_near) begin
          state_next = ENG_LIN_HOLD;
        end else begin
          state_next = ENG_LIN_RATIO;
        end
      end
      ENG_LIN_HOLD: begin
        if (!mean_busy_q) begin
          state_next = ENG_ALONE_PRODUCT;
        end
      end
      ENG_LIN_RATIO: begin
        if (ratio_valid && ratio_count_q == 2'd2) begin
          state_next = alone_q ? step_end : ENG_LIN_PRODUCT;
        end
      end
      ENG_LIN_PRODUCT:      state_next = ENG_LIN_PRODUCT_SUM;
      ENG_LIN_PRODUCT_SUM:  state_next = ENG_LIN_SCALE;
      ENG_LIN_SCALE:        state_next = ENG_LIN_OFFSET;
      ENG_LIN_OFFSET:       state_next = ENG_LIN_MAGNITUDE;
      ENG_LIN_MAGNITUDE:    state_next = ENG_LIN_ADJUST;
      ENG_LIN_ADJUST:       state_next = mean_busy_q ? ENG_LIN_ADJUST : ENG_LIN_DIVIDE_START;
      ENG_LIN_DIVIDE_START: state_next = ENG_LIN_DIVIDE;
      ENG_LIN_DIVIDE: begin
        if (!divide_busy) begin
          state_next = ENG_LIN_XI2;
        end
      end
      ENG_LIN_XI2:          state_next = xi2_outside ? ENG_ALONE_PRODUCT : step_end;
      ENG_ALONE_PRODUCT:    state_next = ENG_ALONE_REST;
      ENG_ALONE_REST:       state_next = ENG_ALONE_TEST;
      ENG_ALONE_TEST:       state_next = (rest_q > 0) ? ENG_LIN_RATIO : ENG_OFFSET;
      ENG_SIG_TEST: begin
        if (sum_d_q == '0) begin
          state_next = ENG_SIG_CHECK;
        end else if (sum_n_q <= 0) begin
          state_next = ENG_OFFSET;
        end else begin
          state_next = ENG_SIG_RATIO;
        end
      end
      ENG_SIG_RATIO: begin
        if (ratio_valid) begin
          state_next = ENG_SIG_SCALE;
        end
      end
      ENG_SIG_SCALE:        state_next = ENG_SIG_CHECK;
      // A sigma kept at SD = 0 or by a held xi2 goes on even when it is 0,
      // only a computed g1 of 0 ends the fit.
      ENG_SIG_CHECK: begin
        state_next = (!near_q && sum_d_q != '0 && sigma_new_q == '0) ? ENG_OFFSET : ENG_PASS;
      end
      ENG_LOG:              state_next = ENG_LOG_SUM;
      ENG_LOG_SUM:          state_next = ENG_OFFSET;
      ENG_OFFSET:           state_next = ENG_WAIT_PRED;
      ENG_WAIT_PRED: begin
        if (mad_done_q && vod_done_q && offset_done) begin
          state_next = ENG_DONE;
        end
      end
      ENG_DONE:             state_next = ENG_IDLE;
      default:              state_next = ENG_IDLE;
    endcase
  end

  assign pass_launch = (state_next == ENG_PASS) && (state_q != ENG_PASS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ENG_IDLE;
      step_q  <= STEP_FIRST;
    end else begin
      state_q <= state_next;
      if (state_q == ENG_IDLE) begin
        step_q <= STEP_FIRST;
      end else if (state_q == ENG_SIG_CHECK) begin
        step_q <= STEP_FINAL;
      end else if (pass_launch && step_q == STEP_FIRST) begin
        step_q <= STEP_SIGMA;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ENG_IDLE && start_valid) begin
      half_q       <= start_half;
      count_q      <= start_count;
      old_model_q  <= start_model;
      old_fits_q   <= start_fits;
      pass_sigma_q <= start_model.sigma;
    end else if (state_q == ENG_SIG_CHECK) begin
      pass_sigma_q <= (sigma_new_q < SIGMA_LOW)  ? SIGMA_LOW :
                      (sigma_new_q > SIGMA_HIGH) ? SIGMA_HIGH : sigma_new_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fitted_q <= 1'b0;
    end else if (state_q == ENG_IDLE) begin
      fitted_q <= 1'b0;
    end else if (state_q == ENG_LOG_SUM) begin
      fitted_q <= 1'b1;
    end
  end

  // RESULT
  assign busy        = (state_q != ENG_IDLE);
  assign done_valid  = (state_q == ENG_DONE);
  assign done_fitted = fitted_q;
  always_comb begin
    done_model = old_model_q;
    done_fits  = old_fits_q;
    if (fitted_q) begin
      done_model.sigma    = pass_sigma_q;
      done_model.xi2      = xi2_q;
      done_model.log2_xi1 = log2_xi1;
      done_fits           = (old_fits_q == 5'(FITS_MAX)) ? old_fits_q : old_fits_q + 1'b1;
    end
  end
  assign done_mad_pred = mad_pred_q;
  assign done_vod_pred = vod_pred_q;

endmodule
