// STRUCTURE CHANGE BY COMMIT
// Limits land at an HGOP start, rate and structure at a later intra-period start:
// G from 4 to 8, 1 and 16, N from 8 to 12, fewer HGOPs per period and a smaller buffer.
task automatic commit_structure_run(int s, int commit_frame, int new_gop_log2, int new_hgops,
                                    int frames = 22);
  apb_command command;
  int rate;
  reset_block();
  set_guard(30000);
  for (int t = 0; t < 3; t++) config_stream(t, t % NUM_PORTS, 8, default_rate(t, 8), 2, 0, 10, 51, 2, 2);
  for (int t = 0; t < 3; t++) start_stream(t);
  wait_active(0, 3);
  set_guard(2500);
  rate = default_rate(s, 8);
  start_traffic(0, 3, frames, FE_FREE);
  while (stream_frame[s] != commit_frame) @(negedge clk);
  apb_write(stream_reg(s, OFFSET_CFG0), (s % NUM_PORTS) | (1 << 2) | (new_gop_log2 << 4) | (12 << 8) |
                                        (40 << 16) | (3 << 24));
  apb_write(stream_reg(s, OFFSET_CFG1), 12 | (new_hgops << 24));
  apb_write(stream_reg(s, OFFSET_BITS_PER_FRAME), 3 * rate);
  apb_write(stream_reg(s, OFFSET_BUF_SIZE), 2 * rate);
  apb_write(stream_reg(s, OFFSET_BUF_HIGH), rate);
  apb_write(stream_reg(s, OFFSET_BUF_LOW), rate / 2);
  apb_write(stream_reg(s, OFFSET_WEIGHTS_A), 32'h08_10_30_20);
  apb_access(1'b1, stream_reg(s, OFFSET_CTRL), CTRL_ENABLE | CTRL_COMMIT, 'hF, command);
  $display("commit of stream %0d accepted @%0d in frame %0d", s, command.accept_cycle, stream_frame[s]);
  apb_write(stream_reg(s, OFFSET_WEIGHTS_B), 'h0909);
  while (!traffic_done()) begin
    apb_check(stream_reg(s, OFFSET_CTRL));
    apb_check(stream_reg(s, OFFSET_JOB_FRAME));
    apb_check(stream_reg(s, OFFSET_FULLNESS));
    wait_cycles(700);
  end
  fe_mode = FE_OFF;
  check_registers(0, 3);
  apb_check(stream_reg(s, OFFSET_CTRL));
endtask

task automatic test_commit_structure();
  commit_structure_run(1, 1, 3, 1);
  commit_structure_run(1, 6, 3, 1);
  commit_structure_run(2, 7, 0, 3);
  commit_structure_run(0, 3, 4, 2);
endtask

// The commit of frame 1 takes stream 1 from G = 4 to G = 8 at record 8 and clears every
// seeded[l]. Level 3 first appears there, records 8 to 23 have uniform targets, and the level 3
// frames from record 24 on are the first whose targets use Javg[3].
task automatic test_commit_sensitivity();
  commit_structure_run(1, 1, 3, 1, 34);
endtask
