// LEDGER ENTRY AGE
function automatic void expect_accepted(block_item item, longint at);
  if (item.accept_cycle != at) begin
    note_mismatch($sformatf("stream %0d frame %0d block %0d accepted @%0d, placed for @%0d",
                            item.stream, item.frame, item.block, item.accept_cycle, at));
  end
endfunction

function automatic void expect_port_number(block_item item, longint number);
  if (item.port_number != number) begin
    note_mismatch($sformatf("stream %0d frame %0d block %0d is request %0d of port %0d, not %0d",
                            item.stream, item.frame, item.block, item.port_number, item.port,
                            number));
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
// Stream 0 and the filler stream 4 share port 0, and nothing else uses it, so the test knows the
// number of every request of the port. Five entries of stream 0 are placed at the last and the
// first request of an age group and in later groups, two of them gated. The request that ends
// each entry's life is placed in an exact cycle, with the entry's feedback one cycle before it,
// in its cycle or one cycle after it. Frame 0 of stream 0 stays open until the end, so no
// timeout decides a count.
task automatic fill_port(int s, ref int block, input longint count);
  longint missing;
  wait_quiet();
  missing = count - port_accepted[stream_port[s]];
  if (missing < 0) note_mismatch($sformatf("port %0d is past request %0d", stream_port[s], count));
  for (longint k = 0; k < missing; k++) send_request(stream_port[s], s, 0, block++, -1, STATUS_OK);
  wait_quiet();
endtask

// Places the request that ends an entry's life, and the entry's feedback at an offset from it.
task automatic place_death(int filler, ref int filler_block, input block_item item,
                           input int offset);
  longint death;
  longint at;
  block_item ender;
  death = entry_death(item.port_number);
  fill_port(filler, filler_block, death);
  at = cycle + 20;
  send_request(stream_port[filler], filler, 0, filler_block++, at, STATUS_OK);
  ender = last_directed(stream_port[filler]);
  item.fb_release = at + offset;
  wait_until(at + offset + 1);
  wait_quiet();
  expect_accepted(ender, at);
  expect_port_number(ender, death);
  expect_feedback_at(item, at + offset);
  $display("entry of request %0d of port %0d, feedback @%0d, request %0d accepted @%0d",
           item.port_number, item.port, item.fb_accept_cycle, ender.port_number,
           ender.accept_cycle);
endtask

task automatic test_age_edges();
  localparam int S = 0;
  localparam int FILLER = 4;
  int numbers[5] = '{31, 32, 64, 96, 128};
  block_item item[5];
  int filler_block;
  int fullness;
  int committed;
  logic [NUM_STREAMS-1:0] mask;

  reset_block();
  set_guard(2000);
  set_fb_timeout(1500);
  config_stream(S, 0, 16, default_rate(S, 16));
  config_stream(FILLER, 0, 1024, default_rate(FILLER, 1024));
  start_stream(S);
  start_stream(FILLER);
  wait_active(S, 1);
  wait_active(FILLER, 1);

  // served entries at requests 31, 32 and 64, gated ones (frame 1) at 96 and 128
  filler_block = 0;
  for (int k = 0; k < 5; k++) begin
    fill_port(FILLER, filler_block, numbers[k]);
    feedback_rule(S, k < 3 ? 0 : 1, k, FB_HOLD);
    send_request(0, S, k < 3 ? 0 : 1, k, -1, k < 3 ? STATUS_OK : STATUS_FRAME);
    item[k] = last_directed(0);
    wait_quiet();
    expect_port_number(item[k], numbers[k]);
  end
  apb_write(stream_reg(S, OFFSET_ERROR), 'h3FF);
  apb_read(stream_reg(S, OFFSET_FULLNESS), fullness);

  // one cycle before the death the bits count
  place_death(FILLER, filler_block, item[0], -1);
  committed = frame_bits[S][0];
  expect_word(S, OFFSET_ERROR, 'h3FF, 0, "ERROR after feedback before the death");
  expect_word(S, OFFSET_LEDGER_COMMITTED, -1, committed, "LEDGER_COMMITTED after it");
  expect_word(S, OFFSET_LEDGER_OUTSTANDING, -1, 2, "LEDGER_OUTSTANDING after it");
  expect_word(S, OFFSET_FULLNESS, -1, fullness + committed, "FULLNESS after it");
  fullness = fullness + committed;

  // in the cycle of the death and one cycle after, the feedback is unknown and counts nothing
  place_death(FILLER, filler_block, item[1], 0);
  expect_word(S, OFFSET_ERROR, 'h3FF, 1 << ERR_UNKNOWN_FB, "ERROR after feedback at the death");
  expect_word(S, OFFSET_LEDGER_COMMITTED, -1, committed, "LEDGER_COMMITTED after it");
  expect_word(S, OFFSET_LEDGER_OUTSTANDING, -1, 2, "LEDGER_OUTSTANDING after it");
  expect_word(S, OFFSET_FULLNESS, -1, fullness, "FULLNESS after it");
  apb_write(stream_reg(S, OFFSET_ERROR), 'h3FF);

  place_death(FILLER, filler_block, item[2], 1);
  expect_word(S, OFFSET_ERROR, 'h3FF, 1 << ERR_UNKNOWN_FB, "ERROR after feedback after the death");
  expect_word(S, OFFSET_LEDGER_COMMITTED, -1, committed, "LEDGER_COMMITTED after it");
  expect_word(S, OFFSET_LEDGER_OUTSTANDING, -1, 2, "LEDGER_OUTSTANDING after it");
  expect_word(S, OFFSET_FULLNESS, -1, fullness, "FULLNESS after it");
  apb_write(stream_reg(S, OFFSET_ERROR), 'h3FF);

  // gated entries die as served ones do
  place_death(FILLER, filler_block, item[3], 0);
  expect_word(S, OFFSET_ERROR, 'h3FF, 1 << ERR_UNKNOWN_FB, "ERROR after gated feedback at death");
  apb_write(stream_reg(S, OFFSET_ERROR), 'h3FF);
  place_death(FILLER, filler_block, item[4], -1);
  expect_word(S, OFFSET_ERROR, 'h3FF, 0, "ERROR after gated feedback before death");
  check_registers(S, 1);
  check_registers(FILLER, 1);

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
// Nine flushes of stream 3 in a row with GUARD_CYCLES at 1,000. Every generation leaves served
// blocks whose feedback is held, on blocks of its own, one of them a request accepted in the cycle
// of the flush write. The first flush takes effect in the cycle of a frame's timeout and the
// second one cycle after it. Requests one cycle before and in the cycle the restarted stream
// becomes ACTIVE show when each flush ended. The held feedback of all nine old generations comes
// after the last restart, while port 3 has accepted too few requests for any entry to die.
task automatic test_flush_generations();
  localparam int S = 3;
  localparam int PORT = 3;
  localparam int FLUSHES = 9;
  localparam int PER_GENERATION = 5;
  localparam int PROBE_BLOCK = 63;
  block_item generation_items[FLUSHES + 1][$];
  block_item item;
  block_item meeting;
  apb_command command;
  logic [NUM_STREAMS-1:0] mask;
  longint posted;
  longint lead;
  longint flushed;
  longint timeout_cycle;
  longint active;
  int frame;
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
  apb_read(stream_reg(S, OFFSET_STATUS), status);
  first_generation = (status >> 4) & 7;
  mask = '0;
  mask[S] = 1'b1;

  // APB cycles from posting a CTRL write to its acceptance, from a write that changes nothing
  posted = cycle;
  apb_access(1'b1, stream_reg(S, OFFSET_CTRL), CTRL_ENABLE, 'hF, command);
  lead = command.accept_cycle - posted;

  for (int g = 0; g < FLUSHES; g++) begin
    for (int j = (g == 0) ? 0 : 1; j < PER_GENERATION - 1; j++) begin
      feedback_rule(S, 0, PER_GENERATION * g + j, FB_HOLD);
      send_request(PORT, S, 0, PER_GENERATION * g + j, -1, STATUS_OK);
      generation_items[g].push_back(last_directed(PORT));
    end
    wait_quiet();

    // the first two generations end frame 0, and their flushes meet its timeout
    frame = 0;
    timeout_cycle = -1;
    if (g < 2) begin
      send_frame_end(mask);
      frame = 1;
      timeout_cycle = fe_last_cycle + fb_timeout_cycles;
    end

    // the flush, with a request of the stream accepted in the cycle of the write
    if (g == 0) posted = timeout_cycle - 1 - lead;
    else if (g == 1) posted = timeout_cycle - lead;
    else posted = cycle + 40;
    feedback_rule(S, frame, PER_GENERATION * g + PER_GENERATION - 1, FB_HOLD);
    send_request(PORT, S, frame, PER_GENERATION * g + PER_GENERATION - 1, posted + lead,
                 STATUS_OK);
    meeting = last_directed(PORT);
    generation_items[g].push_back(meeting);
    if (g == 2) generation_items[g][0].fb_release = posted + lead + 1;
    wait_until(posted);
    apb_access(1'b1, stream_reg(S, OFFSET_CTRL), CTRL_ENABLE | CTRL_FLUSH, 'hF, command);
    flushed = command.accept_cycle + 1;
    active = flushed + 2 * guard_cycles;
    $display("flush %0d takes effect @%0d, frame timeout @%0d, ACTIVE again @%0d", g + 1,
             flushed, timeout_cycle, active);
    wait_cycles(16);
    expect_accepted(meeting, command.accept_cycle);
    if (g < 2 && timeout_cycle != flushed - g) begin
      note_mismatch($sformatf("flush %0d took effect @%0d, placed for @%0d", g + 1, flushed,
                              timeout_cycle + g));
    end
    if (g == 2) expect_feedback_at(generation_items[g][0], flushed);
    expect_word(S, OFFSET_STATUS, 'h7F, 3 | (((first_generation + g + 1) & 7) << 4),
                "STATUS after the flush");
    if (g == 0) expect_word(S, OFFSET_ERROR, 1 << ERR_FB_TIMEOUT, 0,
                            "ERROR after a flush in the timeout cycle");
    if (g == 1) expect_word(S, OFFSET_ERROR, 1 << ERR_FB_TIMEOUT, 1 << ERR_FB_TIMEOUT,
                            "ERROR after a flush one cycle after the timeout");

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

  // the late feedback of all nine old generations retires stale entries and counts nothing
  for (int g = 0; g < FLUSHES; g++) begin
    for (int k = 0; k < generation_items[g].size(); k++) begin
      if (generation_items[g][k].fb_accept_cycle < 0) begin
        generation_items[g][k].fb_release = cycle + 4 + 3 * k + 16 * g;
      end
    end
  end
  wait_quiet();
  for (int g = 0; g < FLUSHES; g++) begin
    for (int k = 0; k < generation_items[g].size(); k++) begin
      if (generation_items[g][k].fb_accept_cycle < 0) begin
        note_mismatch($sformatf("feedback of generation %0d block %0d never sent", g,
                                generation_items[g][k].block));
      end
    end
  end
  $display("port %0d accepted %0d requests in all, entries of its request 0 die at request %0d",
           PORT, port_accepted[PORT], entry_death(0));
  expect_word(S, OFFSET_ERROR, 'h3FF, 0, "ERROR after the late feedback");
  expect_word(S, OFFSET_FULLNESS, -1, fullness, "FULLNESS after the late feedback");
  expect_word(S, OFFSET_LEDGER_COMMITTED, -1, committed,
              "LEDGER_COMMITTED after the late feedback");
  expect_word(S, OFFSET_LEDGER_OUTSTANDING, -1, outstanding,
              "LEDGER_OUTSTANDING after the late feedback");
  expect_word(S, OFFSET_LEDGER_INFLIGHT, -1, inflight, "LEDGER_INFLIGHT after the late feedback");

  // a second copy of one of them finds its entry retired
  item = generation_items[1][0];
  send_extra_feedback(PORT, item.tag, S, item.frame, item.block, 100, cycle + 4);
  wait_quiet();
  expect_word(S, OFFSET_ERROR, 'h3FF, 1 << ERR_UNKNOWN_FB, "ERROR after a repeated feedback");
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

  // three frames of traffic, the first after the blocks already sent
  stream_skip_from[S] = 0;
  stream_skip_to[S] = PER_GENERATION * (FLUSHES + 1);
  run_traffic(S, 1, 3, FE_FREE);
  check_registers(S, 1);
endtask

// LOST FEEDBACK
// Stream 5 shares port 1 with stream 1. In the second of two runs from reset, stream 5 loses every
// feedback for four frames of 300 blocks, about 1,200 blocks over eight entry lives of the port,
// far more than the port's 384 entries would hold if entries did not age. Every port has a
// feedback lag of 255 blocks, and GUARD_CYCLES and FB_TIMEOUT keep their reset values.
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
    set_fb_timeout(13000);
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
          if (first_loss < 0) first_loss = newest.port_number;
          last_loss = newest.port_number;
        end
      end
      if (cycle % 1024 == 0) begin
        live = 0;
        for (int t = 0; t < TAG_COUNT; t++) live += tag_is_live(victim_port, t);
        if (live > most_live) most_live = live;
      end
    end
    fe_mode = FE_OFF;
    check_registers(0, COUNT);
    $display("run %0d: port %0d held at most %0d live entries by the testbench's count", run,
             victim_port, most_live);
    if (run == 0) begin
      for (int s = 0; s < NUM_STREAMS; s++) reference_log[s] = qp_log[s];
    end else begin
      $display("stream %0d lost %0d feedbacks of port %0d requests %0d to %0d, %0.1f entry lives",
               VICTIM, feedback_dropped - lost_before, victim_port, first_loss, last_loss,
               real'(last_loss - first_loss) / 320.0);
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

// LATE FEEDBACK
// Streams 0 and 4 share port 0, which nothing else uses. Stream 0 loses every feedback the test
// does not send itself, and stream 4 does too once it has filled the port up to request 320,
// where the 32 entries of stream 0 in age group 0 die.
// Their late feedback is then sent to an index nobody took again, and to indices taken again by
// stream 4 and by stream 0 in its next frame. Stream 0 also repeats one block of frame 0 until an
// index comes back to a repeat at another reuse count and then at the same one, where the late
// feedback matches the later owner. The test finds each case from the tags of the responses.
localparam int LATE_PORT = 0;
localparam int LATE_STREAM = 0;
localparam int LATE_OTHER = 4;
localparam int LATE_BLOCK = 40;  // block of frame 0 that stream 0 repeats
localparam int ENTRY_INDEX_W = 9;

localparam int LATE_NONE = 0;
localparam int LATE_OTHER_STREAM = 1;
localparam int LATE_NEXT_FRAME = 2;
localparam int LATE_OTHER_REUSE = 3;
localparam int LATE_SAME_TAG = 4;

block_item late_items[$];  // every request of port 0, in acceptance order
int late_scanned;
block_item late_index_holder[int];  // last response given each entry index
block_item late_tag_holder[int];  // last response given each whole tag

function automatic bit entry_dead(block_item item);
  return port_accepted[item.port] > entry_death(item.port_number);
endfunction

function automatic bit entry_waiting(block_item item);
  return item != null && item.fb_accept_cycle < 0 && entry_dead(item);
endfunction

function automatic bit is_repeat(block_item item);
  return item.stream == LATE_STREAM && item.frame == 0 && item.block == LATE_BLOCK;
endfunction

// Walks the responses not yet seen and stops at the first one that takes the index of a dead
// entry in the way the case asks for, returning that entry and the response that owns its index.
function automatic bit late_scan(int kind, output block_item late, output block_item owner);
  block_item item;
  block_item by_index;
  block_item by_tag;
  int index;
  bit found;
  late = null;
  owner = null;
  while (late_scanned < late_items.size()) begin
    item = late_items[late_scanned++];
    if (!item.responded) begin
      note_mismatch($sformatf("request %0d of port %0d has no response", item.port_number,
                              item.port));
      continue;
    end
    index = item.tag & ((1 << ENTRY_INDEX_W) - 1);
    by_index = late_index_holder.exists(index) ? late_index_holder[index] : null;
    by_tag = late_tag_holder.exists(item.tag) ? late_tag_holder[item.tag] : null;
    late_index_holder[index] = item;
    late_tag_holder[item.tag] = item;
    found = 1'b0;
    case (kind)
      LATE_OTHER_STREAM:
        found = item.stream == LATE_OTHER && entry_waiting(by_index) &&
                by_index.stream == LATE_STREAM;
      LATE_NEXT_FRAME:
        found = item.stream == LATE_STREAM && item.frame == 1 && entry_waiting(by_index) &&
                by_index.stream == LATE_STREAM && by_index.frame == 0;
      LATE_OTHER_REUSE:
        found = is_repeat(item) && entry_waiting(by_index) && is_repeat(by_index) &&
                by_index.tag != item.tag;
      LATE_SAME_TAG:
        found = is_repeat(item) && entry_waiting(by_tag) && is_repeat(by_tag);
      default: ;
    endcase
    if (found) begin
      late = (kind == LATE_SAME_TAG) ? by_tag : by_index;
      owner = item;
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

task automatic late_requests(int s, int frame, ref int block, input bit repeat_block,
                             input int count);
  for (int k = 0; k < count; k++) begin
    send_request(LATE_PORT, s, frame, block, -1, STATUS_OK);
    late_items.push_back(last_directed(LATE_PORT));
    if (!repeat_block) block++;
  end
  wait_quiet();
endtask

// Sends requests in small groups until the case is reached, or fails once limit requests found
// no case.
task automatic late_search(int kind, int s, int frame, ref int block, input bit repeat_block,
                           input int limit, input string what, output block_item late,
                           output block_item owner);
  int sent;
  sent = 0;
  late = null;
  owner = null;
  while (!late_scan(kind, late, owner)) begin
    if (sent >= limit) begin
      note_mismatch($sformatf("%s: no case within %0d requests", what, limit));
      return;
    end
    late_requests(s, frame, block, repeat_block, 8);
    sent += 8;
  end
  $display("%s: %0d requests sent", what, sent);
endtask

// The block's own feedback, with its tag and plant bits, at a cycle of the test's choosing.
function automatic void send_late_feedback(block_item item, longint due);
  feedback_item fb;
  fb = make_feedback(item);
  fb.due = due;
  extra_queue[item.port].push_back(fb);
endfunction

// Sends the late feedback and checks both streams' error bits and ledger against the
// specification's match rule, besides the model.
task automatic late_case(block_item late, block_item owner, bit counts, string what,
                         bit retired = 1'b0);
  int earlier[2][3];
  int later[2][3];
  int offsets[3] = '{OFFSET_FULLNESS, OFFSET_LEDGER_COMMITTED, OFFSET_LEDGER_OUTSTANDING};
  int streams[2] = '{LATE_STREAM, LATE_OTHER};
  int bits;
  int error;
  int want;

  if (late == null) return;
  if (owner == null) begin
    $display("%s: request %0d, tag 0x%03h, no owner of its index", what, late.port_number,
             late.tag);
  end else begin
    $display("%s: request %0d, tag 0x%03h, owner request %0d, tag 0x%03h, stream %0d frame %0d block %0d",
             what, late.port_number, late.tag, owner.port_number, owner.tag, owner.stream,
             owner.frame, owner.block);
  end
  if (!retired && !entry_dead(late)) note_mismatch($sformatf("%s: the entry is not dead yet", what));
  apb_write(stream_reg(LATE_STREAM, OFFSET_ERROR), 'h3FF);
  apb_write(stream_reg(LATE_OTHER, OFFSET_ERROR), 'h3FF);
  wait_cycles(16);
  for (int k = 0; k < 2; k++) begin
    for (int j = 0; j < 3; j++) apb_read(stream_reg(streams[k], offsets[j]), earlier[k][j]);
  end

  bits = plant_bits(late, late.rsp_qp);
  send_late_feedback(late, cycle + 4);
  wait_quiet();
  if (late.fb_accept_cycle < 0) note_mismatch($sformatf("%s: feedback never sent", what));

  error = counts ? 0 : 1 << ERR_UNKNOWN_FB;
  expect_word(LATE_STREAM, OFFSET_ERROR, 'h3FF, error, {"ERROR after ", what});
  expect_word(LATE_OTHER, OFFSET_ERROR, 'h3FF, 0, {"ERROR of the other stream after ", what});
  for (int k = 0; k < 2; k++) begin
    for (int j = 0; j < 3; j++) apb_read(stream_reg(streams[k], offsets[j]), later[k][j]);
  end
  for (int k = 0; k < 2; k++) begin
    for (int j = 0; j < 3; j++) begin
      want = earlier[k][j];
      if (counts && k == 0 && j < 2) want += bits;
      if (counts && k == 0 && j == 2) want -= 1;
      if (later[k][j] != want) begin
        note_mismatch($sformatf("%s: stream %0d register 0x%02h reads %0d, expected %0d", what,
                                streams[k], offsets[j], later[k][j], want));
      end
    end
  end
  check_registers(0, LATE_OTHER + 1);
endtask

task automatic test_late_feedback();
  block_item first_group[$];
  block_item late;
  block_item owner;
  logic [NUM_STREAMS-1:0] mask;
  int block;
  int other_block;
  int repeat_block;

  reset_block();
  config_stream(LATE_STREAM, LATE_PORT, 64, default_rate(LATE_STREAM, 64));
  config_stream(LATE_OTHER, LATE_PORT, 8192, default_rate(LATE_OTHER, 8192));
  start_stream(LATE_STREAM);
  start_stream(LATE_OTHER);
  wait_active(LATE_STREAM, 1);
  wait_active(LATE_OTHER, 1);
  late_items.delete();
  late_index_holder.delete();
  late_tag_holder.delete();
  late_scanned = 0;
  stream_feedback_lost[LATE_STREAM] = 1'b1;

  // age group 0 of the port, all stream 0, then stream 4 with feedback up to request 320
  block = 0;
  late_requests(LATE_STREAM, 0, block, 1'b0, 32);
  for (int k = 0; k < 32; k++) begin
    first_group.push_back(late_items[k]);
    expect_port_number(late_items[k], k);
  end
  other_block = 0;
  late_requests(LATE_OTHER, 0, other_block, 1'b0, 321 - int'(port_accepted[LATE_PORT]));
  void'(late_scan(LATE_NONE, late, owner));
  foreach (first_group[k]) begin
    if (!entry_dead(first_group[k])) note_mismatch($sformatf("request %0d still live at request %0d",
                                                            k, port_accepted[LATE_PORT] - 1));
  end

  // a dead entry whose index nobody took again
  late = null;
  foreach (first_group[k]) begin
    if (late_index_holder[first_group[k].tag & ((1 << ENTRY_INDEX_W) - 1)] == first_group[k]) begin
      late = first_group[k];
      break;
    end
  end
  if (late == null) note_mismatch("every index of age group 0 was taken again");
  late_case(late, null, 1'b0, "dead entry, index free");

  // the index taken by stream 4, whose entries now stay live until they die
  stream_feedback_lost[LATE_OTHER] = 1'b1;
  late_search(LATE_OTHER_STREAM, LATE_OTHER, 0, other_block, 1'b0, 1024,
              "index taken by another stream", late, owner);
  late_case(late, owner, 1'b0, "index taken by another stream");

  // the repeated block, first at another reuse count of its index, then at the same one
  repeat_block = LATE_BLOCK;
  late_search(LATE_OTHER_REUSE, LATE_STREAM, 0, repeat_block, 1'b1, 1024,
              "index taken by the same block at another reuse count", late, owner);
  late_case(late, owner, 1'b0, "index taken by the same block at another reuse count");
  late_search(LATE_SAME_TAG, LATE_STREAM, 0, repeat_block, 1'b1,
              (8 << ENTRY_INDEX_W) + 512,
              "index taken by the same block at the same reuse count", late, owner);
  late_case(late, owner, 1'b1, "index taken by the same block at the same reuse count");

  // the owner's own feedback after the late one retired its entry
  if (owner != null) late_case(owner, null, 1'b0, "the owner's own feedback", 1'b1);

  // the index taken by stream 0 in frame 1
  mask = '0;
  mask[LATE_STREAM] = 1'b1;
  send_frame_end(mask);
  block = 0;
  late_search(LATE_NEXT_FRAME, LATE_STREAM, 1, block, 1'b0, 64, "index taken in the next frame",
              late, owner);
  late_case(late, owner, 1'b0, "index taken in the next frame");

  // frame 0 ends through its timeout
  wait_until(fe_last_cycle + fb_timeout_cycles + 16);
  expect_word(LATE_STREAM, OFFSET_ERROR, 1 << ERR_FB_TIMEOUT, 1 << ERR_FB_TIMEOUT,
              "ERROR after the timeout of frame 0");
  check_registers(0, LATE_OTHER + 1);
endtask
