// Self-checking testbench of the FIFO, reset synchronizer, RAM wrappers and count divider.
`timescale 1ns / 1ps
module mrc_leaf_tb;

  localparam time CLOCK_PERIOD = 10ns;
  localparam int unsigned TRAFFIC_CYCLES = 20000;
  localparam int unsigned DIVIDEND_W = 30;
  localparam int unsigned DIVISOR_W = 5;
  localparam int unsigned DIVIDE_LATENCY = 3;
  localparam int unsigned DIVIDE_EDGE_VALUES = 128;
  localparam int unsigned DIVIDE_RANDOM = 30000;

  logic clk;
  logic rst_n;
  logic fifo_active;
  logic ram_active;
  logic sync_rst_n;
  string test_name;
  int unsigned errors;

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // FIFOS
  mrc_fifo_harness #(
      .WIDTH(8),
      .DEPTH(2)
  ) u_fifo_2x8 (
      .clk   (clk),
      .rst_n (rst_n),
      .active(fifo_active)
  );

  mrc_fifo_harness #(
      .WIDTH(1),
      .DEPTH(3)
  ) u_fifo_3x1 (
      .clk   (clk),
      .rst_n (rst_n),
      .active(fifo_active)
  );

  mrc_fifo_harness #(
      .WIDTH(37),
      .DEPTH(5)
  ) u_fifo_5x37 (
      .clk   (clk),
      .rst_n (rst_n),
      .active(fifo_active)
  );

  mrc_fifo_harness #(
      .WIDTH(88),
      .DEPTH(8)
  ) u_fifo_8x88 (
      .clk   (clk),
      .rst_n (rst_n),
      .active(fifo_active)
  );

  // RAMS
  mrc_ram_harness #(
      .DEPTH(128),
      .WIDTH(256),
      .MACRO("fakeram7_64x256"),
      .LABEL("ram_sp 128x256")
  ) u_ram_128x256 (
      .clk   (clk),
      .active(ram_active)
  );

  mrc_ram_harness #(
      .DEPTH(512),
      .WIDTH(256),
      .MACRO("fakeram7_256x256"),
      .LABEL("ram_sp 512x256")
  ) u_ram_512x256 (
      .clk   (clk),
      .active(ram_active)
  );

  mrc_ram_harness #(
      .DEPTH(320),
      .WIDTH(200),
      .MACRO("fakeram7_256x256"),
      .LABEL("ram_sp 320x200")
  ) u_ram_320x200 (
      .clk   (clk),
      .active(ram_active)
  );

  mrc_ram_harness #(
      .DEPTH(5120),
      .WIDTH(78),
      .MACRO("fakeram7_2048x39"),
      .LABEL("ram_sp 5120x78")
  ) u_ram_5120x78 (
      .clk   (clk),
      .active(ram_active)
  );

  mrc_ram_harness #(
      .DEPTH(48),
      .WIDTH(85),
      .MACRO("flops"),
      .LABEL("ram_sp 48x85 flops")
  ) u_ram_48x85 (
      .clk   (clk),
      .active(ram_active)
  );

  mrc_ram_harness #(
      .DEPTH(384),
      .WIDTH(64),
      .TWO_PORT(1'b1),
      .LABEL("ram_1r1w 384x64")
  ) u_ram_384x64 (
      .clk   (clk),
      .active(ram_active)
  );

  mrc_ram_harness #(
      .DEPTH(100),
      .WIDTH(70),
      .TWO_PORT(1'b1),
      .LABEL("ram_1r1w 100x70")
  ) u_ram_100x70 (
      .clk   (clk),
      .active(ram_active)
  );

  // RESET SYNCHRONIZER
  mrc_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_async_n(rst_n),
      .rst_sync_n (sync_rst_n)
  );

  // COUNT DIVIDER
  logic divide_start;
  logic [DIVIDEND_W-1:0] divide_dividend;
  logic [DIVISOR_W-1:0] divide_divisor;
  logic divide_busy;
  logic [DIVIDEND_W-1:0] divide_quotient;

  mrc_div_count #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (DIVISOR_W)
  ) u_div_count (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (divide_start),
      .start_dividend(divide_dividend),
      .start_divisor (divide_divisor),
      .busy          (divide_busy),
      .quotient      (divide_quotient)
  );

  // Results are checked at the falling edge against integer division. Each
  // start's quotient is due DIVIDE_LATENCY rising edges after the start is
  // sampled, and a quotient must hold until the next one is due.
  bit divide_due[DIVIDE_LATENCY+1];
  logic [DIVIDEND_W-1:0] divide_expected[DIVIDE_LATENCY+1];
  bit divide_active;
  bit divide_result_seen;
  logic [DIVIDEND_W-1:0] divide_quotient_last;
  int unsigned divide_checks;
  int unsigned divide_hold_checks;
  int unsigned divide_errors;

  function automatic logic [DIVIDEND_W-1:0] divide_reference(input longint unsigned dividend,
                                                             input longint unsigned divisor);
    if (divisor == 0) begin
      return '1;
    end
    return DIVIDEND_W'(dividend / divisor);
  endfunction

  always @(negedge clk) begin
    if (divide_due[DIVIDE_LATENCY]) begin
      divide_checks++;
      if (divide_quotient !== divide_expected[DIVIDE_LATENCY]) begin
        divide_errors++;
        $error("div_count: quotient %0d, expected %0d", divide_quotient,
               divide_expected[DIVIDE_LATENCY]);
      end
      divide_result_seen = 1'b1;
    end else if (divide_result_seen) begin
      divide_hold_checks++;
      if (divide_quotient !== divide_quotient_last) begin
        divide_errors++;
        $error("div_count: quotient changed to %0d with no result due", divide_quotient);
      end
    end
    if (divide_active && divide_busy !== (divide_due[1] || divide_due[2])) begin
      divide_errors++;
      $error("div_count: busy %b with starts in flight %b %b", divide_busy, divide_due[1],
             divide_due[2]);
    end
    divide_quotient_last = divide_quotient;

    for (int unsigned stage = DIVIDE_LATENCY; stage > 1; stage--) begin
      divide_due[stage]      = divide_due[stage-1];
      divide_expected[stage] = divide_expected[stage-1];
    end
    divide_due[1]      = divide_active && (divide_start === 1'b1);
    divide_expected[1] = divide_reference(longint'(divide_dividend), longint'(divide_divisor));
  end

  task automatic divide_issue(input longint unsigned dividend, input int unsigned divisor,
                              input int unsigned gap);
    divide_start    = 1'b1;
    divide_dividend = DIVIDEND_W'(dividend);
    divide_divisor  = DIVISOR_W'(divisor);
    @(posedge clk);
    #1;
    divide_start = 1'b0;
    repeat (gap) begin
      @(posedge clk);
      #1;
    end
  endtask

  // CHECKS
  task automatic expect_true(input bit condition, input string message);
    if (!condition) begin
      $error("%s", message);
      errors++;
    end
  endtask

  task automatic apply_reset(input int unsigned cycles);
    #(CLOCK_PERIOD / 3);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #(CLOCK_PERIOD / 4);
    rst_n = 1'b1;
  endtask

  task automatic check_fifo(input string label, input int unsigned pushes, input int unsigned pops,
                            input int unsigned full_cycles, input int unsigned harness_errors);
    $display("%s: %0d pushes, %0d pops, %0d full cycles", label, pushes, pops, full_cycles);
    errors += harness_errors;
    expect_true(pushes > TRAFFIC_CYCLES / 10, {label, ": too few pushes"});
    expect_true(pops > TRAFFIC_CYCLES / 10, {label, ": too few pops"});
    expect_true(full_cycles > 100, {label, ": never full for long"});
  endtask

  task automatic check_ram(input string label, input int unsigned reads,
                           input int unsigned checked_reads, input int unsigned writes,
                           input int unsigned harness_errors);
    $display("%s: %0d writes, %0d reads, %0d checked", label, writes, reads, checked_reads);
    errors += harness_errors;
    expect_true(checked_reads > TRAFFIC_CYCLES / 10, {label, ": too few checked reads"});
    expect_true(writes > TRAFFIC_CYCLES / 10, {label, ": too few writes"});
  endtask

  // FIFO TEST
  // Traffic runs through two resets, one of them in mid-traffic.
  task automatic run_fifo();
    fifo_active = 1'b1;
    repeat (TRAFFIC_CYCLES / 2) @(posedge clk);
    apply_reset(3);
    repeat (TRAFFIC_CYCLES / 2) @(posedge clk);
    fifo_active = 1'b0;
    repeat (20) @(posedge clk);
    check_fifo("fifo 2x8", u_fifo_2x8.pushes, u_fifo_2x8.pops, u_fifo_2x8.full_cycles,
               u_fifo_2x8.errors);
    check_fifo("fifo 3x1", u_fifo_3x1.pushes, u_fifo_3x1.pops, u_fifo_3x1.full_cycles,
               u_fifo_3x1.errors);
    check_fifo("fifo 5x37", u_fifo_5x37.pushes, u_fifo_5x37.pops, u_fifo_5x37.full_cycles,
               u_fifo_5x37.errors);
    check_fifo("fifo 8x88", u_fifo_8x88.pushes, u_fifo_8x88.pops, u_fifo_8x88.full_cycles,
               u_fifo_8x88.errors);
  endtask

  // RAM TEST
  task automatic run_ram();
    ram_active = 1'b1;
    repeat (TRAFFIC_CYCLES) @(posedge clk);
    ram_active = 1'b0;
    repeat (5) @(posedge clk);
    check_ram("ram_sp 128x256", u_ram_128x256.reads, u_ram_128x256.checked_reads,
              u_ram_128x256.writes, u_ram_128x256.errors);
    check_ram("ram_sp 512x256", u_ram_512x256.reads, u_ram_512x256.checked_reads,
              u_ram_512x256.writes, u_ram_512x256.errors);
    check_ram("ram_sp 320x200", u_ram_320x200.reads, u_ram_320x200.checked_reads,
              u_ram_320x200.writes, u_ram_320x200.errors);
    check_ram("ram_sp 5120x78", u_ram_5120x78.reads, u_ram_5120x78.checked_reads,
              u_ram_5120x78.writes, u_ram_5120x78.errors);
    check_ram("ram_sp 48x85 flops", u_ram_48x85.reads, u_ram_48x85.checked_reads,
              u_ram_48x85.writes, u_ram_48x85.errors);
    check_ram("ram_1r1w 384x64", u_ram_384x64.reads, u_ram_384x64.checked_reads,
              u_ram_384x64.writes, u_ram_384x64.errors);
    check_ram("ram_1r1w 100x70", u_ram_100x70.reads, u_ram_100x70.checked_reads,
              u_ram_100x70.writes, u_ram_100x70.errors);
  endtask

  // RESET SYNCHRONIZER TEST
  // Assertion is immediate, release takes exactly two rising edges.
  task automatic run_reset_sync();
    for (int trial = 0; trial < 20; trial++) begin
      repeat (1 + $urandom % 5) @(posedge clk);
      repeat (1 + $urandom % 8) #1ns;
      rst_n = 1'b0;
      #0.1ns;
      expect_true(sync_rst_n === 1'b0, "reset_sync: assertion did not pass through at once");
      repeat (1 + $urandom % 3) @(posedge clk);
      repeat (1 + $urandom % 8) #1ns;
      rst_n = 1'b1;
      @(posedge clk);
      #1;
      expect_true(sync_rst_n === 1'b0, "reset_sync: released after one edge");
      @(posedge clk);
      #1;
      expect_true(sync_rst_n === 1'b1, "reset_sync: not released after two edges");
    end
  endtask

  // COUNT DIVIDER TEST
  // Every divisor takes its smallest and largest dividends and the dividends
  // on either side of large multiples, where the reciprocal's error is
  // largest, then random pairs arrive back to back or with gaps.
  task automatic run_div_count();
    longint unsigned top;
    longint unsigned multiple;
    int unsigned planned;
    top = longint'(1) << DIVIDEND_W;
    planned = 0;
    @(posedge clk);
    #1;
    divide_active = 1'b1;
    for (int unsigned divisor = 0; divisor < 2 ** DIVISOR_W; divisor++) begin
      for (int unsigned index = 0; index < DIVIDE_EDGE_VALUES; index++) begin
        divide_issue(index, divisor, 0);
        divide_issue(top - 1 - index, divisor, 0);
        planned += 2;
        if (divisor != 0) begin
          multiple = (((top - 1) / divisor) - index) * divisor;
          divide_issue(multiple + divisor - 1, divisor, 0);
          divide_issue(multiple, divisor, index % 3);
          planned += 2;
        end
      end
    end
    for (int unsigned trial = 0; trial < DIVIDE_RANDOM; trial++) begin
      divide_issue({$urandom, $urandom} % top, $urandom % (2 ** DIVISOR_W),
                   ($urandom % 4 == 0) ? $urandom % 4 : 0);
      planned++;
    end
    repeat (DIVIDE_LATENCY + 2) @(posedge clk);
    $display("div_count: %0d quotients and %0d held quotients checked", divide_checks,
             divide_hold_checks);
    errors += divide_errors;
    expect_true(divide_checks == planned, "div_count: a start gave no result");
    expect_true(divide_hold_checks > 1000, "div_count: too few held quotients checked");
  endtask

  // MAIN
  initial begin
    errors = 0;
    fifo_active = 1'b0;
    ram_active = 1'b0;
    divide_start = 1'b0;
    divide_dividend = '0;
    divide_divisor = '0;
    divide_checks = 0;
    divide_hold_checks = 0;
    divide_errors = 0;
    divide_active = 1'b0;
    divide_result_seen = 1'b0;
    rst_n = 1'b1;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "";
    end
    apply_reset(4);
    repeat (2) @(posedge clk);

    case (test_name)
      "fifo": run_fifo();
      "ram": run_ram();
      "reset_sync": run_reset_sync();
      "div_count": run_div_count();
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

  // WATCHDOG
  initial begin
    #(CLOCK_PERIOD * (4 * TRAFFIC_CYCLES));
    $error("watchdog: no end after %0d cycles", 4 * TRAFFIC_CYCLES);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
