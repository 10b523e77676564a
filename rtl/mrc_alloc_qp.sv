// Log2 sensitivity of a level and the frame QP of its record.
module mrc_alloc_qp
  import mrc_pkg::*;
  import mrc_alloc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // New record, clears the results of the last one
    input logic start_valid,

    // Level word and the record's configuration, held until qp_valid
    input logic                      level_valid,
    input mrc_level_t                level_word,
    input logic signed [ XOFF_W-1:0] xoff,
    input logic        [LEVEL_W-1:0] level,
    input logic        [   QP_W-1:0] qp_min,
    input logic        [   QP_W-1:0] qp_max,
    input logic        [BLOCK_W-1:0] blocks,
    input logic        [   QP_W-1:0] init_qp,      // INITQP_QP[n] of the stream
    input logic                      prev_valid,   // qvalid of the level
    input logic        [   QP_W-1:0] prev_qp,      // qprev of the level
    input logic        [   QP_W-1:0] qp_step,      // z

    output logic                     sens_valid,
    output logic signed [SENS_W-1:0] sens,

    input  logic                       target_valid,
    input  logic        [TARGET_W-1:0] target,
    output logic                       qp_valid,
    output logic                       qp_model,      // frame_qp from the model inversion
    output logic        [    QP_W-1:0] frame_qp,
    output logic signed [  LOG2_W-1:0] log2_xi1       // offset slope lx of the record
);

  localparam int unsigned RADICAND_W = 32;
  localparam int unsigned LOG_W = 24;  // s.12 sums
  localparam int unsigned SCALED_W = 28;
  localparam int unsigned OFFSET_W = 11;  // qp_last - 64
  localparam int unsigned OFFSET_PRODUCT_W = OFFSET_W + 14;
  localparam int unsigned MSB_W = LOG2_MSB_W;
  localparam int unsigned BLOCK_TARGET_W = TARGET_W + 5;  // 16 * T, padded to an even width
  localparam int unsigned EXCESS_W = BLOCK_TARGET_W + 1;
  localparam int unsigned STEP_QP_W = QP_W + 2;  // qprev +- z, signed
  localparam int unsigned LOG2_ONE = 1 << LOG2_FRAC;
  localparam logic signed [LOG_W-1:0] SENS_OFFSET = LOG_W'(6 * LOG2_ONE);
  // q12 + 2048 = 6 * (lq + 3072), so the constant of lq (2 * 4096) and that
  // of q12 and its rounding (3072) fold into one term.
  localparam logic signed [LOG_W-1:0] INVERT_OFFSET = LOG_W'(2 * LOG2_ONE + 3 * LOG2_ONE / 4);
  localparam logic signed [SENS_W-1:0] SENS_MAX = SENS_W'(2 ** (SENS_W - 1) - 1);
  localparam logic signed [SENS_W-1:0] SENS_MIN = SENS_W'(-(2 ** (SENS_W - 1)));
  localparam logic signed [LOG2_W:0] SLOPE_LOW = (LOG2_W + 1)'(-(2 ** (LOG2_W - 1)));
  localparam logic signed [LOG2_W:0] SLOPE_HIGH = (LOG2_W + 1)'(2 ** (LOG2_W - 1) - 1);

  typedef enum logic [3:0] {
    SENS_IDLE,
    SENS_ROOT_MAD,
    SENS_ROOT_VOD,
    SENS_ROOT_WAIT,
    SENS_SIGMA,
    SENS_NUMERATOR,
    SENS_MSB,
    SENS_ALIGN,
    SENS_LOG,
    SENS_SUM,
    SENS_HALF,
    SENS_CLAMP,
    SENS_DONE
  } sens_state_e;

  typedef enum logic [3:0] {
    QP_IDLE,
    QP_DIVIDE,
    QP_MSB,
    QP_ALIGN,
    QP_LOG,
    QP_INVERT,
    QP_SCALE,
    QP_ROUND,
    QP_STEP,
    QP_DONE
  } qp_state_e;

  sens_state_e sens_state_q;
  qp_state_e   qp_state_q;

  // LOG2 TABLE
  // The sensitivity and the inversion never need it in the same cycle.
  logic [MSB_W-1:0] log_msb;
  logic [7:0] log_index_q;
  logic [LOG2_FRAC-1:0] log_fraction;
  logic [LOG_W-1:0] log_result;

  mrc_log2_rom u_log2 (
      .index(log_index_q),
      .value(log_fraction)
  );

  assign log_result = LOG_W'({log_msb, log_fraction});

  // SENSITIVITY
  logic root_valid;
  logic [RADICAND_W-1:0] root_radicand;
  logic root_out_valid;
  logic [ROOT_W-1:0] root_out;
  logic root_second_q;
  logic [ROOT_W-1:0] root_mad_q;
  logic [ROOT_W-1:0] root_vod_q;
  logic signed [OFFSET_W-1:0] qp_offset_q;
  logic signed [OFFSET_PRODUCT_W-1:0] qp_product_q;
  logic signed [LOG_W-1:0] step_log_q;  // lq + 6 * 4096
  logic signed [LOG2_W:0] slope_sum_q;  // log2_xi1 + xoff
  logic signed [LOG2_W-1:0] slope_q;  // lx
  logic signed [LOG_W-1:0] xi1_term_q;  // 2 * lx + INVERT_OFFSET
  logic [SIGMA_W+ROOT_W-1:0] sigma_product_q;
  logic [NM_W-1:0] numerator_q;
  logic numerator_zero_q;
  logic [MSB_W-1:0] numerator_msb_q;
  logic signed [LOG_W-1:0] numerator_log_q;
  logic signed [LOG_W-1:0] sens_sum_q;
  logic signed [LOG_W-1:0] sens_half_q;
  logic signed [LOG_W-1:0] invert_base_q;  // LOG2(NP) + 2 * log2_xi1 + INVERT_OFFSET
  logic signed [SENS_W-1:0] sens_q;
  logic signed [LOG_W-1:0] sens_scaled;

  assign root_valid = (sens_state_q == SENS_ROOT_MAD) || (sens_state_q == SENS_ROOT_VOD);
  assign root_radicand = (sens_state_q == SENS_ROOT_MAD) ? RADICAND_W'(level_word.mad_pred) << 8 :
                                                           RADICAND_W'(level_word.vod_pred) << 8;

  mrc_sqrt #(
      .IN_W(RADICAND_W)
  ) u_root (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (root_valid),
      .in_radicand(root_radicand),
      .out_valid  (root_out_valid),
      .out_root   (root_out)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sens_state_q <= SENS_IDLE;
    end else if (start_valid) begin
      sens_state_q <= SENS_IDLE;
    end else begin
      case (sens_state_q)
        SENS_IDLE: begin
          if (level_valid) begin
            sens_state_q <= SENS_ROOT_MAD;
          end
        end
        SENS_ROOT_MAD: begin
          sens_state_q <= SENS_ROOT_VOD;
        end
        SENS_ROOT_VOD: begin
          sens_state_q <= SENS_ROOT_WAIT;
        end
        SENS_ROOT_WAIT: begin
          if (root_out_valid && root_second_q) begin
            sens_state_q <= SENS_SIGMA;
          end
        end
        SENS_SIGMA: begin
          sens_state_q <= SENS_NUMERATOR;
        end
        SENS_NUMERATOR: begin
          sens_state_q <= SENS_MSB;
        end
        SENS_MSB: begin
          sens_state_q <= SENS_ALIGN;
        end
        SENS_ALIGN: begin
          sens_state_q <= SENS_LOG;
        end
        SENS_LOG: begin
          sens_state_q <= SENS_SUM;
        end
        SENS_SUM: begin
          sens_state_q <= SENS_HALF;
        end
        SENS_HALF: begin
          sens_state_q <= SENS_CLAMP;
        end
        SENS_CLAMP: begin
          sens_state_q <= SENS_DONE;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (sens_state_q == SENS_ROOT_MAD) begin
      root_second_q <= 1'b0;
    end else if (sens_state_q == SENS_ROOT_WAIT && root_out_valid) begin
      root_second_q <= 1'b1;
      if (root_second_q) begin
        root_vod_q <= root_out;
      end else begin
        root_mad_q <= root_out;
      end
    end
  end

  assign sens_scaled = sens_half_q >>> 4;

  always_ff @(posedge clk) begin
    case (sens_state_q)
      SENS_ROOT_MAD: begin
        qp_offset_q <= $signed({1'b0, level_word.qp_last}) - OFFSET_W'(64);
        slope_sum_q <= (LOG2_W + 1)'(level_word.model.log2_xi1) + (LOG2_W + 1)'(xoff);
      end
      SENS_ROOT_VOD: begin
        qp_product_q <= qp_offset_q * OFFSET_PRODUCT_W'(10923);
        slope_q      <= (slope_sum_q < SLOPE_LOW) ? LOG2_W'(SLOPE_LOW) :
                        (slope_sum_q > SLOPE_HIGH) ? LOG2_W'(SLOPE_HIGH) : LOG2_W'(slope_sum_q);
      end
      SENS_ROOT_WAIT: begin
        step_log_q <= LOG_W'(qp_product_q >>> 8) + SENS_OFFSET;
        xi1_term_q <= (LOG_W'(slope_q) <<< 1) + INVERT_OFFSET;
      end
      SENS_SIGMA: begin
        sigma_product_q <= level_word.model.sigma * root_vod_q;
      end
      SENS_NUMERATOR: begin
        numerator_q <= NM_W'(sigma_product_q >> SIGMA_FRAC) + NM_W'(root_mad_q);
      end
      SENS_MSB: begin
        numerator_zero_q <= (numerator_q == '0);
        numerator_msb_q  <= msb_index(LOG2_SCAN_W'(numerator_q));
      end
      SENS_LOG: begin
        numerator_log_q <= log_result;
      end
      SENS_SUM: begin
        sens_sum_q    <= step_log_q - numerator_log_q;
        invert_base_q <= numerator_log_q + xi1_term_q;
      end
      SENS_HALF: begin
        sens_half_q <= (sens_sum_q >>> 1) - LOG_W'(level_word.model.log2_xi1);
      end
      SENS_CLAMP: begin
        if (sens_scaled > LOG_W'(SENS_MAX)) begin
          sens_q <= SENS_MAX;
        end else if (sens_scaled < LOG_W'(SENS_MIN)) begin
          sens_q <= SENS_MIN;
        end else begin
          sens_q <= SENS_W'(sens_scaled);
        end
      end
      default: ;
    endcase
  end

  // The fit count, ring pointer and average complexity are for the fit and the record.
  logic unused_level;
  assign unused_level = ^{level_word.fits, level_word.hist_next, level_word.cavg_valid,
                          level_word.cavg};

  assign sens_valid = (sens_state_q == SENS_DONE);
  assign sens = sens_q;

  // BLOCK TARGET
  logic block_start;
  logic block_busy;
  logic [BLOCK_TARGET_W-1:0] block_quotient;
  logic [EXCESS_W-1:0] excess_q;  // TB - xi2
  logic below_xi2_q;
  logic [MSB_W-1:0] excess_msb_q;
  logic signed [LOG_W-1:0] excess_log_q;
  logic signed [LOG_W-1:0] inverted_q;
  logic signed [SCALED_W-1:0] scaled_q;
  logic [QP_W:0] init_qp_level_q;
  logic [QP_W-1:0] frame_qp_q;
  logic qp_valid_q;
  logic qp_model_q;

  assign block_start = target_valid;

  mrc_div_iter #(
      .DIVIDEND_W(BLOCK_TARGET_W),
      .DIVISOR_W (BLOCK_W)
  ) u_block_div (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (block_start),
      .start_dividend({1'b0, target, 4'b0}),
      .start_divisor (blocks),
      .busy          (block_busy),
      .quotient      (block_quotient)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qp_state_q <= QP_IDLE;
    end else if (start_valid) begin
      qp_state_q <= QP_IDLE;
    end else begin
      case (qp_state_q)
        QP_IDLE: begin
          if (target_valid) begin
            qp_state_q <= QP_DIVIDE;
          end
        end
        QP_DIVIDE: begin
          if (!block_busy) begin
            qp_state_q <= QP_MSB;
          end
        end
        QP_MSB: begin
          qp_state_q <= QP_ALIGN;
        end
        QP_ALIGN: begin
          qp_state_q <= QP_LOG;
        end
        QP_LOG: begin
          qp_state_q <= QP_INVERT;
        end
        QP_INVERT: begin
          qp_state_q <= QP_SCALE;
        end
        QP_SCALE: begin
          qp_state_q <= QP_ROUND;
        end
        QP_ROUND: begin
          qp_state_q <= QP_STEP;
        end
        QP_STEP: begin
          qp_state_q <= QP_DONE;
        end
        default: ;
      endcase
    end
  end

  // The excess is positive whenever it is used, so it is kept unsigned.
  always_ff @(posedge clk) begin
    case (qp_state_q)
      QP_DIVIDE: begin
        below_xi2_q <= $signed({2'b00, block_quotient}) <= (EXCESS_W + 1)'(level_word.model.xi2);
        excess_q    <= EXCESS_W'({1'b0, block_quotient} - EXCESS_W'(level_word.model.xi2));
      end
      QP_MSB: begin
        excess_msb_q <= msb_index(LOG2_SCAN_W'(excess_q));
      end
      QP_LOG: begin
        excess_log_q <= log_result;
      end
      QP_INVERT: begin
        inverted_q <= invert_base_q - (excess_log_q <<< 1);
        init_qp_level_q <= (level == '0) ? {1'b0, init_qp} :
                                           {1'b0, init_qp} + (QP_W + 1)'(level) + 1'b1;
      end
      QP_SCALE: begin
        scaled_q <= (SCALED_W'(inverted_q) <<< 2) + (SCALED_W'(inverted_q) <<< 1);
      end
      default: ;
    endcase
  end

  // The leading-one scan and the shift that uses it are one stage apart.
  assign log_msb = (sens_state_q == SENS_LOG) ? numerator_msb_q : excess_msb_q;

  always_ff @(posedge clk) begin
    if (sens_state_q == SENS_ALIGN) begin
      log_index_q <= log2_index(LOG2_SCAN_W'(numerator_q), numerator_msb_q);
    end else if (qp_state_q == QP_ALIGN) begin
      log_index_q <= log2_index(LOG2_SCAN_W'(excess_q), excess_msb_q);
    end
  end

  // FRAME QP
  logic signed [SCALED_W-12-1:0] model_step;
  logic [QP_W-1:0] model_qp;
  logic [QP_W-1:0] init_frame_qp;

  assign model_step = (SCALED_W - 12)'(scaled_q >>> LOG2_FRAC);

  always_comb begin
    if (model_step < 0) begin
      model_qp = '0;
    end else if (model_step > (SCALED_W - 12)'(63)) begin
      model_qp = QP_W'(63);
    end else begin
      model_qp = QP_W'(model_step);
    end
    if (model_qp < qp_min) begin
      model_qp = qp_min;
    end else if (model_qp > qp_max) begin
      model_qp = qp_max;
    end
  end

  always_comb begin
    if (init_qp_level_q < {1'b0, qp_min}) begin
      init_frame_qp = qp_min;
    end else if (init_qp_level_q > {1'b0, qp_max}) begin
      init_frame_qp = qp_max;
    end else begin
      init_frame_qp = init_qp_level_q[QP_W-1:0];
    end
  end

  // STEP LIMIT
  // The rules above already clamp to the stream's limits. Clamping to the
  // limits, the step and the limits again gives the same QP as the step and
  // the limits alone, since both are clamps to an interval.
  logic signed [STEP_QP_W-1:0] step_low_q;  // qprev - z
  logic signed [STEP_QP_W-1:0] step_high_q;  // qprev + z
  logic signed [STEP_QP_W-1:0] stepped_qp;

  always_ff @(posedge clk) begin
    if (qp_state_q == QP_INVERT) begin
      step_low_q  <= $signed({2'b00, prev_qp}) - $signed({2'b00, qp_step});
      step_high_q <= $signed({2'b00, prev_qp}) + $signed({2'b00, qp_step});
    end
  end

  always_comb begin
    stepped_qp = $signed({2'b00, frame_qp_q});
    if (stepped_qp < step_low_q) begin
      stepped_qp = step_low_q;
    end else if (stepped_qp > step_high_q) begin
      stepped_qp = step_high_q;
    end
    if (stepped_qp < $signed({2'b00, qp_min})) begin
      stepped_qp = $signed({2'b00, qp_min});
    end else if (stepped_qp > $signed({2'b00, qp_max})) begin
      stepped_qp = $signed({2'b00, qp_max});
    end
  end

  always_ff @(posedge clk) begin
    if (qp_state_q == QP_ROUND) begin
      qp_model_q <= !below_xi2_q && level_word.hist_count != '0;
      if (below_xi2_q) begin
        frame_qp_q <= qp_max;
      end else if (level_word.hist_count == '0) begin
        frame_qp_q <= init_frame_qp;
      end else if (numerator_zero_q) begin
        frame_qp_q <= qp_min;
      end else begin
        frame_qp_q <= model_qp;
      end
    end else if (qp_state_q == QP_STEP && prev_valid && !below_xi2_q) begin
      // A target at or below xi2 keeps qp_max whatever the step.
      frame_qp_q <= QP_W'(stepped_qp);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qp_valid_q <= 1'b0;
    end else begin
      qp_valid_q <= (qp_state_q == QP_STEP) && !start_valid;
    end
  end

  assign qp_valid = qp_valid_q;
  assign qp_model = qp_model_q;
  assign frame_qp = frame_qp_q;
  assign log2_xi1 = slope_q;

endmodule
