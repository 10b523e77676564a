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
