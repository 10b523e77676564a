// ISOLATION
// Each test runs the same schedule twice from reset, the second time with events on stream 5,
// and every other stream must return the same QP sequence in both runs.
localparam int VICTIM = 5;

function automatic int isolation_port(int s, bit shared);
  if (shared) return s % NUM_PORTS;
  if (s == VICTIM) return VICTIM % NUM_PORTS;
  if (s % NUM_PORTS == VICTIM % NUM_PORTS) return 0;
  return s % NUM_PORTS;
endfunction

task automatic isolation_setup(int count, bit shared);
  reset_block();
  set_guard(3000);
  set_fb_timeout(2000);
  apb_write(REG_MAD_MAX, 'h7FFF);
  apb_write(REG_VOD_MAX, 'h7FFFFF);
  apb_write(REG_P0_MAX, 'hF0);
  for (int s = 0; s < count; s++) begin
    config_stream(s, isolation_port(s, shared), 16, default_rate(s, 16));
  end
  for (int s = 0; s < count; s++) start_stream(s);
  wait_active(0, count);
  for (int s = 0; s < NUM_STREAMS; s++) qp_log[s].delete();
endtask

function automatic void compare_runs(longint reference_log[NUM_STREAMS][$], int count);
  for (int s = 0; s < count; s++) begin
    if (s == VICTIM) continue;
    if (qp_log[s].size() != reference_log[s].size()) begin
      note_mismatch($sformatf("stream %0d: %0d responses with the events, %0d without", s,
                              qp_log[s].size(), reference_log[s].size()));
      continue;
    end
    for (int k = 0; k < qp_log[s].size(); k++) begin
      if (qp_log[s][k] != reference_log[s][k]) begin
        note_mismatch($sformatf("stream %0d response %0d differs between runs: 0x%011h, 0x%011h",
                                s, k, qp_log[s][k], reference_log[s][k]));
        break;
      end
    end
  end
endfunction

// Reads every stream's ERROR word and both summaries. Only the victim may hold error bits, and
// it must hold every bit of required.
task automatic check_victim_errors(int count, int required);
  int data;
  for (int s = 0; s < count; s++) begin
    apb_read(stream_reg(s, OFFSET_ERROR), data);
    if (s == VICTIM && (data & required) != required) begin
      note_mismatch($sformatf("stream %0d ERROR 0x%03h lacks bits 0x%03h", s, data, required));
    end else if (s != VICTIM && data != 0) begin
      note_mismatch($sformatf("stream %0d ERROR 0x%03h, the events were on stream %0d", s, data,
                              VICTIM));
    end
  end
  apb_read(REG_IRQ_SUMMARY_LO, data);
  if (data != (1 << VICTIM)) note_mismatch($sformatf("IRQ_SUMMARY_LO 0x%08h", data));
  apb_read(REG_IRQ_SUMMARY_HI, data);
  if (data != 0) note_mismatch($sformatf("IRQ_SUMMARY_HI 0x%08h", data));
  check_irq();
  if (irq_seen !== 1'b1) note_mismatch("mrc_host_irq low with an enabled error on the victim");
endtask

function automatic int free_tag(int p);
  for (int t = 0; t < TAG_COUNT; t++) begin
    if (!tag_is_live(p, t)) return t;
  end
  return 0;
endfunction

// Flush with requests in flight, a restart with a new rate and HGOP size, statistics out of
// range and feedback for unknown blocks, all on stream 5, which has port 1 to itself.
task automatic test_isolation();
  localparam int COUNT = 8;
  localparam int FRAMES = 5;
  longint reference_log[NUM_STREAMS][$];
  int victim_port;
  int in_flight;
  int live_tag;
  apb_command command;
  block_item item;

  victim_port = isolation_port(VICTIM, 1'b0);
  for (int run = 0; run < 2; run++) begin
    isolation_setup(COUNT, 1'b0);
    start_traffic(0, COUNT, FRAMES, FE_FREE);

    if (run == 1) begin
      // flush in mid-frame while a request is being served
      while (!(stream_frame[VICTIM] == 1 && stream_next_block[VICTIM] >= 4 &&
               expect_queue[victim_port].size() > 0))
        @(negedge clk);
      apb_access(1'b1, stream_reg(VICTIM, OFFSET_CTRL), CTRL_FLUSH, 'hF, command);
      stream_traffic[VICTIM] = 1'b0;
      in_flight = 0;
      for (int k = 0; k < expect_queue[victim_port].size(); k++) begin
        item = expect_queue[victim_port][k];
        if (item.stream == VICTIM && item.accept_cycle <= command.accept_cycle) in_flight++;
      end
      $display("flush of stream %0d accepted @%0d with %0d requests in flight", VICTIM,
               command.accept_cycle, in_flight);
      if (in_flight == 0) note_mismatch("the flush met no request in flight");
      wait_until(command.accept_cycle + 1 + guard_cycles + 8);
      apb_check(stream_reg(VICTIM, OFFSET_STATUS));

      // new bitrate and HGOP size written while DISABLED, then a start
      config_stream(VICTIM, victim_port, 16, 2 * default_rate(VICTIM, 16), 3);
      start_stream(VICTIM);
      wait_active(VICTIM, 1);
      stream_traffic[VICTIM] = 1'b1;
      stream_frames_left[VICTIM] = 2;
      stream_fe_wait[VICTIM] = 1'b0;

      // statistics out of range in the first frame after the restart
      while (stream_next_block[VICTIM] < 2) @(negedge clk);
      send_request(victim_port, VICTIM, 0, 3, cycle, STATUS_CLAMPED, 'hFFFF);
      send_request(victim_port, VICTIM, 0, 4, cycle, STATUS_CLAMPED, -1, 'hFFFFFF);
      send_request(victim_port, VICTIM, 0, 5, cycle, STATUS_CLAMPED, -1, -1, 'hFF);
      send_request(victim_port, VICTIM, 0, 100, cycle, STATUS_CLAMPED);

      // unknown feedback: an unused tag, and a live tag with another block's fields
      send_extra_feedback(victim_port, free_tag(victim_port), VICTIM, 0, 1000, 77, cycle + 8);
      wait_cycles(200);
      live_tag = -1;
      for (int k = 0; k < feedback_queue[victim_port].size(); k++) begin
        if (feedback_queue[victim_port][k].responded &&
            feedback_queue[victim_port][k].stream == VICTIM)
          live_tag = feedback_queue[victim_port][k].tag;
      end
      if (live_tag < 0) note_mismatch("no live tag of the victim for the mismatching feedback");
      else send_extra_feedback(victim_port, live_tag, VICTIM, 0, 999, 55, cycle + 4);
    end

    while (!traffic_done()) @(negedge clk);
    fe_mode = FE_OFF;
    check_registers(0, COUNT);
    if (run == 0) begin
      for (int s = 0; s < NUM_STREAMS; s++) reference_log[s] = qp_log[s];
    end else begin
      check_victim_errors(COUNT, (1 << ERR_STAT_CLAMPED) | (1 << ERR_UNKNOWN_FB));
    end
  end
  compare_runs(reference_log, COUNT);
endtask

// Stream 5 shares port 1 with stream 1. Feedback lands one cycle before a request slot of its
// port, and in the second run two bogus feedbacks of stream 5 take the cycles in which stream
// 1's feedback was due, so that feedback comes after stream 1's next request instead of before
// it. The specification's rule 2 makes stream 1's QPs follow its feedback cycles, so this run
// shows the limitation of a coder that delays one stream's feedback for another's.
task automatic test_isolation_collide();
  localparam int COUNT = 8;
  localparam int FRAMES = 3;
  localparam int NEIGHBOUR = 1;
  longint reference_log[NUM_STREAMS][$];
  int victim_port;
  int collisions;
  int moved;
  longint last_due;
  block_item target;

  victim_port = isolation_port(VICTIM, 1'b1);
  for (int run = 0; run < 2; run++) begin
    isolation_setup(COUNT, 1'b1);
    port_fb_offset[victim_port] = 8 * port_spacing[victim_port] - 1;
    start_traffic(0, COUNT, FRAMES, FE_FREE);

    if (run == 1) begin
      collisions = 0;
      moved = 0;
      last_due = 0;
      while (collisions < 24 && !traffic_done()) begin
        target = null;
        for (int k = 0; k < feedback_queue[victim_port].size(); k++) begin
          if (target == null && feedback_queue[victim_port][k].stream == NEIGHBOUR &&
              feedback_queue[victim_port][k].responded &&
              feedback_queue[victim_port][k].fb_due > cycle + 4 &&
              feedback_queue[victim_port][k].fb_due > last_due)
            target = feedback_queue[victim_port][k];
        end
        if (target == null) begin
          @(negedge clk);
          continue;
        end
        for (int k = 0; k < 2; k++) begin
          send_extra_feedback(victim_port, free_tag(victim_port), VICTIM, stream_frame[VICTIM],
                              900 + k, 33, target.fb_due);
          extra_queue[victim_port][extra_queue[victim_port].size() - 1].urgent = 1'b1;
        end
        last_due = target.fb_due;
        collisions++;
        wait_until(target.fb_due + 4);
        if (target.fb_accept_cycle >= target.fb_due + 2) moved++;
      end
      $display("bogus feedback placed on %0d feedback cycles of stream %0d, %0d of them moved",
               collisions, NEIGHBOUR, moved);
      if (moved == 0) note_mismatch("no feedback of the neighbour was moved");
    end

    while (!traffic_done()) @(negedge clk);
    fe_mode = FE_OFF;
    check_registers(0, COUNT);
    if (run == 0) begin
      for (int s = 0; s < NUM_STREAMS; s++) reference_log[s] = qp_log[s];
    end else begin
      check_victim_errors(COUNT, 1 << ERR_UNKNOWN_FB);
    end
  end
  compare_runs(reference_log, COUNT);
endtask
