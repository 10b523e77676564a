// GLOBAL REGISTERS AND THE TABLES THEY FEED
// Every global register that other tests leave at its reset value is written, read back and then
// used: the initial-QP thresholds of all four resolution classes, the level defaults, the block
// cap at 1 and 0, the fallback QP of gated responses, and P0 values at both ends of INV1P0.
localparam int P0_EDGES[18] = '{1, 2, 3, 4, 5, 6, 225, 227, 244, 245, 246, 247, 248, 249, 250,
                                251, 252, 253};
localparam int MET_THRESHOLDS[8] = '{0, 1, 2, 3, 4, 5, 2, 5};

task automatic write_initqp_tables();
  // class c, threshold i: 24 + 8 * (c + i) in u4.8, so the rates below meet 0 to 5 of them
  for (int c = 0; c < 3; c++) begin
    for (int i = 0; i < 5; i++) apb_write(REG_INITQP_THRESH + 4 * (5 * c + i), 24 + 8 * (c + i));
  end
  for (int n = 0; n < 6; n++) apb_write(REG_INITQP_QP + 4 * n, 44 - 5 * n);
  for (int level = 0; level < 5; level++) begin
    apb_write(REG_DEF_SIGMA + 16 * level, 'h0C00 + 'h100 * level);
    apb_write(REG_DEF_SIGMA + 16 * level + 4, 16 * level);
    apb_write(REG_DEF_SIGMA + 16 * level + 8, 'h06800 + 'h200 * level);
  end
endtask

task automatic read_global_registers();
  for (int addr = REG_MAD_MAX; addr <= REG_FALLBACK_QP; addr += 4) apb_check(addr);
  for (int index = 0; index < 15; index++) apb_check(REG_INITQP_THRESH + 4 * index);
  for (int index = 0; index < 6; index++) apb_check(REG_INITQP_QP + 4 * index);
  for (int level = 0; level < 5; level++) begin
    for (int word = 0; word < 4; word++) apb_check(REG_DEF_SIGMA + 16 * level + 4 * word);
  end
endtask

task automatic test_global_registers();
  int blocks;
  int rate;

  reset_block();
  for (int s = 0; s < 4; s++) apb_check(stream_reg(s, OFFSET_JOB_TIME));

  // byte strobes, then whole words
  apb_write(REG_VOD_MAX, 'h00AB_CDEF, 'h2);
  apb_write(REG_P0_MAX, 'h0000_0012, 'h2);
  apb_write(REG_BLOCK_CAP, 'h0000_0307, 'h1);
  apb_write(REG_FALLBACK_QP, 'hFFFF_FFFF, 'h1);
  apb_write(REG_INITQP_QP + 8, 'h3F3F_3F3F, 'h0);
  apb_write(REG_DEF_SIGMA + 4, 'h0012_3456, 'h4);
  read_global_registers();

  // The fourth word of each level group is not mapped.
  for (int level = 0; level < 5; level++) apb_write(REG_DEF_SIGMA + 16 * level + 12, 'h5A5A);
  write_initqp_tables();
  apb_write(REG_VOD_MAX, 'hFF_FFFF);
  apb_write(REG_P0_MAX, 'hFF);
  apb_write(REG_FALLBACK_QP, 7);
  apb_write(REG_BLOCK_CAP, 1);
  read_global_registers();

  // Eight streams, two per class, each at a rate between two thresholds of its class so that
  // together they meet 0 to 5 of them. Class 3 takes the thresholds of class 2.
  set_guard(2000);
  set_fb_timeout(1500);
  for (int s = 0; s < 8; s++) begin
    blocks = s == 0 ? 32 : 16;
    rate = blocks * (20 + 8 * ((s / 2 > 2 ? 2 : s / 2) + MET_THRESHOLDS[s]));
    config_stream(s, s % NUM_PORTS, blocks, rate, 1 + s % 3, s / 2, 8, 51, 2, 2);
  end
  send_request(0, 0, 0, 0, -1, STATUS_INACTIVE);
  for (int s = 0; s < 8; s++) start_stream(s);
  wait_active(0, 8);
  check_registers(0, 8);

  // P0 at the ends of the table, then above P0_MAX, on blocks 0 to 18 of stream 0
  foreach (P0_EDGES[k]) send_request(0, 0, 0, k, -1, STATUS_OK, -1, -1, P0_EDGES[k]);
  wait_quiet();
  apb_write(REG_P0_MAX, 'hF0);
  send_request(0, 0, 0, 18, -1, STATUS_CLAMPED, -1, -1, 'hF1);
  send_request(2, 1, 0, 0, -1, STATUS_PORT);
  wait_quiet();
  apb_write(REG_P0_MAX, 'hFF);
  stream_next_block[0] = 19;

  // two frames with a cap of 1, then two with a cap of 0
  run_traffic(0, 8, 2, FE_FREE);
  wait_quiet();
  apb_write(REG_BLOCK_CAP, 0);
  run_traffic(0, 8, 2, FE_FREE);
  check_registers(0, 8);
  apb_check(stream_reg(0, OFFSET_JOB_TIME));
endtask

// TARGETS AT AND BELOW XI2
// With one block per frame, G = 1 and one HGOP per intra period, the start gives frames 0 and 1
// the target T = BITS_PER_FRAME, so the block target and the per-block frame target are both
// 16 * BITS_PER_FRAME in s.4. DEF_XI2 of level 0 is set to 16 * XI2_RATE, which puts stream 0
// exactly at xi2, stream 1 one bit below it and stream 2 one bit above. Stream 3 has four blocks
// per frame and the same per-block rate, so its first block's share is also exactly xi2.
// The specification gives QP = qp_max for a target at or below xi2 unless the buffer clamp
// moves it, and the watermarks are out of reach here.
localparam int XI2_RATE = 1600;
localparam int XI2_QP_MAX = 45;

task automatic test_target_xi2();
  int rates[4];
  int blocks[4];
  int at_qp_max;
  logic [15:0] frame;
  logic [17:0] block;
  logic [5:0] qp;

  rates = '{XI2_RATE, XI2_RATE - 1, XI2_RATE + 1, 4 * XI2_RATE};
  blocks = '{1, 1, 1, 4};
  reset_block();
  set_guard(2000);
  set_fb_timeout(1500);
  apb_write(REG_DEF_SIGMA + 4, 16 * XI2_RATE);
  for (int s = 0; s < 4; s++) begin
    config_stream(s, s, blocks[s], rates[s], 0, 0, 10, XI2_QP_MAX, 2, 1);
    apb_write(stream_reg(s, OFFSET_BUF_HIGH), 'h7FFF_FFFF);
    apb_write(stream_reg(s, OFFSET_BUF_LOW), 'h8000_0000);
  end
  for (int s = 0; s < 4; s++) start_stream(s);
  wait_active(0, 4);
  for (int s = 0; s < NUM_STREAMS; s++) qp_log[s].delete();
  run_traffic(0, 4, 4, FE_FREE);
  check_registers(0, 4);

  // frames 0 and 1 come from the start's records, whose level state holds DEF_XI2
  at_qp_max = 0;
  for (int s = 0; s < 4; s++) begin
    for (int k = 0; k < qp_log[s].size(); k++) begin
      frame = qp_log[s][k][42:27];
      block = qp_log[s][k][26:9];
      qp = qp_log[s][k][8:3];
      if (frame > 1 || (s == 3 && block != 0)) continue;
      if (s == 2) begin
        if (qp == XI2_QP_MAX) note_mismatch($sformatf("stream 2 frame %0d: QP %0d, its target is above xi2",
                                                      frame, qp));
      end else if (qp != XI2_QP_MAX) begin
        note_mismatch($sformatf("stream %0d frame %0d block %0d: QP %0d at or below xi2, expected %0d",
                                s, frame, block, qp, XI2_QP_MAX));
      end else begin
        at_qp_max++;
      end
    end
  end
  $display("targets at or below xi2 answered with qp_max: %0d of 6", at_qp_max);
endtask

// ZERO COMPLEXITY AND CROSSED BOUNDS
// Streams 0 and 1 turn black from frame 1 at G = 1, so from frame 3 on the level's previous
// complexity is zero; stream 0 has one block per frame. Stream 2 has qp_min = qp_max, so the
// frame and buffer bounds lie outside the limits. Streams 3 and 4 sit above their high watermark
// and below their low watermark with a step of 15, which pushes the buffer bound past qp_max
// and below qp_min.
task automatic test_bounds();
  reset_block();
  set_guard(2000);
  set_fb_timeout(1500);
  for (int s = 0; s < 2; s++) begin
    stream_pattern[s] = PATTERN_FADE;
    stream_fade_frames[s] = 1;
  end
  config_stream(0, 0, 1, default_rate(0, 1), 0, 0, 10, 51, 2, 1);
  config_stream(1, 1, 8, default_rate(1, 8), 0, 0, 10, 51, 2, 1);
  config_stream(2, 2, 8, default_rate(2, 8), 2, 0, 30, 30, 4, 1);
  config_stream(3, 3, 8, default_rate(3, 8), 1, 0, 12, 40, 15, 2);
  config_stream(4, 0, 8, default_rate(4, 8), 1, 0, 12, 40, 15, 2);
  apb_write(stream_reg(2, OFFSET_BUF_HIGH), 0);
  apb_write(stream_reg(3, OFFSET_BUF_HIGH), 0);
  apb_write(stream_reg(4, OFFSET_BUF_LOW), 'h7FFF_FFFF);
  for (int s = 0; s < 5; s++) start_stream(s);
  wait_active(0, 5);
  run_traffic(0, 5, 6, FE_FREE);
  check_registers(0, 5);
endtask

// REQUESTS IN THE CYCLE OF A CTRL WRITE
// A request in the cycle of its stream's enable write sees the old state: INACTIVE when the write
// starts a DISABLED stream, served when it clears enable on an ACTIVE one. The write's completion
// cycle depends on wait states, so requests go out in every cycle around it.
task automatic meet_ctrl_write(int s, int data, int frame, int first_block, string what);
  block_item around[$];
  apb_command command;
  bit met;
  around.delete();
  for (int v = first_block; v < first_block + 6; v++) begin
    send_request(stream_port[s], s, frame, v, cycle + 2);
    around.push_back(last_directed(stream_port[s]));
  end
  apb_access(1'b1, stream_reg(s, OFFSET_CTRL), data, 'hF, command);
  wait_quiet();
  met = 1'b0;
  foreach (around[k]) met |= (around[k].accept_cycle == command.accept_cycle);
  expect_meeting(what, met ? command.accept_cycle : -1, command.accept_cycle);
endtask

task automatic test_ctrl_meetings();
  apb_command command;

  reset_block();
  set_guard(1000);
  set_fb_timeout(600);
  config_stream(0, 0, 16, default_rate(0, 16));
  config_stream(1, 1, 16, default_rate(1, 16));

  // enable on a DISABLED stream
  meet_ctrl_write(0, CTRL_ENABLE, 0, 0, "request and enable write of DISABLED stream 0");
  stream_active_cycle[0] = apb_last.accept_cycle + 1 + guard_cycles;
  start_stream(1);
  wait_active(0, 2);
  check_registers(0, 2);

  // enable written again on an ACTIVE stream, which changes nothing
  meet_ctrl_write(1, CTRL_ENABLE, 0, 0, "request and enable write of ACTIVE stream 1");

  // a commit, and enable cleared, on stream 0
  meet_ctrl_write(0, CTRL_ENABLE | CTRL_COMMIT, 0, 0, "request and commit write of stream 0");
  meet_ctrl_write(0, 0, 0, 6, "request and enable cleared on stream 0");
  apb_check(stream_reg(0, OFFSET_STATUS));
  wait_until(apb_last.accept_cycle + guard_cycles + 8);
  check_registers(0, 2);

  // flush and enable in one write on stream 1
  meet_ctrl_write(1, CTRL_ENABLE | CTRL_FLUSH, 0, 6, "request and flush write of stream 1");
  wait_until(apb_last.accept_cycle + guard_cycles + 8);
  check_registers(0, 2);

  // flush on a DISABLED stream, on a STARTING one and again while it is FLUSHING
  config_stream(2, 2, 16, default_rate(2, 16));
  apb_write(stream_reg(2, OFFSET_CTRL), CTRL_FLUSH);
  apb_check(stream_reg(2, OFFSET_STATUS));
  apb_write(stream_reg(2, OFFSET_CTRL), CTRL_ENABLE);
  apb_write(stream_reg(2, OFFSET_CTRL), CTRL_FLUSH);
  apb_check(stream_reg(2, OFFSET_STATUS));
  apb_write(stream_reg(2, OFFSET_CTRL), CTRL_ENABLE | CTRL_FLUSH);
  apb_check(stream_reg(2, OFFSET_STATUS));
  wait_until(apb_last.accept_cycle + 2 * guard_cycles + 8);
  check_registers(2, 1);

  // A start that reads its shadow word while APB accesses of another stream's shadow are queued
  // right behind the CTRL write.
  config_stream(3, 3, 4, default_rate(3, 4));
  config_stream(4, 0, 4, default_rate(4, 4));
  command = apb_post(1'b1, stream_reg(3, OFFSET_CTRL), CTRL_ENABLE, 'hF);
  for (int k = 0; k < 6; k++) begin
    void'(apb_post(1'b0, stream_reg(4, OFFSET_CFG0 + 4 * k), 0, 0));
    void'(apb_post(1'b1, stream_reg(4, OFFSET_BUF_HIGH), 'h100 * k, 'hF));
  end
  wait_quiet();
  stream_active_cycle[3] = command.accept_cycle + 1 + guard_cycles;
  stream_frame[3] = 0;
  stream_next_block[3] = 0;
  wait_active(3, 1);
  check_registers(3, 2);
endtask

// STALE JOB
// A flush while the stream's job waits for a held feedback, so the job is dropped as stale. The
// feedback comes for the old generation 50 cycles after the flush, well before the frame's
// timeout, so every block of the frame has been fed back.
task automatic test_stale_job();
  block_item held;
  logic [NUM_STREAMS-1:0] mask;

  reset_block();
  set_guard(1000);
  set_fb_timeout(600);
  config_stream(3, 3, 4, default_rate(3, 4));
  start_stream(3);
  wait_active(3, 1);

  feedback_rule(3, 0, 0, FB_HOLD);
  for (int v = 0; v < 4; v++) send_request(3, 3, 0, v, -1, STATUS_OK);
  wait_quiet();
  mask = '0;
  mask[3] = 1'b1;
  send_frame_end(mask);
  apb_write(stream_reg(3, OFFSET_CTRL), CTRL_FLUSH);
  held = find_pending(3, 0, 0);
  if (held == null) note_mismatch("feedback of stream 3 frame 0 block 0 not held");
  else held.fb_release = cycle + 50;
  wait_until(apb_last.accept_cycle + guard_cycles + 8);
  check_registers(3, 1);
  apb_check(stream_reg(3, OFFSET_JOB_FRAME));

  // the stream starts again and serves a frame
  start_stream(3);
  wait_active(3, 1);
  run_traffic(3, 1, 1, FE_FREE);
  check_registers(3, 1);
endtask

// FULL FIFOS
// Twelve back-to-back requests of one stream fill each port's request FIFO, because a stream
// has one request in the block pipeline at a time. Then the response ports stop taking responses
// while two streams per port keep sending, so responses queue in the arbiter.
task automatic test_full_fifos();
  localparam int COUNT = 8;

  reset_block();
  set_guard(2000);
  set_fb_timeout(1500);
  setup_streams(0, COUNT, 32);

  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int v = 0; v < 12; v++) send_request(p, p, 0, v, cycle + 2, STATUS_OK);
  end
  wait_quiet();
  for (int p = 0; p < NUM_PORTS; p++) begin
    $display("port %0d: request ready low for %0d cycles", p, stall_cycles[p]);
    if (stall_cycles[p] == 0) note_mismatch($sformatf("port %0d: request FIFO never full", p));
  end
  check_registers(0, COUNT);

  // responses held back
  for (int p = 0; p < NUM_PORTS; p++) port_ready_percent[p] = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int v = 12; v < 24; v++) send_request(p, p + 4 * (v % 2), 0, v, cycle + 2, STATUS_OK);
  end
  wait_cycles(400);
  for (int p = 0; p < NUM_PORTS; p++) begin
    $display("port %0d: %0d responses waiting with the port not ready", p, expect_queue[p].size());
    if (expect_queue[p].size() < 12) begin
      note_mismatch($sformatf("port %0d: only %0d requests accepted under backpressure", p,
                              expect_queue[p].size()));
    end
  end
  for (int p = 0; p < NUM_PORTS; p++) port_ready_percent[p] = 100;
  wait_quiet();
  check_registers(0, COUNT);

  // bursts of six against a port that is ready one cycle in five
  for (int s = 0; s < COUNT; s++) stream_next_block[s] = 24;
  for (int p = 0; p < NUM_PORTS; p++) begin
    port_ready_percent[p] = 20;
    port_burst[p] = 6;
  end
  run_traffic(0, COUNT, 2, FE_FREE);
  for (int p = 0; p < NUM_PORTS; p++) port_ready_percent[p] = 100;
  check_registers(0, COUNT);
endtask

// A frame end that comes before the stream's previous job has finished is ignored, and every
// later request of the stream is then gated, so a run that relies on its frame ends checks that
// none was ignored.
task automatic check_frames_taken(int first, int count);
  int data;
  for (int s = first; s < first + count; s++) begin
    apb_read(stream_reg(s, OFFSET_ERROR), data);
    if (data[ERR_FE_IGNORED]) note_mismatch($sformatf("stream %0d: a frame end was ignored", s));
  end
  if (status_seen[STATUS_FRAME] != 0) begin
    note_mismatch($sformatf("%0d requests gated as FRAME", status_seen[STATUS_FRAME]));
  end
endtask

// LONG RUN OF THE FIT
// Four streams get frames of 13 blocks with directed statistics, so that the level histories
// wrap and the fit, the predictors and the weighted targets see large changes from job to job:
//   0 and 1  scenes 8 times calmer to 8 times busier than the average, drawn per frame
//   2        a fade over 8 frames, 8 black frames, then one busy frame, repeated
//   3        random MAD with VOD zero, which leaves the sigma step without a VOD term
// Streams 0, 2 and 3 run at G = 1 and stream 1 at G = 2. The frame ends of all four go out
// together, a guard apart, which leaves room for the four jobs.
localparam int LONG_BLOCKS = 13;  // odd, so mean QPs take every sixteenth

function automatic void scene_stats(int s, int frame, int block, output int mad, output int vod,
                                    output int p0);
  real scale;
  real mad_real;
  real vod_real;
  int phase;
  case (s)
    2: begin
      phase = frame % 17;
      if (phase < 8) scale = 1.0 - real'(phase) / 8.0;
      else if (phase < 16) scale = 0.0;
      else scale = 16.0;
    end
    default: scale = $pow(2.0, 6.0 * draw(s, frame, 0, 31) - 3.0);
  endcase
  mad_real = 4.0 * scale * (0.5 + draw(s, frame, block, 32));
  vod_real = s == 3 ? 0.0 : mad_real * mad_real * (1.0 + 0.6 * draw(s, frame, block, 33));
  mad = clamp_int(mad_real * 16.0, 16'hFFFF);
  vod = clamp_int(vod_real * 16.0, 24'hFFFFFF);
  p0 = clamp_int(255.0 * $exp(-mad_real / 6.0), 255);
endfunction

task automatic test_long_fit();
  localparam int COUNT = 4;
  logic [NUM_STREAMS-1:0] mask;
  int frames;
  int mad;
  int vod;
  int p0;

  frames = 18;
  void'($value$plusargs("frames=%d", frames));
  for (int p = 0; p < NUM_PORTS; p++) port_fb_offset[p] = 40;
  reset_block();
  set_guard(1200);
  set_fb_timeout(1000);
  for (int s = 0; s < COUNT; s++) begin
    config_stream(s, s, LONG_BLOCKS, LONG_BLOCKS * (40 + 30 * s), s == 1 ? 1 : 0, 0, 4, 51, 2,
                  s == 1 ? 3 : 5);
  end
  for (int s = 0; s < COUNT; s++) start_stream(s);
  wait_active(0, COUNT);

  mask = '0;
  for (int s = 0; s < COUNT; s++) mask[s] = 1'b1;
  for (int f = 0; f < frames; f++) begin
    for (int v = 0; v < LONG_BLOCKS; v++) begin
      for (int s = 0; s < COUNT; s++) begin
        scene_stats(s, f, v, mad, vod, p0);
        send_request(s, s, f, v, -1, STATUS_OK, mad, vod, p0);
      end
    end
    wait_quiet();
    send_frame_end(mask, f == 0 ? cycle : fe_last_cycle + guard_cycles);
  end
  wait_quiet();
  check_registers(0, COUNT);
  check_frames_taken(0, COUNT);
endtask

// BUDGET LIMITS
// Stream 0 spends far more than its rate, with QP held at 0 and one bit per block, so the
// budget carried into each intra period is clamped at minus one period. Stream 1 spends almost
// nothing at QP 51 against the largest rate, so the carried budget is clamped at plus one period
// and the weighted targets exceed 2^31 - 1. Stream 2 has G = 16 with the I weight at its maximum
// and the others at their minimum, so the uniform targets of its first two records exceed
// 2^31 - 1 as well. Buffer sizes are written last because the rates do not fit eight times
// in 32 bits.
task automatic test_budget_limits();
  reset_block();
  set_guard(2000);
  set_fb_timeout(1500);
  config_stream(0, 0, 8, 8, 0, 0, 0, 0, 2, 1);
  config_stream(1, 1, 8, 'h7FFF_FFFF, 0, 0, 51, 51, 2, 2);
  config_stream(2, 2, 8, 'h1000_0000, 4, 0, 10, 51, 2, 1);
  config_stream(3, 3, 8, default_rate(3, 8), 0, 0, 10, 60, 2, 1);
  for (int s = 1; s < 3; s++) begin
    apb_write(stream_reg(s, OFFSET_BUF_SIZE), 'h7FFF_FFFF);
    apb_write(stream_reg(s, OFFSET_BUF_INIT), 'h4000_0000);
    apb_write(stream_reg(s, OFFSET_BUF_HIGH), 'h7FFF_FFFF);
    apb_write(stream_reg(s, OFFSET_BUF_LOW), 0);
  end
  apb_write(stream_reg(2, OFFSET_WEIGHTS_A), 'h0101_01FF);
  apb_write(stream_reg(2, OFFSET_WEIGHTS_B), 'h0101);
  for (int s = 0; s < 4; s++) start_stream(s);
  wait_active(0, 4);
  run_traffic(0, 4, 6, FE_FREE);
  check_registers(0, 4);
endtask
