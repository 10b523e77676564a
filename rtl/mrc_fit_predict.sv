// Linear predictor of a frame statistic over consecutive history pairs.
module mrc_fit_predict
  import mrc_pkg::*;
#(
    parameter int unsigned X_W = VOD_W
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           clear,      // first cycle of the pass
    input  logic           in_valid,   // entries oldest first
    input  logic [X_W-1:0] in_x,
    input  logic           start,      // after the last entry
    input  logic [    4:0] in_count,   // entries in the pass, 1 to 16
    output logic           out_valid,
    output logic [X_W-1:0] out_pred
);

  localparam int unsigned HALF_W = X_W / 2;
  localparam int unsigned SUM_W = X_W + 4;  // 15 pairs
  localparam int unsigned SQ_W = 2 * X_W;
  localparam int unsigned SQSUM_W = SQ_W + 4;
  localparam int unsigned PROD_W = SQSUM_W + 4;  // p * SXX and SX * SX
  localparam int unsigned SUM_HALF_W = SUM_W / 2;
  localparam int unsigned SQSUM_HALF_W = SQSUM_W / 2;
  localparam int unsigned PAIR_PROD_W = SQSUM_W - SQSUM_HALF_W + 4;  // p * half of SXX or SXY
  localparam int unsigned GAIN_W = RATIO_W + SUM_W;
  localparam int unsigned K_LIMIT_W = 44;
  localparam int unsigned K_W = K_LIMIT_W + 1;
  localparam int unsigned VALUE_W = K_W + 1;
  localparam int unsigned DIVIDEND_W = 30;
  localparam int unsigned DIVIDEND_LIMIT_W = 28;
  localparam int unsigned DRAIN = 3;

  typedef enum logic [3:0] {
    PRED_IDLE,
    PRED_MULTIPLY,
    PRED_SUM,
    PRED_DIFFERENCE,
    PRED_TEST,
    PRED_RATIO,
    PRED_PRODUCT,
    PRED_PRODUCT_SUM,
    PRED_SCALE,
    PRED_ADD,
    PRED_DIVIDE_START,
    PRED_DIVIDE,
    PRED_DONE
  } pred_state_e;

  pred_state_e state_q;

  // PAIR STREAM
  logic have_prev_q;
  logic [X_W-1:0] prev_q;
  logic [X_W-1:0] last_q;
  logic pair_valid_q;
  logic [X_W-1:0] pair_x_q;
  logic [X_W-1:0] pair_y_q;
  logic part_valid_q;
  logic [X_W-1:0] part_x_q;
  logic [X_W-1:0] part_y_q;
  logic [SQ_W-1:0] xx_high_q;
  logic [SQ_W-1:0] xx_cross_q;
  logic [SQ_W-1:0] xx_low_q;
  logic [SQ_W-1:0] xy_high_q;
  logic [SQ_W-1:0] xy_cross_q;
  logic [SQ_W-1:0] xy_low_q;
  logic product_valid_q;
  logic [X_W-1:0] product_x_q;
  logic [X_W-1:0] product_y_q;
  logic [SQ_W-1:0] xx_q;
  logic [SQ_W-1:0] xy_q;
  logic [DRAIN-1:0] start_q;

  logic [SUM_W-1:0] sum_x_q;
  logic [SUM_W-1:0] sum_y_q;
  logic [SQSUM_W-1:0] sum_xx_q;
  logic [SQSUM_W-1:0] sum_xy_q;

  // POST-PROCESSING
  logic [3:0] pairs;
  logic [3:0] pairs_q;
  logic [PAIR_PROD_W-1:0] p_sxx_partial_q[2];
  logic [PAIR_PROD_W-1:0] p_sxy_partial_q[2];
  logic [PROD_W-1:0] p_sxx_q;
  logic [PROD_W-1:0] p_sxy_q;
  logic [SUM_W-1:0] p_last_q;
  logic [PROD_W-1:0] sx_partial_q[4];
  logic [PROD_W-1:0] sxy_partial_q[4];
  logic [PROD_W-1:0] sx_square_q;
  logic [PROD_W-1:0] sx_sy_q;
  logic signed [SUM_W:0] gap_q;
  logic [PROD_W-1:0] det_q;
  logic signed [PROD_W:0] num_q;
  logic [PROD_W-1:0] threshold_q;
  logic [SUM_W-1:0] gap_mag_q;
  logic gap_negative_q;
  logic [PROD_W-1:0] num_mag;
  logic num_negative;
  logic singular;
  logic ratio_start;
  logic ratio_valid;
  logic [RATIO_W-1:0] ratio_quotient;
  logic signed [7:0] ratio_shift;
  logic [RATIO_W-1:0] gain_quotient_q;
  logic signed [7:0] gain_shift_q;
  logic flip_q;
  logic [GAIN_W-1:0] gain_low_q;
  logic [GAIN_W-1:0] gain_high_q;
  logic [GAIN_W-1:0] gain_q;
  logic [VALUE_W-1:0] addend_q;  // K, or its one's complement where the gap flips it
  logic carry_q;
  logic signed [VALUE_W-1:0] value_q;
  logic divide_start;
  logic divide_busy;
  logic [DIVIDEND_W-1:0] quotient;
  logic [X_W-1:0] pred_q;

  assign pairs = in_count[3:0] - 4'd1;

  // Saturating scale(value, -shift), bounded by 2^K_LIMIT_W.
  function automatic logic [K_W-1:0] scale_bounded(input logic [GAIN_W-1:0] value,
                                                   input logic signed [7:0] shift);
    logic [GAIN_W+K_LIMIT_W-1:0] wide;
    if (shift >= 0) begin
      scale_bounded = K_W'(value >> shift);
    end else if (value == '0) begin
      scale_bounded = '0;
    end else if (-shift > 8'(K_LIMIT_W)) begin
      scale_bounded = K_W'(1) << K_LIMIT_W;
    end else begin
      wide = (GAIN_W + K_LIMIT_W)'(value) << (-shift);
      scale_bounded = (wide >> K_LIMIT_W) != '0 ? K_W'(1) << K_LIMIT_W : K_W'(wide);
    end
  endfunction

  // PAIRS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_prev_q     <= 1'b0;
      pair_valid_q    <= 1'b0;
      part_valid_q    <= 1'b0;
      product_valid_q <= 1'b0;
      start_q         <= '0;
    end else begin
      if (clear) begin
        have_prev_q <= 1'b0;
      end else if (in_valid) begin
        have_prev_q <= 1'b1;
      end
      pair_valid_q    <= in_valid && have_prev_q && !clear;
      part_valid_q    <= pair_valid_q;
      product_valid_q <= part_valid_q;
      start_q         <= {start_q[DRAIN-2:0], start};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      prev_q   <= in_x;
      last_q   <= in_x;
      pair_x_q <= prev_q;
      pair_y_q <= in_x;
    end
  end

  // PARTIAL PRODUCTS
  always_ff @(posedge clk) begin
    if (pair_valid_q) begin
      part_x_q <= pair_x_q;
      part_y_q <= pair_y_q;
      xx_high_q <= SQ_W'(pair_x_q[X_W-1:HALF_W] * pair_x_q[X_W-1:HALF_W]);
      xx_cross_q <= SQ_W'(pair_x_q[X_W-1:HALF_W] * pair_x_q[HALF_W-1:0]);
      xx_low_q <= SQ_W'(pair_x_q[HALF_W-1:0] * pair_x_q[HALF_W-1:0]);
      xy_high_q <= SQ_W'(pair_x_q[X_W-1:HALF_W] * pair_y_q[X_W-1:HALF_W]);
      xy_cross_q <= SQ_W'(pair_x_q[X_W-1:HALF_W] * pair_y_q[HALF_W-1:0]) +
                    SQ_W'(pair_x_q[HALF_W-1:0] * pair_y_q[X_W-1:HALF_W]);
      xy_low_q <= SQ_W'(pair_x_q[HALF_W-1:0] * pair_y_q[HALF_W-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (part_valid_q) begin
      product_x_q <= part_x_q;
      product_y_q <= part_y_q;
      xx_q <= (xx_high_q << (2 * HALF_W)) + (xx_cross_q << (HALF_W + 1)) + xx_low_q;
      xy_q <= (xy_high_q << (2 * HALF_W)) + (xy_cross_q << HALF_W) + xy_low_q;
    end
  end

  // SUMS
  always_ff @(posedge clk) begin
    if (clear) begin
      sum_x_q  <= '0;
      sum_y_q  <= '0;
      sum_xx_q <= '0;
      sum_xy_q <= '0;
    end else if (product_valid_q) begin
      sum_x_q  <= sum_x_q + SUM_W'(product_x_q);
      sum_y_q  <= sum_y_q + SUM_W'(product_y_q);
      sum_xx_q <= sum_xx_q + SQSUM_W'(xx_q);
      sum_xy_q <= sum_xy_q + SQSUM_W'(xy_q);
    end
  end

  // SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PRED_IDLE;
    end else begin
      case (state_q)
        PRED_IDLE: begin
          if (start_q[DRAIN-1]) begin
            state_q <= PRED_MULTIPLY;
          end
        end
        PRED_MULTIPLY:     state_q <= PRED_SUM;
        PRED_SUM:          state_q <= PRED_DIFFERENCE;
        PRED_DIFFERENCE:   state_q <= PRED_TEST;
        PRED_TEST: begin
          if (singular) begin
            state_q <= PRED_DONE;
          end else if (ratio_start) begin
            state_q <= PRED_RATIO;
          end else begin
            state_q <= PRED_ADD;
          end
        end
        PRED_RATIO: begin
          if (ratio_valid) begin
            state_q <= PRED_PRODUCT;
          end
        end
        PRED_PRODUCT:      state_q <= PRED_PRODUCT_SUM;
        PRED_PRODUCT_SUM:  state_q <= PRED_SCALE;
        PRED_SCALE:        state_q <= PRED_ADD;
        PRED_ADD:          state_q <= PRED_DIVIDE_START;
        PRED_DIVIDE_START: state_q <= value_q < 0 ? PRED_DONE : PRED_DIVIDE;
        PRED_DIVIDE: begin
          if (!divide_busy) begin
            state_q <= PRED_DONE;
          end
        end
        default:           state_q <= PRED_IDLE;
      endcase
    end
  end

  // PRODUCTS OF THE SUMS
  // The pair count is registered as the sequence leaves idle. Its products with SXX and SXY are
  // taken in halves and summed in PRED_SUM to keep the multiply cycle short.
  always_ff @(posedge clk) begin
    if (state_q == PRED_IDLE && start_q[DRAIN-1]) begin
      pairs_q <= pairs;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == PRED_MULTIPLY) begin
      p_sxx_partial_q[0] <= PAIR_PROD_W'(pairs_q * sum_xx_q[SQSUM_W-1:SQSUM_HALF_W]);
      p_sxx_partial_q[1] <= PAIR_PROD_W'(pairs_q * sum_xx_q[SQSUM_HALF_W-1:0]);
      p_sxy_partial_q[0] <= PAIR_PROD_W'(pairs_q * sum_xy_q[SQSUM_W-1:SQSUM_HALF_W]);
      p_sxy_partial_q[1] <= PAIR_PROD_W'(pairs_q * sum_xy_q[SQSUM_HALF_W-1:0]);
      p_last_q <= SUM_W'(pairs_q * last_q);
      sx_partial_q[0] <= PROD_W'(sum_x_q[SUM_W-1:SUM_HALF_W] * sum_x_q[SUM_W-1:SUM_HALF_W]);
      sx_partial_q[1] <= PROD_W'(sum_x_q[SUM_W-1:SUM_HALF_W] * sum_x_q[SUM_HALF_W-1:0]);
      sx_partial_q[2] <= '0;
      sx_partial_q[3] <= PROD_W'(sum_x_q[SUM_HALF_W-1:0] * sum_x_q[SUM_HALF_W-1:0]);
      sxy_partial_q[0] <= PROD_W'(sum_x_q[SUM_W-1:SUM_HALF_W] * sum_y_q[SUM_W-1:SUM_HALF_W]);
      sxy_partial_q[1] <= PROD_W'(sum_x_q[SUM_W-1:SUM_HALF_W] * sum_y_q[SUM_HALF_W-1:0]);
      sxy_partial_q[2] <= PROD_W'(sum_x_q[SUM_HALF_W-1:0] * sum_y_q[SUM_W-1:SUM_HALF_W]);
      sxy_partial_q[3] <= PROD_W'(sum_x_q[SUM_HALF_W-1:0] * sum_y_q[SUM_HALF_W-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == PRED_SUM) begin
      p_sxx_q <= (PROD_W'(p_sxx_partial_q[0]) << SQSUM_HALF_W) + PROD_W'(p_sxx_partial_q[1]);
      p_sxy_q <= (PROD_W'(p_sxy_partial_q[0]) << SQSUM_HALF_W) + PROD_W'(p_sxy_partial_q[1]);
      sx_square_q <= (sx_partial_q[0] << (2 * SUM_HALF_W)) + (sx_partial_q[1] << (SUM_HALF_W + 1)) +
                     sx_partial_q[3];
      sx_sy_q <= (sxy_partial_q[0] << (2 * SUM_HALF_W)) +
                 ((sxy_partial_q[1] + sxy_partial_q[2]) << SUM_HALF_W) + sxy_partial_q[3];
      gap_q <= $signed({1'b0, p_last_q}) - $signed({1'b0, sum_x_q});
    end
  end

  // DETERMINANT
  always_ff @(posedge clk) begin
    if (state_q == PRED_DIFFERENCE) begin
      det_q          <= p_sxx_q - sx_square_q;
      num_q          <= $signed({1'b0, p_sxy_q}) - $signed({1'b0, sx_sy_q});
      threshold_q    <= p_sxx_q >> 10;
      gap_negative_q <= gap_q < 0;
      gap_mag_q      <= gap_q < 0 ? SUM_W'(-gap_q) : SUM_W'(gap_q);
    end
  end

  assign num_negative = num_q < 0;
  assign num_mag = num_negative ? PROD_W'(-num_q) : PROD_W'(num_q);
  assign singular = (in_count < 5'd3) || (det_q <= threshold_q);
  assign ratio_start = (state_q == PRED_TEST) && !singular && (num_q != 0) && (gap_mag_q != '0);

  mrc_fit_ratio #(
      .OPERAND_W(PROD_W)
  ) u_ratio (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (ratio_start),
      .in_num      (num_mag),
      .in_den      (det_q),
      .out_valid   (ratio_valid),
      .out_quotient(ratio_quotient),
      .out_shift   (ratio_shift)
  );

  always_ff @(posedge clk) begin
    if (state_q == PRED_TEST) begin
      flip_q <= num_negative != gap_negative_q;
    end
    if (ratio_valid) begin
      gain_quotient_q <= ratio_quotient;
      gain_shift_q    <= ratio_shift;
    end
  end

  // CORRECTION K
  always_ff @(posedge clk) begin
    if (state_q == PRED_PRODUCT) begin
      gain_low_q  <= GAIN_W'(gain_quotient_q * gap_mag_q[SUM_HALF_W-1:0]);
      gain_high_q <= GAIN_W'(gain_quotient_q * gap_mag_q[SUM_W-1:SUM_HALF_W]);
    end
    if (state_q == PRED_PRODUCT_SUM) begin
      gain_q <= (gain_high_q << SUM_HALF_W) + gain_low_q;
    end
  end

  // The sign of K is applied as it is registered, as a one's complement and a carry in, so the
  // flip select with its fan-out stays off the carry chain of the final add.
  always_ff @(posedge clk) begin
    if (state_q == PRED_TEST) begin
      addend_q <= '0;
      carry_q  <= 1'b0;
    end else if (state_q == PRED_SCALE) begin
      addend_q <= {VALUE_W{flip_q}} ^ VALUE_W'(scale_bounded(gain_q, gain_shift_q));
      carry_q  <= flip_q;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == PRED_ADD) begin
      value_q <= $signed(VALUE_W'(sum_y_q) + addend_q + VALUE_W'(carry_q));
    end
  end

  // DIVISION BY THE PAIR COUNT
  // A value past 2^28 gives a quotient past every field, so it is bounded first.
  assign divide_start = (state_q == PRED_DIVIDE_START) && (value_q >= 0);

  mrc_div_iter #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (4)
  ) u_divide (
      .clk(clk),
      .rst_n(rst_n),
      .start_valid(divide_start),
      .start_dividend((value_q >>> DIVIDEND_LIMIT_W) != 0 ? DIVIDEND_W'(1) << DIVIDEND_LIMIT_W :
                                                            DIVIDEND_W'(value_q)),
      .start_divisor(pairs_q),
      .busy(divide_busy),
      .quotient(quotient)
  );

  // RESULT
  always_ff @(posedge clk) begin
    if (state_q == PRED_TEST && singular) begin
      pred_q <= last_q;
    end else if (state_q == PRED_DIVIDE_START && value_q < 0) begin
      pred_q <= '0;
    end else if (state_q == PRED_DIVIDE && !divide_busy) begin
      pred_q <= (quotient >> X_W) != '0 ? '1 : quotient[X_W-1:0];
    end
  end

  assign out_valid = (state_q == PRED_DONE);
  assign out_pred  = pred_q;

endmodule
