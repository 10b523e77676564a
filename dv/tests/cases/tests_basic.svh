// SMOKE
task automatic test_smoke();
  apb_command command;
  longint active;
  int frames;

  frames = 4;
  void'($value$plusargs("frames=%d", frames));
  reset_block();

  // The block's first cycle is cycle 0, so the first TIMESTAMP read returns a value between the
  // cycle of its setup phase and the cycle it completes in.
  apb_access(1'b0, REG_TIMESTAMP, 0, 0, command);
  $display("TIMESTAMP read 0x%0h, setup in cycle %0d, completed in cycle %0d", command.rdata,
           command.setup_cycle, command.accept_cycle);
  if (command.rdata < command.setup_cycle || command.rdata > command.accept_cycle) begin
    note_mismatch($sformatf("TIMESTAMP %0d outside cycles %0d to %0d", command.rdata,
                            command.setup_cycle, command.accept_cycle));
  end
  apb_check(REG_ID);
  apb_check(REG_GUARD_CYCLES);
  apb_check(REG_FB_TIMEOUT);
  apb_check('h0004);

  set_guard(2000);
  set_fb_timeout(1500);
  config_stream(0, 0, 16, default_rate(0, 16));
  check_stream_registers(0);
  start_stream(0);
  apb_check(stream_reg(0, OFFSET_STATUS));

  // Requests one cycle before and exactly at the cycle the stream turns ACTIVE.
  active = stream_active_cycle[0];
  send_request(0, 0, 0, 0, active - 1, STATUS_INACTIVE);
  send_request(0, 0, 0, 0, active, STATUS_OK);
  wait_quiet();
  apb_check(stream_reg(0, OFFSET_STATUS));

  stream_next_block[0] = 1;
  latency_check = 1'b1;
  run_traffic(0, 1, frames, FE_FREE);
  check_registers(0, 1);
  apb_check(stream_reg(0, OFFSET_JOB_FRAME));
endtask

// RANDOM INITIAL STATE
// The random start state of mrc_top is set up by the simulator, which the test run asks for when
// the list line carries +random_start.
task automatic test_random_init();
  if (!$test$plusargs("random_start")) $display("note: run without +random_start");
  reset_block();
  apb_check(REG_TIMESTAMP);
  set_guard(2000);
  set_fb_timeout(1500);
  for (int s = 0; s < 4; s++) check_stream_registers(s);
  setup_streams(0, 4, 12);
  latency_check = 1'b1;
  run_traffic(0, 4, 3, FE_FREE);
  check_registers(0, 4);
endtask

// RESPONSE BACKPRESSURE
task automatic test_backpressure();
  reset_block();
  set_guard(3000);
  set_fb_timeout(2000);
  setup_streams(0, 8, 16);
  for (int p = 0; p < NUM_PORTS; p++) port_ready_percent[p] = 30 + 15 * p;
  run_traffic(0, 8, 3, FE_FREE);
  for (int p = 0; p < NUM_PORTS; p++) port_ready_percent[p] = 100;
  check_registers(0, 8);
endtask

// BACK-TO-BACK REQUESTS OF ONE STREAM
task automatic test_burst_same_stream();
  reset_block();
  set_guard(1000);
  set_fb_timeout(800);
  setup_streams(0, 1, 48);
  port_spacing[0] = 1;
  port_fb_offset[0] = 200;
  run_traffic(0, 1, 3, FE_FREE);

  // bursts of four with a gap
  port_spacing[0] = 20;
  port_burst[0] = 4;
  run_traffic(0, 1, 2, FE_FREE);
  check_registers(0, 1);
endtask

// LETTERBOX
task automatic test_letterbox();
  reset_block();
  set_guard(3000);
  set_fb_timeout(2000);
  for (int s = 0; s < 8; s++) begin
    stream_pattern[s] = PATTERN_LETTERBOX;
    stream_width[s] = 8;
    stream_bar_rows[s] = 1 + s % 2;
  end
  setup_streams(0, 8, 48);
  latency_check = 1'b1;
  run_traffic(0, 8, 3, FE_FREE);
  check_registers(0, 8);
endtask

// FADE TO BLACK
task automatic test_fade_to_black();
  reset_block();
  set_guard(3000);
  set_fb_timeout(2000);
  for (int s = 0; s < 8; s++) begin
    stream_pattern[s] = PATTERN_FADE;
    stream_fade_frames[s] = 2 + s % 3;
  end
  setup_streams(0, 8, 24);
  latency_check = 1'b1;
  run_traffic(0, 8, 6, FE_FREE);
  check_registers(0, 8);
endtask
