// RESET WITH FEW PORTS ACTIVE
// Every input asks for a transfer during the first reset. Later resets cut an APB access with
// nothing else going on, and then feedback with no request in flight. After each reset the
// registers must read their reset values and a new start must give full service.
task automatic reset_service_check(int first, int count);
  check_registers(first, count);
  apb_check(REG_GUARD_CYCLES);
  apb_check(REG_FB_TIMEOUT);
  set_guard(3000);
  set_fb_timeout(2000);
  setup_streams(first, count, 12);
  latency_check = 1'b1;
  run_traffic(first, count, 1, FE_FREE);
  latency_check = 1'b0;
  check_registers(first, count);
endtask

task automatic test_reset_quiet();
  apb_command command;
  longint sent;

  // every input valid in reset
  reset_noise = 1'b1;
  reset_block(8);
  reset_noise = 1'b0;
  reset_service_check(0, 4);

  // only APB: a shadow write cut in its access phase
  wait_quiet();
  command = apb_post(1'b1, stream_reg(0, OFFSET_BITS_PER_FRAME), 'h1234, 'hF);
  while (!(apb_current == command && apb_access_phase)) @(negedge clk);
  reset_assert();
  if (command.aborted) $display("APB write in its access phase was cut by the reset");
  else $display("APB write completed before the reset");
  wait_cycles(3);
  reset_release();
  apb_check(REG_GUARD_CYCLES);
  reset_service_check(0, 4);

  // only feedback: every request is answered, the frame stays open and half of the feedback
  // is still to come
  wait_quiet();
  for (int p = 0; p < NUM_PORTS; p++) port_fb_offset[p] = 1500;
  start_traffic(0, 4, 1, FE_OFF);
  while (!(stream_fe_wait[0] && stream_fe_wait[1] && stream_fe_wait[2] && stream_fe_wait[3]))
    @(negedge clk);
  while (expect_queue[0].size() + expect_queue[1].size() + expect_queue[2].size() +
         expect_queue[3].size() > 0)
    @(negedge clk);
  sent = feedback_sent;
  while (feedback_sent < sent + 24) @(negedge clk);
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (feedback_queue[p].size() == 0) note_mismatch($sformatf("port %0d: no feedback left", p));
    if (directed_queue[p].size() > 0 || port_request[p] != null || expect_queue[p].size() > 0)
      note_mismatch("a request was in flight at the feedback-only reset");
  end
  reset_assert();
  wait_cycles(3);
  reset_release();
  for (int p = 0; p < NUM_PORTS; p++) port_fb_offset[p] = 8 * 48;
  reset_service_check(0, 4);
endtask
