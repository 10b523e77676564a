// BUFFER CLAMP NEAR A WATERMARK
// Stream 0 has port 0 to itself, starts in the same cycle in every run and ends its frames in
// fixed cycles, so its QPs may depend on nothing that differs between runs. Run 0 is quiet, run
// 1 loads the other three ports three times above the specified rate, and run 2 moves the
// watermarks out of reach to show that the clamp changed QPs in the first two.
task automatic clamp_run(int run, output longint log[$]);
  localparam int BLOCKS = 32;
  localparam int FRAMES = 4;
  localparam int FRAME_CYCLES = 2400;
  logic [NUM_STREAMS-1:0] mask;
  int rate;
  int size;
  longint base;

  reset_block();
  set_guard(2000);
  set_fb_timeout(1500);
  rate = default_rate(0, BLOCKS);
  size = 8 * rate;
  config_stream(0, 0, BLOCKS, rate, 2, 0, 10, 51, 3);
  apb_write(stream_reg(0, OFFSET_BUF_HIGH), run == 2 ? 'h7FFF_FFFF : size / 2 + 200);
  apb_write(stream_reg(0, OFFSET_BUF_LOW), run == 2 ? 0 : size / 2 - 600);
  for (int s = 1; s < 13; s++) config_stream(s, 1 + (s % 3), 4000, default_rate(s, 4000));
  for (int s = 0; s < 13; s++) start_stream(s);
  wait_active(0, 13);
  for (int s = 0; s < NUM_STREAMS; s++) qp_log[s].delete();

  base = 8000;
  wait_until(base);
  stream_traffic[0] = 1'b1;
  stream_frames_left[0] = FRAMES;
  stream_fe_wait[0] = 1'b0;
  if (run == 1) begin
    for (int s = 1; s < 13; s++) begin
      stream_traffic[s] = 1'b1;
      stream_frames_left[s] = 1;
      stream_fe_wait[s] = 1'b0;
    end
    for (int p = 1; p < NUM_PORTS; p++) port_spacing[p] = 12;
  end
  for (int p = 0; p < NUM_PORTS; p++) port_next_slot[p] = base + 4 + port_phase[p];

  mask = '0;
  mask[0] = 1'b1;
  for (int f = 0; f < FRAMES; f++) begin
    wait_until(base + (f + 1) * FRAME_CYCLES - 1);
    if (!stream_fe_ready(0)) note_mismatch($sformatf("stream 0 frame %0d not done in time", f));
    send_frame_end(mask, base + (f + 1) * FRAME_CYCLES);
  end
  for (int s = 1; s < 13; s++) stream_traffic[s] = 1'b0;
  for (int p = 1; p < NUM_PORTS; p++) port_spacing[p] = 48;
  wait_quiet();
  check_registers(0, 1);
  log = qp_log[0];
endtask

task automatic test_buffer_clamp();
  longint quiet_log[$];
  longint busy_log[$];
  longint open_log[$];
  int differ;

  clamp_run(0, quiet_log);
  clamp_run(1, busy_log);
  clamp_run(2, open_log);

  if (busy_log.size() != quiet_log.size()) begin
    note_mismatch($sformatf("stream 0: %0d responses with other ports busy, %0d quiet",
                            busy_log.size(), quiet_log.size()));
  end else begin
    foreach (quiet_log[k]) begin
      if (busy_log[k] != quiet_log[k]) begin
        note_mismatch($sformatf("stream 0 response %0d: 0x%011h busy, 0x%011h quiet", k,
                                busy_log[k], quiet_log[k]));
        break;
      end
    end
  end

  differ = 0;
  foreach (quiet_log[k]) begin
    if (k < open_log.size() && open_log[k] != quiet_log[k]) differ++;
  end
  $display("buffer clamp changed %0d of %0d QPs against watermarks out of reach", differ,
           quiet_log.size());
  if (differ == 0) note_mismatch("the watermarks never changed a QP, the clamp was not reached");
endtask

// FIRST FRAME OF EACH LEVEL
// Streams at G = 4, 8 and 16 from a random start state of the RAMs. Frames 0 to 4 reach the
// first frame of every level at G = 16, whose records are prepared from level state written
// only by the start.
task automatic test_levels();
  if (!$test$plusargs("random_start")) $display("note: run without +random_start");
  reset_block();
  set_guard(2000);
  set_fb_timeout(1500);
  for (int s = 0; s < 6; s++) config_stream(s, s % NUM_PORTS, 8, default_rate(s, 8), 2 + s / 2);
  for (int s = 0; s < 6; s++) start_stream(s);
  wait_active(0, 6);
  latency_check = 1'b1;
  run_traffic(0, 6, 6, FE_FREE);
  check_registers(0, 6);
endtask

// COMMIT
// A commit lowers qp_max to 25 and raises the rate of one stream at G = 4 with one HGOP per
// intra period. Written just before the frame end of frame 1 it is carried by that frame end,
// written just after it by the frame end of frame 2, and both land on frame 4.
localparam int COMMIT_QP_MAX = 25;

task automatic commit_run(int s, int first, int count, bit early, int mode, int guard);
  apb_command command;
  int rate;
  int bad_early;
  int bad_late;
  logic [15:0] frame;
  logic [5:0] qp;

  reset_block();
  set_guard(30000);
  for (int t = first; t < first + count; t++) begin
    config_stream(t, t % NUM_PORTS, 8, default_rate(t, 8), 2, 0, 10, 51, 2, 1);
  end
  for (int t = first; t < first + count; t++) start_stream(t);
  wait_active(first, count);
  set_guard(guard);
  for (int t = 0; t < NUM_STREAMS; t++) qp_log[t].delete();
  start_traffic(first, count, 5, mode);

  // new shadow values during frame 1, the commit around the frame end of frame 1
  rate = default_rate(s, 8);
  while (stream_frame[s] != 1) @(negedge clk);
  apb_write(stream_reg(s, OFFSET_CFG0), (s % NUM_PORTS) | (2 << 4) | (10 << 8) |
                                        (COMMIT_QP_MAX << 16) | (2 << 24));
  apb_write(stream_reg(s, OFFSET_BITS_PER_FRAME), 2 * rate);
  if (early) begin
    fe_mode = FE_OFF;
    while (!stream_fe_ready(s) || cycle < stream_last_fe[s] + guard - 4) @(negedge clk);
  end else begin
    while (stream_frame[s] != 2) @(negedge clk);
  end
  apb_access(1'b1, stream_reg(s, OFFSET_CTRL), CTRL_ENABLE | CTRL_COMMIT, 'hF, command);
  fe_mode = mode;
  if (early) while (stream_frame[s] != 2) @(negedge clk);
  $display("commit of stream %0d accepted @%0d, frame end of frame 1 @%0d", s,
           command.accept_cycle, stream_last_fe[s]);
  if (early != (command.accept_cycle < stream_last_fe[s])) begin
    note_mismatch($sformatf("commit @%0d on the wrong side of the frame end @%0d",
                            command.accept_cycle, stream_last_fe[s]));
  end

  // a shadow write while the commit is pending, and CTRL.commit
  apb_write(stream_reg(s, OFFSET_WEIGHTS_B), 'h0909);
  apb_check(stream_reg(s, OFFSET_CTRL));
  while (!traffic_done()) @(negedge clk);
  fe_mode = FE_OFF;
  check_registers(first, count);
  apb_check(stream_reg(s, OFFSET_CTRL));

  bad_early = 1;
  bad_late = 0;
  for (int k = 0; k < qp_log[s].size(); k++) begin
    frame = qp_log[s][k][42:27];
    qp = qp_log[s][k][8:3];
    if (frame < 4 && qp > COMMIT_QP_MAX) bad_early = 0;
    if (frame >= 4 && qp > COMMIT_QP_MAX) bad_late++;
  end
  if (bad_early) note_mismatch($sformatf("stream %0d: no QP above %0d before frame 4", s,
                                         COMMIT_QP_MAX));
  if (bad_late > 0) note_mismatch($sformatf("stream %0d: %0d QPs above %0d from frame 4 on", s,
                                            bad_late, COMMIT_QP_MAX));
endtask

task automatic test_commit_quiet();
  commit_run(0, 0, 1, 1'b1, FE_FREE, 3000);
  commit_run(0, 0, 1, 1'b0, FE_FREE, 3000);
endtask

// Stream 63 is the last job of every frame-end transfer, so a commit written just after the
// frame end is still ahead of that stream's job.
task automatic test_commit_load();
  commit_run(NUM_STREAMS - 1, 0, NUM_STREAMS, 1'b1, FE_SYNC, 30000);
  commit_run(NUM_STREAMS - 1, 0, NUM_STREAMS, 1'b0, FE_SYNC, 30000);
endtask

// ACCURACY
// One stream each at G = 4, 8 and 16 with intra periods of 32 frames of 99 blocks, against the
// drifting plant with 15% noise per block. The error ratio of an intra period is the sum over
// its frames of |T - S| over the sum of T, with T the target of the frame's record and S the
// bits fed back for the frame. The bitrate deviation is |sum of S - BITS_PER_FRAME * 32| over
// BITS_PER_FRAME * 32.
localparam real ACCURACY_RATIO = 0.08;
localparam real ACCURACY_PERIODS = 0.90;
localparam real ACCURACY_TWIN = 0.99;
localparam int ACCURACY_BLOCKS = 99;
localparam int ACCURACY_PERIOD = 32;
localparam int ACCURACY_QP_STEP = 16;  // LOOP_CTRL at its reset value
localparam int ACCURACY_TARGET_SPREAD = 8;
localparam int ACCURACY_LOOP_CTRL = 'h0000_4800 | ACCURACY_QP_STEP | (ACCURACY_TARGET_SPREAD << 16);

// Step limit and target bound as seen in the records. A record that begins an intra period is
// limited against the previous such record (slot 5), every other one against the previous one of
// its level. A record whose target per block is at or below xi2 was forced to qp_max, and is
// neither checked nor taken as the next one's reference. The records do not say which records
// took the initial-QP rule, so a record whose level has no frame at least two frames before it
// (no history entry when it was prepared) counts as one. This holds only while every frame adds
// its entry, as in the tests that call this. A rate and structure commit clears the references
// at the frames listed in clear. Each level's targets in one HGOP lie within Tmid +- Tmid * b / 16.
function automatic void check_loop_limits(int s, int frames, int gop, int period, int blocks,
                                          int qp_step, int target_spread, int clear[$],
                                          output int step[6], output real spread[5],
                                          output int forced, output int after_forced);
  frame_record_t record;
  int previous[6];
  bit seen[6];
  bit was_forced[6];
  bit level_done[5];
  longint high[5];
  longint low[5];
  longint per_block;
  int slot;
  int change;

  forced = 0;
  after_forced = 0;
  for (int l = 0; l < 6; l++) begin
    step[l] = 0;
    seen[l] = 1'b0;
    was_forced[l] = 1'b0;
  end
  for (int l = 0; l < 5; l++) begin
    spread[l] = 1.0;
    level_done[l] = 1'b0;
  end
  for (int f = 0; f < frames; f++) begin
    if (f >= 2 && frame_records[s].exists(f - 2)) level_done[frame_records[s][f - 2].level] = 1'b1;
    foreach (clear[i]) begin
      if (clear[i] == f) begin
        for (int l = 0; l < 6; l++) seen[l] = 1'b0;
      end
    end
    if (!frame_records[s].exists(f)) continue;
    record = frame_records[s][f];
    slot = f % period == 0 ? 5 : record.level;
    per_block = (16 * record.target) / blocks;
    if (per_block <= record.xi2) begin
      forced++;
      was_forced[slot] = 1'b1;
      continue;
    end
    if (!level_done[record.level]) continue;
    if (seen[slot]) begin
      change = record.frame_qp - previous[slot];
      if (change < 0) change = -change;
      if (change > step[slot]) step[slot] = change;
      if (change > qp_step) begin
        note_mismatch($sformatf("stream %0d frame %0d: frame QP %0d after %0d in slot %0d, the step limit is %0d",
                                s, f, record.frame_qp, previous[slot], slot, qp_step));
      end
    end
    if (was_forced[slot]) after_forced++;
    was_forced[slot] = 1'b0;
    previous[slot] = record.frame_qp;
    seen[slot] = 1'b1;
  end

  for (int first = 0; first + gop <= frames; first += gop) begin
    for (int l = 0; l < 5; l++) begin
      high[l] = -1;
      low[l] = -1;
    end
    for (int f = first; f < first + gop; f++) begin
      if (!frame_records[s].exists(f)) continue;
      record = frame_records[s][f];
      if (high[record.level] < 0 || record.target > high[record.level]) high[record.level] = record.target;
      if (low[record.level] < 0 || record.target < low[record.level]) low[record.level] = record.target;
    end
    for (int l = 0; l < 5; l++) begin
      if (high[l] < 0) continue;
      if (high[l] * (16 - target_spread) > low[l] * (16 + target_spread)) begin
        note_mismatch($sformatf("stream %0d HGOP from frame %0d: level %0d targets from %0d to %0d, beyond the bound",
                                s, first, l, low[l], high[l]));
      end
      if (low[l] > 0 && real'(high[l]) / real'(low[l]) > spread[l]) begin
        spread[l] = real'(high[l]) / real'(low[l]);
      end else if (low[l] == 0 && high[l] > 0) begin
        spread[l] = 1.0e9;
      end
    end
  end
endfunction

function automatic void show_period(int s, int first);
  frame_record_t record;
  real mean_qp;
  $display("  frame level  target    bits frame_qp mean_qp  sigma      xi1     xi2");
  for (int f = first; f < first + ACCURACY_PERIOD; f++) begin
    if (!frame_records[s].exists(f)) begin
      $display("  %5d  no record", f);
      continue;
    end
    record = frame_records[s][f];
    mean_qp = frame_qp_count[s].exists(f) ? real'(frame_qp_sum[s][f]) / frame_qp_count[s][f] : 0.0;
    $display("  %5d %5d %7d %7d %8d %7.2f %6.3f %8.2f %7.2f", f, record.level, record.target,
             frame_bits[s].exists(f) ? frame_bits[s][f] : 0, record.frame_qp, mean_qp,
             real'(record.sigma) / 4096.0, $pow(2.0, real'(record.log2_xi1) / 4096.0),
             real'(record.xi2) / 16.0);
  end
endfunction

// Scores the intra periods of one stream and checks its records against LOOP_CTRL. Returns the
// periods within the error ratio.
function automatic int score_periods(int s, int periods, int gop_log2, int blocks, int rate,
                                     string label);
  int passing;
  longint spent;
  longint target_sum;
  longint error_sum;
  bit complete;
  real ratio;
  real deviation;
  int step[6];
  real spread[5];
  int forced;
  int after_forced;
  int clear[$];
  string line;

  passing = 0;
  for (int k = 0; k < periods; k++) begin
    spent = 0;
    target_sum = 0;
    error_sum = 0;
    complete = 1'b1;
    for (int f = k * ACCURACY_PERIOD; f < (k + 1) * ACCURACY_PERIOD; f++) begin
      if (!frame_records[s].exists(f) || !frame_bits[s].exists(f)) begin
        complete = 1'b0;
        continue;
      end
      spent += frame_bits[s][f];
      target_sum += frame_records[s][f].target;
      error_sum += frame_bits[s][f] > frame_records[s][f].target ?
          frame_bits[s][f] - frame_records[s][f].target :
          frame_records[s][f].target - frame_bits[s][f];
    end
    ratio = target_sum > 0 ? real'(error_sum) / real'(target_sum) : 1.0;
    deviation = real'(spent) / (real'(rate) * ACCURACY_PERIOD) - 1.0;
    if (deviation < 0.0) deviation = -deviation;
    $display("%s intra period %0d: error ratio %0.3f, bitrate deviation %0.3f", label, k, ratio,
             deviation);
    if (!complete) begin
      note_mismatch($sformatf("stream %0d intra period %0d lacks a record or the bits of a frame",
                              s, k));
    end else if (ratio <= ACCURACY_RATIO) begin
      passing++;
      continue;
    end
    $display("intra period %0d of stream %0d (%s) missed:", k, s, label);
    show_period(s, k * ACCURACY_PERIOD);
  end
  $display("accuracy at %s: %0d of %0d intra periods within %0.2f", label, passing, periods,
           ACCURACY_RATIO);

  check_loop_limits(s, ACCURACY_PERIOD * periods, 1 << gop_log2, ACCURACY_PERIOD, blocks,
                    ACCURACY_QP_STEP, ACCURACY_TARGET_SPREAD, clear, step, spread, forced,
                    after_forced);
  line = $sformatf(" I %0d,", step[5]);
  for (int l = 0; l <= gop_log2; l++) line = {line, $sformatf(" %0d", step[l])};
  line = {line, ", target spread per level"};
  for (int l = 0; l <= gop_log2; l++) line = {line, $sformatf(" %0.2f", spread[l])};
  $display("%s: largest frame-QP step per level%s", label, line);
  if (real'(passing) < ACCURACY_PERIODS * periods) begin
    note_mismatch($sformatf("%s: %0d of %0d intra periods within the error ratio, the specification asks 90%%",
                            label, passing, periods));
  end
  return passing;
endfunction

function automatic void score_twin(int total_passing, int total);
  real twin_share;
  twin_share = twin_compared == 0 ? 0.0 : 1.0 - real'(twin_outside) / real'(twin_compared);
  $display("accuracy: %0d of %0d intra periods within %0.2f (%0.1f%%), twin QP within 1 on %0.2f%% of %0d blocks",
           total_passing, total, ACCURACY_RATIO, 100.0 * total_passing / total,
           100.0 * twin_share, twin_compared);
  if (twin_compared == 0 || twin_share < ACCURACY_TWIN) begin
    note_mismatch($sformatf("twin QP within 1 on %0.2f%% of blocks, the specification asks 99%%",
                            100.0 * twin_share));
  end
endfunction

task automatic test_accuracy();
  int periods;
  int frames;
  int total;
  int total_passing;

  periods = 10;
  void'($value$plusargs("periods=%d", periods));
  frames = ACCURACY_PERIOD * periods;
  reset_block();
  set_guard(2000);
  set_fb_timeout(1800);
  apb_write(REG_LOOP_CTRL, ACCURACY_LOOP_CTRL);
  for (int s = 0; s < 3; s++) begin
    config_stream(s, s, ACCURACY_BLOCKS, default_rate(s, ACCURACY_BLOCKS), 2 + s, 0, 10, 51, 2,
                  ACCURACY_PERIOD >> (2 + s));
  end
  for (int s = 0; s < 3; s++) start_stream(s);
  wait_active(0, 3);
  watchdog_edges = total_edges + longint'(frames) * ACCURACY_BLOCKS * 60 + 100000;
  twin_check = 1'b1;
  record_capture = 1'b1;
  run_traffic(0, 3, frames, FE_FREE);
  wait_quiet();
  check_registers(0, 3);

  total = 0;
  total_passing = 0;
  for (int s = 0; s < 3; s++) begin
    total_passing += score_periods(s, periods, 2 + s, ACCURACY_BLOCKS,
                                   default_rate(s, ACCURACY_BLOCKS), $sformatf("G = %0d", 4 << s));
    total += periods;
  end
  score_twin(total_passing, total);
endtask

// ACCURACY ON SMALL FRAMES
// Stream 1 on port 1 runs from reset once per G, against the random-walk plant, with up to
// eight requests unanswered and each feedback 5 to 40 cycles after its response. The buffer
// holds 40 frames and its watermarks are out of reach.
localparam int SMALL_BLOCKS = 8;
localparam int SMALL_RATE = 880;
localparam int SMALL_BUFFER = 35200;
localparam int SMALL_GUARD = 480;
localparam int SMALL_FB_TIMEOUT = 400;
localparam int SMALL_WEIGHTS_A = 'h10_14_20_30;  // I 3.0, P 2.0, B1 1.25, B2 1.0
localparam int SMALL_WEIGHTS_B = 'h0A0C;  // B3 0.75, B4 0.625

// This guard and timeout break the rule of Timeout and guard, and a frame job can outlast the
// guard. The block then ignores the frame end while the model takes it, so each frame end is
// held until JOB_TIME shows that the previous job has finished.
task automatic small_traffic(input int frames, output int held, output longint longest);
  logic [NUM_STREAMS-1:0] mask;
  longint allowed;
  int job_time;

  held = 0;
  longest = 0;
  mask = '0;
  mask[1] = 1'b1;
  start_traffic(1, 1, frames, FE_OFF);
  while (!traffic_done()) begin
    allowed = stream_last_fe[1] + SMALL_GUARD;
    while (!stream_fe_ready(1) || (stream_had_fe[1] && cycle < allowed)) @(negedge clk);
    if (stream_had_fe[1]) begin
      apb_read(stream_reg(1, OFFSET_JOB_TIME), job_time);
      if (job_time <= stream_last_fe[1]) held++;
      while (job_time <= stream_last_fe[1]) apb_read(stream_reg(1, OFFSET_JOB_TIME), job_time);
      if (cycle - allowed > longest) longest = cycle - allowed;
    end
    send_frame_end(mask);
  end
endtask

task automatic accuracy_small_run(input int gop_log2, input int periods, output int passing);
  int frames;
  int held;
  longint longest;
  string label;

  frames = ACCURACY_PERIOD * periods;
  label = $sformatf("N = %0d, G = %0d", SMALL_BLOCKS, 1 << gop_log2);
  reset_block();
  set_guard(SMALL_GUARD);
  set_fb_timeout(SMALL_FB_TIMEOUT);
  config_stream(1, 1, SMALL_BLOCKS, SMALL_RATE, gop_log2, 0, 10, 51, 2,
                ACCURACY_PERIOD >> gop_log2);
  apb_write(stream_reg(1, OFFSET_BUF_SIZE), SMALL_BUFFER);
  apb_write(stream_reg(1, OFFSET_BUF_INIT), SMALL_BUFFER / 2);
  apb_write(stream_reg(1, OFFSET_BUF_HIGH), 'h7FFF_FFFF);
  apb_write(stream_reg(1, OFFSET_BUF_LOW), 'h8000_0000);
  apb_write(stream_reg(1, OFFSET_WEIGHTS_A), SMALL_WEIGHTS_A);
  apb_write(stream_reg(1, OFFSET_WEIGHTS_B), SMALL_WEIGHTS_B);

  prepare_walk(1, frames);
  frame_records[1].delete();
  frame_bits[1].delete();
  frame_qp_sum[1].delete();
  frame_qp_count[1].delete();
  start_stream(1);
  wait_active(1, 1);
  watchdog_edges = total_edges + longint'(frames) * 4 * SMALL_GUARD + 100000;
  small_traffic(frames, held, longest);
  wait_quiet();
  check_registers(1, 1);
  $display("%s: %0d of %0d frame ends held for the previous job, at most %0d cycles past the guard",
           label, held, frames - 1, longest);
  passing = score_periods(1, periods, gop_log2, SMALL_BLOCKS, SMALL_RATE, label);
endtask

task automatic test_accuracy_small();
  int periods;
  int passing;
  int total;
  int total_passing;

  periods = 10;
  void'($value$plusargs("periods=%d", periods));
  walk_plant = 1'b1;
  fb_delay_min = 5;
  fb_delay_max = 40;
  stream_request_limit = 8;
  port_spacing[1] = 1;
  twin_check = 1'b1;
  record_capture = 1'b1;

  total = 0;
  total_passing = 0;
  for (int gop_log2 = 2; gop_log2 <= 4; gop_log2++) begin
    accuracy_small_run(gop_log2, periods, passing);
    total_passing += passing;
    total += periods;
  end
  score_twin(total_passing, total);
endtask

// NO RECORD
// GUARD_CYCLES is lowered below the time the job of a frame takes, because every frame waits
// for its timeout before the job can read its totals. Frame ends follow each other at the
// guard, and a request goes out in the cycle of each frame end.
task automatic test_no_record();
  logic [NUM_STREAMS-1:0] mask;
  longint at;

  reset_block();
  config_stream(0, 0, 2, default_rate(0, 2));
  start_stream(0);
  wait_active(0, 1);
  set_fb_timeout(150);
  set_guard(160);
  mask = '0;
  mask[0] = 1'b1;
  for (int f = 0; f < 6; f++) begin
    feedback_rule(0, f, 0, FB_DROP);
    if (f == 0) send_request(0, 0, f, 0, -1, STATUS_OK);
    wait_quiet();
    at = f == 0 ? cycle + 4 : fe_last_cycle + guard_cycles;
    send_request(0, 0, f + 1, 0, at);
    send_frame_end(mask, at);
    wait_quiet();
  end
  $display("responses with status NO_RECORD: %0d", status_seen[STATUS_NO_RECORD]);
  if (status_seen[STATUS_NO_RECORD] == 0) note_mismatch("no request was answered NO_RECORD");
  check_registers(0, 1);
endtask

// IDENTICAL Q VALUES
// A stream of G = 1 with still statistics is held at QP 30 by qp_min = qp_max for 20 frames, more
// than the 16 entries of its level's history, and a commit then opens the limits to 10 and 51
// from record 20 on. While every entry has the same Q and statistics the fit is singular, so the
// records up to 21 keep the default sigma, xi2 and log2 xi1 (the last less the offset). After the
// release the QPs move and the fit resumes. Every QP is checked against the model as in every
// test.
task automatic test_identical_q();
  localparam int BLOCKS = 8;
  localparam int HOLD = 20;
  localparam int FRAMES = 40;
  localparam int HELD_QP = 30;
  frame_record_t record;
  logic [15:0] frame;
  logic [5:0] qp;
  int held_off;
  int released;
  int kept;
  int refitted;

  reset_block();
  set_guard(2000);
  set_fb_timeout(1500);
  stream_pattern[0] = PATTERN_STILL;
  config_stream(0, 0, BLOCKS, default_rate(0, BLOCKS), 0, 0, HELD_QP, HELD_QP, 2, 4);
  start_stream(0);
  wait_active(0, 1);
  for (int s = 0; s < NUM_STREAMS; s++) qp_log[s].delete();
  record_capture = 1'b1;
  start_traffic(0, 1, FRAMES, FE_FREE);

  // the commit is carried by the frame end of frame HOLD - 2 and applies at record HOLD
  while (stream_frame[0] != HOLD - 2) @(negedge clk);
  apb_write(stream_reg(0, OFFSET_CFG0), (10 << 8) | (51 << 16) | (2 << 24));
  apb_write(stream_reg(0, OFFSET_CTRL), CTRL_ENABLE | CTRL_COMMIT);
  while (!traffic_done()) @(negedge clk);
  fe_mode = FE_OFF;
  wait_quiet();
  check_registers(0, 1);

  held_off = 0;
  released = 0;
  foreach (qp_log[0][k]) begin
    frame = qp_log[0][k][42:27];
    qp = qp_log[0][k][8:3];
    if (frame < HOLD && qp != HELD_QP) held_off++;
    if (frame >= HOLD && qp != HELD_QP) released++;
  end
  if (held_off > 0) note_mismatch($sformatf("%0d QPs of the held frames differ from %0d", held_off,
                                            HELD_QP));
  if (released == 0) note_mismatch("no QP moved after the release");

  kept = 0;
  refitted = 0;
  for (int f = 2; f < FRAMES; f++) begin
    if (!frame_records[0].exists(f)) begin
      note_mismatch($sformatf("frame %0d: no record seen", f));
      continue;
    end
    record = frame_records[0][f];
    if (record.sigma == 'h1000 && record.xi2 == 0 && record.log2_xi1 - record.xoff == 'h7000) begin
      if (f <= HOLD + 1) kept++;
    end else if (f <= HOLD + 1) begin
      note_mismatch($sformatf("record %0d left the defaults while the history was singular", f));
    end else begin
      refitted++;
    end
  end
  $display("identical Q: %0d records kept the defaults while held, %0d records after the release carry a fit, %0d QPs moved",
           kept, refitted, released);
  if (refitted == 0) note_mismatch("the fit never resumed after the release");
endtask

// LOOP LIMITS AWAY FROM RESET
// One stream at G = 4 with two HGOPs per period and I, P and B weights of 8.0, 2.0 and 1.0, so
// the I frames' QPs lie far below the P frames'. A rate commit written in frame 12 drops the
// rate to 1/64 at record 16, where a target per block at or below xi2 forces qp_max, and a
// second one in frame 28 restores it at record 32, where the model takes over again from
// cleared step state.
localparam int LIMITS_BLOCKS = 32;
localparam int LIMITS_PERIOD = 8;
localparam int LIMITS_FRAMES = 48;
localparam int LIMITS_QP_STEP = 2;
localparam int LIMITS_TARGET_SPREAD = 2;
localparam int LIMITS_LOOP_CTRL = LIMITS_QP_STEP | (2 << 8) | (12 << 12) | (LIMITS_TARGET_SPREAD << 16);

task automatic limits_commit(int frame, int bits_per_frame);
  apb_command command;
  while (stream_frame[0] != frame) @(negedge clk);
  apb_write(stream_reg(0, OFFSET_BITS_PER_FRAME), bits_per_frame);
  apb_access(1'b1, stream_reg(0, OFFSET_CTRL), CTRL_ENABLE | CTRL_COMMIT, 'hF, command);
  $display("rate commit of %0d bits per frame accepted @%0d in frame %0d", bits_per_frame,
           command.accept_cycle, stream_frame[0]);
endtask

task automatic test_loop_limits();
  int rate;
  int step[6];
  real spread[5];
  int forced;
  int after_forced;
  int clear[$];

  reset_block();
  set_guard(2000);
  set_fb_timeout(1800);
  apb_write(REG_LOOP_CTRL, LIMITS_LOOP_CTRL);
  apb_check(REG_LOOP_CTRL);
  rate = default_rate(0, LIMITS_BLOCKS);
  config_stream(0, 0, LIMITS_BLOCKS, rate, 2, 0, 10, 51, 2, LIMITS_PERIOD / 4);
  apb_write(stream_reg(0, OFFSET_WEIGHTS_A), 32'h10_10_20_80);
  apb_write(stream_reg(0, OFFSET_WEIGHTS_B), 32'h0000_1010);
  start_stream(0);
  wait_active(0, 1);
  watchdog_edges = total_edges + longint'(LIMITS_FRAMES) * LIMITS_BLOCKS * 200 + 100000;
  record_capture = 1'b1;
  start_traffic(0, 1, LIMITS_FRAMES, FE_FREE);
  limits_commit(12, rate / 64);
  limits_commit(28, rate);
  while (!traffic_done()) @(negedge clk);
  fe_mode = FE_OFF;
  wait_quiet();
  check_registers(0, 1);

  // Both commits are carried by frame end 12 or 13 (28 or 29) and apply at the next period.
  clear.push_back(16);
  clear.push_back(32);
  check_loop_limits(0, LIMITS_FRAMES, 4, LIMITS_PERIOD, LIMITS_BLOCKS, LIMITS_QP_STEP,
                    LIMITS_TARGET_SPREAD, clear, step, spread, forced, after_forced);
  $display("loop limits: largest step I %0d, levels %0d %0d %0d, %0d forced records, %0d model records after one",
           step[5], step[0], step[1], step[2], forced, after_forced);
  if (forced == 0) note_mismatch("no record was forced to qp_max, so that path went unchecked");
  if (after_forced == 0) note_mismatch("no model record followed a forced one in its slot");
endtask
