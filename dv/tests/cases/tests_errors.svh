// RESET IN MID-TRAFFIC
task automatic test_reset_mid_traffic();
  apb_command command;
  int command_id;
  block_item first_request;

  reset_block();
  set_guard(3000);
  set_fb_timeout(2000);
  setup_streams(0, 8, 16);
  start_traffic(0, 8, 4, FE_FREE);
  wait_cycles(1500);

  // reset with requests, responses and feedback in flight, a cycle after an APB read
  // An access held on the bus through a reset is tested by apb_reset_hold.
  apb_check(REG_ID);
  reset_assert();
  wait_cycles(3);

  // An APB access and a request are waiting when the reset ends, so both start in cycle 0.
  send_request(0, 0, 0, 0, 0, STATUS_INACTIVE);
  first_request = directed_queue[0][0];
  command = apb_post(1'b0, REG_ID, 0, 0);
  command_id = command.id;
  reset_release();
  wait (apb_completed > command_id);
  if (command.setup_cycle != 0) begin
    note_mismatch($sformatf("APB setup phase after reset in cycle %0d, not 0",
                            command.setup_cycle));
  end
  wait_quiet();
  if (!first_request.responded || first_request.accept_cycle != 0) begin
    note_mismatch($sformatf("request after reset accepted in cycle %0d, not 0",
                            first_request.accept_cycle));
  end

  // the block comes back to full service
  set_guard(3000);
  set_fb_timeout(2000);
  check_registers(0, 8);
  setup_streams(0, 8, 16);
  latency_check = 1'b1;
  run_traffic(0, 8, 3, FE_FREE);
  check_registers(0, 8);
endtask

// ERRORS AND ISOLATION
// Two runs from reset with the same schedule, the second with faults on stream 5 only. Every
// other stream must return the same QP sequence in both runs.
task automatic test_errors_isolation();
  localparam int VICTIM = 5;
  longint reference_log[NUM_STREAMS][$];
  int frames;
  int victim_port;
  int other_port;
  longint start;
  int tag;

  frames = 2;
  void'($value$plusargs("frames=%d", frames));
  victim_port = VICTIM % NUM_PORTS;
  other_port = (victim_port + 1) % NUM_PORTS;

  for (int run = 0; run < 2; run++) begin
    reset_block();
    set_guard(30000);
    apb_write(REG_MAD_MAX, 'h7FFF);
    setup_streams(0, NUM_STREAMS, 40);
    for (int s = 0; s < NUM_STREAMS; s++) qp_log[s].delete();
    latency_check = (run == 0);
    start = cycle + 4;
    start_traffic(0, NUM_STREAMS, frames, FE_SYNC);

    if (run == 1) begin
      // dropped feedback
      feedback_rule(VICTIM, 0, 3, FB_DROP);

      // wrong port, half-way between two of that port's slots
      send_request(other_port, VICTIM, 0, 7, start + port_phase[other_port] + 48 * 40 + 24,
                   STATUS_PORT);

      // statistic above MAD_MAX, also between slots
      send_request(victim_port, VICTIM, 0, 9, start + port_phase[victim_port] + 48 * 50 + 24,
                   STATUS_CLAMPED, 'hFFFF);

      // feedback for a block that does not exist, in a free cycle of the victim's port
      send_extra_feedback(victim_port, 0, VICTIM, 0, 1000, 77,
                          start + port_phase[victim_port] + 48 * 60 + 24);

      // a tag that is live for another stream, with the victim's fields
      wait_until(start + 48 * 100);
      tag = -1;
      for (int k = 0; k < feedback_queue[victim_port].size(); k++) begin
        if (feedback_queue[victim_port][k].responded &&
            feedback_queue[victim_port][k].stream != VICTIM) begin
          tag = feedback_queue[victim_port][k].tag;
        end
      end
      if (tag < 0) note_mismatch("no live tag found for the bogus feedback");
      else send_extra_feedback(victim_port, tag, VICTIM, 0, 2, 55, cycle + 24);
    end

    while (!traffic_done()) @(negedge clk);
    fe_mode = FE_OFF;
    check_registers(0, NUM_STREAMS);
    if (run == 0) begin
      for (int s = 0; s < NUM_STREAMS; s++) reference_log[s] = qp_log[s];
    end
  end

  // compare the two runs
  for (int s = 0; s < NUM_STREAMS; s++) begin
    if (s == VICTIM) continue;
    if (qp_log[s].size() != reference_log[s].size()) begin
      note_mismatch($sformatf("stream %0d: %0d responses with faults, %0d without", s,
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
endtask

// GATING
task automatic test_gating();
  logic [NUM_STREAMS-1:0] mask;
  longint flush_cycle;
  apb_command command;

  reset_block();
  set_guard(1000);
  set_fb_timeout(600);
  for (int s = 0; s < 3; s++) config_stream(s, s, 8, default_rate(s, 8));

  // DISABLED
  send_request(0, 0, 0, 0, -1, STATUS_INACTIVE);
  start_stream(0);
  start_stream(1);

  // STARTING, and a shadow write refused while starting
  send_request(0, 0, 0, 1, -1, STATUS_INACTIVE);
  apb_write(stream_reg(0, OFFSET_BITS_PER_FRAME), 1234);
  apb_check(stream_reg(0, OFFSET_STATUS));
  wait_active(0, 2);

  // status priority
  send_request(0, 0, 1, 0, -1, STATUS_FRAME);
  send_request(1, 0, 0, 0, -1, STATUS_PORT);
  send_request(1, 0, 5, 0, -1, STATUS_PORT);
  send_request(0, 2, 3, 0, -1, STATUS_INACTIVE);

  // served and clamped, with MAD_MAX changed while nothing is outstanding
  wait_quiet();
  apb_write(REG_MAD_MAX, 'h0800);
  send_request(0, 0, 0, 0, -1, STATUS_OK, 'h0100);
  send_request(0, 0, 0, 1, -1, STATUS_CLAMPED, 'h1000);
  send_request(0, 0, 0, 200, -1, STATUS_CLAMPED, 'h0100);
  wait_quiet();
  feedback_rule(0, 1, 0, FB_HOLD);
  check_registers(0, 3);

  // frame ends: taken, on a DISABLED stream, and too early
  mask = '0;
  mask[0] = 1'b1;
  mask[1] = 1'b1;
  mask[2] = 1'b1;
  send_frame_end(mask);
  wait_cycles(20);
  mask = '0;
  mask[0] = 1'b1;
  send_frame_end(mask);
  send_request(0, 0, 0, 2, -1, STATUS_FRAME);
  send_request(0, 0, 1, 0, -1, STATUS_OK);
  send_request(1, 1, 1, 0, -1, STATUS_OK);
  wait_quiet();
  check_registers(0, 3);

  // error bits cleared by writing ones
  for (int s = 0; s < 3; s++) apb_write(stream_reg(s, OFFSET_ERROR), 'h3FF);
  check_registers(0, 3);

  // flush with the frame-1 block's feedback still held
  apb_access(1'b1, stream_reg(0, OFFSET_CTRL), CTRL_FLUSH, 'hF, command);
  flush_cycle = command.accept_cycle + 1;
  send_request(0, 0, 1, 1, -1, STATUS_INACTIVE);
  apb_check(stream_reg(0, OFFSET_STATUS));
  apb_check(stream_reg(0, OFFSET_CTRL));
  wait_until(flush_cycle + guard_cycles + 8);
  check_registers(0, 1);

  // restart, then the old generation's feedback
  start_stream(0);
  wait_active(0, 1);
  send_request(0, 0, 0, 0, -1, STATUS_OK);
  wait_quiet();
  begin
    block_item held;
    held = find_pending(0, 1, 0);
    if (held == null) note_mismatch("held feedback of stream 0 frame 1 block 0 not found");
    else held.fb_release = cycle + 2;
  end
  wait_quiet();

  // registers without effect
  apb_write(REG_TIMESTAMP, 'h1234);
  apb_check('h0200);
  apb_write('h0204, 1);
  apb_write(stream_reg(0, 'h7C), 1);
  check_registers(0, 3);
endtask

// FEEDBACK TIMEOUT
task automatic test_timeout();
  block_item item;

  reset_block();
  set_guard(3000);
  set_fb_timeout(1000);
  setup_streams(0, 2, 16);

  feedback_rule(0, 0, 3, FB_HOLD);  // lands exactly in the timeout cycle
  feedback_rule(0, 1, 5, FB_DROP);  // never comes
  feedback_rule(0, 2, 7, FB_HOLD);  // lands one cycle before the timeout
  latency_check = 1'b1;
  start_traffic(0, 2, 5, FE_FREE);

  while (stream_frame[0] < 1) @(negedge clk);
  item = find_pending(0, 0, 3);
  if (item == null) note_mismatch("feedback of stream 0 frame 0 block 3 not held");
  else item.fb_release = stream_last_fe[0] + fb_timeout_cycles;

  while (stream_frame[0] < 3) @(negedge clk);
  item = find_pending(0, 2, 7);
  if (item == null) note_mismatch("feedback of stream 0 frame 2 block 7 not held");
  else item.fb_release = stream_last_fe[0] + fb_timeout_cycles - 1;

  while (!traffic_done()) @(negedge clk);
  fe_mode = FE_OFF;
  wait_until(stream_last_fe[0] + fb_timeout_cycles + 16);
  check_registers(0, 2);

  // history entry of level 0, whose frames carry the estimates
  apb_write(REG_CTX_DBG_ADDR, (3 << 28) | (0 * 80 + 0 * 16 + 0));
  wait_cycles(16);
  apb_check(REG_CTX_DBG_STATUS);
  for (int j = 0; j < 3; j++) apb_check(REG_CTX_DBG_DATA + 4 * j);
endtask
