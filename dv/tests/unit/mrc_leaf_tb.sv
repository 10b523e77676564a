// Self-checking testbench of the FIFO, reset synchronizer and RAM wrappers.
`timescale 1ns / 1ps
module mrc_leaf_tb;

  localparam time CLOCK_PERIOD = 10ns;
  localparam int unsigned TRAFFIC_CYCLES = 20000;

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

  // MAIN
  initial begin
    errors = 0;
    fifo_active = 1'b0;
    ram_active = 1'b0;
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
