// REGISTER MAP
localparam int REG_ID = 'h0000;
localparam int REG_TIMESTAMP = 'h0008;
localparam int REG_IRQ_SUMMARY_LO = 'h0010;
localparam int REG_IRQ_SUMMARY_HI = 'h0014;
localparam int REG_GUARD_CYCLES = 'h0018;
localparam int REG_FB_TIMEOUT = 'h001C;
localparam int REG_MAD_MAX = 'h0020;
localparam int REG_VOD_MAX = 'h0024;
localparam int REG_P0_MAX = 'h0028;
localparam int REG_BLOCK_CAP = 'h002C;
localparam int REG_FALLBACK_QP = 'h0030;
localparam int REG_LOOP_CTRL = 'h0034;
localparam int REG_INITQP_THRESH = 'h0040;
localparam int REG_INITQP_QP = 'h0080;
localparam int REG_DEF_SIGMA = 'h00A0;
localparam int REG_CTX_DBG_ADDR = 'h0100;
localparam int REG_CTX_DBG_STATUS = 'h0104;
localparam int REG_CTX_DBG_DATA = 'h0120;

localparam int STREAM_BASE = 'h2000;
localparam int STREAM_STRIDE = 'h80;
localparam int OFFSET_CFG0 = 'h00;
localparam int OFFSET_CFG1 = 'h04;
localparam int OFFSET_BITS_PER_FRAME = 'h08;
localparam int OFFSET_BUF_SIZE = 'h0C;
localparam int OFFSET_BUF_INIT = 'h10;
localparam int OFFSET_BUF_HIGH = 'h14;
localparam int OFFSET_BUF_LOW = 'h18;
localparam int OFFSET_WEIGHTS_A = 'h1C;
localparam int OFFSET_WEIGHTS_B = 'h20;
localparam int OFFSET_CTRL = 'h40;
localparam int OFFSET_STATUS = 'h44;
localparam int OFFSET_JOB_FRAME = 'h48;
localparam int OFFSET_JOB_TIME = 'h4C;
localparam int OFFSET_FULLNESS = 'h50;
localparam int OFFSET_ERROR = 'h54;
localparam int OFFSET_ERROR_ENABLE = 'h58;
localparam int OFFSET_LEDGER_ALLOC = 'h60;
localparam int OFFSET_LEDGER_COMMITTED = 'h64;
localparam int OFFSET_LEDGER_OUTSTANDING = 'h68;
localparam int OFFSET_LEDGER_INFLIGHT = 'h6C;

localparam int CTRL_ENABLE = 1;
localparam int CTRL_FLUSH = 2;
localparam int CTRL_COMMIT = 4;

function automatic int stream_reg(int s, int offset);
  return STREAM_BASE + STREAM_STRIDE * s + offset;
endfunction

// DEFAULTS
task automatic defaults();
  for (int p = 0; p < NUM_PORTS; p++) begin
    port_spacing[p] = 48;
    port_phase[p] = 12 * p;
    port_burst[p] = 1;
    port_fb_offset[p] = 8 * 48;
    port_ready_percent[p] = 100;
    head_valid_cycle[p] = -1;
    latency_min[p] = 1 << 30;
  end
  for (int s = 0; s < NUM_STREAMS; s++) begin
    stream_port[s] = s % NUM_PORTS;
    stream_blocks[s] = 16;
    stream_width[s] = 4;
    stream_bar_rows[s] = 1;
    stream_pattern[s] = PATTERN_NATURAL;
    stream_fade_frames[s] = 4;
    stream_skip_from[s] = -1;
    stream_skip_to[s] = -1;
    stream_fb_bits[s] = -1;
    stream_plant[s] = PLANT_DRIFT;
  end
  void'($value$plusargs("watchdog=%d", watchdog_edges));
endtask

// APB ACCESS
task automatic apb_access(input bit write, input int addr, input int data, input int strb,
                          output apb_command command);
  int id;
  command = apb_post(write, addr, data, strb);
  id = command.id;
  wait (apb_completed > id);
endtask

// Queues an access and returns at once.
function automatic apb_command apb_post(bit write, int addr, int data, int strb);
  apb_command command;
  command = new();
  command.id = apb_issued++;
  command.write = write;
  command.addr = addr;
  command.data = data;
  command.strb = strb;
  apb_queue.push_back(command);
  return command;
endfunction

task automatic apb_write(input int addr, input int data, input int strb = 'hF);
  apb_command command;
  apb_access(1'b1, addr, data, strb, command);
endtask

task automatic apb_read(input int addr, output int data);
  apb_command command;
  apb_access(1'b0, addr, 0, 0, command);
  data = command.rdata;
endtask

task automatic apb_check(input int addr);
  int data;
  apb_read(addr, data);
endtask

// Gives up the access on the bus after a test has found that it never completes, so that the
// test can go on to its next case. No legal APB4 master does this.
function automatic void apb_abandon();
  if (apb_current == null) return;
  apb_current.aborted = 1'b1;
  apb_current = null;
  apb_access_phase = 1'b0;
  apb_completed++;
endfunction

// RESET
task automatic reset_assert();
  @(negedge clk);
  rst_n = 1'b0;
  @(negedge clk);
  @(negedge clk);
endtask

task automatic reset_release();
  @(negedge clk);
  rst_n = 1'b1;
  wait (!in_reset);
  @(negedge clk);
endtask

task automatic reset_block(int hold = 4);
  reset_assert();
  repeat (hold) @(negedge clk);
  reset_release();
endtask

// WAITS
task automatic wait_cycles(int count);
  repeat (count) @(negedge clk);
endtask

task automatic wait_until(longint target);
  while (in_reset || cycle < target) @(negedge clk);
endtask

function automatic bit queues_empty();
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (port_request[p] != null || port_feedback[p] != null) return 1'b0;
    if (directed_queue[p].size() > 0 || expect_queue[p].size() > 0) return 1'b0;
    if (feedback_queue[p].size() > 0 || extra_queue[p].size() > 0) return 1'b0;
    for (int k = 0; k < held_queue[p].size(); k++) begin
      if (held_queue[p][k].fb_release >= 0) return 1'b0;
    end
  end
  return !pipe_mrc_fe_valid && !fe_directed_pending && apb_queue.size() == 0 &&
         apb_current == null;
endfunction

// Waits until nothing is in flight and then 16 more cycles, well past the 8 cycles an error bit
// may take to show, so register reads see settled state.
task automatic wait_quiet();
  int calm;
  calm = 0;
  while (calm < 16) begin
    @(negedge clk);
    if (queues_empty()) calm++;
    else calm = 0;
  end
endtask

// GLOBAL SET-UP
task automatic set_guard(int value);
  apb_write(REG_GUARD_CYCLES, value);
  guard_cycles = value;
endtask

task automatic set_fb_timeout(int value);
  apb_write(REG_FB_TIMEOUT, value);
  fb_timeout_cycles = value;
endtask

// STREAM SET-UP
task automatic config_stream(int s, int port, int blocks, int bits_per_frame, int gop_log2 = 2,
                             int res_class = 0, int qp_min = 10, int qp_max = 51,
                             int buf_step = 2, int hgops = 4);
  int buf_size;
  buf_size = bits_per_frame * 8;
  stream_port[s] = port;
  stream_blocks[s] = blocks;
  apb_write(stream_reg(s, OFFSET_CFG0), port | (res_class << 2) | (gop_log2 << 4) | (qp_min << 8) |
                                 (qp_max << 16) | (buf_step << 24));
  apb_write(stream_reg(s, OFFSET_CFG1), blocks | (hgops << 24));
  apb_write(stream_reg(s, OFFSET_BITS_PER_FRAME), bits_per_frame);
  apb_write(stream_reg(s, OFFSET_BUF_SIZE), buf_size);
  apb_write(stream_reg(s, OFFSET_BUF_INIT), buf_size / 2);
  apb_write(stream_reg(s, OFFSET_BUF_HIGH), buf_size / 4 * 3);
  apb_write(stream_reg(s, OFFSET_BUF_LOW), buf_size / 4);
  apb_write(stream_reg(s, OFFSET_WEIGHTS_A), 32'h0C_10_14_20);
  apb_write(stream_reg(s, OFFSET_WEIGHTS_B), 32'h0000_080A);
  apb_write(stream_reg(s, OFFSET_ERROR_ENABLE), 32'h3FF);
endtask

task automatic start_stream(int s);
  apb_command command;
  apb_access(1'b1, stream_reg(s, OFFSET_CTRL), CTRL_ENABLE, 'hF, command);
  stream_active_cycle[s] = command.accept_cycle + 1 + guard_cycles;
  stream_frame[s] = 0;
  stream_next_block[s] = 0;
  stream_had_fe[s] = 1'b0;
  frame_fed[s].delete();
  frame_lost[s].delete();
endtask

task automatic wait_active(int first, int count);
  longint last;
  last = 0;
  for (int s = first; s < first + count; s++) begin
    if (stream_active_cycle[s] > last) last = stream_active_cycle[s];
  end
  wait_until(last);
endtask

// A per-test bitrate keeps the streams apart in QP without leaving the plant's range.
function automatic int default_rate(int s, int blocks);
  return blocks * (60 + 4 * (s % 16));
endfunction

task automatic setup_streams(int first, int count, int blocks, int frames_gop_log2 = 2);
  for (int s = first; s < first + count; s++) begin
    config_stream(s, s % NUM_PORTS, blocks, default_rate(s, blocks), frames_gop_log2);
  end
  for (int s = first; s < first + count; s++) start_stream(s);
  wait_active(first, count);
endtask

// TRAFFIC
task automatic start_traffic(int first, int count, int frames, int mode = FE_SYNC);
  for (int s = first; s < first + count; s++) begin
    stream_traffic[s] = 1'b1;
    stream_frames_left[s] = frames;
    stream_fe_wait[s] = 1'b0;
    if (stream_skip_from[s] == 0) stream_next_block[s] = stream_skip_to[s];
  end
  for (int p = 0; p < NUM_PORTS; p++) port_next_slot[p] = cycle + 4 + port_phase[p];
  fe_mode = mode;
endtask

function automatic bit traffic_done();
  for (int s = 0; s < NUM_STREAMS; s++) begin
    if (stream_traffic[s] && stream_frames_left[s] > 0) return 1'b0;
  end
  return 1'b1;
endfunction

task automatic run_traffic(int first, int count, int frames, int mode = FE_SYNC);
  start_traffic(first, count, frames, mode);
  while (!traffic_done()) @(negedge clk);
  fe_mode = FE_OFF;
endtask

// DIRECTED TRANSFERS
task automatic send_request(int port, int s, int frame, int block, longint at_cycle = -1,
                            int want_status = -1, int mad = -1, int vod = -1, int p0 = -1);
  block_item item;
  item = new();
  item.port = port;
  item.stream = s;
  item.frame = frame;
  item.block = block;
  make_stats(s, frame, block, item.mad, item.vod, item.p0);
  if (mad >= 0) item.mad = mad;
  if (vod >= 0) item.vod = vod;
  if (p0 >= 0) item.p0 = p0;
  item.at_cycle = at_cycle;
  item.want_status = want_status;
  directed_queue[port].push_back(item);
endtask

task automatic send_frame_end(logic [NUM_STREAMS-1:0] mask, longint at_cycle = -1);
  wait (!fe_directed_pending);
  fe_directed_mask = mask;
  fe_directed_at = at_cycle;
  fe_directed_pending = 1'b1;
  wait (!fe_directed_pending);
endtask

// Queues a directed frame end behind any that is pending and returns at once.
function automatic void post_frame_end(logic [NUM_STREAMS-1:0] mask, longint at_cycle);
  if (fe_directed_pending) begin
    fe_queue_at.push_back(at_cycle);
    fe_queue_mask.push_back(mask);
  end else begin
    fe_directed_mask = mask;
    fe_directed_at = at_cycle;
    fe_directed_pending = 1'b1;
  end
endfunction

task automatic send_extra_feedback(int port, int tag, int s, int frame, int block, int bits,
                                   longint due = -1);
  feedback_item fb;
  fb = new();
  fb.source = null;
  fb.tag = tag;
  fb.stream = s;
  fb.frame = frame;
  fb.block = block;
  fb.bits = bits;
  fb.due = due;
  extra_queue[port].push_back(fb);
endtask

function automatic block_item last_directed(int port);
  return directed_queue[port][directed_queue[port].size() - 1];
endfunction

// Marks the feedback of one block for dropping or holding. It applies to the first matching
// request accepted after the call.
function automatic void feedback_rule(int s, int frame, int block, int action);
  feedback_rule_t rule;
  rule.stream = s;
  rule.frame = frame;
  rule.block = block;
  rule.action = action;
  feedback_rules.push_back(rule);
endfunction

// Finds a block whose feedback has not been sent yet, wherever it waits.
function automatic block_item find_pending(int s, int frame, int block);
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int k = 0; k < held_queue[p].size(); k++) begin
      if (held_queue[p][k].stream == s && held_queue[p][k].frame == frame &&
          held_queue[p][k].block == block)
        return held_queue[p][k];
    end
    for (int k = 0; k < feedback_queue[p].size(); k++) begin
      if (feedback_queue[p][k].stream == s && feedback_queue[p][k].frame == frame &&
          feedback_queue[p][k].block == block && feedback_queue[p][k].fb_action == FB_HOLD)
        return feedback_queue[p][k];
    end
  end
  return null;
endfunction

// CHECKS AT QUIET POINTS
task automatic check_irq();
  irq_check_pending = 1'b1;
  wait (!irq_check_pending);
endtask

task automatic check_stream_registers(int s);
  apb_check(stream_reg(s, OFFSET_STATUS));
  apb_check(stream_reg(s, OFFSET_ERROR));
  apb_check(stream_reg(s, OFFSET_FULLNESS));
  apb_check(stream_reg(s, OFFSET_LEDGER_ALLOC));
  apb_check(stream_reg(s, OFFSET_LEDGER_COMMITTED));
  apb_check(stream_reg(s, OFFSET_LEDGER_OUTSTANDING));
  apb_check(stream_reg(s, OFFSET_LEDGER_INFLIGHT));
endtask

task automatic check_registers(int first, int count);
  wait_quiet();
  for (int s = first; s < first + count; s++) check_stream_registers(s);
  apb_check(REG_IRQ_SUMMARY_LO);
  apb_check(REG_IRQ_SUMMARY_HI);
  check_irq();
endtask

// SUMMARY
bit finished;

task automatic finish_test();
  int checker_failures;
  int model_faults;
  if (finished) return;
  finished = 1'b1;
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (expect_queue[p].size() > 0) begin
      note_mismatch($sformatf("port %0d: %0d responses never came", p, expect_queue[p].size()));
    end
  end
  checker_failures = int'(u_dut.u_top_checker.failures);
  model_faults = tb_model_faults();
  if (model_faults != 0) begin
    note_mismatch($sformatf("the model refused %0d calls (lines starting with mrcm error)",
                            model_faults));
  end
  $display("---- summary of %s ----", test_name);
  $display("cycles since last reset %0d, clock edges %0d, resets %0d", cycle, total_edges,
           resets_released);
  $display("requests %0d, responses checked %0d, feedback %0d (dropped %0d), frame ends %0d",
           requests_accepted, responses_checked, feedback_sent, feedback_dropped,
           frame_ends_sent);
  $display("status codes OK %0d, CLAMPED %0d, INACTIVE %0d, PORT %0d, FRAME %0d, NO_RECORD %0d",
           status_seen[0], status_seen[1], status_seen[2], status_seen[3], status_seen[4],
           status_seen[5]);
  $display("APB accesses %0d, register reads compared %0d, irq checks %0d", apb_completed,
           register_reads_compared, irq_checks);
  $display("not predicted by the model: PSLVERR %0d, mrc_host_irq %0d", apb_unpredicted,
           irq_unpredicted);
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (latency_count[p] == 0) continue;
    $display("port %0d latency min %0d mean %0.1f max %0d over %0d responses, stalled cycles %0d",
             p, latency_min[p], real'(latency_sum[p]) / latency_count[p], latency_max[p],
             latency_count[p], stall_cycles[p]);
  end
  if (twin_check) $display("twin QP compared on %0d served blocks, %0d more than 1 apart, %0d unknown",
                           twin_compared, twin_outside, twin_unknown);
  if (latency_check) $display("latency bound %0d checked, over the bound %0d", latency_limit,
                              latency_over);
  else $display("latency bound not checked");
  $display("mismatches %0d (model against test expectations %0d), checker failures %0d",
           mismatches, model_disagreements, checker_failures);
  if (mismatches == 0 && checker_failures == 0) begin
    $display("TEST PASSED");
  end else begin
    $display("TEST FAILED");
    $error("%s did not pass", test_name);
  end
  $finish;
endtask
