// LATE READY CYCLES
// Eight streams are set up as in job_time_full, so every level's history holds 16 entries from
// frame 15. In each case frame the last feedback of one stream is held past the frame end and
// released a chosen number of cycles before or after the finish of the job ahead of it, so that
// its job is ready while that job runs, in its last cycle or just after it. The jobs behind it
// were ready at the frame end and are held to the job time from its finish.
//
// The finish of the job ahead is taken from a rehearsal of the same frames from reset with no
// feedback held. The stimulus is the same up to the held feedback, so the job ahead should
// finish the same number of cycles after its frame end. A case whose ready cycle does not land
// where it was aimed fails, because it no longer tests what it names.
//
// GUARD_CYCLES 5,000 and FB_TIMEOUT 1,800 break the rule that FB_TIMEOUT plus 16,986 cycles stay
// within the guard. Only eight jobs share the queue and no feedback is lost, so FB_TIMEOUT + 480
// + 7 * 262 (4,114 cycles) is what the rule protects, within the guard and before the job
// registers are read. The timeout is longer than in the other job tests so that the feedback
// held for the last stream, released about 1,500 cycles after the frame end, still closes its
// frame.
localparam int JOB_LATE_COUNT = 8;
localparam int JOB_LATE_STREAMS[JOB_LATE_COUNT] = '{2, 9, 16, 23, 30, 37, 44, 51};
localparam int JOB_LATE_BLOCKS = 4;
localparam int JOB_LATE_FRAMES = 25;
localparam int JOB_LATE_FROM = 15;
localparam int JOB_LATE_CASES = 8;
localparam int JOB_LATE_PLACE_SLACK = 10;

// Case frames, the index of the held stream in JOB_LATE_STREAMS, and how many cycles before the
// finish of the job ahead its job is to be ready (negative for after)
localparam int JOB_LATE_CASE_FRAME[JOB_LATE_CASES] = '{16, 17, 18, 19, 20, 21, 22, 23};
localparam int JOB_LATE_CASE_INDEX[JOB_LATE_CASES] = '{1, 2, 3, 4, 5, 7, 1, 6};
localparam int JOB_LATE_CASE_LEAD[JOB_LATE_CASES] = '{1, 50, 100, 200, -1, 1, 200, 0};

longint job_late_rehearsal[JOB_LATE_FRAMES][JOB_LATE_COUNT];  // finish after the frame end

function automatic int job_late_case(int frame);
  for (int c = 0; c < JOB_LATE_CASES; c++) if (JOB_LATE_CASE_FRAME[c] == frame) return c;
  return -1;
endfunction

function automatic int job_late_position(int s, int run[$]);
  foreach (run[k]) if (run[k] == s) return k;
  return -1;
endfunction

function automatic int job_late_index(int s);
  foreach (JOB_LATE_STREAMS[k]) if (JOB_LATE_STREAMS[k] == s) return k;
  return -1;
endfunction

function automatic string job_late_lead_text(longint lead);
  longint size;
  size = (lead >= 0) ? lead : -lead;
  return $sformatf("%0d cycle%s %s", size, size == 1 ? "" : "s", lead >= 0 ? "before" : "after");
endfunction

task automatic job_late_setup();
  reset_block();
  set_guard(5000);
  set_fb_timeout(1800);
  for (int p = 0; p < NUM_PORTS; p++) port_fb_offset[p] = 0;
  foreach (JOB_LATE_STREAMS[k]) begin
    stream_pattern[JOB_LATE_STREAMS[k]] = PATTERN_SPREAD;
    stream_plant[JOB_LATE_STREAMS[k]] = PLANT_STEADY;
    config_stream(JOB_LATE_STREAMS[k], k % NUM_PORTS, JOB_LATE_BLOCKS, 600, 0, 0, 10, 51, 2, 1);
  end
  foreach (JOB_LATE_STREAMS[k]) start_stream(JOB_LATE_STREAMS[k]);
  wait_active(JOB_LATE_STREAMS[0], JOB_LATE_STREAMS[JOB_LATE_COUNT - 1] - JOB_LATE_STREAMS[0] + 1);
endtask

// Releases the held feedback of case c and returns its cycle, or -1 if it cannot be placed.
task automatic place_job_late_case(input int c, input int frame, input longint fe_cycle,
                                   output longint release_cycle);
  block_item held;
  int s;
  longint ahead;

  release_cycle = -1;
  s = JOB_LATE_STREAMS[JOB_LATE_CASE_INDEX[c]];
  ahead = job_late_rehearsal[frame][JOB_LATE_CASE_INDEX[c] - 1];
  held = find_pending(s, frame, JOB_LATE_BLOCKS - 1);
  if (held == null) begin
    note_mismatch($sformatf("stream %0d frame %0d: last feedback not held", s, frame));
    return;
  end
  if (ahead < 0) begin
    note_mismatch($sformatf("frame %0d: no finish of stream %0d's job in the rehearsal", frame,
                            JOB_LATE_STREAMS[JOB_LATE_CASE_INDEX[c] - 1]));
    return;
  end
  release_cycle = fe_cycle + ahead - JOB_LATE_CASE_LEAD[c];
  if (release_cycle <= cycle + 1 || release_cycle >= fe_cycle + fb_timeout_cycles) begin
    note_mismatch($sformatf({"stream %0d frame %0d: feedback cannot be released @%0d ",
                             "(now @%0d, timeout @%0d)"}, s, frame, release_cycle, cycle,
                            fe_cycle + fb_timeout_cycles));
    release_cycle = -1;
    return;
  end
  held.fb_release = release_cycle;
endtask

// Reports where the held stream's job became ready against the finish of the job ahead.
function automatic void check_job_late_case(int c, int frame, longint release_cycle,
                                            int run[$], longint ready[$], longint finish[$]);
  int s;
  int ahead;
  int j;
  int i;
  longint lead;
  longint aim;
  longint miss;
  bit placed;

  if (release_cycle < 0) return;
  s = JOB_LATE_STREAMS[JOB_LATE_CASE_INDEX[c]];
  ahead = JOB_LATE_STREAMS[JOB_LATE_CASE_INDEX[c] - 1];
  j = job_late_position(s, run);
  i = job_late_position(ahead, run);
  if (i < 0 || j != i + 1) begin
    note_mismatch($sformatf("frame %0d: jobs of streams %0d and %0d not measured in turn", frame,
                            ahead, s));
    return;
  end

  // placement
  aim = JOB_LATE_CASE_LEAD[c];
  lead = finish[i] - ready[j];
  miss = (lead > aim) ? lead - aim : aim - lead;
  if (aim == 0) placed = lead == 0;
  else placed = (lead > 0) == (aim > 0) && lead != 0 && miss <= JOB_LATE_PLACE_SLACK;
  $display("%s", $sformatf({"late case %0d, frame %0d: stream %0d ready @%0d (released @%0d), ",
                            "%s stream %0d's finish @%0d (aimed at %s), finished @%0d, %0d after ",
                            "ready and %0d after stream %0d"}, c, frame, s, ready[j],
                           release_cycle, job_late_lead_text(lead), ahead, finish[i],
                           job_late_lead_text(aim), finish[j], finish[j] - ready[j],
                           finish[j] - finish[i], ahead));
  if (!placed) begin
    note_mismatch($sformatf("stream %0d frame %0d: ready %s the finish ahead, the case asks for %s",
                            s, frame, job_late_lead_text(lead), job_late_lead_text(aim)));
  end
endfunction

task automatic run_job_late_frames(input bit rehearse, output job_gaps_t total,
                                   output job_gaps_t full);
  logic [NUM_STREAMS-1:0] mask;
  block_item items[$];
  longint fe_cycles[NUM_STREAMS];
  longint fe_at;
  longint fe_cycle;
  longint release_cycle;
  longint previous;
  longint ready[$];
  longint finish[$];
  int streams[$];
  int run[$];
  int c;
  int held_stream;
  job_gaps_t gaps;

  mask = '0;
  foreach (JOB_LATE_STREAMS[k]) begin
    streams.push_back(JOB_LATE_STREAMS[k]);
    mask[JOB_LATE_STREAMS[k]] = 1'b1;
  end
  total = no_job_gaps();
  full = no_job_gaps();
  previous = -1;

  for (int f = 0; f < JOB_LATE_FRAMES; f++) begin
    c = rehearse ? -1 : job_late_case(f);
    held_stream = (c >= 0) ? JOB_LATE_STREAMS[JOB_LATE_CASE_INDEX[c]] : -1;

    // requests and feedback
    if (f > 0) wait_until(fe_last_cycle + guard_cycles - JOB_LEAD);
    if (held_stream >= 0) feedback_rule(held_stream, f, JOB_LATE_BLOCKS - 1, FB_HOLD);
    items.delete();
    for (int v = 0; v < JOB_LATE_BLOCKS; v++) begin
      foreach (streams[k]) begin
        send_request(stream_port[streams[k]], streams[k], f, v);
        items.push_back(last_directed(stream_port[streams[k]]));
      end
    end
    wait_quiet();

    // frame end and the held feedback
    fe_at = frame_end_after(items, f == 0, held_stream, JOB_LATE_BLOCKS - 1);
    send_frame_end(mask, fe_at);
    fe_cycle = fe_last_cycle;
    foreach (streams[k]) fe_cycles[streams[k]] = fe_cycle;
    release_cycle = -1;
    if (c >= 0) place_job_late_case(c, f, fe_cycle, release_cycle);

    // jobs
    wait_until(fe_cycle + guard_cycles - JOB_READ_AHEAD);
    read_frame_jobs(streams, f, fe_cycles, run, ready, finish);
    if (rehearse) begin
      foreach (run[k]) job_late_rehearsal[f][job_late_index(run[k])] = finish[k] - fe_cycle;
    end
    gaps = no_job_gaps();
    measure_jobs(gaps, f, run, ready, finish, previous, 1'b1);
    add_job_gaps(total, gaps);
    if (f >= JOB_LATE_FROM) add_job_gaps(full, gaps);
    if (c >= 0) check_job_late_case(c, f, release_cycle, run, ready, finish);
    if (finish.size() > 0) previous = finish[finish.size() - 1];
  end
endtask

task automatic test_job_time_late();
  job_gaps_t total;
  job_gaps_t full;

  // rehearsal
  foreach (job_late_rehearsal[f, index]) job_late_rehearsal[f][index] = -1;
  job_late_setup();
  run_job_late_frames(1'b1, total, full);
  report_job_gaps($sformatf("of the rehearsal over %0d frames", JOB_LATE_FRAMES), total);
  check_mean_gaps($sformatf("of the rehearsal over frames %0d to %0d", JOB_LATE_FROM,
                            JOB_LATE_FRAMES - 1), full);
  check_registers(0, NUM_STREAMS);

  // late feedback
  job_late_setup();
  run_job_late_frames(1'b0, total, full);
  report_job_gaps($sformatf("over %0d frames", JOB_LATE_FRAMES), total);
  check_mean_gaps($sformatf("over frames %0d to %0d", JOB_LATE_FROM, JOB_LATE_FRAMES - 1), full);
  check_registers(0, NUM_STREAMS);
endtask
