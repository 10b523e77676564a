// JOB TIMES
// Each stream's job of the last frame end must finish within the specification's 30,000 cycles,
// and the jobs of one frame-end transfer finish in ascending stream order.
task automatic check_job_times(int first, int count, longint fe_cycle, int frame);
  int job_frame;
  int job_time;
  longint previous;
  longint longest;
  wait_until(fe_cycle + 30000 + 1);
  previous = fe_cycle;
  longest = -1;
  for (int s = first; s < first + count; s++) begin
    apb_read(stream_reg(s, OFFSET_JOB_FRAME), job_frame);
    apb_read(stream_reg(s, OFFSET_JOB_TIME), job_time);
    if (job_frame[31] != 1'b1 || job_frame[15:0] != 16'(frame)) begin
      note_mismatch($sformatf("stream %0d: JOB_FRAME 0x%08h, expected frame %0d finished", s,
                              job_frame, frame));
    end else if (longint'(unsigned'(job_time)) <= fe_cycle ||
                 longint'(unsigned'(job_time)) > fe_cycle + 30000) begin
      note_mismatch($sformatf("stream %0d: job of frame %0d finished @%0d, frame end @%0d", s,
                              frame, unsigned'(job_time), fe_cycle));
    end else if (longint'(unsigned'(job_time)) < previous) begin
      note_mismatch($sformatf("stream %0d: job finished @%0d, before the previous stream's @%0d",
                              s, unsigned'(job_time), previous));
    end
    previous = longint'(unsigned'(job_time));
    if (job_frame[31] && previous - fe_cycle > longest) longest = previous - fe_cycle;
  end
  $display("jobs of frame %0d: the last finished %0d cycles after the frame end, limit 30000",
           frame, longest);
endtask

task automatic check_no_stall();
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (stall_cycles[p] != 0) begin
      note_mismatch($sformatf("port %0d: request ready low for %0d cycles at the specified load",
                              p, stall_cycles[p]));
    end
  end
endtask

// FULL LOAD
task automatic test_full_load();
  int frames;
  frames = 3;
  void'($value$plusargs("frames=%d", frames));
  reset_block();
  set_guard(30000);
  setup_streams(0, NUM_STREAMS, 40);
  latency_check = 1'b1;
  run_traffic(0, NUM_STREAMS, frames, FE_SYNC);
  if (fe_last_mask != '1) note_mismatch("the last frame end did not carry all 64 streams");
  check_no_stall();
  check_job_times(0, NUM_STREAMS, fe_last_cycle, frames - 1);
  check_registers(0, NUM_STREAMS);
endtask

// FULL LOAD WITH ALIGNED PORTS
// All four ports send in the same cycle, so the fourth request of each slot waits behind the
// other three. This is the worst case of the 40-cycle bound.
task automatic test_full_load_aligned();
  int frames;
  frames = 1;
  void'($value$plusargs("frames=%d", frames));
  for (int p = 0; p < NUM_PORTS; p++) port_phase[p] = 0;
  reset_block();
  set_guard(30000);
  setup_streams(0, NUM_STREAMS, 40);
  latency_check = 1'b1;
  run_traffic(0, NUM_STREAMS, frames, FE_SYNC);
  if (fe_last_mask != '1) note_mismatch("the last frame end did not carry all 64 streams");
  check_no_stall();
  check_registers(0, NUM_STREAMS);
endtask

// REFIT BOUND
// Every stream ends its frame in one transfer under full load while the entropy coders are 256
// blocks behind, so the jobs wait for the last feedback before they can finish.
task automatic test_refit_bound();
  int frames;
  frames = 2;
  void'($value$plusargs("frames=%d", frames));
  reset_block();
  set_guard(30000);
  setup_streams(0, NUM_STREAMS, 40);
  for (int p = 0; p < NUM_PORTS; p++) port_fb_offset[p] = 256 * port_spacing[p];
  latency_check = 1'b1;
  run_traffic(0, NUM_STREAMS, frames, FE_SYNC);
  if (fe_last_mask != '1) note_mismatch("the last frame end did not carry all 64 streams");
  check_no_stall();
  check_job_times(0, NUM_STREAMS, fe_last_cycle, frames - 1);
  check_registers(0, NUM_STREAMS);
endtask

// LARGEST FRAME
// Only the first and last 64 blocks of each 138,240-block frame are sent, which is enough to
// reach both ends of the block index and the ledger's counts.
task automatic test_big_frame();
  localparam int BIG = 138240;
  reset_block();
  set_guard(3000);
  set_fb_timeout(2500);
  for (int s = 0; s < 2; s++) begin
    stream_skip_from[s] = 64;
    stream_skip_to[s] = BIG - 64;
    stream_width[s] = 480;
    config_stream(s, s, BIG, BIG * 3);
  end
  start_stream(0);
  start_stream(1);
  wait_active(0, 2);
  latency_check = 1'b1;
  run_traffic(0, 2, 3, FE_FREE);

  // block indices at and beyond N, sent back to back, so above the specified load
  latency_check = 1'b0;
  send_request(0, 0, stream_frame[0], BIG - 1, -1, STATUS_OK);
  send_request(0, 0, stream_frame[0], BIG, -1, STATUS_CLAMPED);
  send_request(1, 1, stream_frame[1], (1 << BLOCK_W) - 1, -1, STATUS_CLAMPED);
  check_registers(0, 2);
endtask
