// Self-checking testbench of the block QP pipeline against its golden model.
`timescale 1ns / 1ps
module mrc_blk_tb;

  import mrc_pkg::*;
  import mrc_blk_golden_pkg::*;

  localparam time CLOCK_PERIOD = 10ns;
  localparam int unsigned REQUESTS = 6000;
  localparam int unsigned STREAMS = MAX_STREAMS;
  localparam int unsigned RECORDS = 2 * MAX_STREAMS;
  localparam int unsigned ERR_STAGE = 6;

  typedef enum int unsigned {
    SCN_RANDOM,
    SCN_FLAT,
    SCN_ZERO_DIVISOR,
    SCN_CAP,
    SCN_BELOW_XI2,
    SCN_FIRST_CPREV,
    SCN_FIRST_EVEN,
    SCN_LAST_BLOCK,
    SCN_BLOCK_OVER,
    SCN_STAT_CLAMP,
    SCN_BUFFER_HIGH,
    SCN_BUFFER_LOW,
    SCN_NO_BITS,
    SCN_HUGE_FRAME,
    SCN_NO_RECORD,
    SCN_GATED,
    SCN_STALE_SUMS,
    SCN_NEXT_BLOCK,
    SCN_COUNT
  } scenario_e;

  typedef struct {
    longint unsigned issue_cycle;
    mrc_issue_t      issue;
    golden_result_t  expected;
    bit              read_seen;
    bit              write_seen;
  } flight_t;

  logic clk;
  logic rst_n;
  logic arb_blk_issue_valid;
  mrc_issue_t arb_blk_issue;
  logic [FBITS_W-1:0] ledger_blk_alloc_total;
  logic [1:0] ctx_phase;
  logic [WORD_W-1:0] ctx_blk_fparam;
  logic [WORD_W-1:0] ctx_blk_fsum;
  logic blk_ctx_rd_valid;
  logic [6:0] blk_ctx_rd_addr;
  logic blk_ctx_wr_valid;
  logic [6:0] blk_ctx_wr_addr;
  logic [WORD_W-1:0] blk_ctx_wr_data;
  mrc_gcfg_t regs_gcfg;
  logic blk_arb_rsp_valid;
  mrc_blk_rsp_t blk_arb_rsp;
  logic blk_arb_done_valid;
  logic [STREAM_W-1:0] blk_arb_done_stream;
  logic blk_ledger_wb_valid;
  mrc_wb_t blk_ledger_wb;
  mrc_err_vec_t blk_regs_err;

  mrc_blk u_dut (.*);

  // CLOCK, RESET, CYCLE COUNT
  longint unsigned cycle;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      ctx_phase <= PHASE_BLK_READ;
    end else begin
      cycle <= cycle + 1;
      ctx_phase <= ctx_phase + 2'd1;
    end
  end

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, message);
  endtask

  // CONTEXT MEMORY MODEL
  // Read data is valid only in the arrival cycle; other cycles carry noise.
  mrc_fparam_t fparam_mem[RECORDS];
  mrc_fsum_t fsum_mem[RECORDS];
  logic [CTX_READ_LATENCY:1] read_pipe_q;
  logic [6:0] read_addr_q;
  mrc_fparam_t read_fparam_q;
  mrc_fsum_t read_fsum_q;
  logic [WORD_W-1:0] noise_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pipe_q <= '0;
    end else begin
      read_pipe_q <= {read_pipe_q[CTX_READ_LATENCY-1:1], blk_ctx_rd_valid};
    end
  end

  always @(posedge clk) begin
    noise_q <= {8{$urandom()}};
    if (blk_ctx_rd_valid) read_addr_q <= blk_ctx_rd_addr;
    if (read_pipe_q[1]) begin
      read_fparam_q <= fparam_mem[read_addr_q];
      read_fsum_q   <= fsum_mem[read_addr_q];
    end
    if (blk_ctx_wr_valid) fsum_mem[blk_ctx_wr_addr] <= mrc_fsum_t'(blk_ctx_wr_data);
  end

  assign ctx_blk_fparam = read_pipe_q[CTX_READ_LATENCY] ? WORD_W'(read_fparam_q) : noise_q;
  assign ctx_blk_fsum   = read_pipe_q[CTX_READ_LATENCY] ? WORD_W'(read_fsum_q) : noise_q;

  // SCOREBOARD
  flight_t flights[$];
  longint unsigned stream_free_cycle[STREAMS];
  int unsigned scenario_count[SCN_COUNT];
  int unsigned served;
  int unsigned killed;
  int unsigned count_den_zero, count_num_zero, count_cap, count_no_bits, count_nm_zero;
  int unsigned count_below_xi2, count_block_over, count_block_last, count_first_cprev;
  int unsigned count_first_even, count_above_high, count_below_low, count_stat_clamped;
  int unsigned count_raw_clamped, count_no_record, count_gated, count_huge, count_inverted;

  function automatic logic [6:0] record_addr(mrc_issue_t issue);
    return {issue.req.stream, issue.req.frame[0]};
  endfunction

  always @(negedge clk) begin
    mrc_err_vec_t err_expected;
    bit rsp_expected;
    if (rst_n) begin
      err_expected = '0;
      rsp_expected = 0;

      // reads: one per request, in a read phase, within four cycles of issue
      if (blk_ctx_rd_valid) begin
        bit matched;
        matched = 0;
        if (ctx_phase != PHASE_BLK_READ) fail("context read outside the read phase");
        foreach (flights[i]) begin
          if (!flights[i].read_seen && !matched) begin
            matched = 1;
            flights[i].read_seen = 1;
            if (cycle > flights[i].issue_cycle + 3) fail("context read later than issue + 3");
            if (blk_ctx_rd_addr != record_addr(flights[i].issue)) fail("context read address");
          end
        end
        if (!matched) fail("context read without a request");
      end

      // sum write: served requests only, in a write phase, no later than the response
      if (blk_ctx_wr_valid) begin
        bit matched;
        matched = 0;
        if (ctx_phase != PHASE_BLK_WRITE) fail("context write outside the write phase");
        foreach (flights[i]) begin
          if (!matched && flights[i].expected.write && !flights[i].write_seen &&
              cycle > flights[i].issue_cycle + 3 && cycle <= flights[i].issue_cycle + BLK_LATENCY)
              begin
            matched = 1;
            flights[i].write_seen = 1;
            if (blk_ctx_wr_addr != record_addr(flights[i].issue)) fail("context write address");
            if (mrc_fsum_t'(blk_ctx_wr_data[$bits(
                    mrc_fsum_t
                )-1:0]) !== flights[i].expected.sum_word) begin
              fail($sformatf(
                   "sum word %h, expected %h",
                   blk_ctx_wr_data[$bits(
                       mrc_fsum_t
                   )-1:0],
                   flights[i].expected.sum_word
                   ));
            end
            if (blk_ctx_wr_data[WORD_W-1:$bits(mrc_fsum_t)] != '0) fail("sum word padding");
          end
        end
        if (!matched) fail("context write without a served request");
      end

      // error pulses
      foreach (flights[i]) begin
        if (flights[i].issue_cycle + ERR_STAGE == cycle) begin
          err_expected[ERR_STAT_CLAMPED][flights[i].issue.req.stream] =
              flights[i].expected.err_clamped;
          err_expected[ERR_NO_RECORD][flights[i].issue.req.stream] =
              flights[i].expected.err_no_record;
        end
      end
      if (blk_regs_err !== err_expected) fail("error pulses");

      // response, writeback and done, exactly BLK_LATENCY cycles after issue
      if (flights.size() > 0 && flights[0].issue_cycle + BLK_LATENCY == cycle) begin
        flight_t  flight;
        mrc_req_t req;
        flight = flights.pop_front();
        req = flight.issue.req;
        rsp_expected = 1;
        if (!blk_arb_rsp_valid || !blk_ledger_wb_valid || !blk_arb_done_valid) begin
          fail("response, writeback or done missing at issue + BLK_LATENCY");
        end else begin
          if (blk_arb_rsp.rsp.qp != QP_W'(flight.expected.qp)) begin
            fail($sformatf(
                 "stream %0d block %0d qp %0d, expected %0d from raw %0d",
                 req.stream,
                 req.block,
                 blk_arb_rsp.rsp.qp,
                 flight.expected.qp,
                 flight.expected.raw
                 ));
          end
          if (blk_arb_rsp.rsp.status != flight.expected.status) begin
            fail($sformatf(
                 "status %0d, expected %0d", blk_arb_rsp.rsp.status, flight.expected.status));
          end
          if (blk_arb_rsp.port != flight.issue.port || blk_arb_rsp.rsp.tag != flight.issue.tag ||
              blk_arb_rsp.rsp.stream != req.stream || blk_arb_rsp.rsp.frame != req.frame ||
              blk_arb_rsp.rsp.block != req.block) begin
            fail("response echo fields");
          end
          if (blk_ledger_wb.alloc != ALLOC_W'(flight.expected.alloc)) begin
            fail($sformatf(
                 "allocation %0d, expected %0d", blk_ledger_wb.alloc, flight.expected.alloc));
          end
          if (blk_ledger_wb.kill != flight.expected.kill || blk_ledger_wb.port != flight.issue.port ||
              blk_ledger_wb.tag != flight.issue.tag || blk_ledger_wb.stream != req.stream ||
              blk_ledger_wb.frame != req.frame || blk_ledger_wb.block != req.block) begin
            fail("writeback fields");
          end
          if (blk_arb_done_stream != req.stream) fail("done stream");
          if (!flight.read_seen) fail("request never read its record");
          if (flight.expected.write && !flight.write_seen) fail("sum word never written");
        end
      end
      if (!rsp_expected && (blk_arb_rsp_valid || blk_ledger_wb_valid || blk_arb_done_valid)) begin
        fail("unexpected response, writeback or done");
      end
    end
  end

  // STIMULUS
  function automatic logic [31:0] rand_range(longint low, longint high);
    return 32'(low + longint'({$urandom(), $urandom()} % (high - low + 1)));
  endfunction

  function automatic longint rand_signed(int bits);
    longint value;
    value = longint'({$urandom(), $urandom()}) & ((longint'(1) << bits) - 1);
    return value - (longint'(1) << (bits - 1));
  endfunction

  task automatic randomize_cfg();
    regs_gcfg = '0;
    regs_gcfg.mad_max = ($urandom_range(3) == 0) ? 16'(rand_range(0, 16'hFFFF)) : 16'hFFFF;
    regs_gcfg.vod_max = ($urandom_range(3) == 0) ? 24'(rand_range(0, 24'hFFFFFF)) : 24'hFFFFFF;
    regs_gcfg.p0_max = ($urandom_range(3) == 0) ? 8'(rand_range(0, 255)) : 8'hFF;
    regs_gcfg.block_cap = ($urandom_range(7) == 0) ? 8'(rand_range(0, 255)) : 8'(rand_range(1, 8));
    regs_gcfg.fallback_qp = 6'($urandom_range(63));
  endtask

  task automatic make_request(scenario_e scenario, int unsigned stream, output mrc_issue_t issue,
                              output longint alloc_total);
    mrc_fparam_t fparam;
    mrc_fsum_t fsum;
    logic [6:0] addr;
    longint inflight;
    longint n;

    issue = '0;
    issue.port = 2'($urandom_range(3));
    issue.tag = 12'($urandom());
    issue.gen = 3'($urandom());
    issue.gate = STATUS_OK;
    issue.req.stream = 6'(stream);
    issue.req.frame = 16'($urandom());
    addr = {6'(stream), issue.req.frame[0]};

    // record
    fparam = fparam_mem[addr];
    if (scenario != SCN_NEXT_BLOCK || !fparam.valid) begin
      fparam = '0;
      fparam.valid = 1'b1;
      fparam.frame = issue.req.frame;
      case ($urandom_range(
          3
      ))
        0: fparam.target = 32'(rand_signed(32));
        1: fparam.target = rand_range(0, 2000);
        default: fparam.target = rand_range(1000, 50000000);
      endcase
      fparam.frame_qp = 6'($urandom_range(51));
      fparam.qp_min   = 6'($urandom_range(20));
      fparam.qp_max   = 6'($urandom_range(30, 51));
      if ($urandom_range(15) == 0) begin
        fparam.qp_min = 6'($urandom_range(63));
        fparam.qp_max = 6'($urandom_range(63));
      end
      case ($urandom_range(
          3
      ))
        0: n = rand_range(1, 4);
        1: n = rand_range(1, 400);
        2: n = 138240;
        default: n = rand_range(1, 138240);
      endcase
      fparam.blocks = 18'(n);
      fparam.level = 3'($urandom_range(4));
      fparam.model.sigma = ($urandom_range(1) == 0) ? 16'h1000 : 16'($urandom());
      fparam.model.xi2 = ($urandom_range(1) == 0) ? 24'(rand_signed(12)) : 24'(rand_signed(24));
      fparam.model.log2_xi1 = ($urandom_range(1) == 0) ? 20'(rand_range(0, 20'h0FFFF)) :
          20'(rand_signed(20));
      fparam.cprev_valid = 1'($urandom());
      fparam.cprev = ($urandom_range(3) == 0) ? '0 : 18'($urandom());
      fparam.buf_high = 32'(rand_signed(32));
      fparam.buf_low = 32'(rand_signed(32));
      fparam.buf_step = 4'($urandom());
    end else begin
      issue.req.frame = fparam.frame;
    end

    // running sums
    fsum = fsum_mem[addr];
    if (scenario == SCN_NEXT_BLOCK && fsum.valid && fsum.frame == fparam.frame) begin
      issue.req.block = fsum.count;
    end else begin
      fsum = '0;
      fsum.valid = 1'b1;
      fsum.frame = fparam.frame;
      fsum.alloc = ($urandom_range(1) == 0) ? rand_range(0, 100000) : $urandom();
      fsum.sum_c = ($urandom_range(3) == 0) ? '0 : {4'($urandom()), $urandom()};
      if ($urandom_range(1) == 0) fsum.sum_c = SUMC_W'($urandom_range(100000));
      fsum.sum_mad = {2'($urandom()), $urandom()};
      fsum.sum_vod = {10'($urandom()), $urandom()};
      fsum.sum_p0 = 26'($urandom());
      fsum.sum_qp = 24'($urandom());
      fsum.count = 18'($urandom());
      issue.req.block = 18'(rand_range(0, fparam.blocks == 0 ? 0 : fparam.blocks - 1));
    end

    // statistics
    issue.req.mad = 16'($urandom());
    issue.req.vod = ($urandom_range(1) == 0) ? 24'($urandom()) : 24'($urandom_range(4096));
    issue.req.p0 = 8'($urandom());

    // ledger sample
    issue.sample.correction = ($urandom_range(3) != 0) ? 32'(rand_signed(16)) :
        32'(rand_signed(32));
    issue.sample.fullness = 32'(rand_signed(32));
    issue.sample.fb_alloc_total = $urandom();
    inflight = ($urandom_range(1) == 0) ? rand_range(0, 100000) : $urandom();

    // scenario
    case (scenario)
      SCN_FLAT: begin
        issue.req.mad = '0;
        issue.req.vod = '0;
      end
      SCN_ZERO_DIVISOR: begin
        issue.req.mad = '0;
        issue.req.vod = '0;
        fsum.sum_c = '0;
        if (fparam.blocks > 2) issue.req.block = 18'(rand_range(1, fparam.blocks - 1));
        if ($urandom_range(1) == 0) begin
          issue.req.block = '0;
          fparam.cprev_valid = 1'b1;
          fparam.cprev = '0;
        end
      end
      SCN_CAP: begin
        regs_gcfg.block_cap = 8'(rand_range(1, 4));
        fparam.blocks = 18'(rand_range(100, 138240));
        issue.req.block = 18'(rand_range(1, 50));
        fsum.sum_c = SUMC_W'(rand_range(0, 5000));
        issue.req.mad = 16'hFFFF;
        issue.req.vod = 24'hFFFFFF;
        fparam.target = rand_range(100000, 2000000000);
      end
      SCN_BELOW_XI2: begin
        fparam.model.xi2 = 24'(rand_range(1000000, 8388607));
      end
      SCN_FIRST_CPREV: begin
        issue.req.block = '0;
        fparam.cprev_valid = 1'b1;
      end
      SCN_FIRST_EVEN: begin
        issue.req.block = '0;
        fparam.cprev_valid = 1'b0;
      end
      SCN_LAST_BLOCK: begin
        issue.req.block = fparam.blocks - 18'd1;
      end
      SCN_BLOCK_OVER: begin
        issue.req.block = 18'(rand_range(fparam.blocks, 18'h3FFFF));
      end
      SCN_STAT_CLAMP: begin
        regs_gcfg.mad_max = 16'(rand_range(0, 2000));
        regs_gcfg.vod_max = 24'(rand_range(0, 20000));
        regs_gcfg.p0_max  = 8'(rand_range(0, 100));
      end
      SCN_BUFFER_HIGH: begin
        fparam.buf_high = issue.sample.fullness - 32'(rand_range(1, 1000000));
        inflight = rand_range(0, 1000);
      end
      SCN_BUFFER_LOW: begin
        fparam.buf_high = 32'h7FFFFFFF;
        fparam.buf_low = 32'h7FFFFFFF;
        issue.sample.fullness = 32'(rand_signed(24));
        inflight = rand_range(0, 1000);
      end
      SCN_NO_BITS: begin
        fparam.target = rand_range(0, 1000);
        issue.sample.correction = rand_range(0, 5000);
      end
      SCN_HUGE_FRAME: begin
        fparam.blocks   = 18'd138240;
        issue.req.block = 18'(rand_range(0, 138239));
      end
      SCN_NO_RECORD: begin
        if ($urandom_range(1) == 0) fparam.valid = 1'b0;
        else fparam.frame = fparam.frame ^ 16'(rand_range(1, 16'hFFFF));
      end
      SCN_GATED: begin
        issue.gate = mrc_status_e'($urandom_range(STATUS_INACTIVE, STATUS_STREAM));
        if (issue.gate == STATUS_NO_RECORD) issue.gate = STATUS_FRAME;
      end
      SCN_STALE_SUMS: begin
        if ($urandom_range(1) == 0) fsum.valid = 1'b0;
        else fsum.frame = fsum.frame ^ 16'(rand_range(1, 16'hFFFF));
      end
      default: begin
      end
    endcase

    fparam_mem[addr] = fparam;
    fsum_mem[addr] = fsum;
    alloc_total = longint'(issue.sample.fb_alloc_total) + inflight;
  endtask

  task automatic count_conditions(golden_result_t expected, mrc_issue_t issue, mrc_fparam_t fparam);
    if (expected.kill) begin
      killed++;
      if (issue.gate != STATUS_OK) count_gated++;
      else count_no_record++;
      return;
    end
    served++;
    count_den_zero += expected.den_zero;
    count_num_zero += expected.num_zero;
    count_cap += expected.cap_applied;
    count_no_bits += expected.bits_nonpositive;
    count_nm_zero += expected.nm_zero;
    count_below_xi2 += expected.below_xi2;
    count_block_over += expected.block_over;
    count_block_last += expected.block_last;
    count_first_cprev += expected.first_cprev;
    count_first_even += expected.first_even;
    count_above_high += expected.above_high;
    count_below_low += expected.below_low;
    count_stat_clamped += expected.stat_clamped;
    count_raw_clamped += expected.raw_clamped;
    count_huge += fparam.blocks == 18'd138240;
    count_inverted += !expected.nm_zero && !expected.below_xi2;
  endtask

  task automatic require_count(string name, int unsigned count);
    $display("  %s: %0d", name, count);
    if (count == 0) fail($sformatf("condition never reached: %s", name));
  endtask

  initial begin
    mrc_issue_t issue;
    longint alloc_total;
    golden_result_t expected;
    golden_cfg_t cfg;
    scenario_e scenario;
    int unsigned stream;
    int unsigned gap;

    errors = 0;
    rst_n = 1'b0;
    arb_blk_issue_valid = 1'b0;
    arb_blk_issue = '0;
    ledger_blk_alloc_total = '0;
    randomize_cfg();
    foreach (fparam_mem[i]) begin
      fparam_mem[i] = '0;
      fsum_mem[i]   = '0;
    end
    foreach (stream_free_cycle[i]) stream_free_cycle[i] = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    for (int unsigned request = 0; request < REQUESTS; request++) begin
      // issues four cycles apart or more, most often exactly four
      gap = ($urandom_range(1) == 0) ? ISSUE_INTERVAL : $urandom_range(ISSUE_INTERVAL, 12);
      repeat (gap - 2) begin
        @(negedge clk);
        arb_blk_issue = mrc_issue_t'({($bits(mrc_issue_t) + 31) / 32{$urandom()}});
        ledger_blk_alloc_total = $urandom();
        if ($urandom_range(7) == 0) randomize_cfg();
      end
      @(negedge clk);

      // a stream issues again only after its previous request is done
      do begin
        stream = $urandom_range(STREAMS - 1);
      end while (stream_free_cycle[stream] > cycle);
      scenario = scenario_e'($urandom_range(SCN_COUNT - 1));
      if ($urandom_range(2) == 0) scenario = SCN_NEXT_BLOCK;
      scenario_count[scenario]++;
      make_request(scenario, stream, issue, alloc_total);
      cfg.mad_max = regs_gcfg.mad_max;
      cfg.vod_max = regs_gcfg.vod_max;
      cfg.p0_max = regs_gcfg.p0_max;
      cfg.block_cap = regs_gcfg.block_cap;
      cfg.fallback_qp = regs_gcfg.fallback_qp;
      expected = block_qp(issue, cfg, fparam_mem[record_addr(issue)], fsum_mem[record_addr(issue)],
                          alloc_total);
      count_conditions(expected, issue, fparam_mem[record_addr(issue)]);
      flights.push_back('{issue_cycle: cycle, issue: issue, expected: expected, read_seen: 0,
                        write_seen: 0});
      stream_free_cycle[stream] = cycle + BLK_LATENCY + 1;

      arb_blk_issue_valid = 1'b1;
      arb_blk_issue = issue;
      @(negedge clk);
      arb_blk_issue_valid = 1'b0;
      arb_blk_issue = mrc_issue_t'({($bits(mrc_issue_t) + 31) / 32{$urandom()}});
      ledger_blk_alloc_total = FBITS_W'(alloc_total);
      if ($urandom_range(7) == 0) randomize_cfg();
    end

    repeat (BLK_LATENCY + 4) @(negedge clk);
    if (flights.size() != 0) fail("requests left without a response");

    $display("mrc_blk_tb: %0d requests, %0d served, %0d killed", REQUESTS, served, killed);
    require_count("zero divisor", count_den_zero);
    require_count("zero numerator", count_num_zero);
    require_count("block cap applied", count_cap);
    require_count("R <= 0", count_no_bits);
    require_count("NM = 0", count_nm_zero);
    require_count("B << 4 <= xi2", count_below_xi2);
    require_count("v >= N", count_block_over);
    require_count("v = N - 1", count_block_last);
    require_count("v = 0 with cprev", count_first_cprev);
    require_count("v = 0 without cprev", count_first_even);
    require_count("PF > buf_high", count_above_high);
    require_count("PF < buf_low", count_below_low);
    require_count("statistic clamped", count_stat_clamped);
    require_count("model inverted", count_inverted);
    require_count("raw QP outside 0 to 63", count_raw_clamped);
    require_count("N = 138,240", count_huge);
    require_count("gated", count_gated);
    require_count("no record", count_no_record);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #(CLOCK_PERIOD * (REQUESTS * 16 + 1000));
    $error("TEST FAILED: watchdog");
    $finish;
  end

endmodule
