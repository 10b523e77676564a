// RESET VALUES OF EVERY REGISTER
task automatic test_reset_registers();
  reset_block();
  for (int addr = 'h0000; addr <= 'h0030; addr += 4) begin
    if (addr != REG_TIMESTAMP && addr != 'h0004 && addr != 'h000C) apb_check(addr);
  end
  for (int index = 0; index < 15; index++) apb_check(REG_INITQP_THRESH + 4 * index);
  for (int index = 0; index < 6; index++) apb_check(REG_INITQP_QP + 4 * index);
  for (int level = 0; level < 5; level++) begin
    for (int word = 0; word < 3; word++) apb_check(REG_DEF_SIGMA + 16 * level + 4 * word);
  end
  apb_check(REG_CTX_DBG_ADDR);
  apb_check(REG_CTX_DBG_STATUS);
  for (int s = 0; s < NUM_STREAMS; s++) begin
    apb_check(stream_reg(s, OFFSET_STATUS));
    apb_check(stream_reg(s, OFFSET_JOB_FRAME));
    apb_check(stream_reg(s, OFFSET_ERROR));
    apb_check(stream_reg(s, OFFSET_ERROR_ENABLE));
  end
endtask

// REGISTER SIDE EFFECTS
// Writes that must not reach other registers: the debug address read back,
// an error bit left set by writes elsewhere whose data has that bit, and a
// flush written together with enable.
task automatic test_register_scope();
  reset_block();
  set_guard(1000);

  apb_write(REG_CTX_DBG_ADDR, (2 << 28) | 'h15);
  wait_cycles(8);
  apb_check(REG_CTX_DBG_ADDR);
  apb_write(REG_CTX_DBG_ADDR, 'hFFFF_FFFF, 'h1);
  wait_cycles(8);
  apb_check(REG_CTX_DBG_ADDR);

  // NOT_ACTIVE (bit 1) on stream 1, then writes with bit 1 set elsewhere
  send_request(1, 1, 0, 0, -1, STATUS_INACTIVE);
  wait_quiet();
  apb_check(stream_reg(1, OFFSET_ERROR));
  apb_write(REG_FB_TIMEOUT, 'h0202);
  apb_write(stream_reg(0, OFFSET_ERROR), 'h0002);
  apb_write(stream_reg(1, OFFSET_ERROR_ENABLE), 'h0002);
  wait_cycles(4);
  apb_check(stream_reg(1, OFFSET_ERROR));
  check_irq();

  config_stream(2, 2, 16, default_rate(2, 16));
  start_stream(2);
  wait_active(2, 1);
  wait_cycles(2);
  apb_check(stream_reg(2, OFFSET_STATUS));
  apb_write(stream_reg(2, OFFSET_CTRL), CTRL_ENABLE | CTRL_FLUSH);
  wait_cycles(2);
  apb_check(stream_reg(2, OFFSET_STATUS));
  wait_cycles(1100);
  apb_check(stream_reg(2, OFFSET_STATUS));
endtask

// FEEDBACK TIMEOUT AT ITS EDGES
// The frames' bits reach later records through the charge and the fit, so the QPs of later
// frames show whether a frame's bits were exact or the estimate. FB_TIMEOUT is changed only
// while no frame of either stream is open.
task automatic run_timeout_frame(int timeout, int hold_block = -1, int release_offset = 0);
  block_item item;
  int frame;
  frame = stream_frame[0];
  set_fb_timeout(timeout);
  if (hold_block >= 0) feedback_rule(0, frame, hold_block, FB_HOLD);
  run_traffic(0, 2, 1, FE_FREE);
  if (hold_block >= 0) begin
    item = find_pending(0, frame, hold_block);
    if (item == null) begin
      note_mismatch($sformatf("feedback of stream 0 frame %0d block %0d not held", frame,
                              hold_block));
    end else begin
      item.fb_release = stream_last_fe[0] + release_offset;
      wait_until(stream_last_fe[0] + timeout - 24);
      check_stream_registers(0);
    end
  end
  wait_until(stream_last_fe[0] + timeout + 12);
  check_registers(0, 2);
endtask

task automatic test_timeout_edges();
  reset_block();
  set_guard(1500);
  setup_streams(0, 2, 16);
  latency_check = 1'b1;

  // frames that close on their last feedback
  for (int frame = 0; frame < 3; frame++) run_timeout_frame(1000);

  // timeouts at and just after the frame end
  run_timeout_frame(0);
  run_timeout_frame(1);
  run_timeout_frame(2);

  // a held feedback one cycle before and exactly at the timeout
  for (int p = 0; p < NUM_PORTS; p++) port_fb_offset[p] = 2 * 48;
  run_timeout_frame(400, 15, 399);
  run_timeout_frame(400, 15, 400);
endtask

// DEBUG READS LEAVE THE CONTEXT ALONE
// A write of CTX_DBG_ADDR starts a read, whatever bank and word it names. The low words of
// every bank are read while two streams are ACTIVE, and their QPs must still match the model.
// A read that never finishes ends the test at the watchdog, which is set far below its default.
task automatic debug_sweep(int words);
  int status;
  for (int bank = 0; bank < 8; bank++) begin
    for (int word = 0; word < words; word++) begin
      apb_write(REG_CTX_DBG_ADDR, (bank << 28) | word);
      do apb_read(REG_CTX_DBG_STATUS, status); while (status[0]);
    end
  end
endtask

task automatic test_debug_reads();
  if (!$test$plusargs("watchdog=")) watchdog_edges = 60_000;
  reset_block();
  set_guard(2000);
  set_fb_timeout(1500);
  setup_streams(0, 2, 16);
  debug_sweep(16);
  latency_check = 1'b1;
  run_traffic(0, 2, 1, FE_FREE);
  debug_sweep(16);
  run_traffic(0, 2, 2, FE_FREE);
  check_registers(0, 2);
endtask
