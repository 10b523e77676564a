// Quantization and dequantization of a 4x4 coefficient block.
module mrc_md_quant
  import mrc_md_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 in_valid,
    input  logic [ MD_COEFFS-1:0][MD_COEF_W-1:0] in_coef,
    input  logic [   MD_QP_W-1:0]                in_qp,
    input  logic [MD_ROUND_W-1:0]                in_rounding,
    input  logic                                 in_skip,
    output logic                                 out_valid,
    output logic [ MD_COEFFS-1:0][MD_COEF_W-1:0] out_level,
    output logic [ MD_COEFFS-1:0][MD_COEF_W-1:0] out_dequant
);

  localparam int unsigned QP_CODES = 2 ** MD_QP_W;
  localparam int unsigned PERIOD_W = 4;  // QP / 6, up to 10 for a six-bit QP
  localparam int unsigned PHASE_W = 3;  // QP mod 6
  localparam int unsigned SCALE_W = 15;
  localparam int unsigned PRODUCT_W = MD_COEF_W - 1 + SCALE_W;
  localparam int unsigned ROUND_SHIFT = 10;  // rounding in 1/512 against a scale of 2^19
  localparam int unsigned LEVEL_SHIFT = 19;
  localparam int unsigned OFFSET_W = MD_ROUND_W + ROUND_SHIFT + QP_CODES / 6;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned LEVEL_W = 12;  // magnitude at most 1639
  localparam int unsigned DEQUANT_FACTOR_W = 7;  // D, at most 72
  localparam int unsigned DEQUANT_PRODUCT_W = LEVEL_W + DEQUANT_FACTOR_W + 1;
  localparam int unsigned SPLIT_CODES = 2 ** (PERIOD_W + PHASE_W);

  typedef struct packed {
    logic [PERIOD_W-1:0] period;
    logic [PHASE_W-1:0]  phase;
  } qp_split_t;

  typedef qp_split_t [QP_CODES-1:0] qp_table_t;

  typedef struct packed {
    logic signed [LEVEL_W-1:0] high;  // least level that clips to 32767
    logic signed [LEVEL_W-1:0] low;   // greatest level that clips to -32768
  } clip_limit_t;

  typedef clip_limit_t [SPLIT_CODES-1:0] clip_table_t;

  // QP / 6 and QP mod 6 of every QP code, so that no divider is built.
  function automatic qp_table_t split_table();
    for (int unsigned qp = 0; qp < QP_CODES; qp++) begin
      split_table[qp].period = PERIOD_W'(qp / 6);
      split_table[qp].phase  = PHASE_W'(qp % 6);
    end
  endfunction

  function automatic logic [SCALE_W-1:0] quant_scale(input logic [PHASE_W-1:0] phase);
    quant_scale = '0;
    for (int index = 0; index < 6; index++) begin
      if (phase == PHASE_W'(index)) begin
        quant_scale = SCALE_W'(MD_QUANT_SCALE[index]);
      end
    end
  endfunction

  function automatic logic [DEQUANT_FACTOR_W-1:0] dequant_factor(input logic [PHASE_W-1:0] phase);
    dequant_factor = '0;
    for (int index = 0; index < 6; index++) begin
      if (phase == PHASE_W'(index)) begin
        dequant_factor = DEQUANT_FACTOR_W'(MD_DEQUANT_SCALE[index]);
      end
    end
  endfunction

  localparam qp_table_t QP_SPLIT = split_table();

  // Clip limits of every QP code, by its split. Below QP 6 the value is (level * D + 1) >> 1,
  // and above it level * D * 2^(QP / 6 - 1).
  function automatic clip_table_t clip_table();
    int unsigned factor;
    int unsigned step;
    clip_table = '0;
    for (int unsigned qp = 0; qp < QP_CODES; qp++) begin
      factor = MD_DEQUANT_SCALE[qp%6];
      if (qp / 6 == 0) begin
        clip_table[QP_SPLIT[qp]].high = LEVEL_W'((65535 + factor - 1) / factor);
        clip_table[QP_SPLIT[qp]].low  = -LEVEL_W'((65538 + factor - 1) / factor);
      end else begin
        step = factor << (qp / 6 - 1);
        clip_table[QP_SPLIT[qp]].high = LEVEL_W'((32768 + step - 1) / step);
        clip_table[QP_SPLIT[qp]].low  = -LEVEL_W'((32769 + step - 1) / step);
      end
    end
  endfunction

  localparam clip_table_t CLIP_LIMIT = clip_table();

  logic valid_s1;
  logic valid_s2;
  logic valid_s3;

  // VALIDS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  // STAGE 1: SCALE PRODUCT
  // The product is taken of the low coefficient bits as they are, and stage 2 applies the sign.
  // The sign bit arrives late and heavily loaded, and the multiplier missed the clock with it.
  qp_split_t split_s0;
  logic [SCALE_W-1:0] scale_s0;
  logic [MD_COEFFS-1:0] sign_s1;
  logic [PRODUCT_W-1:0] product_s1[MD_COEFFS];
  logic [SCALE_W-1:0] scale_s1;
  logic [OFFSET_W-1:0] offset_s1;
  qp_split_t split_s1;
  logic skip_s1;

  assign split_s0 = QP_SPLIT[in_qp];
  assign scale_s0 = quant_scale(split_s0.phase);

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int index = 0; index < MD_COEFFS; index++) begin
        sign_s1[index] <= in_coef[index][MD_COEF_W-1];
        product_s1[index] <= PRODUCT_W'(in_coef[index][MD_COEF_W-2:0]) * PRODUCT_W'(scale_s0);
      end
      scale_s1  <= scale_s0;
      offset_s1 <= OFFSET_W'(in_rounding) << (ROUND_SHIFT + 32'(split_s0.period));
      split_s1  <= split_s0;
      skip_s1   <= in_skip;
    end
  end

  // STAGE 2: ROUNDING AND SHIFT
  // A negative coefficient c has magnitude 2^15 - c[14:0], so its term is the inverted product
  // plus S * 2^15 + 1, modulo 2^SUM_W. The level magnitude never passes 1639, so the clip to 16
  // bits never acts.
  logic [SUM_W-1:0] term_s1[MD_COEFFS];
  logic [SUM_W-1:0] correction_s1;
  logic [SUM_W-1:0] sum_s1[MD_COEFFS];
  logic [LEVEL_W-1:0] magnitude_s1[MD_COEFFS];
  logic signed [LEVEL_W-1:0] level_s2[MD_COEFFS];
  logic [DEQUANT_FACTOR_W-1:0] dequant_factor_s2;
  logic [PERIOD_W-1:0] period_s2;
  clip_limit_t clip_limit_s2;

  assign correction_s1 = (SUM_W'(scale_s1) << (MD_COEF_W - 1)) + SUM_W'(1);

  always_comb begin
    for (int index = 0; index < MD_COEFFS; index++) begin
      term_s1[index] = SUM_W'(product_s1[index]);
      if (sign_s1[index]) begin
        term_s1[index] = ~term_s1[index];
      end
      sum_s1[index] = term_s1[index] + SUM_W'(offset_s1) + (sign_s1[index] ? correction_s1 : '0);
      magnitude_s1[index] = LEVEL_W'(sum_s1[index] >> (LEVEL_SHIFT + 32'(split_s1.period)));
      if (skip_s1) begin
        magnitude_s1[index] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      for (int index = 0; index < MD_COEFFS; index++) begin
        level_s2[index] <= sign_s1[index] ? -$signed(magnitude_s1[index]) :
            $signed(magnitude_s1[index]);
      end
      dequant_factor_s2 <= dequant_factor(split_s1.phase);
      period_s2 <= split_s1.period;
      clip_limit_s2 <= CLIP_LIMIT[split_s1];
    end
  end

  // STAGE 3: DEQUANTIZATION
  // level * 16 * D * 2^(QP / 6) is a multiple of 32 once QP / 6 is 1 or more, and the rounding
  // term then drops out. The scale is therefore applied as level * D shifted by QP / 6 - 1, and the
  // rounding is kept for QP / 6 = 0 alone, as one more addend of the product. The clip is decided
  // from the level against limits of the QP, so that its compare runs beside the product and
  // only the low 16 bits of the shifted product are formed.
  logic signed [DEQUANT_PRODUCT_W-1:0] dequant_product_s2[MD_COEFFS];
  logic [MD_COEF_W-1:0] dequant_shifted_s2[MD_COEFFS];
  logic [MD_COEFFS-1:0][MD_COEF_W-1:0] level_s3;
  logic [MD_COEFFS-1:0][MD_COEF_W-1:0] dequant_s3;

  always_comb begin
    for (int index = 0; index < MD_COEFFS; index++) begin
      dequant_product_s2[index] = DEQUANT_PRODUCT_W'(level_s2[index]) *
          $signed({1'b0, dequant_factor_s2}) + $signed(DEQUANT_PRODUCT_W'(period_s2 == '0));
      if (period_s2 == '0) begin
        dequant_shifted_s2[index] = MD_COEF_W'(dequant_product_s2[index] >>> 1);
      end else begin
        dequant_shifted_s2[index] = MD_COEF_W'(dequant_product_s2[index]) << (period_s2 - 1'b1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      for (int index = 0; index < MD_COEFFS; index++) begin
        level_s3[index] <= MD_COEF_W'(level_s2[index]);
        if (level_s2[index] >= clip_limit_s2.high) begin
          dequant_s3[index] <= 16'h7fff;
        end else if (level_s2[index] <= clip_limit_s2.low) begin
          dequant_s3[index] <= 16'h8000;
        end else begin
          dequant_s3[index] <= dequant_shifted_s2[index];
        end
      end
    end
  end

  assign out_valid   = valid_s3;
  assign out_level   = level_s3;
  assign out_dequant = dequant_s3;

endmodule
