// LEDGER ENTRY AGE
localparam int EPOCH_CYCLES = 2048;

// The death cycles below are computed from the testbench's cycle count, which must be TIMESTAMP.
task automatic check_timestamp();
  apb_command command;
  apb_access(1'b0, REG_TIMESTAMP, 0, 0, command);
  if (longint'(unsigned'(command.rdata)) < command.setup_cycle ||
      longint'(unsigned'(command.rdata)) > command.accept_cycle) begin
    note_mismatch($sformatf("TIMESTAMP read %0d in an access from @%0d to @%0d",
                            unsigned'(command.rdata), command.setup_cycle, command.accept_cycle));
  end
endtask

function automatic void expect_accepted(block_item item, longint at);
  if (item.accept_cycle != at) begin
    note_mismatch($sformatf("stream %0d frame %0d block %0d accepted @%0d, placed for @%0d",
                            item.stream, item.frame, item.block, item.accept_cycle, at));
  end
endfunction

function automatic void expect_feedback_at(block_item item, longint at);
  if (item.fb_accept_cycle != at) begin
    note_mismatch($sformatf("feedback of stream %0d frame %0d block %0d accepted @%0d, not @%0d",
                            item.stream, item.frame, item.block, item.fb_accept_cycle, at));
  end
endfunction

// Reads one word of a stream and compares it with the test's own expectation, besides the model.
task automatic expect_word(int s, int offset, int mask, int want, string what);
  int data;
  apb_read(stream_reg(s, offset), data);
  if ((data & mask) != (want & mask)) begin
    note_mismatch($sformatf("stream %0d %s: 0x%08h, expected 0x%08h under mask 0x%08h", s, what,
                            data, want, mask));
  end
endtask

// AGE EDGES
// Feedback one cycle before, in and one cycle after its entry's death. Requests are placed in the
// last cycle of an epoch, the first cycle of the next one and later epochs, so the entries live
// 14,337 cycles, 16,384 cycles and in between. Frame 0 stays open until the end, so no timeout
// decides a count.
task automatic test_age_edges();
  localparam int S = 0;
  block_item item[5];
  longint boundary;
  longint place[5];
  longint death[5];
  int fullness;
  int committed;
  logic [NUM_STREAMS-1:0] mask;

  reset_block();
  set_guard(2000);
  set_fb_timeout(1500);
  config_stream(S, 0, 16, default_rate(S, 16));
  start_stream(S);
  wait_active(S, 1);
  check_timestamp();

  // three served requests and two gated ones (frame 1 is not current)
  boundary = ((cycle >> 11) + 2) << 11;
  place[0] = boundary - 1;
  place[1] = boundary;
  place[2] = boundary + EPOCH_CYCLES + 100;
  place[3] = boundary + 2 * EPOCH_CYCLES + 100;
  place[4] = boundary + 3 * EPOCH_CYCLES + 100;
  for (int k = 0; k < 5; k++) begin
    feedback_rule(S, k < 3 ? 0 : 1, k, FB_HOLD);
    send_request(0, S, k < 3 ? 0 : 1, k, place[k], k < 3 ? STATUS_OK : STATUS_FRAME);
    item[k] = last_directed(0);
  end
  wait_until(place[4] + 1);
  wait_quiet();
  for (int k = 0; k < 5; k++) begin
    expect_accepted(item[k], place[k]);
    death[k] = entry_death(item[k].accept_cycle);
  end
  $display("entries accepted @%0d, @%0d, @%0d, @%0d, @%0d die @%0d, @%0d, @%0d, @%0d, @%0d",
           item[0].accept_cycle, item[1].accept_cycle, item[2].accept_cycle,
           item[3].accept_cycle, item[4].accept_cycle, death[0], death[1], death[2], death[3],
           death[4]);
  apb_write(stream_reg(S, OFFSET_ERROR), 'h3FF);
  apb_read(stream_reg(S, OFFSET_FULLNESS), fullness);

  // one cycle before the death the bits count
  item[0].fb_release = death[0] - 1;
  wait_until(death[0] + 16);
  expect_feedback_at(item[0], death[0] - 1);
  committed = frame_bits[S][0];
  expect_word(S, OFFSET_ERROR, 'h3FF, 0, "ERROR after feedback one cycle before the death");
  expect_word(S, OFFSET_LEDGER_COMMITTED, -1, committed, "LEDGER_COMMITTED after it");
  expect_word(S, OFFSET_LEDGER_OUTSTANDING, -1, 2, "LEDGER_OUTSTANDING after it");
  expect_word(S, OFFSET_FULLNESS, -1, fullness + committed, "FULLNESS after it");
  fullness = fullness + committed;

  // in the cycle of the death and one cycle after, the feedback is unknown and counts nothing
  item[1].fb_release = death[1];
  wait_until(death[1] + 16);
  expect_feedback_at(item[1], death[1]);
  expect_word(S, OFFSET_ERROR, 'h3FF, 1 << ERR_UNKNOWN_FB, "ERROR after feedback at the death");
  expect_word(S, OFFSET_LEDGER_COMMITTED, -1, committed, "LEDGER_COMMITTED after it");
  expect_word(S, OFFSET_LEDGER_OUTSTANDING, -1, 2, "LEDGER_OUTSTANDING after it");
  expect_word(S, OFFSET_FULLNESS, -1, fullness, "FULLNESS after it");
  apb_write(stream_reg(S, OFFSET_ERROR), 'h3FF);

  item[2].fb_release = death[2] + 1;
  wait_until(death[2] + 17);
  expect_feedback_at(item[2], death[2] + 1);
  expect_word(S, OFFSET_ERROR, 'h3FF, 1 << ERR_UNKNOWN_FB, "ERROR after feedback after the death");
  expect_word(S, OFFSET_LEDGER_COMMITTED, -1, committed, "LEDGER_COMMITTED after it");
  expect_word(S, OFFSET_LEDGER_OUTSTANDING, -1, 2, "LEDGER_OUTSTANDING after it");
  expect_word(S, OFFSET_FULLNESS, -1, fullness, "FULLNESS after it");
  apb_write(stream_reg(S, OFFSET_ERROR), 'h3FF);

  // a gated entry dies as a served one does
  item[3].fb_release = death[3];
  wait_until(death[3] + 16);
  expect_feedback_at(item[3], death[3]);
  expect_word(S, OFFSET_ERROR, 'h3FF, 1 << ERR_UNKNOWN_FB, "ERROR after gated feedback at death");
  apb_write(stream_reg(S, OFFSET_ERROR), 'h3FF);
  item[4].fb_release = death[4] - 1;
  wait_until(death[4] + 16);
  expect_feedback_at(item[4], death[4] - 1);
  expect_word(S, OFFSET_ERROR, 'h3FF, 0, "ERROR after gated feedback before death");
  check_registers(S, 1);

  // the two dead blocks leave frame 0 only through its timeout
  mask = '0;
  mask[S] = 1'b1;
  send_frame_end(mask);
  wait_until(fe_last_cycle + fb_timeout_cycles - 20);
  expect_word(S, OFFSET_ERROR, 1 << ERR_FB_TIMEOUT, 0, "ERROR before the timeout of frame 0");
  wait_until(fe_last_cycle + fb_timeout_cycles + 16);
  expect_word(S, OFFSET_ERROR, 1 << ERR_FB_TIMEOUT, 1 << ERR_FB_TIMEOUT,
              "ERROR after the timeout of frame 0");
  check_registers(S, 1);
endtask

// FLUSH GENERATIONS
// Nine flushes in a row with GUARD_CYCLES at 1,000, so the epoch ends each flush. Every generation
// leaves four served blocks whose feedback is held, on blocks of its own so that no late feedback
// can name a later block. Each flush is placed at another offset in its epoch, and requests one
// cycle before and in the cycle the restarted stream becomes ACTIVE show when the flush ended.
// The held feedback of all nine old generations comes after the last restart.
task automatic test_flush_generations();
  localparam int S = 3;
  localparam int PORT = 3;
  localparam int FLUSHES = 9;
  localparam int PER_GENERATION = 4;
  localparam int PROBE_BLOCK = 63;
  int offsets[FLUSHES] = '{0, 2047, 1, 2046, 1024, 0, 2047, 512, 1536};
  block_item generation_items[FLUSHES + 1][$];
  block_item item;
  apb_command command;
  longint posted;
  longint lead;
  longint target;
  longint flushed;
  longint flush_end;
  longint active;
  int edges_hit;
  int status;
  int first_generation;
  int fullness;
  int committed;
  int outstanding;
  int inflight;
  int bits;

  reset_block();
  set_guard(1000);
  set_fb_timeout(600);
  config_stream(S, PORT, 64, default_rate(S, 64));
  start_stream(S);
  wait_active(S, 1);
  check_timestamp();
  apb_read(stream_reg(S, OFFSET_STATUS), status);
  first_generation = (status >> 4) & 7;

  // APB cycles from posting a CTRL write to its acceptance, from a write that changes nothing
  posted = cycle;
  apb_access(1'b1, stream_reg(S, OFFSET_CTRL), CTRL_ENABLE, 'hF, command);
  lead = command.accept_cycle - posted;

  edges_hit = 0;
  for (int g = 0; g < FLUSHES; g++) begin
    for (int j = (g == 0) ? 0 : 1; j < PER_GENERATION; j++) begin
      feedback_rule(S, 0, PER_GENERATION * g + j, FB_HOLD);
      send_request(PORT, S, 0, PER_GENERATION * g + j, -1, STATUS_OK);
      generation_items[g].push_back(last_directed(PORT));
    end
    wait_quiet();

    // the flush takes effect at the chosen offset of an epoch
    target = (((cycle + lead + 64) >> 11) << 11) + offsets[g];
    if (target < cycle + lead + 64) target += EPOCH_CYCLES;
    wait_until(target - 1 - lead);
    apb_access(1'b1, stream_reg(S, OFFSET_CTRL), CTRL_ENABLE | CTRL_FLUSH, 'hF, command);
    flushed = command.accept_cycle + 1;
    if (flushed % EPOCH_CYCLES == 0 || flushed % EPOCH_CYCLES == EPOCH_CYCLES - 1) edges_hit++;
    flush_end = entry_death(flushed);
    if (flushed + guard_cycles > flush_end) flush_end = flushed + guard_cycles;
    active = flush_end + guard_cycles;
    $display("flush %0d from @%0d (offset %0d in its epoch) ends @%0d, ACTIVE again @%0d", g + 1,
             flushed, flushed % EPOCH_CYCLES, flush_end, active);
    wait_cycles(16);
    expect_word(S, OFFSET_STATUS, 'h7F, 3 | (((first_generation + g + 1) & 7) << 4),
                "STATUS after the flush");

    // one cycle before ACTIVE, and the first block of the next generation in that cycle
    send_request(PORT, S, 0, PROBE_BLOCK, active - 1, STATUS_INACTIVE);
    item = last_directed(PORT);
    feedback_rule(S, 0, PER_GENERATION * (g + 1), FB_HOLD);
    send_request(PORT, S, 0, PER_GENERATION * (g + 1), active, STATUS_OK);
    generation_items[g + 1].push_back(last_directed(PORT));
    wait_until(active + 1);
    wait_quiet();
    expect_accepted(item, active - 1);
    expect_accepted(generation_items[g + 1][0], active);
  end
  if (edges_hit == 0) note_mismatch("no flush took effect in the first or last cycle of an epoch");

  // the rest of the current generation's blocks
  for (int j = 1; j < PER_GENERATION; j++) begin
    feedback_rule(S, 0, PER_GENERATION * FLUSHES + j, FB_HOLD);
    send_request(PORT, S, 0, PER_GENERATION * FLUSHES + j, -1, STATUS_OK);
    generation_items[FLUSHES].push_back(last_directed(PORT));
  end
  wait_quiet();
  apb_write(stream_reg(S, OFFSET_ERROR), 'h3FF);
  wait_cycles(16);
  apb_read(stream_reg(S, OFFSET_FULLNESS), fullness);
  apb_read(stream_reg(S, OFFSET_LEDGER_COMMITTED), committed);
  apb_read(stream_reg(S, OFFSET_LEDGER_OUTSTANDING), outstanding);
  apb_read(stream_reg(S, OFFSET_LEDGER_INFLIGHT), inflight);

  // the late feedback of all nine old generations counts nothing
  for (int g = 0; g < FLUSHES; g++) begin
    for (int k = 0; k < generation_items[g].size(); k++) begin
      generation_items[g][k].fb_release = cycle + 4 + 3 * k + 12 * g;
    end
  end
  wait_quiet();
  for (int g = 0; g < FLUSHES; g++) begin
    for (int k = 0; k < generation_items[g].size(); k++) begin
      if (generation_items[g][k].fb_accept_cycle < active) begin
        note_mismatch($sformatf("late feedback of generation %0d block %0d accepted @%0d", g,
                                generation_items[g][k].block,
                                generation_items[g][k].fb_accept_cycle));
      end
    end
  end
  expect_word(S, OFFSET_ERROR, 'h3FF, 1 << ERR_UNKNOWN_FB, "ERROR after the late feedback");
  expect_word(S, OFFSET_FULLNESS, -1, fullness, "FULLNESS after the late feedback");
  expect_word(S, OFFSET_LEDGER_COMMITTED, -1, committed,
              "LEDGER_COMMITTED after the late feedback");
  expect_word(S, OFFSET_LEDGER_OUTSTANDING, -1, outstanding,
              "LEDGER_OUTSTANDING after the late feedback");
  expect_word(S, OFFSET_LEDGER_INFLIGHT, -1, inflight, "LEDGER_INFLIGHT after the late feedback");
  check_registers(S, 1);

  // the current generation's feedback counts
  apb_write(stream_reg(S, OFFSET_ERROR), 'h3FF);
  for (int k = 0; k < generation_items[FLUSHES].size(); k++) begin
    generation_items[FLUSHES][k].fb_release = cycle + 4 + 3 * k;
  end
  wait_quiet();
  bits = 0;
  for (int k = 0; k < generation_items[FLUSHES].size(); k++) begin
    bits += plant_bits(generation_items[FLUSHES][k], generation_items[FLUSHES][k].rsp_qp);
  end
  expect_word(S, OFFSET_ERROR, 'h3FF, 0, "ERROR after the current generation's feedback");
  expect_word(S, OFFSET_LEDGER_COMMITTED, -1, committed + bits,
              "LEDGER_COMMITTED after the current generation's feedback");
  expect_word(S, OFFSET_FULLNESS, -1, fullness + bits,
              "FULLNESS after the current generation's feedback");

  // three frames of traffic, the first from block 40 on
  stream_skip_from[S] = 0;
  stream_skip_to[S] = PER_GENERATION * (FLUSHES + 1);
  run_traffic(S, 1, 3, FE_FREE);
  check_registers(S, 1);
endtask

// LOST FEEDBACK
// Stream 5 shares port 1 with stream 1. In the second of two runs from reset, stream 5 loses every
// feedback for four frames of 300 blocks, about 1,200 blocks over seven entry ages, far more than
// the port's 384 entries would hold if entries did not age. Every port has a feedback lag of 255
// blocks, and GUARD_CYCLES and FB_TIMEOUT keep their reset values.
task automatic test_lost_feedback();
  localparam int COUNT = 8;
  localparam int BLOCKS = 300;
  localparam int FRAMES = 4;
  longint reference_log[NUM_STREAMS][$];
  longint first_loss;
  longint last_loss;
  longint lost_before;
  int most_live;
  int live;
  int victim_port;
  block_item newest;

  victim_port = VICTIM % NUM_PORTS;
  for (int run = 0; run < 2; run++) begin
    reset_block();
    set_guard(30000);
    set_fb_timeout(16000);
    apb_write(REG_MAD_MAX, 'h7FFF);
    apb_write(REG_VOD_MAX, 'h7FFFFF);
    apb_write(REG_P0_MAX, 'hF0);
    for (int s = 0; s < COUNT; s++) begin
      config_stream(s, s % NUM_PORTS, BLOCKS, default_rate(s, BLOCKS));
    end
    for (int s = 0; s < COUNT; s++) start_stream(s);
    wait_active(0, COUNT);
    for (int s = 0; s < NUM_STREAMS; s++) qp_log[s].delete();
    for (int p = 0; p < NUM_PORTS; p++) port_fb_offset[p] = 255 * port_spacing[p];
    latency_check = 1'b1;
    stream_feedback_lost[VICTIM] = (run == 1);
    lost_before = feedback_dropped;
    first_loss = -1;
    last_loss = -1;
    most_live = 0;
    start_traffic(0, COUNT, FRAMES, FE_FREE);

    while (!traffic_done()) begin
      @(negedge clk);
      if (run == 1 && expect_queue[victim_port].size() > 0) begin
        newest = expect_queue[victim_port][$];
        if (newest.stream == VICTIM) begin
          if (first_loss < 0) first_loss = newest.accept_cycle;
          last_loss = newest.accept_cycle;
        end
      end
      if (cycle % 1024 == 0) begin
        live = 0;
        for (int t = 0; t < TAG_COUNT; t++) live += tag_is_live(victim_port, t, cycle);
        if (live > most_live) most_live = live;
      end
    end
    fe_mode = FE_OFF;
    check_registers(0, COUNT);
    $display("run %0d: port %0d held at most %0d entries by the testbench's count", run,
             victim_port, most_live);
    if (run == 0) begin
      for (int s = 0; s < NUM_STREAMS; s++) reference_log[s] = qp_log[s];
    end else begin
      $display("stream %0d lost %0d feedbacks of requests from @%0d to @%0d, %0.1f entry ages",
               VICTIM, feedback_dropped - lost_before, first_loss, last_loss,
               real'(last_loss - first_loss) / 16384.0);
      if (feedback_dropped - lost_before < 2 * 384) begin
        note_mismatch($sformatf("stream %0d lost only %0d feedbacks", VICTIM,
                                feedback_dropped - lost_before));
      end
      check_victim_errors(COUNT, 1 << ERR_FB_TIMEOUT);
    end
  end
  check_no_stall();
  compare_runs(reference_log, COUNT);
endtask
