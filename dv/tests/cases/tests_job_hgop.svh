// HGOP STARTS WITH FULL HISTORIES
// Four streams at G = 16 with one HGOP per intra period, N = 2 and BITS_PER_FRAME 300, run 272
// frames on the steady plant with MAD, VOD and P0 drawn over their ranges, so every fit takes its
// three steps. Every frame is complete 40 cycles before one frame end of all four streams, so all
// four jobs are ready at the frame end. The jobs of frames f with (f + 2) % 16 == 0 prepare a
// record that begins an HGOP, and their allocation splits the budget over five levels.
//
// An HGOP writes one history entry to each of levels 0 and 1, two to level 2, four to level 3 and
// eight to level 4 (LEVELS_G16, counted by plan_name_job). Levels 2 to 4 are full after eight
// HGOPs, and the jobs of frames 240 and 241 write the 16th entries of levels 0 and 1, so from the
// job of frame 241 on every fit of every stream reads 16 entries. From there the jobs behind the
// first are held to the mean of 200 at each frame end, and over the frame ends whose records begin
// an HGOP (frames 254 and 270) and all the others apart, and at every frame end to the job time of
// 262, with the first job to 480 from its ready cycle.
//
// GUARD_CYCLES 600 and FB_TIMEOUT 300 break the rule that FB_TIMEOUT + 16,986 cycles stay within
// the guard. Only four jobs share the queue and no feedback is lost, so the rule protects
// FB_TIMEOUT + 480 + 3 * 262 (1,566 cycles), the bound on the last job after its frame end. That
// is past the guard, so the jobs are read, and the next frame's requests sent, only once it has
// passed: every job has then finished before the next frame end, and none is ignored. JOB_FRAME
// is not polled instead, because the model gives the new frame from the frame end on and compares
// every read with it. The streams start under the guard of 30,000, the refit bound, which is
// lowered once they are ACTIVE, because below it the start work of the later streams can outlast
// the guard and the cycle they turn ACTIVE is not specified (Streams).
localparam int HGOP_STREAMS[4] = '{6, 22, 38, 54};
localparam int HGOP_FRAMES = 272;
localparam int HGOP_SIZE = 16;
localparam int HGOP_FE_AFTER = 40;  // cycles from a frame's last feedback to its frame end

// Whether every level of every stream holds 16 history entries
function automatic bit hgop_full(int streams[$]);
  foreach (streams[k]) begin
    for (int l = 0; l < PLAN_LEVELS; l++) begin
      if (plan_entries[streams[k]][l] < HISTORY_DEPTH) return 1'b0;
    end
  end
  return 1'b1;
endfunction

task automatic test_job_time_hgop();
  logic [NUM_STREAMS-1:0] mask;
  block_item items[$];
  longint fe_cycles[NUM_STREAMS];
  longint fe_cycle;
  longint last_by;
  longint previous;
  longint ready[$];
  longint finish[$];
  int streams[$];
  int run[$];
  int s;
  int full_from;
  job_gaps_t gaps;
  job_gaps_t total;
  job_gaps_t hgop;
  job_gaps_t other;

  reset_block();
  set_guard(30000);
  set_fb_timeout(300);
  for (int p = 0; p < NUM_PORTS; p++) port_fb_offset[p] = 0;
  plan_reset();
  mask = '0;
  foreach (HGOP_STREAMS[k]) begin
    s = HGOP_STREAMS[k];
    streams.push_back(s);
    mask[s] = 1'b1;
    stream_pattern[s] = PATTERN_SPREAD;
    stream_plant[s] = PLANT_STEADY;
    plan_gop_log2[s] = 4;
    config_stream(s, k, 2, 300, 4, 0, 0, 51, 2, 1);
    apb_write(stream_reg(s, OFFSET_BUF_SIZE), 3000);
    apb_write(stream_reg(s, OFFSET_BUF_INIT), 900);
    apb_write(stream_reg(s, OFFSET_BUF_HIGH), 2400);
    apb_write(stream_reg(s, OFFSET_BUF_LOW), 300);
  end
  foreach (streams[k]) start_stream(streams[k]);
  wait_active(streams[0], streams[streams.size() - 1] - streams[0] + 1);
  set_guard(600);

  total = no_job_gaps();
  hgop = no_job_gaps();
  other = no_job_gaps();
  previous = -1;
  full_from = -1;
  for (int f = 0; f < HGOP_FRAMES; f++) begin
    // requests and feedback
    items.delete();
    for (int v = 0; v < 2; v++) begin
      foreach (streams[k]) begin
        send_request(stream_port[streams[k]], streams[k], f, v);
        items.push_back(last_directed(stream_port[streams[k]]));
      end
    end
    wait_quiet();

    // frame end
    send_frame_end(mask, frame_end_after(items, f == 0, -1, -1, HGOP_FE_AFTER));
    fe_cycle = fe_last_cycle;
    foreach (streams[k]) fe_cycles[streams[k]] = fe_cycle;

    // jobs, once the bound on the last has passed
    last_by = fe_cycle + fb_timeout_cycles + JOB_RUN_FIRST + (streams.size() - 1) * JOB_GAP_LIMIT;
    wait_until(last_by + 1);
    read_frame_jobs(streams, f, fe_cycles, run, ready, finish, 1'b0);
    gaps = no_job_gaps();
    measure_jobs(gaps, f, run, ready, finish, previous, 1'b1);
    add_job_gaps(total, gaps);
    foreach (streams[k]) plan_name_job(streams[k], f, 1'b0);
    if (full_from < 0 && hgop_full(streams)) full_from = f;
    if (full_from >= 0) begin
      if ((f + 2) % HGOP_SIZE == 0) add_job_gaps(hgop, gaps);
      else add_job_gaps(other, gaps);
      check_frame_mean(f, gaps);
    end
    if (finish.size() > 0) previous = finish[finish.size() - 1];
  end

  report_job_gaps($sformatf("over %0d frames", HGOP_FRAMES), total);
  check_mean_gaps($sformatf("from frame %0d at frame ends whose records begin an HGOP",
                            full_from), hgop);
  check_mean_gaps($sformatf("from frame %0d at the other frame ends", full_from), other);
  check_registers(0, NUM_STREAMS);
endtask
