// Pipelined radix-4 integer square root.
module mrc_sqrt #(
    parameter  int unsigned IN_W             = 32,
    parameter  int unsigned DIGITS_PER_STAGE = 2,
    /* verilator lint_off UNUSEDPARAM */
    // LATENCY is for instantiating modules and testbenches.
    localparam int unsigned ROOT_W           = IN_W / 2,
    localparam int unsigned DIGITS           = IN_W / 4,
    localparam int unsigned STAGES           = (DIGITS + DIGITS_PER_STAGE - 1) / DIGITS_PER_STAGE,
    localparam int unsigned LATENCY          = STAGES
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    input  logic [  IN_W-1:0] in_radicand,
    output logic              out_valid,
    output logic [ROOT_W-1:0] out_root
);

  localparam int unsigned REM_W = ROOT_W + 2;  // remainder is at most twice the partial root
  localparam int unsigned CALC_W = REM_W + 4;

  typedef struct packed {
    logic [IN_W-1:0]   radicand;   // bits not yet consumed, left aligned
    logic [REM_W-1:0]  remainder;
    logic [ROOT_W-1:0] root;
  } sqrt_state_t;

  if (IN_W % 4 != 0 || DIGITS_PER_STAGE == 0) begin : g_param_check
    $error("mrc_sqrt: IN_W must be a multiple of 4 and DIGITS_PER_STAGE nonzero");
  end

  // ONE RADIX-4 DIGIT
  // The next root digit d is the largest with 8*q*d + d*d <= 16*r + next four radicand bits.
  function automatic sqrt_state_t root_digit(input sqrt_state_t state);
    logic [CALC_W-1:0] partial;
    logic [CALC_W-1:0] root_wide;
    logic [CALC_W:0] diff_one;
    logic [CALC_W:0] diff_two;
    logic [CALC_W:0] diff_three;
    logic [1:0] digit;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [CALC_W:0] remainder_next;  // never above twice the root
    /* verilator lint_on UNUSEDSIGNAL */

    partial = {state.remainder, state.radicand[IN_W-1-:4]};
    root_wide = CALC_W'(state.root);
    diff_one = {1'b0, partial} - {1'b0, (root_wide << 3) + CALC_W'(1)};
    diff_two = {1'b0, partial} - {1'b0, (root_wide << 4) + CALC_W'(4)};
    diff_three = {1'b0, partial} - {1'b0, (root_wide << 4) + (root_wide << 3) + CALC_W'(9)};

    if (!diff_three[CALC_W]) begin
      digit = 2'd3;
      remainder_next = diff_three;
    end else if (!diff_two[CALC_W]) begin
      digit = 2'd2;
      remainder_next = diff_two;
    end else if (!diff_one[CALC_W]) begin
      digit = 2'd1;
      remainder_next = diff_one;
    end else begin
      digit = 2'd0;
      remainder_next = {1'b0, partial};
    end

    root_digit.radicand = state.radicand << 4;
    root_digit.remainder = remainder_next[REM_W-1:0];
    root_digit.root = {state.root[ROOT_W-3:0], digit};
  endfunction

  // PIPELINE
  sqrt_state_t state_q[STAGES];
  logic [STAGES-1:0] valid_q;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage

    localparam int unsigned FIRST_DIGIT = stage * DIGITS_PER_STAGE;
    localparam int unsigned STAGE_DIGITS = (DIGITS - FIRST_DIGIT < DIGITS_PER_STAGE) ?
        DIGITS - FIRST_DIGIT : DIGITS_PER_STAGE;

    sqrt_state_t stage_in;
    sqrt_state_t stage_out;
    logic stage_valid;

    if (stage == 0) begin : g_first
      assign stage_in    = '{radicand: in_radicand, remainder: '0, root: '0};
      assign stage_valid = in_valid;
    end else begin : g_next
      assign stage_in    = state_q[stage-1];
      assign stage_valid = valid_q[stage-1];
    end

    always_comb begin
      stage_out = stage_in;
      for (int unsigned digit = 0; digit < STAGE_DIGITS; digit++) begin
        stage_out = root_digit(stage_out);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[stage] <= 1'b0;
      end else begin
        valid_q[stage] <= stage_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid) begin
        state_q[stage] <= stage_out;
      end
    end

  end

  assign out_valid = valid_q[STAGES-1];
  assign out_root  = state_q[STAGES-1].root;

endmodule
