// SHARED CHECKS
localparam int STREAM_DISABLED = 0;  // STATUS state field
localparam int STREAM_FLUSHING = 3;

// Waits until every request of stream s, directed or scheduled, has been answered.
task automatic wait_answered(int s);
  bit busy;
  do begin
    @(negedge clk);
    busy = stream_outstanding[s] != 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < directed_queue[p].size(); k++) begin
        if (directed_queue[p][k].stream == s) busy = 1'b1;
      end
    end
  end while (busy);
endtask

// Reads STATUS and checks the state field against the test's own expectation, besides the model.
task automatic expect_state(int s, int state, string what);
  int data;
  apb_read(stream_reg(s, OFFSET_STATUS), data);
  if (data[1:0] != 2'(state)) begin
    note_mismatch($sformatf("stream %0d %s: state %0d, expected %0d", s, what, data[1:0], state));
  end
endtask

task automatic expect_error_bit(int s, int bit_index, bit want, string what);
  int data;
  apb_read(stream_reg(s, OFFSET_ERROR), data);
  if (data[bit_index] != want) begin
    note_mismatch($sformatf("stream %0d %s: ERROR 0x%03h, bit %0d expected %0d", s, what, data,
                            bit_index, want));
  end
endtask

// The job of each stream's last frame end has finished by the guard after it, in the frame it
// names, and JOB_TIME lies after the frame end.
task automatic check_last_jobs(int first, int count);
  longint last;
  int job_frame;
  int job_time;
  last = 0;
  for (int s = first; s < first + count; s++) begin
    if (stream_last_fe[s] > last) last = stream_last_fe[s];
  end
  wait_until(last + guard_cycles + 1);
  for (int s = first; s < first + count; s++) begin
    apb_read(stream_reg(s, OFFSET_JOB_FRAME), job_frame);
    apb_read(stream_reg(s, OFFSET_JOB_TIME), job_time);
    if (job_frame[31] != 1'b1 || job_frame[15:0] != 16'(stream_frame[s] - 1)) begin
      note_mismatch($sformatf("stream %0d: JOB_FRAME 0x%08h, expected frame %0d finished", s,
                              job_frame, stream_frame[s] - 1));
    end else if (longint'(unsigned'(job_time)) <= stream_last_fe[s] ||
                 longint'(unsigned'(job_time)) > stream_last_fe[s] + guard_cycles) begin
      note_mismatch($sformatf("stream %0d: job of frame %0d finished @%0d, frame end @%0d", s,
                              stream_frame[s] - 1, unsigned'(job_time), stream_last_fe[s]));
    end
  end
endtask

// FRAME END MEETING A FLUSH
// Eight streams of 16 blocks run free frame ends at the reset guard of 30,000, the refit bound.
// Streams 2 and 6 have port 2 to themselves and send directed frames. Each ends frame 0, with the
// feedback of its last block held, in the cycle a CTRL write completes: stream 2 clears enable
// and is started again once DISABLED, stream 6 flushes with enable and restarts by itself. The
// old frame's feedback comes after the flush, for stream 6 once the new generation is ACTIVE.
// The other streams' frame ends must still be taken and their jobs finish. A job queue that
// waits for the dropped job stops every later job, so the test has a cycle watchdog of its own.
localparam int MEET_BLOCKS = 16;

task automatic victim_frame(int s, int frame);
  feedback_rule(s, frame, MEET_BLOCKS - 1, FB_HOLD);
  for (int v = 0; v < MEET_BLOCKS; v++) send_request(stream_port[s], s, frame, v, -1, STATUS_OK);
  wait_answered(s);
endtask

// The CTRL write's wait states are measured first with a write of enable alone, which changes
// nothing on an ACTIVE stream.
task automatic frame_end_with_ctrl(int s, int data, output apb_command command);
  logic [NUM_STREAMS-1:0] mask;
  apb_command probe;
  longint at;
  int id;
  apb_access(1'b1, stream_reg(s, OFFSET_CTRL), CTRL_ENABLE, 'hF, probe);
  wait_cycles(2);
  at = cycle + 1 + (probe.accept_cycle - probe.setup_cycle);
  command = apb_post(1'b1, stream_reg(s, OFFSET_CTRL), data, 'hF);
  id = command.id;
  mask = '0;
  mask[s] = 1'b1;
  send_frame_end(mask, at);
  wait (apb_completed > id);
  expect_meeting($sformatf("frame end and CTRL 0x%0h of stream %0d", data, s), fe_last_cycle,
                 command.accept_cycle);
endtask

task automatic test_frame_end_flush();
  localparam int COUNT = 8;
  apb_command command;
  block_item held[2];
  block_item edge_request[2];
  longint flushing[2];
  longint active;

  if (!$test$plusargs("watchdog=")) watchdog_edges = 400_000;
  reset_block();
  set_guard(30000);
  set_fb_timeout(1500);
  setup_streams(0, COUNT, MEET_BLOCKS);
  start_traffic(0, COUNT, 1000, FE_FREE);
  stream_traffic[2] = 1'b0;
  stream_traffic[6] = 1'b0;

  // enable cleared on stream 2, flush with enable on stream 6
  victim_frame(2, 0);
  frame_end_with_ctrl(2, 0, command);
  flushing[0] = command.accept_cycle + 1;
  victim_frame(6, 0);
  frame_end_with_ctrl(6, CTRL_FLUSH | CTRL_ENABLE, command);
  flushing[1] = command.accept_cycle + 1;
  active = flushing[1] + 2 * guard_cycles;
  stream_active_cycle[6] = active;
  stream_frame[6] = 0;
  stream_had_fe[6] = 1'b0;
  held[0] = find_pending(2, 0, MEET_BLOCKS - 1);
  held[1] = find_pending(6, 0, MEET_BLOCKS - 1);
  if (held[0] == null || held[1] == null) note_mismatch("feedback of a frame 0 not held");
  else begin
    held[0].fb_release = flushing[0] + 100;
    held[1].fb_release = active + 20;
  end

  wait_until(flushing[0] + guard_cycles - 12);
  expect_state(2, STREAM_FLUSHING, "before the guard");
  wait_until(flushing[0] + guard_cycles + 12);
  expect_state(2, STREAM_DISABLED, "after the guard");
  expect_error_bit(2, ERR_FE_IGNORED, 1'b0, "after its frame end");
  expect_error_bit(2, ERR_UNKNOWN_FB, 1'b0, "after the old frame's feedback");
  wait_until(flushing[1] + guard_cycles - 12);
  expect_state(6, STREAM_FLUSHING, "before the guard");

  // stream 6 restarts by itself and the old frame's feedback comes in the new generation
  send_request(2, 6, 0, 0, active - 1, STATUS_INACTIVE);
  edge_request[0] = last_directed(2);
  send_request(2, 6, 0, 0, active, STATUS_OK);
  edge_request[1] = last_directed(2);

  // stream 2 starts again beside it
  start_stream(2);
  wait_answered(6);
  expect_accepted(edge_request[0], active - 1);
  expect_accepted(edge_request[1], active);
  wait_until(active + 40);
  expect_error_bit(6, ERR_UNKNOWN_FB, 1'b0, "after the old frame's feedback");
  expect_error_bit(6, ERR_FE_IGNORED, 1'b0, "after its frame end");
  stream_next_block[6] = 1;
  stream_frames_left[6] = 2;
  stream_fe_wait[6] = 1'b0;
  stream_traffic[6] = 1'b1;
  wait_active(2, 1);
  stream_frames_left[2] = 2;
  stream_fe_wait[2] = 1'b0;
  stream_traffic[2] = 1'b1;

  // one more frame for the others once the restarted streams have ended their first
  while (stream_frames_left[6] > 1 || stream_frames_left[2] > 1) @(negedge clk);
  for (int s = 0; s < COUNT; s++) begin
    if (s != 2 && s != 6) stream_frames_left[s] = 1;
  end
  while (!traffic_done()) @(negedge clk);
  fe_mode = FE_OFF;
  wait_quiet();
  check_registers(0, COUNT);
  check_frames_taken(0, COUNT);
  check_last_jobs(0, COUNT);
  for (int s = 0; s < COUNT; s++) $display("stream %0d ended %0d frames", s, stream_frame[s]);
endtask

// GUARD_CYCLES WRITTEN DURING ITS WAITS
// Four streams of four blocks, one per port, feedback 40 cycles after each request. Each wait
// keeps the value it began with, and every checked wait begins under 30,000 or more, because
// below the refit bound the end of a wait is not specified. Writes during the waits go up to
// 32,767 and down to 30,000 and 0:
//   starts of streams 0 to 2 under 30,000, 32,767 and 31,000
//   frame-end spacings of stream 0 under 30,000, 32,767 and 30,000, each tried a cycle before
//   its end and at its end, each time with a request of the next frame
//   flushes of stream 2 (enable cleared) under 30,000 and of stream 1 under 31,000, with stream 1
//   restarting under the 30,000 written during its flush
//   flushes of streams 3 and 0 under 30,000 with a write of GUARD_CYCLES accepted in the cycle
//   before each restart, which the restart of stream 3 takes, and in the cycle of the restart,
//   which the restart of stream 0 does not take
// Starts and restarts are timed with requests a cycle before and in the cycle a stream turns
// ACTIVE, and the end of a flush without enable by STATUS.
localparam int GUARD_LOW = 30000;
localparam int GUARD_HIGH = 32767;

function automatic logic [NUM_STREAMS-1:0] stream_mask(int s);
  logic [NUM_STREAMS-1:0] mask;
  mask = '0;
  mask[s] = 1'b1;
  return mask;
endfunction

// Queues a request a cycle before and one in the cycle stream s is to turn ACTIVE.
task automatic place_active_edge(int s, int block, longint active, output block_item items[2]);
  send_request(s, s, 0, block, active - 1, STATUS_INACTIVE);
  items[0] = last_directed(s);
  send_request(s, s, 0, block, active, STATUS_OK);
  items[1] = last_directed(s);
endtask

function automatic void check_active_edge(int s, block_item items[2], longint active, string what);
  expect_accepted(items[0], active - 1);
  expect_accepted(items[1], active);
  $display("stream %0d %s: ACTIVE @%0d", s, what, active);
endfunction

// Frame f is complete when this is called. The frame end a cycle early must leave the first
// request gated as FRAME and the one at the end must let the second through.
task automatic spacing_edge(int s, int frame, longint spacing_end, string what);
  block_item edge_request[2];
  send_request(s, s, frame + 1, 0, spacing_end - 1, STATUS_FRAME);
  edge_request[0] = last_directed(s);
  send_request(s, s, frame + 1, 0, spacing_end, STATUS_OK);
  edge_request[1] = last_directed(s);
  post_frame_end(stream_mask(s), spacing_end - 1);
  post_frame_end(stream_mask(s), spacing_end);
  for (int v = 1; v < 4; v++) send_request(s, s, frame + 1, v, -1, STATUS_OK);
  wait_quiet();
  $display("%s: frame ends @%0d and @%0d", what, spacing_end - 1, spacing_end);
  expect_accepted(edge_request[0], spacing_end - 1);
  expect_accepted(edge_request[1], spacing_end);
  if (fe_last_cycle != spacing_end) begin
    note_mismatch($sformatf("%s: frame end @%0d, placed for @%0d", what, fe_last_cycle,
                            spacing_end));
  end
  expect_error_bit(s, ERR_FE_IGNORED, 1'b1, $sformatf("%s, frame end a cycle early", what));
  expect_error_bit(s, ERR_BAD_FRAME, 1'b1, $sformatf("%s, request a cycle early", what));
  apb_write(stream_reg(s, OFFSET_ERROR), 'h3FF);
  check_stream_registers(s);
endtask

// Writes GUARD_CYCLES so that the write is accepted in cycle at. The wait states are measured
// first with a write of the value in force, which changes nothing.
task automatic write_guard_at(int value, longint at);
  apb_command probe;
  apb_command command;
  int id;
  apb_access(1'b1, REG_GUARD_CYCLES, guard_cycles, 'hF, probe);
  wait_until(at - 1 - (probe.accept_cycle - probe.setup_cycle));
  command = apb_post(1'b1, REG_GUARD_CYCLES, value, 'hF);
  id = command.id;
  wait (apb_completed > id);
  guard_cycles = value;
  if (command.accept_cycle != at) begin
    note_mismatch($sformatf("GUARD_CYCLES write accepted @%0d, placed for @%0d",
                            command.accept_cycle, at));
  end
endtask

task automatic test_guard_writes();
  apb_command command;
  block_item edge_items[2];
  block_item start_items[3][2];
  longint active[4];
  longint spacing_end;
  longint flushing;
  longint restart;

  if (!$test$plusargs("watchdog=")) watchdog_edges = 400_000;
  for (int p = 0; p < NUM_PORTS; p++) port_fb_offset[p] = 40;
  reset_block();
  set_fb_timeout(600);
  for (int s = 0; s < 4; s++) config_stream(s, s, 4, default_rate(s, 4));

  // STARTING
  set_guard(GUARD_LOW);
  start_stream(0);
  start_stream(3);
  set_guard(GUARD_HIGH);
  start_stream(1);
  set_guard(31000);
  start_stream(2);
  set_guard(0);
  for (int s = 0; s < 3; s++) begin
    active[s] = stream_active_cycle[s];
    place_active_edge(s, 0, active[s], start_items[s]);
  end
  wait_quiet();
  check_active_edge(0, start_items[0], active[0], "started under 30000, raised to 32767");
  check_active_edge(1, start_items[1], active[1], "started under 32767, lowered to 31000 and 0");
  check_active_edge(2, start_items[2], active[2], "started under 31000, lowered to 0");
  set_guard(GUARD_LOW);
  wait_active(3, 1);
  check_registers(0, 4);

  // ACTIVE: stream 0 ends frame 0 under 30000, stream 2 is flushed under 30000, then both waits
  // see 32767
  for (int v = 1; v < 4; v++) send_request(0, 0, 0, v, -1, STATUS_OK);
  wait_quiet();
  send_frame_end(stream_mask(0));
  spacing_end = fe_last_cycle + GUARD_LOW;
  for (int v = 0; v < 4; v++) send_request(0, 0, 1, v, -1, STATUS_OK);
  wait_cycles(1000);
  apb_access(1'b1, stream_reg(2, OFFSET_CTRL), 0, 'hF, command);
  flushing = command.accept_cycle + 1;
  set_guard(GUARD_HIGH);
  spacing_edge(0, 1, spacing_end, "spacing under 30000, raised to 32767");
  wait_until(flushing + GUARD_LOW - 12);
  expect_state(2, STREAM_FLUSHING, "flushed under 30000 and raised, before the guard");
  wait_until(flushing + GUARD_LOW + 12);
  expect_state(2, STREAM_DISABLED, "flushed under 30000 and raised, after the guard");

  // stream 0's spacing under 32767 and stream 1's flush under 31000 see 0, then 30000 is in
  // force when stream 1 restarts and stream 0 ends its next frame
  spacing_end = spacing_end + GUARD_HIGH;
  set_guard(31000);
  apb_access(1'b1, stream_reg(1, OFFSET_CTRL), CTRL_FLUSH | CTRL_ENABLE, 'hF, command);
  restart = command.accept_cycle + 1 + 31000;
  set_guard(0);
  wait_cycles(100);
  set_guard(GUARD_LOW);
  spacing_edge(0, 2, spacing_end, "spacing under 32767, lowered to 31000, 0 and 30000");

  // stream 0's spacing under 30000 sees 0
  spacing_end = spacing_end + GUARD_LOW;
  set_guard(0);
  active[1] = restart + GUARD_LOW;
  place_active_edge(1, 1, active[1], edge_items);
  spacing_edge(0, 3, spacing_end, "spacing under 30000, set to 0");
  wait_quiet();
  check_active_edge(1, edge_items, active[1],
                    "flushed under 31000, lowered to 0, restarted under 30000");
  set_guard(GUARD_LOW);
  check_registers(0, 4);

  // stream 3 restarts under a value written in the cycle before, stream 0 under the value in
  // force before a write in its own cycle
  apb_access(1'b1, stream_reg(3, OFFSET_CTRL), CTRL_FLUSH | CTRL_ENABLE, 'hF, command);
  restart = command.accept_cycle + 1 + GUARD_LOW;
  active[3] = restart + GUARD_HIGH;
  wait_cycles(50);
  apb_access(1'b1, stream_reg(0, OFFSET_CTRL), CTRL_FLUSH | CTRL_ENABLE, 'hF, command);
  active[0] = command.accept_cycle + 1 + GUARD_LOW;
  write_guard_at(GUARD_HIGH, restart - 1);
  write_guard_at(GUARD_LOW, active[0]);
  active[0] = active[0] + GUARD_HIGH;
  place_active_edge(3, 1, active[3], edge_items);
  place_active_edge(0, 1, active[0], start_items[0]);
  wait_quiet();
  check_active_edge(3, edge_items, active[3], "restarted after a write the cycle before");
  check_active_edge(0, start_items[0], active[0], "restarted in the cycle of a write");
  check_registers(0, 4);
endtask

// BUFFER AT ITS LIMITS
// Five streams of 16 blocks at G = 4, four frames each, with a buffer step of 6:
//   0  BUF_INIT 0x7F00_0000, no drain, every feedback 2^20 - 1 bits, so the fullness saturates
//      at 2^31 - 1 within the first frame, above BUF_SIZE 2^31 - 2
//   1  BUF_INIT 0x7FF0_0000, BUF_HIGH 2^31 - 1, every feedback 2^20 - 1 bits, BUF_SIZE 2^32 - 1,
//      so PF = F + I goes past 2^31 - 1 while F is saturated
//   2  BUF_INIT -2^31 and BUF_LOW -1000, BUF_SIZE 0
//   3  BUF_HIGH -1, so every PF from a fullness of 0 is above it
//   4  BUF_INIT -100,000, BUF_LOW -1,000 and BUF_SIZE 2^31, which a signed compare takes as
//      negative
// FULLNESS, BUF_OVERFLOW and BUF_UNDERFLOW are read at the quiet point after every frame.
task automatic test_buffer_limits();
  localparam int COUNT = 5;
  localparam int BLOCKS = 16;
  int init[COUNT];
  int size[COUNT];
  int high[COUNT];
  int low[COUNT];
  int rate;

  if (!$test$plusargs("watchdog=")) watchdog_edges = 400_000;

  init = '{'h7F00_0000, 'h7FF0_0000, 'h8000_0000, 0, -100_000};
  size = '{'h7FFF_FFFE, 'hFFFF_FFFF, 0, 'h7FFF_FFFF, 'h8000_0000};
  high = '{'h7FFF_FFFF, 'h7FFF_FFFF, 'h7FFF_FFFF, -1, 'h7FFF_FFFF};
  low = '{'h8000_0000, 'h8000_0000, -1000, 'h8000_0000, -1000};
  reset_block();
  set_guard(30000);
  set_fb_timeout(1500);
  for (int s = 0; s < COUNT; s++) begin
    rate = s == 0 ? 0 : default_rate(s, BLOCKS);
    config_stream(s, s % NUM_PORTS, BLOCKS, rate, 2, 0, 10, 51, 6, 2);
    apb_write(stream_reg(s, OFFSET_BUF_SIZE), size[s]);
    apb_write(stream_reg(s, OFFSET_BUF_INIT), init[s]);
    apb_write(stream_reg(s, OFFSET_BUF_HIGH), high[s]);
    apb_write(stream_reg(s, OFFSET_BUF_LOW), low[s]);
  end
  stream_fb_bits[0] = (1 << BITS_W) - 1;
  stream_fb_bits[1] = (1 << BITS_W) - 1;
  for (int s = 0; s < COUNT; s++) start_stream(s);
  wait_active(0, COUNT);
  check_registers(0, COUNT);
  for (int frame = 0; frame < 4; frame++) begin
    run_traffic(0, COUNT, 1, FE_FREE);
    check_registers(0, COUNT);
  end
  expect_error_bit(0, ERR_BUF_OVERFLOW, 1'b1, "saturated above a size of 2^31 - 2");
  expect_error_bit(1, ERR_BUF_OVERFLOW, 1'b0, "saturated below a size of 2^32 - 1");
  expect_error_bit(4, ERR_BUF_UNDERFLOW, 1'b1, "negative at its first frame end");
endtask

// FIT WITHOUT A VOD TERM FROM SIGMA 0
// Stream 0 runs at G = 1 with DEF_SIGMA of level 0 at 0 and flat blocks (VOD 0), so every history
// entry has A = 0 and the sigma step has SD = 0. The MAD of each frame steps through 2, 8 and 14
// and the plant has no noise, so the entries differ and the linear steps are regular. The fit
// then goes on with g1 = g0 = 0, which the sigma range raises to 1024, and stores xi2 and log2 xi1,
// which move the frame QPs of later records and the block QPs through step 8. Records before the
// first fit carry DEF_SIGMA of 0. A fit refused for its zero sigma would leave the level's xi2 and
// log2 xi1 at their defaults. The test fails when no record carries a stored fit,
// since the case would then go unchecked, and prints every record for a comparison of two model
// builds.
task automatic test_flat_fit();
  localparam int BLOCKS = 8;
  localparam int FRAMES = 9;
  frame_record_t record;
  int fitted;
  int mad;

  plant_noise = 0.0;
  for (int p = 0; p < NUM_PORTS; p++) port_fb_offset[p] = 40;
  reset_block();
  set_guard(30000);
  set_fb_timeout(1000);
  apb_write(REG_DEF_SIGMA, 0);
  config_stream(0, 0, BLOCKS, default_rate(0, BLOCKS), 0, 0, 4, 51, 2, 4);
  start_stream(0);
  wait_active(0, 1);
  record_capture = 1'b1;
  for (int f = 0; f < FRAMES; f++) begin
    mad = 16 * (2 + 6 * (f % 3));
    for (int v = 0; v < BLOCKS; v++) send_request(0, 0, f, v, -1, STATUS_OK, mad + v, 0, 128);
    wait_quiet();
    send_frame_end(stream_mask(0), f == 0 ? cycle : fe_last_cycle + guard_cycles);
  end
  wait_quiet();
  check_registers(0, 1);
  check_frames_taken(0, 1);

  fitted = 0;
  for (int f = 0; f < FRAMES; f++) begin
    if (!frame_records[0].exists(f)) begin
      note_mismatch($sformatf("frame %0d: no record seen", f));
      continue;
    end
    record = frame_records[0][f];
    $display("record %0d: T %0d frame_qp %0d sigma %0d xi2 %0d log2_xi1 %0d xoff %0d", f,
             record.target, record.frame_qp, record.sigma, record.xi2, record.log2_xi1,
             record.xoff);
    if (record.sigma != 0 && record.sigma != 1024) begin
      note_model($sformatf("record %0d: sigma %0d, the default is 0 and a fit stores 1024", f,
                           record.sigma));
    end
    if (record.xi2 != 0 || record.log2_xi1 - record.xoff != 'h7000) fitted++;
  end
  $display("records carrying a stored fit from sigma 0: %0d of %0d", fitted, FRAMES);
  if (fitted == 0) note_model("no record carries a fit, the case with SD = 0 was not reached");
endtask
