// WHOLE-JOB TIMES
// A job is ready at the later of its frame end and its frame's completion. A job ready no later
// than the job before it is held to the job time from that job's finish and counts in the mean.
// Any other job, the first of a run among them, is held to its ready bound, the later of
// JOB_RUN_FIRST after its ready cycle and a job time after the previous finish, and its job time
// is kept apart.
localparam int JOB_GAP_LIMIT = 262;  // specification's job time
localparam int JOB_GAP_MEAN = 200;  // specification's mean job time
localparam int JOB_RUN_FIRST = 480;  // specification's bound on a job from its ready cycle

typedef struct {
  longint sum;  // gaps of jobs ready no later than the previous job
  int count;
  longint worst;
  int worst_stream;
  int worst_frame;
  int over;
  longint late_worst;  // job times of jobs ready after the previous job
  int late_stream;
  int late_frame;
  int late;
  int late_over;
  longint late_slack;  // least slack against the ready bound
} job_gaps_t;

function automatic job_gaps_t no_job_gaps();
  job_gaps_t gaps;
  gaps = '{default: 0};
  gaps.worst = -1;
  gaps.late_worst = -1;
  gaps.late_slack = JOB_RUN_FIRST;
  return gaps;
endfunction

// The frame is complete at its frame end, or at its last feedback if that came later, or at
// its timeout if feedback was dropped or came later still.
function automatic longint frame_complete(int s, int frame, longint fe_cycle);
  longint complete;
  complete = fe_cycle;
  if (frame_fed[s].exists(frame) && frame_fed[s][frame] > complete) complete = frame_fed[s][frame];
  if (frame_lost[s].exists(frame) || complete > fe_cycle + fb_timeout_cycles) begin
    complete = fe_cycle + fb_timeout_cycles;
  end
  return complete;
endfunction

// Jobs are given in the order they ran, each with its frame, and previous is the finish of the
// job before the first of them (-1 for none). The first job given has no earlier ready cycle to compare with, so it is
// held to its ready bound. With limit set, every gap over the job time is a mismatch. The ready
// bound is checked whatever limit is.
// A start job shows no finish, so the job given at index start_before, which ran behind one, is
// held to two job times after the job before the start. Where that job is ready after the one
// before, its ready bound takes the same two job times, because the start's own ready cycle is
// not known here.
function automatic void measure_job_frames(inout job_gaps_t total, input string label,
                                           input int frames[$], input int streams[$],
                                           input longint ready[$], input longint finish[$],
                                           input longint previous, input bit limit,
                                           input int start_before = -1);
  job_gaps_t gaps;
  string gap_text;
  string late_text;
  string behind_text;
  longint gap;
  longint gap_limit;
  longint latency;
  longint job_time;
  longint bound;
  bit behind;

  gaps = no_job_gaps();
  gap_text = "";
  late_text = "";
  for (int k = 0; k < streams.size(); k++) begin
    behind = (k == start_before);
    behind_text = behind ? " (behind a start)" : "";
    gap_limit = behind ? 2 * JOB_GAP_LIMIT : JOB_GAP_LIMIT;
    gap = finish[k] - previous;

    // ready no later than the previous job
    if (k > 0 && ready[k] <= ready[k - 1]) begin
      gap_text = {gap_text, $sformatf(" %0d:%0d%s", streams[k], gap, behind_text)};
      if (!behind) begin
        gaps.sum += gap;
        gaps.count++;
        if (gap > gaps.worst) begin
          gaps.worst = gap;
          gaps.worst_stream = streams[k];
          gaps.worst_frame = frames[k];
        end
      end
      if (gap > gap_limit) begin
        gaps.over++;
        if (limit) begin
          note_mismatch($sformatf("stream %0d: job of frame %0d finished %0d cycles after the previous, limit %0d",
                                  streams[k], frames[k], gap, gap_limit));
        end
      end
      previous = finish[k];
      continue;
    end

    // ready after the previous job
    latency = finish[k] - ready[k];
    job_time = (previous > ready[k]) ? gap : latency;
    bound = ready[k] + JOB_RUN_FIRST;
    if (previous >= 0 && previous + gap_limit > bound) bound = previous + gap_limit;
    late_text = {late_text, $sformatf(" %0d:%0d", streams[k], job_time)};
    if (previous > ready[k]) late_text = {late_text, $sformatf(" (%0d from ready)", latency)};
    late_text = {late_text, behind_text};
    gaps.late++;
    if (!behind && job_time > gaps.late_worst) begin
      gaps.late_worst = job_time;
      gaps.late_stream = streams[k];
      gaps.late_frame = frames[k];
    end
    if (bound - finish[k] < gaps.late_slack) gaps.late_slack = bound - finish[k];
    if (finish[k] > bound) begin
      gaps.late_over++;
      note_mismatch($sformatf("stream %0d: job of frame %0d ready @%0d finished @%0d, past the later of %0d after ready and %0d after the previous finish @%0d",
                              streams[k], frames[k], ready[k], finish[k], JOB_RUN_FIRST, gap_limit,
                              previous));
    end
    previous = finish[k];
  end

  $display("jobs of %s: ready after the previous (stream:cycles)%s, gaps%s", label, late_text,
           gap_text);
  if (gaps.count > 0) begin
    $display("jobs of %s: gap mean %0.1f worst %0d over %0d gaps, %0d over %0d", label,
             real'(gaps.sum) / gaps.count, gaps.worst, gaps.count, gaps.over, JOB_GAP_LIMIT);
  end
  add_job_gaps(total, gaps);
endfunction

// The same for jobs that all belong to one frame
function automatic void measure_jobs(inout job_gaps_t total, input int frame, input int streams[$],
                                     input longint ready[$], input longint finish[$],
                                     input longint previous, input bit limit,
                                     input int start_before = -1);
  int frames[$];
  foreach (streams[k]) frames.push_back(frame);
  measure_job_frames(total, $sformatf("frame %0d", frame), frames, streams, ready, finish,
                     previous, limit, start_before);
endfunction

function automatic void add_job_gaps(inout job_gaps_t total, input job_gaps_t gaps);
  total.sum += gaps.sum;
  total.count += gaps.count;
  total.over += gaps.over;
  total.late += gaps.late;
  total.late_over += gaps.late_over;
  if (gaps.worst > total.worst) begin
    total.worst = gaps.worst;
    total.worst_stream = gaps.worst_stream;
    total.worst_frame = gaps.worst_frame;
  end
  if (gaps.late_slack < total.late_slack) total.late_slack = gaps.late_slack;
  if (gaps.late_worst > total.late_worst) begin
    total.late_worst = gaps.late_worst;
    total.late_stream = gaps.late_stream;
    total.late_frame = gaps.late_frame;
  end
endfunction

function automatic real job_gap_mean(job_gaps_t total);
  return total.count > 0 ? real'(total.sum) / total.count : 0.0;
endfunction

function automatic void report_job_gaps(string what, job_gaps_t total);
  string text;
  text = $sformatf("whole-job times %s: gap mean %0.1f worst %0d (stream %0d frame %0d)", what,
                   job_gap_mean(total), total.worst, total.worst_stream, total.worst_frame);
  text = {text, $sformatf(" over %0d gaps, %0d over %0d,", total.count, total.over,
                          JOB_GAP_LIMIT)};
  text = {text, $sformatf(" job time of jobs ready after the previous worst %0d (stream %0d frame %0d)",
                          total.late_worst, total.late_stream, total.late_frame)};
  text = {text, $sformatf(" over %0d jobs, %0d past their ready bound (least slack %0d)", total.late,
                          total.late_over, total.late_slack)};
  $display("%s", text);
endfunction

// Reports gaps with full histories and holds them to the specification's mean. Finding none is
// a mismatch, so the check cannot pass empty.
function automatic void check_mean_gaps(string what, job_gaps_t gaps);
  report_job_gaps(what, gaps);
  if (gaps.count == 0) begin
    note_mismatch($sformatf("no gap measured %s with full histories", what));
  end else if (job_gap_mean(gaps) > JOB_GAP_MEAN) begin
    note_mismatch($sformatf("mean gap %0.1f %s with full histories, limit %0d", job_gap_mean(gaps),
                            what, JOB_GAP_MEAN));
  end
endfunction

// JOB TIMES
// Each stream's job of the last frame end must finish within the specification's 30,000 cycles,
// and the jobs of one frame-end transfer finish in ascending stream order. The gaps of jobs
// ready no later than the one before are printed but not held to the job time. Every other job
// is held to its ready bound. The jobs of the frame end before have all finished by the guard of
// 30,000, so the first job is held to JOB_RUN_FIRST after its ready cycle.
task automatic check_job_times(int first, int count, longint fe_cycle, int frame);
  int job_frame;
  int job_time;
  longint previous;
  longint longest;
  int streams[$];
  longint ready[$];
  longint finish[$];
  job_gaps_t total;

  wait_until(fe_cycle + 30000 + 1);
  previous = fe_cycle;
  longest = -1;
  for (int s = first; s < first + count; s++) begin
    apb_read(stream_reg(s, OFFSET_JOB_FRAME), job_frame);
    apb_read(stream_reg(s, OFFSET_JOB_TIME), job_time);
    if (job_frame[31] != 1'b1 || job_frame[15:0] != 16'(frame)) begin
      note_mismatch($sformatf("stream %0d: JOB_FRAME 0x%08h, expected frame %0d finished", s,
                              job_frame, frame));
      continue;
    end
    if (longint'(unsigned'(job_time)) <= fe_cycle ||
                 longint'(unsigned'(job_time)) > fe_cycle + 30000) begin
      note_mismatch($sformatf("stream %0d: job of frame %0d finished @%0d, frame end @%0d", s,
                              frame, unsigned'(job_time), fe_cycle));
    end else if (longint'(unsigned'(job_time)) < previous) begin
      note_mismatch($sformatf("stream %0d: job finished @%0d, before the previous stream's @%0d",
                              s, unsigned'(job_time), previous));
    end
    previous = longint'(unsigned'(job_time));
    if (previous - fe_cycle > longest) longest = previous - fe_cycle;
    streams.push_back(s);
    ready.push_back(frame_complete(s, frame, fe_cycle));
    finish.push_back(previous);
  end
  $display("jobs of frame %0d: the last finished %0d cycles after the frame end, limit 30000",
           frame, longest);

  total = no_job_gaps();
  measure_jobs(total, frame, streams, ready, finish, -1, 1'b0);
  report_job_gaps($sformatf("of frame %0d", frame), total);
endtask

task automatic check_no_stall();
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (stall_cycles[p] != 0) begin
      note_mismatch($sformatf("port %0d: request ready low for %0d cycles at the specified load",
                              p, stall_cycles[p]));
    end
  end
endtask

// FULL LOAD
task automatic test_full_load();
  int frames;
  frames = 3;
  void'($value$plusargs("frames=%d", frames));
  reset_block();
  set_guard(30000);
  setup_streams(0, NUM_STREAMS, 40);
  latency_check = 1'b1;
  run_traffic(0, NUM_STREAMS, frames, FE_SYNC);
  if (fe_last_mask != '1) note_mismatch("the last frame end did not carry all 64 streams");
  check_no_stall();
  check_job_times(0, NUM_STREAMS, fe_last_cycle, frames - 1);
  check_registers(0, NUM_STREAMS);
endtask

// FULL LOAD WITH ALIGNED PORTS
// All four ports send in the same cycle, so the fourth request of each slot waits behind the
// other three. This is the worst case of the 40-cycle bound.
task automatic test_full_load_aligned();
  int frames;
  frames = 1;
  void'($value$plusargs("frames=%d", frames));
  for (int p = 0; p < NUM_PORTS; p++) port_phase[p] = 0;
  reset_block();
  set_guard(30000);
  setup_streams(0, NUM_STREAMS, 40);
  latency_check = 1'b1;
  run_traffic(0, NUM_STREAMS, frames, FE_SYNC);
  if (fe_last_mask != '1) note_mismatch("the last frame end did not carry all 64 streams");
  check_no_stall();
  check_registers(0, NUM_STREAMS);
endtask

// REFIT BOUND
// Every stream ends its frame in one transfer under full load while the entropy coders are 256
// blocks behind, so the jobs wait for the last feedback before they can finish.
task automatic test_refit_bound();
  int frames;
  frames = 2;
  void'($value$plusargs("frames=%d", frames));
  reset_block();
  set_guard(30000);
  setup_streams(0, NUM_STREAMS, 40);
  for (int p = 0; p < NUM_PORTS; p++) port_fb_offset[p] = 256 * port_spacing[p];
  latency_check = 1'b1;
  run_traffic(0, NUM_STREAMS, frames, FE_SYNC);
  if (fe_last_mask != '1) note_mismatch("the last frame end did not carry all 64 streams");
  check_no_stall();
  check_job_times(0, NUM_STREAMS, fe_last_cycle, frames - 1);
  check_registers(0, NUM_STREAMS);
endtask

// LARGEST FRAME
// Only the first and last 64 blocks of each 138,240-block frame are sent, which is enough to
// reach both ends of the block index and the ledger's counts.
task automatic test_big_frame();
  localparam int BIG = 138240;
  reset_block();
  set_guard(3000);
  set_fb_timeout(2500);
  for (int s = 0; s < 2; s++) begin
    stream_skip_from[s] = 64;
    stream_skip_to[s] = BIG - 64;
    stream_width[s] = 480;
    config_stream(s, s, BIG, BIG * 3);
  end
  start_stream(0);
  start_stream(1);
  wait_active(0, 2);
  latency_check = 1'b1;
  run_traffic(0, 2, 3, FE_FREE);

  // block indices at and beyond N, sent back to back, so above the specified load
  latency_check = 1'b0;
  send_request(0, 0, stream_frame[0], BIG - 1, -1, STATUS_OK);
  send_request(0, 0, stream_frame[0], BIG, -1, STATUS_CLAMPED);
  send_request(1, 1, stream_frame[1], (1 << BLOCK_W) - 1, -1, STATUS_CLAMPED);
  check_registers(0, 2);
endtask

// TIMEOUT IN A FULL JOB QUEUE
// All 64 streams end every frame in one transfer at the specified load, with every entropy coder
// 256 blocks behind. With N = 32 each port's frame takes 512 slots of 48 cycles, so the traffic
// is done before the guard allows the next frame end and every later frame end lands exactly at
// the guard. One stream loses all its feedback, so its job waits FB_TIMEOUT for each frame and
// the jobs queued behind it wait too. GUARD_CYCLES and FB_TIMEOUT keep their reset values. The
// test runs twice from reset, with the lost stream first and last in the queue.
task automatic test_timeout_queue();
  localparam int FRAMES = 3;
  localparam int BLOCKS = 32;
  int lost_streams[2] = '{0, NUM_STREAMS - 1};
  int lost;
  longint previous_end;
  int job_time;
  int frame_ends;

  for (int run = 0; run < 2; run++) begin
    lost = lost_streams[run];
    reset_block();
    setup_streams(0, NUM_STREAMS, BLOCKS);
    for (int p = 0; p < NUM_PORTS; p++) port_fb_offset[p] = 256 * port_spacing[p];
    latency_check = 1'b1;
    stream_feedback_lost[lost] = 1'b1;
    fe_last_cycle = -1;
    start_traffic(0, NUM_STREAMS, FRAMES, FE_SYNC);

    // every frame end after the first at exactly the guard
    previous_end = fe_last_cycle;
    frame_ends = 0;
    while (!traffic_done()) begin
      @(negedge clk);
      if (fe_last_cycle == previous_end) continue;
      if (fe_last_mask != '1) note_mismatch("a frame end did not carry all 64 streams");
      if (frame_ends > 0 && fe_last_cycle != previous_end + guard_cycles) begin
        note_mismatch($sformatf("frame end @%0d, %0d cycles after the one before, not at the guard",
                                fe_last_cycle, fe_last_cycle - previous_end));
      end
      $display("run %0d: frame end @%0d", run, fe_last_cycle);
      previous_end = fe_last_cycle;
      frame_ends++;
    end
    fe_mode = FE_OFF;
    check_no_stall();
    check_job_times(0, NUM_STREAMS, fe_last_cycle, FRAMES - 1);

    // the lost stream's job waits for its frame's timeout, and the later streams' jobs behind it
    for (int s = lost; s < NUM_STREAMS; s++) begin
      apb_read(stream_reg(s, OFFSET_JOB_TIME), job_time);
      if (longint'(unsigned'(job_time)) < fe_last_cycle + fb_timeout_cycles) begin
        note_mismatch($sformatf("stream %0d: job finished @%0d, before the timeout of stream %0d @%0d",
                                s, unsigned'(job_time), lost, fe_last_cycle + fb_timeout_cycles));
      end
    end

    // every frame end taken, and only the lost stream timed out
    for (int s = 0; s < NUM_STREAMS; s++) begin
      expect_word(s, OFFSET_STATUS, 'hFFFF0003, (FRAMES << 16) | 2, "STATUS after the last frame end");
      expect_word(s, OFFSET_ERROR, (1 << ERR_FE_IGNORED) | (1 << ERR_FB_TIMEOUT),
                  s == lost ? 1 << ERR_FB_TIMEOUT : 0, "ERROR after the last frame end");
    end
    check_registers(0, NUM_STREAMS);
  end
endtask
