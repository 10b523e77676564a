// RESET WITH FEW PORTS ACTIVE
// Every input asks for a transfer during the first reset. Later resets fall while an APB write is
// in its access phase with nothing else going on, and then cut feedback with no request in
// flight. After each reset the registers must read their reset values and a new start must give
// full service.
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

  // only APB: a shadow write held through the reset from its access phase
  wait_quiet();
  command = apb_post(1'b1, stream_reg(0, OFFSET_BITS_PER_FRAME), 'h1234, 'hF);
  while (!(apb_current == command && apb_access_phase)) @(negedge clk);
  reset_assert();
  wait_cycles(3);
  reset_release();
  apb_check(stream_reg(0, OFFSET_BITS_PER_FRAME));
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

// APB ACCESS HELD THROUGH A RESET
// An access that is on the bus when the reset falls, or that is set up in the last cycle of
// reset, must complete as if its access phase began in cycle 0. The master keeps PSEL and
// PENABLE high throughout.
localparam int HOLD_EDGES = 200;  // clock edges after release before a held access is given up

// Fails the case when the access has not completed within HOLD_EDGES of the call. The access is
// then given up and the block reset, so that the next case starts on an idle bus.
task automatic held_access_done(apb_command command, string what);
  longint limit;
  limit = total_edges + HOLD_EDGES;
  while (apb_completed <= command.id && total_edges < limit) @(negedge clk);
  if (apb_completed > command.id) begin
    $display("%s: set up in cycle %0d, completed in cycle %0d", what, command.setup_cycle,
             command.accept_cycle);
    return;
  end
  note_mismatch($sformatf("%s: not completed %0d clock edges after the release (apb_pready %b)",
                          what, HOLD_EDGES, apb_pready));
  apb_abandon();
  reset_block();
endtask

task automatic hold_through_reset(input bit write, input int addr, input int data,
                                  input string what, output apb_command command);
  command = apb_post(write, addr, data, 'hF);
  while (!(apb_current == command && apb_access_phase)) @(negedge clk);

  // rst_n falls inside the first cycle of the access phase
  rst_n = 1'b0;
  repeat (6) begin
    @(negedge clk);
    if (!(apb_psel && apb_penable)) note_mismatch($sformatf("%s: access not held in reset", what));
  end
  if (apb_completed > command.id) note_mismatch($sformatf("%s: completed in reset", what));
  reset_release();
  held_access_done(command, what);
endtask

task automatic setup_before_release(input bit write, input int addr, input int data,
                                    input string what, output apb_command command);
  reset_assert();
  wait_cycles(4);

  // The access is queued at the falling edge where rst_n rises, so its setup phase is cycle -1.
  @(negedge clk);
  rst_n = 1'b1;
  apb_early_setup = 1'b1;
  command = apb_post(write, addr, data, 'hF);
  wait (!in_reset);
  apb_early_setup = 1'b0;
  @(negedge clk);
  if (command.setup_cycle != -1) begin
    note_mismatch($sformatf("%s: set up in cycle %0d, not -1", what, command.setup_cycle));
  end
  held_access_done(command, what);
endtask

task automatic expect_read(apb_command command, int expected, string what);
  if (command.aborted) return;
  if (command.slverr || command.rdata != expected) begin
    note_mismatch($sformatf("%s: read 0x%08h with PSLVERR %0d, expected 0x%08h", what,
                            command.rdata, command.slverr, expected));
  end
endtask

// The read is compared against the model as well, which saw the write at its completion.
task automatic expect_written(int addr, int expected, string what);
  int data;
  apb_read(addr, data);
  if (data != expected) begin
    note_mismatch($sformatf("%s: 0x%04h reads 0x%08h after the write, expected 0x%08h", what,
                            addr, data, expected));
  end
endtask

task automatic test_apb_reset_hold();
  apb_command command;
  reset_block();

  // access phase when the reset falls
  hold_through_reset(1'b0, REG_ID, 0, "ID read held through a reset", command);
  expect_read(command, 'h4D52_4301, "ID read held through a reset");
  hold_through_reset(1'b1, REG_MAD_MAX, 'h1234, "MAD_MAX write held through a reset", command);
  expect_written(REG_MAD_MAX, 'h1234, "MAD_MAX write held through a reset");

  // setup phase in cycle -1
  setup_before_release(1'b0, REG_ID, 0, "ID read set up in cycle -1", command);
  expect_read(command, 'h4D52_4301, "ID read set up in cycle -1");
  setup_before_release(1'b1, REG_FALLBACK_QP, 17, "FALLBACK_QP write set up in cycle -1",
                       command);
  expect_written(REG_FALLBACK_QP, 17, "FALLBACK_QP write set up in cycle -1");
endtask
