// Iterative radix-4 restoring divider, two quotient bits per cycle.
module mrc_div_iter #(
    parameter  int unsigned DIVIDEND_W = 36,
    parameter  int unsigned DIVISOR_W  = 18,
    parameter  int unsigned QUOTIENT_W = DIVIDEND_W,
    localparam int unsigned STEPS      = QUOTIENT_W / 2,
    localparam int unsigned STEP_W     = $clog2(STEPS + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  start_valid,
    input  logic [DIVIDEND_W-1:0] start_dividend,
    input  logic [ DIVISOR_W-1:0] start_divisor,
    output logic                  busy,
    output logic [QUOTIENT_W-1:0] quotient
);

  // The partial remainder stays below the divisor, so four times it plus the
  // next digit fits in two more bits.
  localparam int unsigned PARTIAL_W = DIVISOR_W + 2;

  if (QUOTIENT_W % 2 != 0 || QUOTIENT_W > DIVIDEND_W) begin : g_width_check
    $error("mrc_div_iter: QUOTIENT_W must be even and at most DIVIDEND_W");
  end

  logic [STEP_W-1:0] steps_left_q;
  logic [DIVISOR_W-1:0] partial_q;
  logic [QUOTIENT_W-1:0] shift_q;  // dividend digits out at the top, quotient digits in below
  logic [PARTIAL_W-1:0] divisor1_q;
  logic [PARTIAL_W-1:0] divisor2_q;
  logic [PARTIAL_W-1:0] divisor3_q;
  logic [DIVISOR_W-1:0] start_partial;

  logic [PARTIAL_W-1:0] trial;
  logic [PARTIAL_W:0] diff1;
  logic [PARTIAL_W:0] diff2;
  logic [PARTIAL_W:0] diff3;
  logic [1:0] digit;
  // verilator lint_off UNUSEDSIGNAL
  // A step leaves a remainder below the divisor, so the top two bits are zero.
  logic [PARTIAL_W-1:0] partial_next;
  // verilator lint_on UNUSEDSIGNAL

  // PARTIAL REMAINDER
  // A short quotient starts from the dividend's bits above it. The caller
  // keeps them below the divisor, so they fit the partial remainder.
  if (QUOTIENT_W < DIVIDEND_W) begin : g_short
    assign start_partial = DIVISOR_W'(start_dividend >> QUOTIENT_W);
  end else begin : g_full
    assign start_partial = '0;
  end

  // STEP CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steps_left_q <= '0;
    end else if (start_valid) begin
      steps_left_q <= STEP_W'(STEPS);
    end else if (steps_left_q != '0) begin
      steps_left_q <= steps_left_q - 1'b1;
    end
  end

  // DIGIT SELECTION
  assign trial = {partial_q, shift_q[QUOTIENT_W-1-:2]};
  assign diff1 = {1'b0, trial} - {1'b0, divisor1_q};
  assign diff2 = {1'b0, trial} - {1'b0, divisor2_q};
  assign diff3 = {1'b0, trial} - {1'b0, divisor3_q};

  always_comb begin
    if (!diff3[PARTIAL_W]) begin
      digit        = 2'd3;
      partial_next = diff3[PARTIAL_W-1:0];
    end else if (!diff2[PARTIAL_W]) begin
      digit        = 2'd2;
      partial_next = diff2[PARTIAL_W-1:0];
    end else if (!diff1[PARTIAL_W]) begin
      digit        = 2'd1;
      partial_next = diff1[PARTIAL_W-1:0];
    end else begin
      digit        = 2'd0;
      partial_next = trial;
    end
  end

  // DATAPATH
  always_ff @(posedge clk) begin
    if (start_valid) begin
      partial_q  <= start_partial;
      shift_q    <= start_dividend[QUOTIENT_W-1:0];
      divisor1_q <= PARTIAL_W'(start_divisor);
      divisor2_q <= PARTIAL_W'(start_divisor) << 1;
      divisor3_q <= PARTIAL_W'(start_divisor) + (PARTIAL_W'(start_divisor) << 1);
    end else if (steps_left_q != '0) begin
      partial_q <= partial_next[DIVISOR_W-1:0];
      shift_q   <= {shift_q[QUOTIENT_W-3:0], digit};
    end
  end

  assign busy     = (steps_left_q != '0);
  assign quotient = shift_q;

endmodule
