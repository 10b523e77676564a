// Self-checking testbench of the radix-4 square root against exact integer arithmetic.
`timescale 1ns / 1ps
module mrc_sqrt_tb;

  localparam time CLOCK_PERIOD = 10ns;
  localparam int unsigned EXHAUSTIVE_LIMIT = 1 << 18;
  localparam int unsigned RANDOM_COUNT = 200000;

  logic clk;
  logic rst_n;
  logic wide_in_valid;
  logic [31:0] wide_in_radicand;
  logic wide_out_valid;
  logic [15:0] wide_out_root;
  logic narrow_in_valid;
  logic [23:0] narrow_in_radicand;
  logic narrow_out_valid;
  logic [11:0] narrow_out_root;
  int unsigned errors;
  int unsigned checked;
  longint unsigned wide_expected[$];
  longint unsigned narrow_expected[$];

  mrc_sqrt #(
      .IN_W            (32),
      .DIGITS_PER_STAGE(2)
  ) u_wide (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (wide_in_valid),
      .in_radicand(wide_in_radicand),
      .out_valid  (wide_out_valid),
      .out_root   (wide_out_root)
  );

  mrc_sqrt #(
      .IN_W            (24),
      .DIGITS_PER_STAGE(3)
  ) u_narrow (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (narrow_in_valid),
      .in_radicand(narrow_in_radicand),
      .out_valid  (narrow_out_valid),
      .out_root   (narrow_out_root)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  function automatic longint unsigned exact_root(longint unsigned value);
    longint unsigned low;
    longint unsigned high;
    longint unsigned middle;
    low  = 0;
    high = 64'd1 << 17;
    while (high - low > 1) begin
      middle = (low + high) / 2;
      if (middle * middle <= value) low = middle;
      else high = middle;
    end
    return low;
  endfunction

  // CHECKERS
  // Each instance must return every result a fixed number of cycles after its input.
  longint unsigned cycle;
  longint unsigned input_cycle[$];

  always @(posedge clk) cycle <= rst_n ? cycle + 1 : 0;

  always @(negedge clk) begin
    if (rst_n && wide_out_valid) begin
      longint unsigned expected;
      expected = wide_expected.pop_front();
      checked++;
      if (cycle - input_cycle.pop_front() != longint'(u_wide.LATENCY)) begin
        errors++;
        $error("wide root out of its fixed latency");
      end
      if (wide_out_root != 16'(expected)) begin
        errors++;
        if (errors < 10) $error("wide root %0d, expected %0d", wide_out_root, expected);
      end
    end
    if (rst_n && narrow_out_valid) begin
      longint unsigned expected;
      expected = narrow_expected.pop_front();
      checked++;
      if (narrow_out_root != 12'(expected)) begin
        errors++;
        if (errors < 10) $error("narrow root %0d, expected %0d", narrow_out_root, expected);
      end
    end
  end

  task automatic apply(logic [31:0] wide_value, logic valid);
    wide_in_valid = valid;
    wide_in_radicand = wide_value;
    narrow_in_valid = valid;
    narrow_in_radicand = wide_value[23:0];
    if (valid) begin
      wide_expected.push_back(exact_root(longint'(wide_value)));
      input_cycle.push_back(cycle);
      narrow_expected.push_back(exact_root(longint'(wide_value[23:0])));
    end
    @(negedge clk);
  endtask

  initial begin
    longint unsigned value;
    errors = 0;
    checked = 0;
    rst_n = 1'b0;
    wide_in_valid = 1'b0;
    narrow_in_valid = 1'b0;
    wide_in_radicand = '0;
    narrow_in_radicand = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // exhaustive low range
    for (int unsigned value_low = 0; value_low < EXHAUSTIVE_LIMIT; value_low++) begin
      apply(32'(value_low), 1'b1);
    end

    // squares and their neighbours across the whole range
    for (longint unsigned root = 0; root < 65536; root += 1 + root / 64) begin
      value = root * root;
      apply(32'(value), 1'b1);
      if (value > 0) apply(32'(value - 1), 1'b1);
      if (value < 64'hFFFF_FFFF) apply(32'(value + 1), 1'b1);
    end
    apply(32'hFFFF_FFFF, 1'b1);
    apply(32'hFFFE_0001, 1'b1);
    apply(32'hFFFE_0000, 1'b1);

    // random, with idle cycles between some inputs
    for (int unsigned index = 0; index < RANDOM_COUNT; index++) begin
      apply($urandom(), 1'b1);
      if ($urandom_range(7) == 0) apply($urandom(), 1'b0);
    end

    apply('0, 1'b0);
    repeat (8) @(negedge clk);
    if (wide_expected.size() != 0 || narrow_expected.size() != 0) begin
      errors++;
      $error("results missing: %0d wide, %0d narrow", wide_expected.size(), narrow_expected.size());
    end

    $display("mrc_sqrt_tb: %0d results checked", checked);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
