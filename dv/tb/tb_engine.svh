// REPORTING
function automatic void note_mismatch(string text);
  mismatches++;
  if (mismatches <= REPORT_LIMIT) $display("MISMATCH @%0d: %s", cycle, text);
endfunction

function automatic void note_model(string text);
  model_disagreements++;
  mismatches++;
  if (mismatches <= REPORT_LIMIT) $display("MODEL DISAGREES @%0d: %s", cycle, text);
endfunction

// RESET OF TESTBENCH STATE
// Everything in flight on the streaming ports is lost with the block's reset, so the queues are
// emptied and the streams forget their traffic. An APB access already on the bus stays there,
// because an APB4 master cannot withdraw it, and completes after release.
function automatic void clear_traffic();
  for (int p = 0; p < NUM_PORTS; p++) begin
    port_request[p] = null;
    port_feedback[p] = null;
    expect_queue[p].delete();
    feedback_queue[p].delete();
    held_queue[p].delete();
    extra_queue[p].delete();
    port_burst_left[p] = 0;
    head_valid_cycle[p] = -1;
    for (int t = 0; t < TAG_COUNT; t++) tag_holder[p][t] = null;
  end
  for (int s = 0; s < NUM_STREAMS; s++) begin
    stream_traffic[s] = 1'b0;
    stream_outstanding[s] = 0;
    stream_fe_wait[s] = 1'b0;
    stream_had_fe[s] = 1'b0;
    stream_frames_left[s] = 0;
    stream_feedback_lost[s] = 1'b0;
    frame_fed[s].delete();
    frame_lost[s].delete();
  end
  fe_mode = FE_OFF;
  fe_directed_pending = 1'b0;
  fe_directed_driven = 1'b0;
  fe_queue_at.delete();
  fe_queue_mask.delete();
  fe_driven = 1'b0;
  irq_check_pending = 1'b0;
endfunction

// REAL-VALUED TWIN
function automatic void compare_twin(block_item item);
  int twin;
  twin = mrcm_twin_qp(item.id);
  if (twin == MODEL_UNKNOWN) begin
    twin_unknown++;
    return;
  end
  twin_compared++;
  if (item.rsp_qp - twin > 1 || twin - item.rsp_qp > 1) twin_outside++;
endfunction

// FRAME RECORDS
// The model keeps a record only until two frames after its frame, so it is read at the
// frame's first served request.
function automatic void capture_record(int s, int frame);
  frame_record_t record;
  if (frame_records[s].exists(frame)) return;
  if (!mrcm_frame_record(s, frame, record.level, record.target, record.frame_qp, record.sigma,
                         record.xi2, record.log2_xi1, record.xoff)) begin
    note_mismatch($sformatf("stream %0d frame %0d: the model holds no record", s, frame));
    return;
  end
  frame_records[s][frame] = record;
endfunction

// LEDGER ENTRY AGE
// Each port numbers the requests it accepts from reset on, and the entry of request n dies when
// the port accepts request 32 * (floor(n / 32) + 10).
function automatic longint entry_death(longint port_number);
  return ((port_number >> 5) + 10) << 5;
endfunction

// A tag is live from its response until its feedback is sent or its entry dies.
function automatic bit tag_is_live(int p, int t);
  if (tag_holder[p][t] == null) return 1'b0;
  return port_accepted[p] <= entry_death(tag_holder[p][t].port_number);
endfunction

// OBSERVE: FRAME END
function automatic void observe_frame_end(longint ended);
  bit [63:0] mask;
  if (!(pipe_mrc_fe_valid && mrc_pipe_fe_ready)) return;
  mask = 64'(pipe_mrc_fe_mask);
  mrcm_frame_end(ended, mask);
  frame_ends_sent++;
  fe_last_cycle = ended;
  fe_last_mask = pipe_mrc_fe_mask;
  // A free-running frame end accepted ahead of a directed one leaves it pending.
  if (fe_directed_driven) begin
    fe_directed_driven = 1'b0;
    fe_directed_pending = 1'b0;
    if (fe_queue_at.size() > 0) begin
      fe_directed_at = fe_queue_at.pop_front();
      fe_directed_mask = fe_queue_mask.pop_front();
      fe_directed_pending = 1'b1;
    end
  end
  for (int s = 0; s < NUM_STREAMS; s++) begin
    if (!mask[s] || !stream_traffic[s] || !stream_fe_wait[s]) continue;
    stream_frame[s] = (stream_frame[s] + 1) & 16'hFFFF;
    stream_next_block[s] = 0;
    stream_fe_wait[s] = 1'b0;
    stream_frames_left[s]--;
    stream_had_fe[s] = 1'b1;
    stream_last_fe[s] = ended;
  end
  fe_next_allowed = ended + guard_cycles;
endfunction

// OBSERVE: REQUEST
function automatic void observe_request(int p, longint ended);
  block_item item;
  int qp;
  int status;
  if (!(pipe_mrc_req_valid[p] && mrc_pipe_req_ready[p])) begin
    if (pipe_mrc_req_valid[p]) stall_cycles[p]++;
    return;
  end
  item = port_request[p];
  port_request[p] = null;
  item.id = mrcm_request(ended, p, item.stream, item.frame, item.block, item.mad, item.vod,
                         item.p0, qp, status);
  item.exp_qp = qp;
  item.exp_status = status;
  if (record_capture && status <= STATUS_CLAMPED) capture_record(item.stream, item.frame);
  item.accept_cycle = ended;
  item.port_number = port_accepted[p]++;
  item.fb_due = ended + port_fb_offset[p];
  if (stream_feedback_lost[item.stream]) item.fb_action = FB_DROP;
  foreach (feedback_rules[k]) begin
    if (feedback_rules[k].stream == item.stream && feedback_rules[k].frame == item.frame &&
        feedback_rules[k].block == item.block) begin
      item.fb_action = feedback_rules[k].action;
      feedback_rules.delete(k);
      break;
    end
  end
  if (item.want_status >= 0 && item.want_status != status) begin
    note_model($sformatf("port %0d stream %0d frame %0d block %0d: model status %0d, test expects %0d",
                         p, item.stream, item.frame, item.block, status, item.want_status));
  end
  expect_queue[p].push_back(item);
  feedback_queue[p].push_back(item);
  requests_accepted++;
endfunction

// OBSERVE: FEEDBACK
function automatic void observe_feedback(int p, longint ended);
  feedback_item fb;
  if (!(ec_mrc_fb_valid[p] && mrc_ec_fb_ready[p])) return;
  fb = port_feedback[p];
  port_feedback[p] = null;
  mrcm_feedback(ended, p, fb.tag, fb.stream, fb.frame, fb.block, fb.bits);
  if (fb.source != null) begin
    if (tag_holder[p][fb.tag] == fb.source) tag_holder[p][fb.tag] = null;
    fb.source.fb_accept_cycle = ended;
    frame_bits[fb.stream][fb.frame] += fb.bits;
    frame_fed[fb.stream][fb.frame] = ended;
  end
  feedback_sent++;
endfunction

// OBSERVE: APB
function automatic void observe_apb(longint ended);
  int expect_error;
  int expect_data;
  int expect_mask;
  apb_command command;
  if (apb_current == null || !apb_access_phase) return;
  if (!(apb_psel && apb_penable && apb_pready)) begin
    apb_wait_cycles++;
    if (apb_wait_cycles == 64) note_mismatch($sformatf("APB access to 0x%04h stalled for 64 cycles",
                                                       apb_current.addr));
    return;
  end
  command = apb_current;
  command.accept_cycle = ended;
  command.slverr = apb_pslverr;
  if (command.write) begin
    expect_error = mrcm_apb_write(ended, command.addr, command.data, command.strb);
  end else begin
    command.rdata = apb_prdata;
    expect_error = mrcm_apb_read(ended, command.addr, expect_data, expect_mask);
    if ((command.rdata & expect_mask) != (expect_data & expect_mask)) begin
      note_mismatch($sformatf("APB read 0x%04h: got 0x%08h, expected 0x%08h under mask 0x%08h",
                              command.addr, command.rdata, expect_data, expect_mask));
    end
    if (expect_mask != 0) register_reads_compared++;
  end
  if (expect_error == MODEL_UNKNOWN) begin
    apb_unpredicted++;
  end else if (command.slverr != (expect_error != 0)) begin
    note_mismatch($sformatf("APB %s 0x%04h: PSLVERR %0d, expected %0d",
                            command.write ? "write" : "read", command.addr, command.slverr,
                            expect_error != 0));
  end
  apb_last = command;
  apb_current = null;
  apb_access_phase = 1'b0;
  apb_completed++;
endfunction

// OBSERVE: RESPONSE
function automatic void observe_response(int p, longint ended);
  block_item item;
  mrc_rsp_t rsp;
  int latency;
  int delay;
  if (mrc_pipe_rsp_valid[p] && head_valid_cycle[p] < 0) head_valid_cycle[p] = ended;
  if (!(mrc_pipe_rsp_valid[p] && pipe_mrc_rsp_ready[p])) return;
  rsp = mrc_pipe_rsp[p];
  if (expect_queue[p].size() == 0) begin
    note_mismatch($sformatf("port %0d: response for stream %0d frame %0d block %0d with nothing expected",
                            p, rsp.stream, rsp.frame, rsp.block));
    head_valid_cycle[p] = -1;
    return;
  end
  item = expect_queue[p].pop_front();
  item.valid_cycle = head_valid_cycle[p];
  head_valid_cycle[p] = -1;
  if (int'(rsp.qp) != item.exp_qp || int'(rsp.status) != item.exp_status ||
      int'(rsp.stream) != item.stream || int'(rsp.frame) != item.frame ||
      int'(rsp.block) != item.block) begin
    note_mismatch($sformatf({"port %0d request accepted @%0d: got stream %0d frame %0d block %0d ",
                             "qp %0d status %0d, expected stream %0d frame %0d block %0d qp %0d ",
                             "status %0d"}, p, item.accept_cycle, rsp.stream, rsp.frame, rsp.block,
                            rsp.qp, rsp.status, item.stream, item.frame, item.block, item.exp_qp,
                            item.exp_status));
  end
  if (tag_is_live(p, int'(rsp.tag))) begin
    note_mismatch($sformatf("port %0d: tag 0x%03h given again while its entry is live", p,
                            rsp.tag));
  end
  tag_holder[p][rsp.tag] = item;
  item.responded = 1'b1;
  item.tag = int'(rsp.tag);
  item.rsp_qp = int'(rsp.qp);
  if (fb_delay_max > 0) begin
    delay = fb_delay_max - fb_delay_min + 1;
    delay = fb_delay_min + $rtoi(draw(item.stream, item.frame, item.block, 25) * delay);
    item.fb_due = ended + delay;
  end
  mrcm_response(p, item.id, item.tag);
  if (twin_check && item.exp_status <= STATUS_CLAMPED) compare_twin(item);
  stream_outstanding[item.stream]--;
  status_seen[item.exp_status & 7]++;
  if (record_capture && item.exp_status <= STATUS_CLAMPED) begin
    frame_qp_sum[item.stream][item.frame] += item.rsp_qp;
    frame_qp_count[item.stream][item.frame]++;
  end
  qp_log[item.stream].push_back({16'(item.frame), 18'(item.block), 6'(rsp.qp), 3'(rsp.status)});
  responses_checked++;

  latency = int'(item.valid_cycle - item.accept_cycle);
  if (latency < latency_min[p]) latency_min[p] = latency;
  if (latency > latency_max[p]) latency_max[p] = latency;
  latency_sum[p] += latency;
  latency_count[p]++;
  if (latency_check && latency > latency_limit) begin
    latency_over++;
    note_mismatch($sformatf("port %0d: response valid %0d cycles after acceptance @%0d, limit %0d",
                            p, latency, item.accept_cycle, latency_limit));
  end
endfunction

// OBSERVE: INTERRUPT
function automatic void observe_irq(longint ended);
  int expect_irq;
  if (!irq_check_pending) return;
  expect_irq = mrcm_irq(ended);
  irq_check_pending = 1'b0;
  irq_seen = mrc_host_irq;
  if (expect_irq == MODEL_UNKNOWN) begin
    irq_unpredicted++;
    return;
  end
  if (mrc_host_irq !== (expect_irq != 0)) begin
    note_mismatch($sformatf("mrc_host_irq %b, expected %0d", mrc_host_irq, expect_irq != 0));
  end
  irq_checks++;
endfunction

// REQUEST SCHEDULE
function automatic bit stream_ready_to_send(int s, int p);
  return stream_traffic[s] && stream_port[s] == p && !stream_fe_wait[s] &&
         stream_frames_left[s] > 0;
endfunction

function automatic block_item next_scheduled(int p);
  block_item item;
  int s;
  for (int k = 0; k < NUM_STREAMS; k++) begin
    s = (port_next_stream[p] + k) % NUM_STREAMS;
    if (!stream_ready_to_send(s, p)) continue;
    if (one_request_per_stream && stream_outstanding[s] > 0) continue;
    if (stream_request_limit > 0 && stream_outstanding[s] >= stream_request_limit) continue;
    item = new();
    item.port = p;
    item.stream = s;
    item.frame = stream_frame[s];
    item.block = stream_next_block[s];
    make_stats(s, item.frame, item.block, item.mad, item.vod, item.p0);
    stream_next_block[s]++;
    if (stream_next_block[s] == stream_skip_from[s]) stream_next_block[s] = stream_skip_to[s];
    if (stream_next_block[s] >= stream_blocks[s]) stream_fe_wait[s] = 1'b1;
    port_next_stream[p] = (s + 1) % NUM_STREAMS;
    return item;
  end
  return null;
endfunction

function automatic void drive_request(int p);
  block_item item;
  if (port_request[p] != null) return;
  item = null;
  if (directed_queue[p].size() > 0 && directed_queue[p][0].at_cycle <= cycle) begin
    item = directed_queue[p].pop_front();
  end else if (port_spacing[p] > 0 && (port_burst_left[p] > 0 || cycle >= port_next_slot[p])) begin
    if (port_burst_left[p] == 0) begin
      port_burst_left[p] = port_burst[p];
      while (port_next_slot[p] <= cycle) port_next_slot[p] += port_spacing[p];
    end
    item = next_scheduled(p);
    if (item == null) port_burst_left[p] = 0;
    else port_burst_left[p]--;
  end
  if (item == null) begin
    pipe_mrc_req_valid[p] <= 1'b0;
    return;
  end
  item.port = p;
  port_request[p] = item;
  stream_outstanding[item.stream]++;
  pipe_mrc_req_valid[p] <= 1'b1;
  pipe_mrc_req[p] <= '{stream: STREAM_W'(item.stream), frame: FRAME_W'(item.frame),
                       block: BLOCK_W'(item.block), mad: MAD_W'(item.mad), vod: VOD_W'(item.vod),
                       p0: P0_W'(item.p0)};
endfunction

// FRAME-END SCHEDULE
function automatic bit stream_fe_ready(int s);
  return stream_fe_wait[s] && stream_outstanding[s] == 0;
endfunction

function automatic void drive_frame_end();
  logic [NUM_STREAMS-1:0] mask;
  bit all_ready;
  if (fe_driven && !(fe_last_cycle == cycle - 1)) return;  // still waiting for ready
  mask = '0;
  fe_directed_driven = 1'b0;
  if (fe_directed_pending && cycle >= fe_directed_at) begin
    mask = fe_directed_mask;
    fe_directed_driven = 1'b1;
  end else if (fe_mode == FE_SYNC && cycle >= fe_next_allowed) begin
    all_ready = 1'b1;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (!stream_traffic[s] || stream_frames_left[s] == 0) continue;
      mask[s] = 1'b1;
      if (!stream_fe_ready(s)) all_ready = 1'b0;
    end
    if (!all_ready) mask = '0;
  end else if (fe_mode == FE_FREE) begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (!stream_traffic[s] || stream_frames_left[s] == 0 || !stream_fe_ready(s)) continue;
      if (stream_had_fe[s] && cycle < stream_last_fe[s] + guard_cycles) continue;
      mask[s] = 1'b1;
    end
  end
  fe_driven = (mask != '0);
  pipe_mrc_fe_valid <= fe_driven;
  pipe_mrc_fe_mask <= mask;
endfunction

// FEEDBACK SCHEDULE
function automatic feedback_item make_feedback(block_item item);
  feedback_item fb;
  fb = new();
  fb.source = item;
  fb.tag = item.tag;
  fb.stream = item.stream;
  fb.frame = item.frame;
  fb.block = item.block;
  fb.bits = stream_fb_bits[item.stream] >= 0 ? stream_fb_bits[item.stream] :
                                                plant_bits(item, item.rsp_qp);
  return fb;
endfunction

function automatic void drive_feedback(int p);
  feedback_item fb;
  block_item head;
  if (port_feedback[p] != null) return;
  fb = null;

  if (extra_queue[p].size() > 0 && extra_queue[p][0].urgent && extra_queue[p][0].due <= cycle) begin
    fb = extra_queue[p].pop_front();
  end

  for (int k = 0; fb == null && k < held_queue[p].size(); k++) begin
    if (held_queue[p][k].fb_release >= 0 && held_queue[p][k].fb_release <= cycle) begin
      fb = make_feedback(held_queue[p][k]);
      held_queue[p].delete(k);
      break;
    end
  end

  while (fb == null && feedback_queue[p].size() > 0 && feedback_queue[p][0].responded) begin
    head = feedback_queue[p][0];
    if (head.fb_action == FB_DROP) begin
      void'(feedback_queue[p].pop_front());
      frame_lost[head.stream][head.frame] = 1'b1;
      feedback_dropped++;
    end else if (head.fb_action == FB_HOLD) begin
      held_queue[p].push_back(feedback_queue[p].pop_front());
    end else if (head.fb_due <= cycle) begin
      fb = make_feedback(feedback_queue[p].pop_front());
    end else begin
      break;
    end
  end

  if (fb == null && extra_queue[p].size() > 0 && extra_queue[p][0].due <= cycle) begin
    fb = extra_queue[p].pop_front();
  end

  if (fb == null) begin
    ec_mrc_fb_valid[p] <= 1'b0;
    return;
  end
  port_feedback[p] = fb;
  ec_mrc_fb_valid[p] <= 1'b1;
  ec_mrc_fb[p] <= '{tag: TAG_W'(fb.tag), stream: STREAM_W'(fb.stream), frame: FRAME_W'(fb.frame),
                    block: BLOCK_W'(fb.block), bits: BITS_W'(fb.bits)};
endfunction

// APB SCHEDULE
function automatic void drive_apb();
  if (apb_current != null && !apb_access_phase) begin
    apb_penable <= 1'b1;
    apb_access_phase = 1'b1;
    return;
  end
  if (apb_current != null) return;
  if (apb_queue.size() == 0) begin
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
    return;
  end
  apb_current = apb_queue.pop_front();
  apb_current.setup_cycle = in_reset ? -1 : cycle;
  apb_wait_cycles = 0;
  apb_psel <= 1'b1;
  apb_penable <= 1'b0;
  apb_pwrite <= apb_current.write;
  apb_paddr <= 16'(apb_current.addr);
  apb_pwdata <= apb_current.write ? apb_current.data : 32'h0;
  apb_pstrb <= apb_current.write ? 4'(apb_current.strb) : 4'h0;
  apb_pprot <= 3'(mix32(apb_current.addr, apb_current.id));
endfunction

// With reset_noise set, every input asks for a transfer throughout the reset, so a port that
// accepts anything in reset shows up in the model comparison after release.
function automatic void drive_idle();
  if (reset_noise) begin
    pipe_mrc_req_valid <= '1;
    ec_mrc_fb_valid <= '1;
    pipe_mrc_fe_valid <= 1'b1;
    pipe_mrc_fe_mask <= '1;
    pipe_mrc_rsp_ready <= '1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      pipe_mrc_req[p] <= {edge_draw(31, 3 * p), edge_draw(31, 3 * p + 1),
                          edge_draw(31, 3 * p + 2)};
      ec_mrc_fb[p] <= {edge_draw(32, 3 * p), edge_draw(32, 3 * p + 1), edge_draw(32, 3 * p + 2)};
    end
    if (apb_current == null) begin
      apb_psel <= 1'b1;
      apb_penable <= 1'b1;
      apb_pwrite <= 1'b1;
      apb_paddr <= 16'h0018;  // GUARD_CYCLES
      apb_pwdata <= 32'd5;
      apb_pstrb <= 4'hF;
    end
    return;
  end
  pipe_mrc_req_valid <= '0;
  ec_mrc_fb_valid <= '0;
  pipe_mrc_fe_valid <= 1'b0;
  pipe_mrc_fe_mask <= '0;
  pipe_mrc_rsp_ready <= '0;
  if (apb_current == null) begin
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
  end
endfunction

// APB IN RESET
// A held access moves on from its setup phase and then waits in its access phase. With
// apb_early_setup set, a queued access starts in cycle -1, so its access phase begins in cycle 0.
function automatic void drive_apb_in_reset();
  if (apb_current != null || (apb_early_setup && release_edges == 1)) drive_apb();
endfunction

// CYCLE ENGINE
// One process observes every handshake in the specification's in-cycle order and then drives
// the next cycle, so the model sees transfers exactly as the block should order them.
always @(posedge clk) begin : engine
  longint ended;
  bit active;

  total_edges++;
  ended = cycle;
  active = !in_reset && rst_n;
  if (active) begin
    observe_frame_end(ended);
    for (int p = 0; p < NUM_PORTS; p++) observe_request(p, ended);
    for (int p = 0; p < NUM_PORTS; p++) observe_feedback(p, ended);
    observe_apb(ended);
    for (int p = 0; p < NUM_PORTS; p++) observe_response(p, ended);
    if (turn_check) observe_turns(ended);
    observe_irq(ended);
  end

  if (!rst_n) begin
    if (!in_reset || release_edges > 0) clear_traffic();
    in_reset = 1'b1;
    release_edges = 0;
  end else if (in_reset) begin
    release_edges++;
    if (release_edges == 2) begin
      in_reset = 1'b0;
      cycle = 0;
      mrcm_init(NUM_PORTS, NUM_STREAMS);
      for (int p = 0; p < NUM_PORTS; p++) port_accepted[p] = 0;
      resets_released++;
      for (int p = 0; p < NUM_PORTS; p++) port_next_slot[p] = port_phase[p];
      fe_next_allowed = 0;
    end
  end else begin
    cycle++;
  end

  if (in_reset) begin
    drive_idle();
    drive_apb_in_reset();
  end else begin
    for (int p = 0; p < NUM_PORTS; p++) drive_request(p);
    drive_frame_end();
    for (int p = 0; p < NUM_PORTS; p++) drive_feedback(p);
    drive_apb();
    for (int p = 0; p < NUM_PORTS; p++) begin
      pipe_mrc_rsp_ready[p] <= (port_ready_percent[p] >= 100) ? 1'b1 :
                               (edge_draw(33, p) % 100 < port_ready_percent[p]);
    end
  end

  if (total_edges == watchdog_edges) begin
    note_mismatch($sformatf("watchdog: test still running after %0d clock edges", total_edges));
    finish_test();
  end
end
