// Self-checking testbench of the short-quotient divider against the full one and exact division.
`timescale 1ns / 1ps

// A full-quotient and a short-quotient divider on the same operands, with the
// saturation test and the target clamp of the frame target's ratio divide.
module mrc_div_iter_pair #(
    parameter int unsigned DIVIDEND_W = 76,
    parameter int unsigned DIVISOR_W  = 32,
    parameter int unsigned QUOTIENT_W = 32,
    parameter string       LABEL      = "ratio"
) (
    input logic clk,
    input logic rst_n
);

  localparam int unsigned STEPS = QUOTIENT_W / 2;
  localparam logic [QUOTIENT_W-1:0] TARGET_MAX = {1'b0, {(QUOTIENT_W - 1) {1'b1}}};

  logic start_valid;
  logic [DIVIDEND_W-1:0] start_dividend;
  logic [DIVISOR_W-1:0] start_divisor;
  logic full_busy;
  logic [DIVIDEND_W-1:0] full_quotient;
  logic short_busy;
  logic [QUOTIENT_W-1:0] short_quotient;

  int unsigned checks;
  int unsigned saturated;
  int unsigned boundary;
  int unsigned errors;

  mrc_div_iter #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (DIVISOR_W)
  ) u_full (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (start_valid),
      .start_dividend(start_dividend),
      .start_divisor (start_divisor),
      .busy          (full_busy),
      .quotient      (full_quotient)
  );

  mrc_div_iter #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (DIVISOR_W),
      .QUOTIENT_W(QUOTIENT_W)
  ) u_short (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (start_valid),
      .start_dividend(start_dividend),
      .start_divisor (start_divisor),
      .busy          (short_busy),
      .quotient      (short_quotient)
  );

  initial begin
    start_valid = 1'b0;
    start_dividend = '0;
    start_divisor = '0;
    checks = 0;
    saturated = 0;
    boundary = 0;
    errors = 0;
  end

  function automatic void fail(input string message);
    errors++;
    if (errors <= 10) $error("%s: %s", LABEL, message);
  endfunction

  // One divide, started at a falling edge. A divisor of 0 gives all ones in
  // the full divider, which the target clamp saturates.
  task automatic divide(input logic [DIVIDEND_W-1:0] dividend,
                        input logic [DIVISOR_W-1:0] divisor);
    logic [DIVIDEND_W-1:0] exact;
    logic saturate;
    logic [QUOTIENT_W-1:0] short_result;
    logic [QUOTIENT_W-1:0] old_target;
    logic [QUOTIENT_W-1:0] new_target;
    int unsigned busy_cycles;

    exact = (divisor == '0) ? '1 : dividend / DIVIDEND_W'(divisor);
    saturate = (dividend >> QUOTIENT_W) >= DIVIDEND_W'(divisor);

    start_valid = 1'b1;
    start_dividend = dividend;
    start_divisor = divisor;
    @(negedge clk);
    start_valid = 1'b0;
    start_dividend = ~dividend;
    start_divisor = ~divisor;
    busy_cycles = 0;
    while (short_busy) begin
      busy_cycles++;
      @(negedge clk);
    end
    short_result = short_quotient;
    while (full_busy) @(negedge clk);

    checks++;
    if (saturate) saturated++;
    if (exact == DIVIDEND_W'(TARGET_MAX) || exact == DIVIDEND_W'(TARGET_MAX) + 1 ||
        exact == (DIVIDEND_W'(1) << QUOTIENT_W) - 1 || exact == (DIVIDEND_W'(1) << QUOTIENT_W)) begin
      boundary++;
    end

    if (busy_cycles != STEPS) begin
      fail($sformatf("short divider busy for %0d cycles, expected %0d", busy_cycles, STEPS));
    end
    if (short_quotient !== short_result) begin
      fail("short quotient changed after its divide");
    end
    if (full_quotient !== exact) begin
      fail($sformatf("%0d / %0d: full quotient %0d, expected %0d", dividend, divisor,
                     full_quotient, exact));
    end
    if (divisor != '0 && saturate != ((exact >> QUOTIENT_W) != '0)) begin
      fail($sformatf("%0d / %0d: saturation test %0b for quotient %0d", dividend, divisor,
                     saturate, exact));
    end
    if (!saturate && short_result !== exact[QUOTIENT_W-1:0]) begin
      fail($sformatf("%0d / %0d: short quotient %0d, expected %0d", dividend, divisor,
                     short_result, exact));
    end

    old_target = (full_quotient > DIVIDEND_W'(TARGET_MAX)) ? TARGET_MAX :
                                                             full_quotient[QUOTIENT_W-1:0];
    new_target = (saturate || short_result > TARGET_MAX) ? TARGET_MAX : short_result;
    if (new_target !== old_target) begin
      fail($sformatf("%0d / %0d: target %0d, full quotient gives %0d", dividend, divisor,
                     new_target, old_target));
    end
  endtask

  task automatic report();
    $display("%s: %0d divides, %0d saturated, %0d at a clamp boundary, %0d errors", LABEL, checks,
             saturated, boundary, errors);
  endtask

endmodule

module mrc_div_iter_tb;

  localparam time CLOCK_PERIOD = 10ns;
  localparam int unsigned RATIO_DIVIDEND_W = 76;
  localparam int unsigned RATIO_DIVISOR_W = 32;
  localparam int unsigned RATIO_QUOTIENT_W = 32;
  localparam int unsigned BUDGET_COUNT = 60000;
  localparam int unsigned RANDOM_COUNT = 60000;
  localparam int unsigned EDGE_DIVISORS = 400;
  localparam int unsigned REMAINING_W = 45;  // a positive Rem
  localparam int unsigned EXP_MIN = 32768;
  localparam int unsigned EXP_MAX = 65535;
  localparam int unsigned LEFT_MAX = 15;
  localparam int unsigned SPLIT_DIVIDEND_W = 58;
  localparam int unsigned SPLIT_DIVISOR_W = 12;
  localparam int unsigned SPLIT_QUOTIENT_W = 46;
  localparam int unsigned SPLIT_COUNT = 60000;
  localparam int unsigned HGOPS_MAX = 63;
  localparam int unsigned LEVEL_WEIGHT_MAX = 255 * 8;
  localparam int unsigned WEIGHT_SUM_MAX = 255 * 16;

  typedef logic [RATIO_DIVIDEND_W-1:0] dividend_t;
  typedef logic [RATIO_DIVISOR_W-1:0] divisor_t;

  logic clk;
  logic rst_n;
  string test_name;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // The budget's ratio divide, the HGOP split's divide, and two narrow pairs
  // that are run over every input: one whose bits above the quotient
  // outnumber the divisor's, as in the budget, and one where they are fewer.
  mrc_div_iter_pair #(
      .DIVIDEND_W(RATIO_DIVIDEND_W),
      .DIVISOR_W (RATIO_DIVISOR_W),
      .QUOTIENT_W(RATIO_QUOTIENT_W),
      .LABEL     ("ratio 76 by 32, 32 quotient bits")
  ) u_ratio (
      .clk  (clk),
      .rst_n(rst_n)
  );

  mrc_div_iter_pair #(
      .DIVIDEND_W(SPLIT_DIVIDEND_W),
      .DIVISOR_W (SPLIT_DIVISOR_W),
      .QUOTIENT_W(SPLIT_QUOTIENT_W),
      .LABEL     ("split 58 by 12, 46 quotient bits")
  ) u_split (
      .clk  (clk),
      .rst_n(rst_n)
  );

  mrc_div_iter_pair #(
      .DIVIDEND_W(14),
      .DIVISOR_W (4),
      .QUOTIENT_W(6),
      .LABEL     ("narrow 14 by 4, 6 quotient bits")
  ) u_narrow (
      .clk  (clk),
      .rst_n(rst_n)
  );

  mrc_div_iter_pair #(
      .DIVIDEND_W(10),
      .DIVISOR_W (6),
      .QUOTIENT_W(4),
      .LABEL     ("narrow 10 by 6, 4 quotient bits")
  ) u_wide_divisor (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // OPERANDS
  function automatic dividend_t random_dividend(input int unsigned length);
    dividend_t value;
    value = {$urandom, $urandom, $urandom};
    if (length >= RATIO_DIVIDEND_W) return value;
    return value & ((dividend_t'(1) << length) - 1);
  endfunction

  function automatic divisor_t random_divisor(input int unsigned length);
    divisor_t value;
    value = $urandom;
    if (length >= RATIO_DIVISOR_W) return value;
    return value & ((divisor_t'(1) << length) - 1);
  endfunction

  // Dividends on either side of the quotients 2^31 - 1, 2^31, 2^32 - 1 and
  // 2^32, where the clamp and the saturation test decide.
  task automatic divide_edges(input divisor_t divisor);
    dividend_t base;
    for (int unsigned shift = RATIO_QUOTIENT_W - 1; shift <= RATIO_QUOTIENT_W; shift++) begin
      base = dividend_t'(divisor) << shift;
      u_ratio.divide(base - dividend_t'(divisor) - 1, divisor);
      u_ratio.divide(base - dividend_t'(divisor), divisor);
      u_ratio.divide(base - 1, divisor);
      u_ratio.divide(base, divisor);
      u_ratio.divide(base + dividend_t'(divisor) - 1, divisor);
      u_ratio.divide(base + dividend_t'(divisor), divisor);
    end
    u_ratio.divide('0, divisor);
    u_ratio.divide('1, divisor);
  endtask

  // RATIO TEST
  // Edge operands, then operands formed as the budget forms them: the
  // level's budget times 2^(d/256) in 2^15 units, shifted by (d >> 8) + 8,
  // over 2^(d/256) shifted alike plus (frames left - 1) * 2^23. Then random
  // operands of random lengths.
  task automatic run_ratio();
    divisor_t divisors[$];
    dividend_t remaining;
    int unsigned exp_value;
    int unsigned exp_shift;
    int unsigned frames_left;
    int unsigned budget_saturated;

    divisors = '{32'd0, 32'd1, 32'd2, 32'd3, 32'h7fff_ffff, 32'h8000_0000, 32'hffff_fffe,
                 32'hffff_ffff, 32'd32768, 32'd8388608};
    foreach (divisors[i]) divide_edges(divisors[i]);
    for (int unsigned index = 0; index < EDGE_DIVISORS; index++) begin
      divide_edges(random_divisor($urandom_range(RATIO_DIVISOR_W, 1)));
    end

    budget_saturated = u_ratio.saturated;
    for (int unsigned index = 0; index < BUDGET_COUNT; index++) begin
      remaining   = random_dividend($urandom_range(REMAINING_W, 1));
      exp_value   = $urandom_range(EXP_MAX, EXP_MIN);
      exp_shift   = $urandom_range(15, 0);
      frames_left = $urandom_range(LEFT_MAX, 1);
      u_ratio.divide((remaining * dividend_t'(exp_value)) << exp_shift,
                     (divisor_t'(exp_value) << exp_shift) + (divisor_t'(frames_left - 1) << 23));
    end
    budget_saturated = u_ratio.saturated - budget_saturated;

    for (int unsigned index = 0; index < RANDOM_COUNT; index++) begin
      u_ratio.divide(random_dividend($urandom_range(RATIO_DIVIDEND_W, 0)),
                     random_divisor($urandom_range(RATIO_DIVISOR_W, 0)));
    end

    u_ratio.report();
    $display("ratio: %0d of the %0d budget operands saturated", budget_saturated, BUDGET_COUNT);
    errors += u_ratio.errors;
    if (budget_saturated < BUDGET_COUNT / 20 || budget_saturated > BUDGET_COUNT - BUDGET_COUNT / 20)
    begin
      errors++;
      $error("ratio: too few budget operands on one side of the saturation test");
    end
    if (u_ratio.boundary < EDGE_DIVISORS) begin
      errors++;
      $error("ratio: too few quotients at a clamp boundary");
    end
  endtask

  // SPLIT TEST
  // Operands as the HGOP split forms them: |P| (at most 2^45) over the HGOPs
  // left, and the rest X times a level's weight over the weight tail, which
  // holds that weight. None of them may reach the saturation test. Then
  // random operands of random lengths.
  task automatic split_share(input logic [45:0] rest, input int unsigned weight,
                             input int unsigned tail);
    u_split.divide(58'(rest) * 58'(weight), 12'(tail));
  endtask

  task automatic run_split();
    logic [45:0] rest;
    int unsigned weight;
    int unsigned split_saturated;

    for (int unsigned hgops_left = 1; hgops_left <= HGOPS_MAX; hgops_left++) begin
      u_split.divide(58'(1) << 45, 12'(hgops_left));
      u_split.divide((58'(1) << 45) - 1, 12'(hgops_left));
      u_split.divide('0, 12'(hgops_left));
    end
    split_share(46'(1) << 45, LEVEL_WEIGHT_MAX, LEVEL_WEIGHT_MAX);
    split_share(46'(1) << 45, 1, 1);
    split_share((46'(1) << 45) - 1, LEVEL_WEIGHT_MAX, WEIGHT_SUM_MAX);
    split_share((46'(1) << 45) - 1, LEVEL_WEIGHT_MAX, LEVEL_WEIGHT_MAX + 1);

    for (int unsigned index = 0; index < SPLIT_COUNT; index++) begin
      rest = 46'(random_dividend($urandom_range(45, 1)));
      if (index % 2 == 0) begin
        u_split.divide(58'(rest), 12'($urandom_range(HGOPS_MAX, 1)));
      end else begin
        weight = $urandom_range(LEVEL_WEIGHT_MAX, 1);
        split_share(rest, weight, $urandom_range(WEIGHT_SUM_MAX, weight));
      end
    end
    split_saturated = u_split.saturated;

    for (int unsigned index = 0; index < RANDOM_COUNT; index++) begin
      u_split.divide(58'(random_dividend($urandom_range(SPLIT_DIVIDEND_W, 0))),
                     12'(random_divisor($urandom_range(SPLIT_DIVISOR_W, 0))));
    end

    u_split.report();
    errors += u_split.errors;
    if (split_saturated != 0) begin
      errors++;
      $error("split: %0d split operands give a quotient of 2^46 or more", split_saturated);
    end
  endtask

  // EXHAUSTIVE TEST
  task automatic run_exhaustive();
    for (int unsigned dividend = 0; dividend < 2 ** 14; dividend++) begin
      for (int unsigned divisor = 0; divisor < 2 ** 4; divisor++) begin
        u_narrow.divide(14'(dividend), 4'(divisor));
      end
    end
    for (int unsigned dividend = 0; dividend < 2 ** 10; dividend++) begin
      for (int unsigned divisor = 0; divisor < 2 ** 6; divisor++) begin
        u_wide_divisor.divide(10'(dividend), 6'(divisor));
      end
    end
    u_narrow.report();
    u_wide_divisor.report();
    errors += u_narrow.errors + u_wide_divisor.errors;
    if (u_narrow.checks != 2 ** 18 || u_wide_divisor.checks != 2 ** 16) begin
      errors++;
      $error("exhaustive: not every input was divided");
    end
  endtask

  // MAIN
  initial begin
    errors = 0;
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "";
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    case (test_name)
      "ratio": run_ratio();
      "split": run_split();
      "exhaustive": run_exhaustive();
      default: begin
        $error("unknown test '%s'", test_name);
        errors++;
      end
    endcase

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
