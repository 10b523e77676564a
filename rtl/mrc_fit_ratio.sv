// Normalized quotient of two positive integers as a 13-bit mantissa and a shift.
module mrc_fit_ratio
  import mrc_pkg::*;
#(
    parameter int unsigned OPERAND_W = 64,
    parameter bit ROUND = 1'b0,  // mantissa rounded to nearest, one cycle later
    localparam int unsigned SHIFT_W = 8,
    localparam int unsigned MSB_W = $clog2(OPERAND_W)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  logic        [OPERAND_W-1:0] in_num,        // nonzero
    input  logic        [OPERAND_W-1:0] in_den,        // nonzero
    output logic                        out_valid,
    output logic        [  RATIO_W-1:0] out_quotient,
    output logic signed [  SHIFT_W-1:0] out_shift      // value is quotient * 2^-shift
);

  localparam int unsigned DIV_LATENCY = 4;
  localparam int unsigned REMAINDER_W = MANT_W + 1;

  logic [MSB_W-1:0] num_msb;
  logic [MSB_W-1:0] den_msb;
  logic lead_valid_q;
  logic [OPERAND_W-1:0] num_q;
  logic [OPERAND_W-1:0] den_q;
  logic [MSB_W-1:0] num_msb_q;
  logic [MSB_W-1:0] den_msb_q;
  logic norm_valid_q;
  logic [MANT_W-1:0] num_mant_q;
  logic [MANT_W-1:0] den_mant_q;
  logic signed [SHIFT_W-1:0] shift_q[DIV_LATENCY+1];
  logic [DIV_LATENCY-1:1] shift_valid_q;
  logic div_valid;
  logic [RATIO_W-1:0] div_quotient;

  function automatic logic [MSB_W-1:0] leading_one(input logic [OPERAND_W-1:0] value);
    leading_one = '0;
    for (int bit_index = 0; bit_index < OPERAND_W; bit_index++) begin
      if (value[bit_index]) begin
        leading_one = MSB_W'(bit_index);
      end
    end
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // Only the 16 bits below the shifted-out top are kept.
  function automatic logic [MANT_W-1:0] norm16(input logic [OPERAND_W-1:0] value,
                                               input logic [MSB_W-1:0] top);
    logic [OPERAND_W+MANT_W-1:0] wide;
    wide   = {value, MANT_W'(0)} >> (top + 1'b1);
    norm16 = wide[MANT_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // LEADING ONES
  assign num_msb = leading_one(in_num);
  assign den_msb = leading_one(in_den);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_valid_q <= 1'b0;
      norm_valid_q <= 1'b0;
    end else begin
      lead_valid_q <= in_valid;
      norm_valid_q <= lead_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      num_q     <= in_num;
      den_q     <= in_den;
      num_msb_q <= num_msb;
      den_msb_q <= den_msb;
    end
  end

  // NORMALIZATION
  always_ff @(posedge clk) begin
    if (lead_valid_q) begin
      num_mant_q <= norm16(num_q, num_msb_q);
      den_mant_q <= norm16(den_q, den_msb_q);
      shift_q[0] <= SHIFT_W'(RATIO_FRAC) + SHIFT_W'(den_msb_q) - SHIFT_W'(num_msb_q);
    end
  end

  // The shift rides alongside the divider.
  for (genvar stage = 1; stage <= DIV_LATENCY; stage++) begin : g_shift
    logic stage_in_valid;

    if (stage == 1) begin : g_first
      assign stage_in_valid = norm_valid_q;
    end else begin : g_next
      assign stage_in_valid = shift_valid_q[stage-1];
    end

    if (stage < DIV_LATENCY) begin : g_valid
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shift_valid_q[stage] <= 1'b0;
        end else begin
          shift_valid_q[stage] <= stage_in_valid;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (stage_in_valid) begin
        shift_q[stage] <= shift_q[stage-1];
      end
    end
  end

  // MANTISSA DIVISION
  mrc_div u_div (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (norm_valid_q),
      .in_dividend (num_mant_q),
      .in_divisor  (den_mant_q),
      .out_valid   (div_valid),
      .out_quotient(div_quotient)
  );

  // ROUNDING
  // The remainder mn * 4096 - q * md lies below md, so it is exact in its
  // low REMAINDER_W bits. Twice it at or above md rounds the quotient up, short of
  // 8192.
  if (ROUND) begin : g_round
    logic [MANT_W-1:0] den_mant_d[DIV_LATENCY+1];
    logic [REMAINDER_W-13:0] num_low_d[DIV_LATENCY+1];  // bits of mn * 4096 below 2^REMAINDER_W
    logic round_valid_q;
    logic [RATIO_W-1:0] quotient_q;
    logic [MANT_W-1:0] divisor_q;
    logic [REMAINDER_W-1:0] remainder_q;
    logic signed [SHIFT_W-1:0] shift_out_q;
    logic round_up;

    // The divisor and the low bits of the dividend ride alongside the divider.
    assign den_mant_d[0] = den_mant_q;
    assign num_low_d[0]  = num_mant_q[REMAINDER_W-13:0];

    for (genvar stage = 1; stage <= DIV_LATENCY; stage++) begin : g_carry
      logic carry_valid;

      if (stage == 1) begin : g_first
        assign carry_valid = norm_valid_q;
      end else begin : g_next
        assign carry_valid = shift_valid_q[stage-1];
      end

      always_ff @(posedge clk) begin
        if (carry_valid) begin
          den_mant_d[stage] <= den_mant_d[stage-1];
          num_low_d[stage]  <= num_low_d[stage-1];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        round_valid_q <= 1'b0;
      end else begin
        round_valid_q <= div_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (div_valid) begin
        quotient_q  <= div_quotient;
        divisor_q   <= den_mant_d[DIV_LATENCY];
        remainder_q <= {num_low_d[DIV_LATENCY], 12'd0} -
                       REMAINDER_W'(div_quotient * den_mant_d[DIV_LATENCY]);
        shift_out_q <= shift_q[DIV_LATENCY];
      end
    end

    assign round_up     = ({remainder_q, 1'b0} >= {2'b00, divisor_q}) && (quotient_q != '1);
    assign out_valid    = round_valid_q;
    assign out_quotient = quotient_q + RATIO_W'(round_up);
    assign out_shift    = shift_out_q;
  end else begin : g_floor
    assign out_valid    = div_valid;
    assign out_quotient = div_quotient;
    assign out_shift    = shift_q[DIV_LATENCY];
  end

endmodule
