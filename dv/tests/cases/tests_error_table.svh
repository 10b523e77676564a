// ERROR TABLE
// Each error is raised alone on a stream with every ERROR_ENABLE bit set, then seen in the
// response status where there is one, the stream's ERROR word, IRQ_SUMMARY and mrc_host_irq,
// and cleared again so that the next case starts with the interrupt low.
localparam int DISABLED_STREAM = 10;
localparam int BAD_TAG = 'h1C2;  // entry index 450, beyond the 384 of a pool

int error_cases_seen;
int error_streams[$] = '{0, 1, 2, 3, DISABLED_STREAM};

task automatic expect_error(int s, int bit_index, string what);
  int data;
  wait_quiet();
  apb_read(stream_reg(s, OFFSET_ERROR), data);
  if (!data[bit_index]) begin
    note_mismatch($sformatf("%s: stream %0d ERROR 0x%03h without bit %0d", what, s, data,
                            bit_index));
  end
  apb_read(s < 32 ? REG_IRQ_SUMMARY_LO : REG_IRQ_SUMMARY_HI, data);
  if (!data[s%32]) note_mismatch($sformatf("%s: IRQ_SUMMARY without stream %0d", what, s));
  check_irq();
  if (irq_seen !== 1'b1) note_mismatch($sformatf("%s: mrc_host_irq not high", what));
  error_cases_seen++;
  $display("case %0d seen: %s", error_cases_seen, what);

  // W1C clears every stream the cases use, and the interrupt falls
  foreach (error_streams[k]) apb_write(stream_reg(error_streams[k], OFFSET_ERROR), 'h3FF);
  wait_cycles(12);
  foreach (error_streams[k]) apb_check(stream_reg(error_streams[k], OFFSET_ERROR));
  apb_check(REG_IRQ_SUMMARY_LO);
  check_irq();
  if (irq_seen !== 1'b0) note_mismatch($sformatf("%s: mrc_host_irq high after W1C", what));
endtask

task automatic test_error_table();
  logic [NUM_STREAMS-1:0] mask;
  block_item dead;
  block_item held;
  block_item dropped;
  int rate;

  reset_block();
  set_guard(1000);
  set_fb_timeout(600);
  for (int s = 0; s < 4; s++) config_stream(s, s, 8, default_rate(s, 8));
  rate = default_rate(2, 8);
  apb_write(stream_reg(2, OFFSET_BUF_INIT), 8 * rate);  // at BUF_SIZE
  apb_write(stream_reg(3, OFFSET_BUF_INIT), 0);
  apb_write(stream_reg(DISABLED_STREAM, OFFSET_ERROR_ENABLE), 'h3FF);
  for (int s = 0; s < 4; s++) start_stream(s);
  wait_active(0, 4);

  // STATISTICS OUT OF RANGE
  apb_write(REG_MAD_MAX, 'h0800);
  apb_write(REG_VOD_MAX, 'h8000);
  apb_write(REG_P0_MAX, 'hF0);
  send_request(0, 0, 0, 0, -1, STATUS_CLAMPED, 'h1000);
  dead = last_directed(0);
  expect_error(0, ERR_STAT_CLAMPED, "MAD above MAD_MAX");
  send_request(0, 0, 0, 1, -1, STATUS_CLAMPED, -1, 'h10000);
  expect_error(0, ERR_STAT_CLAMPED, "VOD above VOD_MAX");
  send_request(0, 0, 0, 2, -1, STATUS_CLAMPED, -1, -1, 'hFF);
  expect_error(0, ERR_STAT_CLAMPED, "P0 above P0_MAX");
  send_request(0, 0, 0, 20, -1, STATUS_CLAMPED);
  expect_error(0, ERR_STAT_CLAMPED, "block index beyond N");

  // GATED REQUESTS
  send_request(2, DISABLED_STREAM, 0, 0, -1, STATUS_INACTIVE);
  expect_error(DISABLED_STREAM, ERR_NOT_ACTIVE, "request to a DISABLED stream");
  send_request(1, 0, 0, 3, -1, STATUS_PORT);
  expect_error(0, ERR_WRONG_PORT, "request on the wrong port");
  send_request(0, 0, 3, 3, -1, STATUS_FRAME);
  expect_error(0, ERR_BAD_FRAME, "request for another frame");

  // UNKNOWN FEEDBACK
  send_extra_feedback(0, BAD_TAG, 0, 0, 4, 100, cycle + 2);
  expect_error(0, ERR_UNKNOWN_FB, "feedback with a tag beyond the pool");
  send_extra_feedback(0, dead.tag, dead.stream, dead.frame, dead.block, 100, cycle + 2);
  expect_error(0, ERR_UNKNOWN_FB, "feedback for a retired entry");

  feedback_rule(0, 0, 5, FB_HOLD);
  send_request(0, 0, 0, 5, -1, STATUS_OK);
  wait_quiet();
  held = find_pending(0, 0, 5);
  if (held == null) begin
    note_mismatch("feedback of stream 0 frame 0 block 5 not held");
  end else begin
    send_extra_feedback(0, held.tag, 0, 0, 6, 100, cycle + 2);
    expect_error(0, ERR_UNKNOWN_FB, "live tag with another block");
    send_extra_feedback(0, held.tag, 0, 1, 5, 100, cycle + 2);
    expect_error(0, ERR_UNKNOWN_FB, "live tag with another frame");
    send_extra_feedback(0, held.tag, 1, 0, 5, 100, cycle + 2);
    expect_error(1, ERR_UNKNOWN_FB, "live tag naming another stream");
    send_extra_feedback(1, held.tag, 0, 0, 5, 100, cycle + 2);
    expect_error(0, ERR_UNKNOWN_FB, "live tag on another port");

    // the entry is untouched, so its real feedback still counts
    held.fb_release = cycle + 2;
    wait_quiet();
    check_registers(0, 4);
  end

  // FRAME ENDS IGNORED
  mask = '0;
  mask[DISABLED_STREAM] = 1'b1;
  send_frame_end(mask);
  expect_error(DISABLED_STREAM, ERR_FE_IGNORED, "frame end of a DISABLED stream");
  mask = '0;
  mask[0] = 1'b1;
  send_frame_end(mask);
  wait_cycles(4);
  send_frame_end(mask);
  expect_error(0, ERR_FE_IGNORED, "frame end within GUARD_CYCLES of the last");

  // BUFFER
  send_request(2, 2, 0, 0, -1, STATUS_OK);
  expect_error(2, ERR_BUF_OVERFLOW, "fullness above BUF_SIZE after feedback");
  mask = '0;
  mask[3] = 1'b1;
  send_frame_end(mask);
  expect_error(3, ERR_BUF_UNDERFLOW, "fullness below zero at a frame end");

  // FEEDBACK TIMEOUT
  feedback_rule(1, 0, 0, FB_DROP);
  send_request(1, 1, 0, 0, -1, STATUS_OK);
  wait_quiet();
  mask = '0;
  mask[1] = 1'b1;
  send_frame_end(mask);
  wait_until(fe_last_cycle + fb_timeout_cycles + 4);
  expect_error(1, ERR_FB_TIMEOUT, "frame timed out");

  check_registers(0, 4);
  if (error_cases_seen != 18) note_mismatch($sformatf("%0d error cases run, 18 planned",
                                                      error_cases_seen));
endtask
