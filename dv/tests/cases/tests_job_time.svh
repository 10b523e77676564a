// JOB TIME RUNS
// The requests of a frame go out JOB_LEAD cycles before the guard allows its frame end, with
// each block's feedback right after its response. The frame end of all the streams comes at the
// guard, or 60 cycles after the last feedback if that is later. JOB_FRAME and JOB_TIME are read
// JOB_READ_AHEAD cycles before the next frame end may come.
localparam int JOB_LEAD = 300;
localparam int JOB_READ_AHEAD = 700;

// Reads JOB_FRAME and JOB_TIME of each stream after its frame end, and gives the jobs in the
// order they ran with their frames and their ready and finish cycles. The streams are given in
// run order, each with the frame its job must show.
task automatic read_jobs(input string label, input int streams[$], input int frames[$],
                         input longint fe_cycle[NUM_STREAMS], output int run[$],
                         output int run_frames[$], output longint ready[$],
                         output longint finish[$]);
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
  if (earliest >= 0 && cycle >= earliest + guard_cycles) begin
    note_mismatch($sformatf("%s: job registers read @%0d, at or after the next frame end @%0d",
                            label, cycle, earliest + guard_cycles));
  end
endtask

// The same for streams that all ended frame f
task automatic read_frame_jobs(input int streams[$], input int f,
                               input longint fe_cycle[NUM_STREAMS], output int run[$],
                               output longint ready[$], output longint finish[$]);
  int frames[$];
  int run_frames[$];

  foreach (streams[k]) frames.push_back(f);
  read_jobs($sformatf("frame %0d", f), streams, frames, fe_cycle, run, run_frames, ready, finish);
endtask

task automatic run_job_frames(input int streams[$], input int blocks, input int frames,
                              input int full_from, output job_gaps_t total,
                              output job_gaps_t full);
  logic [NUM_STREAMS-1:0] mask;
  block_item items[$];
  longint complete;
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
    complete = 0;
    foreach (items[k]) begin
      if (items[k].fb_accept_cycle < 0) begin
        note_mismatch($sformatf("stream %0d frame %0d block %0d: no feedback before the frame end",
                                items[k].stream, f, items[k].block));
      end else if (items[k].fb_accept_cycle > complete) begin
        complete = items[k].fb_accept_cycle;
      end
    end

    // frame end
    fe_at = complete + 60;
    if (f > 0 && fe_at < fe_last_cycle + guard_cycles) fe_at = fe_last_cycle + guard_cycles;
    send_frame_end(mask, fe_at);
    fe_cycle = fe_last_cycle;

    // jobs
    foreach (streams[k]) fe_cycles[streams[k]] = fe_cycle;
    wait_until(fe_cycle + guard_cycles - JOB_READ_AHEAD);
    read_frame_jobs(streams, f, fe_cycles, run, ready, finish);

    gaps = no_job_gaps();
    measure_jobs(gaps, f, run, ready, finish, previous, 1'b1);
    add_job_gaps(total, gaps);
    if (f >= full_from) add_job_gaps(full, gaps);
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
  report_job_gaps($sformatf("over frames %0d to 21", FULL_FROM), full);
  if (full.count == 0) begin
    note_mismatch("no gap measured with full histories");
  end else if (job_gap_mean(full) > JOB_GAP_MEAN) begin
    note_mismatch($sformatf("mean gap %0.1f over frames %0d to 21 with full histories, limit %0d",
                            job_gap_mean(full), FULL_FROM, JOB_GAP_MEAN));
  end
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
  longint complete;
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
    complete = 0;
    foreach (items[k]) begin
      if (items[k].fb_accept_cycle < 0) begin
        note_mismatch($sformatf("stream %0d frame %0d block %0d: no feedback before the frame end",
                                items[k].stream, f, items[k].block));
      end else if (items[k].fb_accept_cycle > complete) begin
        complete = items[k].fb_accept_cycle;
      end
    end
    fe_at = complete + 60;
    if (f > 0 && fe_at < fe_last_cycle + guard_cycles) fe_at = fe_last_cycle + guard_cycles;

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
