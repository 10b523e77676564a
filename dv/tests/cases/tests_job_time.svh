// JOB TIME RUNS
// The requests of a frame go out JOB_LEAD cycles before the guard allows its frame end, with
// each block's feedback right after its response. The frame end of all the streams comes at the
// guard, or 60 cycles after the last feedback if that is later. JOB_FRAME and JOB_TIME are read
// JOB_READ_AHEAD cycles before the next frame end may come.
localparam int JOB_LEAD = 300;
localparam int JOB_READ_AHEAD = 700;

// Frame end a number of cycles (after, 60 unless given) after the last feedback of a frame's
// items, and no earlier than the guard after the previous frame end unless it is the first. An
// item without feedback is a mismatch, except the one block a caller holds back (held_stream,
// held_block).
function automatic longint frame_end_after(block_item items[$], bit first, int held_stream = -1,
                                           int held_block = -1, int after = 60);
  longint complete;
  longint fe_at;

  complete = 0;
  foreach (items[k]) begin
    if (items[k].stream == held_stream && items[k].block == held_block) continue;
    if (items[k].fb_accept_cycle < 0) begin
      note_mismatch($sformatf("stream %0d frame %0d block %0d: no feedback before the frame end",
                              items[k].stream, items[k].frame, items[k].block));
    end else if (items[k].fb_accept_cycle > complete) begin
      complete = items[k].fb_accept_cycle;
    end
  end
  fe_at = complete + after;
  if (!first && fe_at < fe_last_cycle + guard_cycles) fe_at = fe_last_cycle + guard_cycles;
  return fe_at;
endfunction

// Reads JOB_FRAME and JOB_TIME of each stream after its frame end, and gives the jobs in the
// order they ran with their frames and their ready and finish cycles. The streams are given in
// run order, each with the frame its job must show. The registers must be read before the guard
// allows the next frame end, unless the caller clears at_guard because it sends that frame end
// only after the read.
task automatic read_jobs(input string label, input int streams[$], input int frames[$],
                         input longint fe_cycle[NUM_STREAMS], output int run[$],
                         output int run_frames[$], output longint ready[$],
                         output longint finish[$], input bit at_guard = 1'b1);
  longint earliest;
  int job_frame;
  int job_time;

  run.delete();
  run_frames.delete();
  ready.delete();
  finish.delete();
  earliest = -1;
  foreach (streams[k]) begin
    if (earliest < 0 || fe_cycle[streams[k]] < earliest) earliest = fe_cycle[streams[k]];
    apb_read(stream_reg(streams[k], OFFSET_JOB_FRAME), job_frame);
    apb_read(stream_reg(streams[k], OFFSET_JOB_TIME), job_time);
    if (job_frame[31] != 1'b1 || job_frame[15:0] != 16'(frames[k])) begin
      note_mismatch($sformatf("stream %0d: JOB_FRAME 0x%08h, expected frame %0d finished",
                              streams[k], job_frame, frames[k]));
      continue;
    end
    if (longint'(unsigned'(job_time)) <= fe_cycle[streams[k]]) begin
      note_mismatch($sformatf("stream %0d: job of frame %0d finished @%0d, frame end @%0d",
                              streams[k], frames[k], unsigned'(job_time), fe_cycle[streams[k]]));
    end
    if (finish.size() > 0 && longint'(unsigned'(job_time)) <= finish[finish.size() - 1]) begin
      note_mismatch($sformatf("stream %0d: job of frame %0d finished @%0d, not after the previous stream's @%0d",
                              streams[k], frames[k], unsigned'(job_time), finish[finish.size() - 1]));
    end
    run.push_back(streams[k]);
    run_frames.push_back(frames[k]);
    ready.push_back(frame_complete(streams[k], frames[k], fe_cycle[streams[k]]));
    finish.push_back(longint'(unsigned'(job_time)));
  end
  if (at_guard && earliest >= 0 && cycle >= earliest + guard_cycles) begin
    note_mismatch($sformatf("%s: job registers read @%0d, at or after the next frame end @%0d",
                            label, cycle, earliest + guard_cycles));
  end
endtask

// The same for streams that all ended frame f
task automatic read_frame_jobs(input int streams[$], input int f,
                               input longint fe_cycle[NUM_STREAMS], output int run[$],
                               output longint ready[$], output longint finish[$],
                               input bit at_guard = 1'b1);
  int frames[$];
  int run_frames[$];

  foreach (streams[k]) frames.push_back(f);
  read_jobs($sformatf("frame %0d", f), streams, frames, fe_cycle, run, run_frames, ready, finish,
            at_guard);
endtask

// The mean of the specification holds over the jobs of each frame end once every level's
// history holds 16 entries.
function automatic void check_frame_mean(int f, job_gaps_t gaps);
  if (gaps.count > 0 && job_gap_mean(gaps) > JOB_GAP_MEAN) begin
    note_mismatch($sformatf("frame %0d: mean gap %0.1f over %0d jobs with full histories, limit %0d",
                            f, job_gap_mean(gaps), gaps.count, JOB_GAP_MEAN));
  end
endfunction

task automatic run_job_frames(input int streams[$], input int blocks, input int frames,
                              input int full_from, output job_gaps_t total,
                              output job_gaps_t full);
  logic [NUM_STREAMS-1:0] mask;
  block_item items[$];
  longint fe_at;
  longint fe_cycle;
  longint fe_cycles[NUM_STREAMS];
  longint previous;
  longint ready[$];
  longint finish[$];
  int run[$];
  job_gaps_t gaps;

  mask = '0;
  foreach (streams[k]) mask[streams[k]] = 1'b1;
  total = no_job_gaps();
  full = no_job_gaps();
  previous = -1;

  for (int f = 0; f < frames; f++) begin
    // requests and feedback
    if (f > 0) wait_until(fe_last_cycle + guard_cycles - JOB_LEAD);
    items.delete();
    for (int v = 0; v < blocks; v++) begin
      foreach (streams[k]) begin
        send_request(stream_port[streams[k]], streams[k], f, v);
        items.push_back(last_directed(stream_port[streams[k]]));
      end
    end
    wait_quiet();

    // frame end
    fe_at = frame_end_after(items, f == 0);
    send_frame_end(mask, fe_at);
    fe_cycle = fe_last_cycle;

    // jobs
    foreach (streams[k]) fe_cycles[streams[k]] = fe_cycle;
    wait_until(fe_cycle + guard_cycles - JOB_READ_AHEAD);
    read_frame_jobs(streams, f, fe_cycles, run, ready, finish);

    gaps = no_job_gaps();
    measure_jobs(gaps, f, run, ready, finish, previous, 1'b1);
    add_job_gaps(total, gaps);
    if (f >= full_from) begin
      add_job_gaps(full, gaps);
      check_frame_mean(f, gaps);
    end
    if (finish.size() > 0) previous = finish[finish.size() - 1];
  end
endtask

// MIXED HISTORIES
// Streams 3, 23 and 43 have G = 16, so their levels hold short histories for the 22 frames,
// and streams 13, 33 and 53 have G = 1, with one level that fills in 16 frames. N = 2 and one
// HGOP per intra period. MAD, VOD and P0 are drawn over the ranges of the full-history test,
// and the feedback is 60 to 240 bits per block drawn whatever the QP, against BITS_PER_FRAME
// of 300. With the testbench's own statistics, or with bits that follow the model, no gap
// went above 248 cycles on seed 75. Only the limit of 262 applies, since the histories are
// mixed.
//
// GUARD_CYCLES 3,500 and FB_TIMEOUT 500 break the rule that FB_TIMEOUT plus 64 job times
// (17,268 cycles) stay within the guard. Only six jobs share the queue and no feedback is lost,
// so 500 plus six job times (2,072 cycles) is what the rule protects, well within the guard.
localparam int MIXED_STREAMS[6] = '{3, 13, 23, 33, 43, 53};

task automatic test_job_time_mixed();
  int streams[$];
  job_gaps_t total;
  job_gaps_t full;

  reset_block();
  set_guard(3500);
  set_fb_timeout(500);
  for (int p = 0; p < NUM_PORTS; p++) port_fb_offset[p] = 0;
  foreach (MIXED_STREAMS[k]) begin
    streams.push_back(MIXED_STREAMS[k]);
    stream_pattern[MIXED_STREAMS[k]] = PATTERN_SPREAD;
    stream_plant[MIXED_STREAMS[k]] = PLANT_UNIFORM;
    config_stream(MIXED_STREAMS[k], k % NUM_PORTS, 2, 300, k % 2 == 0 ? 4 : 0, 0, 10, 51, 2, 1);
  end
  foreach (streams[k]) start_stream(streams[k]);
  wait_active(streams[0], streams[streams.size() - 1] - streams[0] + 1);

  run_job_frames(streams, 2, 22, 22, total, full);
  report_job_gaps("over 22 frames", total);
  check_registers(0, NUM_STREAMS);
endtask

// FULL HISTORIES
// Eight streams at G = 1 with one HGOP per intra period, N = 4 and BITS_PER_FRAME 600. MAD,
// VOD and P0 are drawn uniformly over their ranges for every block, and the steady plant gives
// the feedback, so every fit takes its three steps and bounds xi2. The job of frame 15 is the
// first whose fit reads 16 history entries, so frames 15 to 21 (seven frames, 49 gaps) are held
// to the mean of 200, and every frame to the limit of 262.
//
// GUARD_CYCLES 4,000 and FB_TIMEOUT 500 break the rule that FB_TIMEOUT plus 64 job times stay
// within the guard. With eight jobs in the queue and no feedback lost, 500 plus eight job times
// (2,596 cycles) is well within it.
localparam int FULL_STREAMS[8] = '{1, 8, 15, 22, 29, 36, 43, 50};
localparam int FULL_FROM = 15;

task automatic test_job_time_full();
  int streams[$];
  job_gaps_t total;
  job_gaps_t full;

  reset_block();
  set_guard(4000);
  set_fb_timeout(500);
  for (int p = 0; p < NUM_PORTS; p++) port_fb_offset[p] = 0;
  foreach (FULL_STREAMS[k]) begin
    streams.push_back(FULL_STREAMS[k]);
    stream_pattern[FULL_STREAMS[k]] = PATTERN_SPREAD;
    stream_plant[FULL_STREAMS[k]] = PLANT_STEADY;
    config_stream(FULL_STREAMS[k], k % NUM_PORTS, 4, 600, 0, 0, 10, 51, 2, 1);
  end
  foreach (streams[k]) start_stream(streams[k]);
  wait_active(streams[0], streams[streams.size() - 1] - streams[0] + 1);

  run_job_frames(streams, 4, 22, FULL_FROM, total, full);
  report_job_gaps("over 22 frames", total);
  check_mean_gaps($sformatf("over frames %0d to 21", FULL_FROM), full);
  check_registers(0, NUM_STREAMS);
endtask

// JOBS WITHOUT A FIT
// Eight streams run as in the full-history test, so every level's history holds 16 entries from
// frame 15. From frame 16 on, chosen streams send no request in a frame. Their jobs write no
// history entry and run no fit, and each is followed by a stream whose job fits 16 entries.
// Stream 60 runs with them up to frame 21, has enable cleared once its job of frame 21 has
// finished, and is started again in frame 23 between a frame end of streams 4 to 25 and one of
// streams 32 to 53. Its start work is therefore taken after the jobs of the first four streams
// are queued and before stream 32's job is. The start job runs between them and shows no finish,
// so stream 32's job is held to two job times after stream 25's (Timeout and guard).
//
// GUARD_CYCLES 4,000 and FB_TIMEOUT 500 break the rule that FB_TIMEOUT plus 64 job times stay
// within the guard. At most nine jobs and one start share the queue and no feedback is lost, so
// 500 plus ten job times (3,120 cycles) is within it.
localparam int NOFIT_STREAMS[8] = '{4, 11, 18, 25, 32, 39, 46, 53};
localparam int NOFIT_RESTART = 60;
localparam int NOFIT_FRAMES = 28;
localparam int NOFIT_FROM = 16;
localparam int NOFIT_FLUSH_FRAME = 22;
localparam int NOFIT_START_FRAME = 23;
localparam int NOFIT_SPLIT = 4;  // first stream index behind the start

// Whether stream index k of NOFIT_STREAMS sends no request in a frame
function automatic bit nofit_silent(int frame, int k);
  case (frame)
    16, 18, 21, 22, 24, 27: return k == 0;
    17: return k == 3;
    19: return k % 2 == 0;
    25: return k == 6;
    26: return k <= 1;
    default: return 1'b0;
  endcase
endfunction

task automatic test_job_time_nofit();
  logic [NUM_STREAMS-1:0] mask;
  logic [NUM_STREAMS-1:0] behind;
  block_item items[$];
  longint fe_cycle[NUM_STREAMS];
  longint fe_at;
  longint first_fe;
  longint starting;
  longint previous;
  longint ready[$];
  longint finish[$];
  int streams[$];
  int run[$];
  int status;
  job_gaps_t gaps;
  job_gaps_t total;
  job_gaps_t nofit;

  reset_block();
  set_guard(4000);
  set_fb_timeout(500);
  for (int p = 0; p < NUM_PORTS; p++) port_fb_offset[p] = 0;
  foreach (NOFIT_STREAMS[k]) begin
    stream_pattern[NOFIT_STREAMS[k]] = PATTERN_SPREAD;
    stream_plant[NOFIT_STREAMS[k]] = PLANT_STEADY;
    config_stream(NOFIT_STREAMS[k], k % NUM_PORTS, 4, 600, 0, 0, 10, 51, 2, 1);
  end
  stream_pattern[NOFIT_RESTART] = PATTERN_SPREAD;
  stream_plant[NOFIT_RESTART] = PLANT_STEADY;
  config_stream(NOFIT_RESTART, 0, 4, 600, 0, 0, 10, 51, 2, 1);
  foreach (NOFIT_STREAMS[k]) start_stream(NOFIT_STREAMS[k]);
  start_stream(NOFIT_RESTART);
  wait_active(NOFIT_STREAMS[0], NOFIT_RESTART - NOFIT_STREAMS[0] + 1);

  total = no_job_gaps();
  nofit = no_job_gaps();
  previous = -1;
  for (int f = 0; f < NOFIT_FRAMES; f++) begin
    // streams of the frame
    streams.delete();
    foreach (NOFIT_STREAMS[k]) streams.push_back(NOFIT_STREAMS[k]);
    if (f < NOFIT_FLUSH_FRAME) streams.push_back(NOFIT_RESTART);
    if (f == NOFIT_FLUSH_FRAME) apb_write(stream_reg(NOFIT_RESTART, OFFSET_CTRL), 0);

    // requests and feedback
    if (f > 0) wait_until(fe_last_cycle + guard_cycles - JOB_LEAD);
    items.delete();
    for (int v = 0; v < 4; v++) begin
      foreach (streams[k]) begin
        if (k < $size(NOFIT_STREAMS) && nofit_silent(f, k)) continue;
        send_request(stream_port[streams[k]], streams[k], f, v);
        items.push_back(last_directed(stream_port[streams[k]]));
      end
    end
    wait_quiet();
    fe_at = frame_end_after(items, f == 0);

    // frame ends
    mask = '0;
    behind = '0;
    foreach (streams[k]) begin
      if (f == NOFIT_START_FRAME && k >= NOFIT_SPLIT) behind[streams[k]] = 1'b1;
      else mask[streams[k]] = 1'b1;
    end
    if (f == NOFIT_START_FRAME) begin
      // The enable write must find the stream DISABLED, or the start would wait for the flush.
      do begin
        apb_read(stream_reg(NOFIT_RESTART, OFFSET_STATUS), status);
      end while (status[1:0] != 2'd0 && cycle < fe_at);
      if (status[1:0] != 2'd0) begin
        note_mismatch($sformatf("stream %0d: state %0d @%0d, not DISABLED before its restart",
                                NOFIT_RESTART, status[1:0], cycle));
      end
    end
    send_frame_end(mask, fe_at);
    first_fe = fe_last_cycle;
    foreach (streams[k]) fe_cycle[streams[k]] = fe_last_cycle;
    if (f == NOFIT_START_FRAME) begin
      start_stream(NOFIT_RESTART);
      starting = stream_active_cycle[NOFIT_RESTART] - guard_cycles;
      send_frame_end(behind, starting + 1);
      foreach (streams[k]) if (behind[streams[k]]) fe_cycle[streams[k]] = fe_last_cycle;
      $display("frame %0d: frame end of streams %0d to %0d @%0d, stream %0d STARTING @%0d, frame end of streams %0d to %0d @%0d",
               f, streams[0], streams[NOFIT_SPLIT - 1], first_fe, NOFIT_RESTART, starting,
               streams[NOFIT_SPLIT], streams[streams.size() - 1], fe_last_cycle);
      if (fe_last_cycle <= starting) begin
        note_mismatch($sformatf("frame %0d: second frame end @%0d, not after the start @%0d",
                                f, fe_last_cycle, starting));
      end
    end

    // jobs
    wait_until(first_fe + guard_cycles - JOB_READ_AHEAD);
    read_frame_jobs(streams, f, fe_cycle, run, ready, finish);
    gaps = no_job_gaps();
    measure_jobs(gaps, f, run, ready, finish, previous, 1'b1,
                 (f == NOFIT_START_FRAME) ? NOFIT_SPLIT : -1);
    add_job_gaps(total, gaps);
    if (f >= NOFIT_FROM) add_job_gaps(nofit, gaps);
    if (finish.size() > 0) previous = finish[finish.size() - 1];
  end

  report_job_gaps($sformatf("over %0d frames", NOFIT_FRAMES), total);
  report_job_gaps($sformatf("over frames %0d to %0d", NOFIT_FROM, NOFIT_FRAMES - 1), nofit);
  check_registers(0, NUM_STREAMS);
endtask

// PLANNED FRAME ENDS
// A plan gives each stream its lag (the frame end that ends its frame 0), the frame ends in which
// it sends no request, those in which its frame end leads the others' by one cycle, and those
// before which it writes a commit. Each job is named by its work: no fit, or a fit over the
// entries its level then holds, and a long allocation when its record begins an HGOP of more
// than one level or applies a commit. Gaps are also kept by the kinds of each job and of the job
// before it.
localparam int PLAN_FRAME_ENDS = 64;
localparam int PLAN_LEVELS = 5;
localparam int HISTORY_DEPTH = 16;
localparam int LEVELS_G8[8] = '{0, 1, 2, 3, 3, 2, 3, 3};
localparam int LEVELS_G16[16] = '{0, 1, 2, 3, 4, 4, 3, 4, 4, 2, 3, 4, 4, 3, 4, 4};

typedef struct {
  int count;
  longint worst;
  int worst_stream;
  int worst_frame;
} kind_gap_t;

int plan_lag[NUM_STREAMS];
int plan_gop_log2[NUM_STREAMS];
int plan_entries[NUM_STREAMS][PLAN_LEVELS];
logic [NUM_STREAMS-1:0] plan_silent[PLAN_FRAME_ENDS];
logic [NUM_STREAMS-1:0] plan_lead[PLAN_FRAME_ENDS];
logic [NUM_STREAMS-1:0] plan_rate_commit[PLAN_FRAME_ENDS];
logic [NUM_STREAMS-1:0] plan_limit_commit[PLAN_FRAME_ENDS];
int plan_commit_frame[NUM_STREAMS];  // frame whose job applies the stream's last commit
string plan_commit_kind[NUM_STREAMS];
int plan_rate_commits[NUM_STREAMS];
int plan_limit_commits[NUM_STREAMS];
string plan_kind[NUM_STREAMS];  // the job of the current frame end, in full
string plan_class[NUM_STREAMS];  // the same with the fit given as short or full
kind_gap_t kind_gaps[string];

function automatic void plan_reset();
  for (int s = 0; s < NUM_STREAMS; s++) begin
    plan_lag[s] = 0;
    plan_gop_log2[s] = 0;
    for (int l = 0; l < PLAN_LEVELS; l++) plan_entries[s][l] = 0;
    plan_commit_frame[s] = -1;
    plan_commit_kind[s] = "";
    plan_rate_commits[s] = 0;
    plan_limit_commits[s] = 0;
  end
  for (int e = 0; e < PLAN_FRAME_ENDS; e++) begin
    plan_silent[e] = '0;
    plan_lead[e] = '0;
    plan_rate_commit[e] = '0;
    plan_limit_commit[e] = '0;
  end
  kind_gaps.delete();
endfunction

// N = 4, BITS_PER_FRAME 600 and one HGOP per intra period
task automatic plan_stream(int s, int port, int gop_log2, int plant, int lag = 0);
  stream_pattern[s] = PATTERN_SPREAD;
  stream_plant[s] = plant;
  plan_gop_log2[s] = gop_log2;
  plan_lag[s] = lag;
  config_stream(s, port, 4, 600, gop_log2, 0, 10, 51, 2, 1);
endtask

function automatic int position_level(int gop_log2, int position);
  case (gop_log2)
    0: return 0;
    1: return position;
    2: return position < 2 ? position : 2;
    3: return LEVELS_G8[position];
    default: return LEVELS_G16[position];
  endcase
endfunction

// Names the job of frame f of stream s and counts the history entry it writes.
function automatic void plan_name_job(int s, int f, bit silent);
  int size;
  int level;
  string allocation;

  size = 1 << plan_gop_log2[s];
  allocation = "";
  if (plan_commit_frame[s] == f) allocation = {" ", plan_commit_kind[s], " commit"};
  else if (size > 1 && (f + 2) % size == 0) allocation = " hgop";
  if (silent) begin
    plan_kind[s] = {"no fit", allocation};
    plan_class[s] = plan_kind[s];
    return;
  end
  level = position_level(plan_gop_log2[s], f % size);
  if (plan_entries[s][level] < HISTORY_DEPTH) plan_entries[s][level]++;
  plan_kind[s] = {$sformatf("fit %0d", plan_entries[s][level]), allocation};
  plan_class[s] = {plan_entries[s][level] == HISTORY_DEPTH ? "fit 16" : "short fit", allocation};
endfunction

function automatic void add_kind_gap(string key, longint gap, int s, int f);
  if (!kind_gaps.exists(key)) begin
    kind_gaps[key] = '{count: 0, worst: -1, worst_stream: 0, worst_frame: 0};
  end
  kind_gaps[key].count++;
  if (gap > kind_gaps[key].worst) begin
    kind_gaps[key].worst = gap;
    kind_gaps[key].worst_stream = s;
    kind_gaps[key].worst_frame = f;
  end
endfunction

// Keeps each gap under the kinds of its job and of the job before, and each first job's
// latency under its own kind.
function automatic void tally_kinds(int run[$], int run_frames[$], longint ready[$],
                                    longint finish[$], longint previous);
  bit first;
  bit previous_first;

  previous_first = 1'b0;
  for (int k = 0; k < run.size(); k++) begin
    first = previous < ready[k];
    if (first) begin
      add_kind_gap({"first job: ", plan_class[run[k]]}, finish[k] - ready[k], run[k],
                   run_frames[k]);
    end else if (k > 0) begin
      add_kind_gap({plan_class[run[k - 1]], previous_first ? " (first)" : "", " > ",
                    plan_class[run[k]]}, finish[k] - previous, run[k], run_frames[k]);
    end
    previous_first = first;
    previous = finish[k];
  end
endfunction

// The noun is set by if, because in a $display argument Verilator pads a string picked by ?: to
// its longer operand.
function automatic void report_kind_gaps();
  string noun;
  foreach (kind_gaps[key]) begin
    if (key.substr(0, 9) != "first job:") noun = "gaps";
    else if (kind_gaps[key].count > 1) noun = "latencies";
    else noun = "latency";
    if (noun == "gaps" && kind_gaps[key].count == 1) noun = "gap";
    $display("job kinds %s: worst %0d (stream %0d frame %0d) of %0d %s", key,
             kind_gaps[key].worst, kind_gaps[key].worst_stream, kind_gaps[key].worst_frame,
             kind_gaps[key].count, noun);
  end
endfunction

// The plan must have placed at least one job of the kind behind one of the other.
function automatic void expect_kind_gap(string key);
  if (!kind_gaps.exists(key)) note_mismatch($sformatf("nothing measured for job kinds %s", key));
endfunction

// COMMITS OF A PLAN
// A rate commit changes BITS_PER_FRAME and BUF_SIZE, and a limit commit the weights, qp_min,
// qp_max, buf_step and the watermarks. Each kind alternates between two sets, so every commit
// changes the shadow.
task automatic plan_write(int s, int offset, int data);
  apb_command command;
  apb_access(1'b1, stream_reg(s, offset), data, 'hF, command);
  if (command.slverr) begin
    note_mismatch($sformatf("stream %0d: shadow write to 0x%02h refused before its commit", s,
                            offset));
  end
endtask

task automatic expect_commit_bit(int s, bit pending, string when);
  int ctrl;
  apb_read(stream_reg(s, OFFSET_CTRL), ctrl);
  if (ctrl[2] != pending) begin
    note_mismatch($sformatf("stream %0d: CTRL.commit %0d %s, expected %0d", s, ctrl[2], when,
                            pending));
  end
endtask

task automatic plan_commit(int s, int f, bit rate);
  bit other;
  int bits;

  if (rate) begin
    plan_rate_commits[s]++;
    other = plan_rate_commits[s] % 2;
    bits = other ? 720 : 600;
    plan_write(s, OFFSET_BITS_PER_FRAME, bits);
    plan_write(s, OFFSET_BUF_SIZE, bits * 8);
  end else begin
    plan_limit_commits[s]++;
    other = plan_limit_commits[s] % 2;
    plan_write(s, OFFSET_CFG0, stream_port[s] | (plan_gop_log2[s] << 4) |
                               ((other ? 14 : 10) << 8) | ((other ? 46 : 51) << 16) |
                               ((other ? 3 : 2) << 24));
    plan_write(s, OFFSET_BUF_HIGH, other ? 4000 : 3600);
    plan_write(s, OFFSET_BUF_LOW, other ? 800 : 1200);
    plan_write(s, OFFSET_WEIGHTS_A, other ? 32'h10_14_18_20 : 32'h0C_10_14_20);
    plan_write(s, OFFSET_WEIGHTS_B, other ? 32'h0000_0C0E : 32'h0000_080A);
  end
  apb_write(stream_reg(s, OFFSET_CTRL), CTRL_ENABLE | CTRL_COMMIT);
  expect_commit_bit(s, 1'b1, $sformatf("after the commit write of frame %0d", f));
  plan_commit_frame[s] = f;
  plan_commit_kind[s] = rate ? "rate" : "limit";
endtask

// RUN OF A PLAN
// As run_job_frames, with each stream's frames counted from its lag. Leading streams end their
// frame in a transfer of their own one cycle before the others, so their jobs run first. A
// commit is written at the start of the frame whose frame end carries it. With one HGOP per
// intra period at G = 1 every record begins an intra period, so both groups apply at record
// f + 2, which job f prepares, and CTRL.commit clears with job f + 1.
task automatic run_plan_frames(input int streams[$], input int frame_ends, output job_gaps_t total);
  logic [NUM_STREAMS-1:0] mask;
  logic [NUM_STREAMS-1:0] lead;
  logic [NUM_STREAMS-1:0] silent;
  block_item items[$];
  longint fe_at;
  longint fe_cycles[NUM_STREAMS];
  longint previous;
  longint ready[$];
  longint finish[$];
  int active[$];
  int frames[$];
  int after[$];
  int after_frames[$];
  int run[$];
  int run_frames[$];
  string label;
  string kinds;
  job_gaps_t gaps;

  total = no_job_gaps();
  previous = -1;
  for (int e = 0; e < frame_ends; e++) begin
    // streams of the frame end in run order
    active.delete();
    frames.delete();
    after.delete();
    after_frames.delete();
    mask = '0;
    lead = plan_lead[e];
    silent = plan_silent[e];
    foreach (streams[k]) begin
      if (e < plan_lag[streams[k]]) continue;
      mask[streams[k]] = 1'b1;
      if (lead[streams[k]]) begin
        active.push_back(streams[k]);
        frames.push_back(e - plan_lag[streams[k]]);
      end else begin
        after.push_back(streams[k]);
        after_frames.push_back(e - plan_lag[streams[k]]);
      end
    end
    lead &= mask;
    active = {active, after};
    frames = {frames, after_frames};
    label = $sformatf("frame end %0d", e);

    // commits
    if (e > 0) wait_until(fe_last_cycle + guard_cycles - JOB_LEAD);
    foreach (active[k]) begin
      if (plan_rate_commit[e][active[k]]) plan_commit(active[k], frames[k], 1'b1);
      if (plan_limit_commit[e][active[k]]) plan_commit(active[k], frames[k], 1'b0);
    end

    // requests and feedback
    items.delete();
    for (int v = 0; v < 4; v++) begin
      foreach (active[k]) begin
        if (silent[active[k]]) continue;
        send_request(stream_port[active[k]], active[k], frames[k], v);
        items.push_back(last_directed(stream_port[active[k]]));
      end
    end
    wait_quiet();

    // frame end
    fe_at = frame_end_after(items, e == 0);
    send_frame_end(lead != '0 ? lead : mask, fe_at);
    foreach (active[k]) fe_cycles[active[k]] = fe_last_cycle;
    if (lead != '0 && (mask & ~lead) != '0) begin
      send_frame_end(mask & ~lead, fe_last_cycle + 1);
      foreach (after[k]) fe_cycles[after[k]] = fe_last_cycle;
    end

    // jobs
    kinds = "";
    foreach (active[k]) begin
      plan_name_job(active[k], frames[k], silent[active[k]]);
      kinds = {kinds, $sformatf(" %0d:%0d %s", active[k], frames[k], plan_kind[active[k]])};
      if (k < active.size() - 1) kinds = {kinds, ","};
    end
    wait_until(fe_last_cycle + guard_cycles - JOB_READ_AHEAD);
    read_jobs(label, active, frames, fe_cycles, run, run_frames, ready, finish);
    $display("jobs of %s: kinds (stream:frame)%s", label, kinds);
    gaps = no_job_gaps();
    measure_job_frames(gaps, label, run_frames, run, ready, finish, previous, 1'b1);
    tally_kinds(run, run_frames, ready, finish, previous);
    add_job_gaps(total, gaps);
    if (finish.size() > 0) previous = finish[finish.size() - 1];

    // commits cleared
    foreach (active[k]) begin
      if (plan_commit_frame[active[k]] == frames[k] - 1) begin
        expect_commit_bit(active[k], 1'b0, $sformatf("once JOB_FRAME shows frame %0d", frames[k]));
      end
    end
  end
endtask

// G = 16 AND G = 1 IN ONE QUEUE
// Four streams at G = 16 alternate in the queue with four at G = 1, over 40 frame ends. The G = 1
// streams run the steady plant, so their one level holds 16 entries from the job of frame 15 on
// and every fit bounds xi2. The G = 16 streams run the uniform plant with lags of 0, 4, 8 and 12
// frame ends, so their levels hold few entries and their HGOPs begin in different frame ends.
// From frame end 16 on, each G = 16 stream sends no request in two frame ends of four. Its job
// then runs no fit and has a short allocation unless its record begins an HGOP. Stream 2 opens
// every run, so a job without a fit opens the run in half the frame ends and a short fit in the
// other half, and the other G = 16 streams sit between two G = 1 streams. Only the limit of 262
// applies, since the histories are mixed.
//
// GUARD_CYCLES 4,000 and FB_TIMEOUT 500 break the rule that FB_TIMEOUT plus 64 job times stay
// within the guard. Eight jobs share the queue and no feedback is lost, so 500 plus eight job
// times (2,596 cycles) is what the rule protects, well within the guard.
localparam int CROSS_STREAMS[8] = '{2, 9, 20, 27, 38, 45, 56, 63};
localparam int CROSS_FRAME_ENDS = 40;
localparam int CROSS_FROM = 16;

task automatic test_job_time_cross();
  int streams[$];
  job_gaps_t total;

  reset_block();
  set_guard(4000);
  set_fb_timeout(500);
  for (int p = 0; p < NUM_PORTS; p++) port_fb_offset[p] = 0;
  plan_reset();
  foreach (CROSS_STREAMS[k]) begin
    streams.push_back(CROSS_STREAMS[k]);
    if (k % 2 == 0) plan_stream(CROSS_STREAMS[k], k % NUM_PORTS, 4, PLANT_UNIFORM, 2 * k);
    else plan_stream(CROSS_STREAMS[k], k % NUM_PORTS, 0, PLANT_STEADY);
  end
  for (int e = CROSS_FROM; e < CROSS_FRAME_ENDS; e++) begin
    for (int k = 0; k < $size(CROSS_STREAMS); k += 2) begin
      if ((e + k / 2) % 4 < 2) plan_silent[e][CROSS_STREAMS[k]] = 1'b1;
    end
  end
  foreach (streams[k]) start_stream(streams[k]);
  wait_active(streams[0], streams[streams.size() - 1] - streams[0] + 1);

  run_plan_frames(streams, CROSS_FRAME_ENDS, total);
  report_job_gaps($sformatf("over %0d frame ends", CROSS_FRAME_ENDS), total);
  report_kind_gaps();
  expect_kind_gap("first job: no fit");
  expect_kind_gap("no fit (first) > fit 16");
  expect_kind_gap("no fit > fit 16");
  expect_kind_gap("short fit > fit 16");
  expect_kind_gap("fit 16 > no fit");
  check_registers(0, NUM_STREAMS);
endtask

// COMMITS BEHIND SHORT JOBS
// Five G = 1 streams on the steady plant commit every fourth frame end from frame end 16 on, once
// their level holds 16 entries. Each makes eight commits, a rate commit, two limit commits and a
// rate commit in turn. In half of them the job before the commit job runs no fit, and in the
// other half it fits a short level:
//
// * streams 5, 19, 33 and 61 follow G = 16 streams on the uniform plant (3, 12, 26 and 54),
//   which are at position 1 or 9 of their HGOP (levels 1 and 2, with one to six entries) in
//   frames with requests and at position 5 or 13 in frames without;
// * stream 3 opens every run from frame end 23 on, which ends its frame 0, so the last six
//   commits of stream 5 come right behind a first job, and its first two open the run;
// * stream 47 follows stream 40, a G = 1 stream that sends no request in half of those frames
//   and fits 16 entries in the other half.
//
// No job right ahead of a commit job prepares the first record of a G = 16 HGOP, so each has a
// short allocation. CTRL.commit must read 1 after the commit write at the start of the frame and
// 0 once JOB_FRAME shows the job after the commit job (Commit). Only the limit of 262 applies.
//
// GUARD_CYCLES 4,000 and FB_TIMEOUT 500 break the rule that FB_TIMEOUT plus 64 job times stay
// within the guard. Ten jobs share the queue and no feedback is lost, so 500 plus ten job times
// (3,120 cycles) is what the rule protects, within the guard.
localparam int COMMIT_STREAMS[10] = '{3, 5, 12, 19, 26, 33, 40, 47, 54, 61};
localparam int COMMIT_GOP_LOG2[10] = '{4, 0, 4, 0, 4, 0, 0, 0, 4, 0};
localparam int COMMIT_LAG[10] = '{23, 0, 0, 0, 2, 0, 0, 0, 1, 0};
localparam int COMMIT_FIRST[10] = '{-1, 16, -1, 17, -1, 19, -1, 16, -1, 18};  // frame end
localparam int COMMIT_FRAME_ENDS = 50;
localparam int COMMITS = 8;

task automatic test_job_time_commit();
  int streams[$];
  int e;
  job_gaps_t total;

  reset_block();
  set_guard(4000);
  set_fb_timeout(500);
  for (int p = 0; p < NUM_PORTS; p++) port_fb_offset[p] = 0;
  plan_reset();
  foreach (COMMIT_STREAMS[k]) begin
    streams.push_back(COMMIT_STREAMS[k]);
    plan_stream(COMMIT_STREAMS[k], k % NUM_PORTS, COMMIT_GOP_LOG2[k],
                COMMIT_GOP_LOG2[k] == 0 ? PLANT_STEADY : PLANT_UNIFORM, COMMIT_LAG[k]);
  end

  // commits, and the frames without requests ahead of them
  foreach (COMMIT_STREAMS[k]) begin
    if (COMMIT_FIRST[k] < 0) continue;
    for (int j = 0; j < COMMITS; j++) begin
      e = COMMIT_FIRST[k] + 4 * j;
      if ((j + 1) % 4 < 2) plan_rate_commit[e][COMMIT_STREAMS[k]] = 1'b1;
      else plan_limit_commit[e][COMMIT_STREAMS[k]] = 1'b1;
      if (j % 2 == 1) plan_silent[e][COMMIT_STREAMS[k - 1]] = 1'b1;
    end
  end

  foreach (streams[k]) start_stream(streams[k]);
  wait_active(streams[0], streams[streams.size() - 1] - streams[0] + 1);

  run_plan_frames(streams, COMMIT_FRAME_ENDS, total);
  report_job_gaps($sformatf("over %0d frame ends", COMMIT_FRAME_ENDS), total);
  report_kind_gaps();
  expect_kind_gap("first job: fit 16 rate commit");
  expect_kind_gap("first job: fit 16 limit commit");
  expect_kind_gap("no fit (first) > fit 16 rate commit");
  expect_kind_gap("no fit (first) > fit 16 limit commit");
  expect_kind_gap("short fit (first) > fit 16 rate commit");
  expect_kind_gap("short fit (first) > fit 16 limit commit");
  expect_kind_gap("no fit > fit 16 rate commit");
  expect_kind_gap("no fit > fit 16 limit commit");
  expect_kind_gap("short fit > fit 16 rate commit");
  expect_kind_gap("short fit > fit 16 limit commit");
  check_registers(0, NUM_STREAMS);
endtask

// HGOP SPLITS BEHIND SHORT JOBS
// Four pairs of G = 16 streams and two G = 1 streams share one queue over 55 frame ends. In each
// pair the second stream runs the steady plant, and its jobs of frames 14, 30 and 46 prepare a
// record that begins an HGOP, so their allocation splits the budget over five levels. Their fits
// read 7, 15 and 16 entries of level 4. The first stream of the pair runs the uniform plant two
// frames ahead, so at those frame ends it is at position 0 of an HGOP (level 0, two or three
// entries) and its record does not begin one. It sends no request in that frame at the first and
// third split of pairs 0 and 1 and at the second split of pairs 2 and 3, and fits its short level
// at the others. The frame ends of pair 2 lead at its splits, so pairs 0 and 2 open the run there
// while pairs 1 and 3 stay in the middle of it. The lags of the pairs differ by 1 or 3 frame
// ends, so no two splits fall in one frame end. The G = 1 streams (10 and 42) run behind pairs 0
// and 2 and hold 16 entries from frame 15 on. Only the limit of 262 applies.
//
// GUARD_CYCLES 4,000 and FB_TIMEOUT 500 break the rule that FB_TIMEOUT plus 64 job times stay
// within the guard. Ten jobs share the queue and no feedback is lost, so 500 plus ten job times
// (3,120 cycles) is what the rule protects, within the guard.
localparam int SPLIT_STREAMS[10] = '{1, 2, 10, 17, 18, 33, 34, 42, 49, 50};
localparam int SPLIT_GOP_LOG2[10] = '{4, 4, 0, 4, 4, 4, 4, 0, 4, 4};
localparam int SPLIT_LAG[10] = '{0, 2, 0, 1, 3, 4, 6, 0, 5, 7};
localparam int SPLIT_PAIRS[4] = '{0, 3, 5, 8};  // index of the first stream of each pair
localparam int SPLIT_FRAME_ENDS = 55;

task automatic test_job_time_split();
  int streams[$];
  int first;
  int e;
  job_gaps_t total;

  reset_block();
  set_guard(4000);
  set_fb_timeout(500);
  for (int p = 0; p < NUM_PORTS; p++) port_fb_offset[p] = 0;
  plan_reset();
  foreach (SPLIT_STREAMS[k]) begin
    streams.push_back(SPLIT_STREAMS[k]);
    plan_stream(SPLIT_STREAMS[k], k % NUM_PORTS, SPLIT_GOP_LOG2[k], PLANT_STEADY, SPLIT_LAG[k]);
  end
  foreach (SPLIT_PAIRS[pair]) begin
    first = SPLIT_PAIRS[pair];
    stream_plant[SPLIT_STREAMS[first]] = PLANT_UNIFORM;
    for (int m = 0; m < 3; m++) begin
      e = SPLIT_LAG[first + 1] + 14 + 16 * m;
      if ((m % 2 == 0) == (pair < 2)) plan_silent[e][SPLIT_STREAMS[first]] = 1'b1;
      if (pair == 2) begin
        plan_lead[e][SPLIT_STREAMS[first]] = 1'b1;
        plan_lead[e][SPLIT_STREAMS[first + 1]] = 1'b1;
      end
    end
  end
  foreach (streams[k]) start_stream(streams[k]);
  wait_active(streams[0], streams[streams.size() - 1] - streams[0] + 1);

  run_plan_frames(streams, SPLIT_FRAME_ENDS, total);
  report_job_gaps($sformatf("over %0d frame ends", SPLIT_FRAME_ENDS), total);
  report_kind_gaps();
  expect_kind_gap("no fit (first) > short fit hgop");
  expect_kind_gap("no fit (first) > fit 16 hgop");
  expect_kind_gap("short fit (first) > short fit hgop");
  expect_kind_gap("short fit (first) > fit 16 hgop");
  expect_kind_gap("no fit > short fit hgop");
  expect_kind_gap("no fit > fit 16 hgop");
  expect_kind_gap("short fit > short fit hgop");
  expect_kind_gap("short fit > fit 16 hgop");
  check_registers(0, NUM_STREAMS);
endtask
