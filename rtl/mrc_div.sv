// Pipelined radix-4 divider of normalized mantissas, floor(dividend * 4096 / divisor).
module mrc_div
  import mrc_pkg::*;
#(
    parameter int unsigned DIGITS_PER_STAGE = 2,
    localparam int unsigned RADIX4_DIGITS = (RATIO_W - 1) / 2,
    localparam int unsigned DIGIT_STAGES     = (RADIX4_DIGITS + DIGITS_PER_STAGE - 1) / DIGITS_PER_STAGE,
    localparam int unsigned LATENCY = DIGIT_STAGES + 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ MANT_W-1:0] in_dividend,  // bit 15 set
    input  logic [ MANT_W-1:0] in_divisor,   // bit 15 set
    /* verilator lint_on UNUSEDSIGNAL */
    output logic               out_valid,
    output logic [RATIO_W-1:0] out_quotient
);

  localparam int unsigned PARTIAL_W = MANT_W + 2;

  typedef struct packed {
    logic [MANT_W-1:0]    remainder;
    logic [MANT_W-1:0]    divisor;
    logic [PARTIAL_W-1:0] divisor_x3;
    logic [RATIO_W-1:0]   quotient;
  } div_state_t;

  if (DIGITS_PER_STAGE == 0) begin : g_param_check
    $error("mrc_div: DIGITS_PER_STAGE must be nonzero");
  end

  // ONE RADIX-4 DIGIT
  function automatic div_state_t quotient_digit(input div_state_t state);
    logic [PARTIAL_W-1:0] partial;
    logic [PARTIAL_W:0] diff_one;
    logic [PARTIAL_W:0] diff_two;
    logic [PARTIAL_W:0] diff_three;
    logic [1:0] digit;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PARTIAL_W:0] remainder_next;  // always below the divisor
    /* verilator lint_on UNUSEDSIGNAL */

    partial = {state.remainder, 2'b00};
    diff_one = {1'b0, partial} - (PARTIAL_W + 1)'(state.divisor);
    diff_two = {1'b0, partial} - (PARTIAL_W + 1)'({state.divisor, 1'b0});
    diff_three = {1'b0, partial} - {1'b0, state.divisor_x3};

    if (!diff_three[PARTIAL_W]) begin
      digit = 2'd3;
      remainder_next = diff_three;
    end else if (!diff_two[PARTIAL_W]) begin
      digit = 2'd2;
      remainder_next = diff_two;
    end else if (!diff_one[PARTIAL_W]) begin
      digit = 2'd1;
      remainder_next = diff_one;
    end else begin
      digit = 2'd0;
      remainder_next = {1'b0, partial};
    end

    quotient_digit = state;
    quotient_digit.remainder = remainder_next[MANT_W-1:0];
    quotient_digit.quotient = {state.quotient[RATIO_W-3:0], digit};
  endfunction

  // SETUP STAGE
  // The leading bit of both operands is forced to one so that synthesis drops the comparisons that
  // normalization makes impossible. The first quotient bit is binary because dividend < 2 * divisor.
  logic [MANT_W-1:0] dividend;
  logic [MANT_W-1:0] divisor;
  logic [MANT_W:0] first_diff;
  div_state_t setup_state;
  div_state_t state_q[LATENCY];
  logic [LATENCY-1:0] valid_q;

  assign dividend = {1'b1, in_dividend[MANT_W-2:0]};
  assign divisor = {1'b1, in_divisor[MANT_W-2:0]};
  assign first_diff = {1'b0, dividend} - {1'b0, divisor};

  always_comb begin
    setup_state.divisor = divisor;
    setup_state.divisor_x3 = PARTIAL_W'({divisor, 1'b0}) + PARTIAL_W'(divisor);
    setup_state.quotient = RATIO_W'(!first_diff[MANT_W]);
    setup_state.remainder = first_diff[MANT_W] ? dividend : first_diff[MANT_W-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q[0] <= 1'b0;
    end else begin
      valid_q[0] <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      state_q[0] <= setup_state;
    end
  end

  // DIGIT STAGES
  for (genvar stage = 1; stage < LATENCY; stage++) begin : g_stage

    localparam int unsigned FIRST_DIGIT = (stage - 1) * DIGITS_PER_STAGE;
    localparam int unsigned STAGE_DIGITS = (RADIX4_DIGITS - FIRST_DIGIT < DIGITS_PER_STAGE) ?
        RADIX4_DIGITS - FIRST_DIGIT : DIGITS_PER_STAGE;

    div_state_t stage_out;

    always_comb begin
      stage_out = state_q[stage-1];
      for (int unsigned digit = 0; digit < STAGE_DIGITS; digit++) begin
        stage_out = quotient_digit(stage_out);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[stage] <= 1'b0;
      end else begin
        valid_q[stage] <= valid_q[stage-1];
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        state_q[stage] <= stage_out;
      end
    end

  end

  assign out_valid    = valid_q[LATENCY-1];
  assign out_quotient = state_q[LATENCY-1].quotient;

endmodule
