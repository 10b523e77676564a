// TRANSFERS THAT MEET IN ONE CYCLE
// Each row of the specification's table of meetings is placed in an exact cycle. A meeting that
// the test fails to bring about is a failure, since the row would then go unchecked.
function automatic void expect_meeting(string what, longint first, longint second);
  if (first < 0 || first != second) begin
    note_mismatch($sformatf("%s: not in one cycle (@%0d and @%0d)", what, first, second));
  end else begin
    $display("meeting reached @%0d: %s", first, what);
  end
endfunction

task automatic test_meetings();
  logic [NUM_STREAMS-1:0] mask0;
  logic [NUM_STREAMS-1:0] mask1;
  block_item request;
  block_item held;
  block_item around[$];
  apb_command command;
  longint at;
  bit met;

  reset_block();
  set_guard(1000);
  set_fb_timeout(600);
  config_stream(0, 0, 8, default_rate(0, 8));
  config_stream(1, 1, 8, default_rate(1, 8));
  apb_write(stream_reg(1, OFFSET_BUF_INIT), 0);
  start_stream(0);
  start_stream(1);
  wait_active(0, 2);
  mask0 = '0;
  mask0[0] = 1'b1;
  mask1 = '0;
  mask1[1] = 1'b1;

  // FRAME END AND REQUEST
  for (int v = 0; v < 8; v++) send_request(0, 0, 0, v, -1, STATUS_OK);
  wait_quiet();
  feedback_rule(0, 1, 0, FB_HOLD);
  at = cycle + 20;
  send_request(0, 0, 1, 0, at, STATUS_OK);
  request = last_directed(0);
  send_frame_end(mask0, at);
  wait_quiet();
  expect_meeting("frame end and request of stream 0", request.accept_cycle, fe_last_cycle);
  check_registers(0, 1);

  // REQUEST AND FEEDBACK
  held = find_pending(0, 1, 0);
  at = cycle + 20;
  send_request(0, 0, 1, 1, at, STATUS_OK);
  request = last_directed(0);
  if (held == null) note_mismatch("feedback of stream 0 frame 1 block 0 not held");
  else held.fb_release = at;
  wait_quiet();
  expect_meeting("request and feedback of stream 0", request.accept_cycle,
                 held == null ? -1 : held.fb_accept_cycle);
  check_registers(0, 1);

  // REQUEST AND FLUSH WRITE
  // The write's completion cycle depends on wait states, so requests go out in every cycle
  // around it and one of them meets it.
  at = cycle + 2;
  for (int v = 2; v < 8; v++) begin
    send_request(0, 0, 1, v, at);
    around.push_back(last_directed(0));
  end
  apb_access(1'b1, stream_reg(0, OFFSET_CTRL), CTRL_FLUSH | CTRL_ENABLE, 'hF, command);
  wait_quiet();
  met = 1'b0;
  foreach (around[k]) met |= (around[k].accept_cycle == command.accept_cycle);
  expect_meeting("request and flush write of stream 0", met ? command.accept_cycle : -1,
                 command.accept_cycle);
  check_registers(0, 1);

  // FEEDBACK IN THE TIMEOUT CYCLE
  feedback_rule(1, 0, 0, FB_HOLD);
  send_request(1, 1, 0, 0, -1, STATUS_OK);
  send_request(1, 1, 0, 1, -1, STATUS_OK);
  wait_quiet();
  held = find_pending(1, 0, 0);
  send_frame_end(mask1);
  if (held == null) note_mismatch("feedback of stream 1 frame 0 block 0 not held");
  else held.fb_release = fe_last_cycle + fb_timeout_cycles;
  wait_quiet();
  expect_meeting("feedback in the timeout cycle of stream 1",
                 held == null ? -1 : held.fb_accept_cycle, fe_last_cycle + fb_timeout_cycles);
  check_registers(0, 2);

  // FRAME END AND FEEDBACK
  // Stream 1 starts with an empty buffer, so the drain clamps at zero before the bits count.
  feedback_rule(1, 1, 0, FB_HOLD);
  send_request(1, 1, 1, 0, -1, STATUS_OK);
  wait_quiet();
  held = find_pending(1, 1, 0);
  at = fe_last_cycle + guard_cycles + 10;
  if (held == null) note_mismatch("feedback of stream 1 frame 1 block 0 not held");
  else held.fb_release = at;
  send_frame_end(mask1, at);
  wait_quiet();
  expect_meeting("frame end and feedback of stream 1", fe_last_cycle,
                 held == null ? -1 : held.fb_accept_cycle);
  check_registers(0, 2);
endtask
