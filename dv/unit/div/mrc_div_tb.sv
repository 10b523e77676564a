// Self-checking testbench of the radix-4 mantissa divider against exact integer division.
`timescale 1ns / 1ps
module mrc_div_tb;

  import mrc_pkg::*;

  localparam time CLOCK_PERIOD = 10ns;
  localparam int unsigned RANDOM_COUNT = 300000;
  localparam int unsigned MANT_MIN = 1 << (MANT_W - 1);
  localparam int unsigned MANT_MAX = (1 << MANT_W) - 1;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic [MANT_W-1:0] in_dividend;
  logic [MANT_W-1:0] in_divisor;
  logic out_valid;
  logic [RATIO_W-1:0] out_quotient;
  int unsigned errors;
  int unsigned checked;
  longint unsigned cycle;
  longint unsigned expected_queue[$];
  longint unsigned input_cycle[$];

  mrc_div u_dut (.*);

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  always @(posedge clk) cycle <= rst_n ? cycle + 1 : 0;

  always @(negedge clk) begin
    if (rst_n && out_valid) begin
      longint unsigned expected;
      expected = expected_queue.pop_front();
      checked++;
      if (cycle - input_cycle.pop_front() != longint'(u_dut.LATENCY)) begin
        errors++;
        $error("quotient out of its fixed latency");
      end
      if (out_quotient != RATIO_W'(expected)) begin
        errors++;
        if (errors < 10) $error("quotient %0d, expected %0d", out_quotient, expected);
      end
    end
  end

  task automatic apply(int unsigned dividend, int unsigned divisor, logic valid);
    in_valid = valid;
    in_dividend = MANT_W'(dividend);
    in_divisor = MANT_W'(divisor);
    if (valid) begin
      expected_queue.push_back(longint'(dividend) * 4096 / longint'(divisor));
      input_cycle.push_back(cycle);
    end
    @(negedge clk);
  endtask

  initial begin
    int unsigned edges[];
    edges = '{
        MANT_MIN,
        MANT_MIN + 1,
        MANT_MIN + 2,
        40000,
        49151,
        49152,
        49153,
        MANT_MAX - 1,
        MANT_MAX
    };
    errors = 0;
    checked = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_dividend = '0;
    in_divisor = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // edge operands against each other
    foreach (edges[i]) begin
      foreach (edges[j]) apply(edges[i], edges[j], 1'b1);
    end

    // equal and adjacent operands over the whole range
    for (int unsigned value = MANT_MIN; value <= MANT_MAX; value++) begin
      apply(value, value, 1'b1);
      if (value < MANT_MAX) apply(value, value + 1, 1'b1);
      if (value > MANT_MIN) apply(value, value - 1, 1'b1);
    end

    // random, with idle cycles between some inputs
    for (int unsigned index = 0; index < RANDOM_COUNT; index++) begin
      apply($urandom_range(MANT_MAX, MANT_MIN), $urandom_range(MANT_MAX, MANT_MIN), 1'b1);
      if ($urandom_range(7) == 0) apply($urandom_range(MANT_MAX, MANT_MIN), MANT_MIN, 1'b0);
    end

    apply(MANT_MIN, MANT_MIN, 1'b0);
    repeat (8) @(negedge clk);
    if (expected_queue.size() != 0) begin
      errors++;
      $error("%0d quotients missing", expected_queue.size());
    end

    $display("mrc_div_tb: %0d quotients checked", checked);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
