// DRAWS
// Stimulus comes from a hash of the seed and its place, so a block or an idle cycle does not
// change when another draw is added before it.
function automatic int unsigned md_mix(int unsigned a, int unsigned b, int unsigned c,
                                       int unsigned d);
  int unsigned h;
  h = a * 32'h9E3779B1 ^ b * 32'h85EBCA77 ^ c * 32'hC2B2AE3D ^ d * 32'h27D4EB2F;
  h ^= h >> 15;
  h *= 32'h2C1B3C6D;
  h ^= h >> 12;
  h *= 32'h297A2D39;
  h ^= h >> 15;
  h = h + (a ^ (b << 7) ^ (c << 13) ^ (d << 19));
  h ^= h >> 16;
  h *= 32'h7FEB352D;
  h ^= h >> 15;
  return h;
endfunction

function automatic int unsigned md_draw(int tag, int index = 0);
  return md_mix(tb_seed, int'(cycle) + 32'h5A5A_0000 * resets_released, tag, index);
endfunction

// A sample in -amplitude to amplitude, kept to the 9-bit range.
function automatic int md_range(int unsigned h, int amplitude);
  int value;
  if (amplitude > 256) amplitude = 256;
  if (amplitude <= 0) return 0;
  value = int'(h % (2 * amplitude + 1)) - amplitude;
  return value > 255 ? 255 : value;
endfunction

// SAMPLES
// Candidate cand, beat beat of the candidate, residual lane, raster index i.
function automatic int md_sample(const ref md_block_t b, input int cand, input int beat,
                                 input int lane, input int i);
  int k;
  int block4;
  int unsigned seed;
  int unsigned h;
  int value;
  int position;
  k = cand % 8;
  block4 = 2 * beat + lane;
  seed = b.seed[k];
  case (b.residual[k])
    MD_RES_RANDOM: return md_range(md_mix(seed, block4, i, 1), b.amplitude);
    MD_RES_FLAT: return md_range(md_mix(seed, block4, 0, 2), b.amplitude);
    MD_RES_EDGES: begin
      h = md_mix(seed, block4, 0, 3);
      value = md_range(h >> 4, b.amplitude);
      position = 1 + (h >> 1) % 3;
      if (((h & 1) ? i % 4 : i / 4) >= position) value = -value;
      return value > 255 ? 255 : value;
    end
    MD_RES_FULL_POS: return 255;
    MD_RES_FULL_NEG: return -256;
    MD_RES_FULL_MIX: return ((i / 4 + i % 4) % 2) ? -256 : 255;
    MD_RES_ZERO: return 0;
    MD_RES_SPARSE: begin
      h = md_mix(seed, block4, i, 4);
      return (h % 16 < 2) ? md_range(h >> 8, b.amplitude) : 0;
    end
    MD_RES_EXPLICIT: begin
      position = (12 * cand + beat) * 32 + 16 * lane + i;
      return position < b.samples.size() ? b.samples[position] : 0;
    end
    default: return 0;
  endcase
endfunction

function automatic int md_block_beats(const ref md_block_t b);
  if (b.beats >= 0) return b.beats < 1 ? 1 : b.beats;
  return b.count < 1 ? 1 : 12 * b.count;
endfunction

// Beat index of a block as driven. Fields that the engine ignores on this beat carry noise.
function automatic mrc_md_beat_t md_make_beat(const ref md_block_t b, input int index,
                                              input int port);
  mrc_md_beat_t beat;
  int cand;
  int beat_of_cand;
  int unsigned noise;
  cand = index / 12;
  beat_of_cand = index % 12;
  noise = md_mix(b.seed[0], index, port, 99);
  beat.first = (index == 0) && !b.no_first;
  beat.last = (b.last_at == -1) ? (index == md_block_beats(b) - 1) : (index == b.last_at);
  if (beat.first) begin
    beat.header = '{stream: MD_STREAM_W'(b.stream), frame: MD_FRAME_W'(b.frame),
                    block: MD_BLOCK_W'(b.block), qp: MD_QP_W'(b.qp), level: MD_LEVEL_W'(b.level),
                    count: MD_COUNT_W'(b.count)};
  end else begin
    beat.header = {noise, md_mix(noise, 1, 2, 3)};
  end
  if (beat_of_cand == 0) begin
    beat.kind = mrc_md_kind_e'(b.kind[cand % 8]);
    beat.side = MD_SIDE_W'(b.side[cand % 8]);
  end else begin
    beat.kind = mrc_md_kind_e'(noise >> 20);
    beat.side = MD_SIDE_W'(noise >> 4);
  end
  for (int lane = 0; lane < 2; lane++) begin
    for (int i = 0; i < 16; i++) begin
      beat.residual[lane][i] = MD_SAMPLE_W'(md_sample(b, cand, beat_of_cand, lane, i));
    end
  end
  return beat;
endfunction

// TEXT
function automatic string md_dec_text(md_dec_t d);
  return $sformatf("stream %0d frame %0d block %0d status %0d best %0d cost %0d distortion %0d rate %0d cbf 0x%06h zeros %0d",
                   d.stream, d.frame, d.block, d.status, d.best, d.cost, d.distortion, d.rate,
                   d.cbf, d.zeros);
endfunction

function automatic bit md_same_decision(md_dec_t a, md_dec_t b);
  return a.stream == b.stream && a.frame == b.frame && a.block == b.block &&
         a.status == b.status && a.best == b.best && a.cost == b.cost &&
         a.distortion == b.distortion && a.rate == b.rate && a.cbf == b.cbf &&
         a.zeros == b.zeros;
endfunction

function automatic string md_case_text(int p, md_pending_t item);
  string kinds;
  kinds = "";
  foreach (item.kinds[k]) kinds = {kinds, (k == 0) ? "" : ",", $sformatf("%0d", item.kinds[k])};
  return $sformatf("port %0d block stream %0d frame %0d block %0d qp %0d level %0d count %0d kinds %s beats %0d first @%0d close @%0d",
                   p, item.stream, item.frame, item.block, item.qp, item.level, item.count,
                   kinds, item.beats, item.first_cycle, item.close_cycle);
endfunction

// DEFAULTS
function automatic void md_defaults();
  for (int p = 0; p < NUM_PORTS; p++) begin
    port_gap_percent[p] = 0;
    port_ready_percent[p] = 100;
    port_ready_stretch[p] = 1;
    latency_min[p] = 1 << 30;
    ready_low_cycle[p] = -1;
  end
endfunction

// RESET OF TESTBENCH STATE
// Everything in flight is lost with the engine's reset. Waiting accesses return as aborted.
function automatic void md_flush();
  for (int p = 0; p < NUM_PORTS; p++) begin
    port_queue[p].delete();
    port_busy[p] = 1'b0;
    port_offer[p] = 1'b0;
    port_gap_left[p] = 0;
    port_ready_left[p] = 0;
    port_inside[p] = 1'b0;
    port_open_beats[p] = 0;
    port_early[p] = 1'b0;
    pending[p].delete();
    dec_held[p] = 1'b0;
    extra_noted[p] = 1'b0;
  end
  if (apb_state != 0) begin
    apb_now.aborted = 1'b1;
    apb_results[apb_now.id] = apb_now;
  end
  foreach (apb_queue[k]) begin
    apb_queue[k].aborted = 1'b1;
    apb_results[apb_queue[k].id] = apb_queue[k];
  end
  apb_queue.delete();
  apb_state = 0;
endfunction

// OBSERVE: RESET
// The first clock edge is skipped. Under a random start state, a flop whose asynchronous reset
// input already starts low sees no edge on it and only clears at that first edge.
function automatic void observe_reset();
  if (total_edges == 1) return;
  if (md_pipe_beat_ready !== '0 || md_pipe_dec_valid !== '0 || apb_pready !== 1'b0 ||
      md_host_irq !== 1'b0) begin
    md_fail($sformatf("in reset: md_pipe_beat_ready %b md_pipe_dec_valid %b apb_pready %b md_host_irq %b, all must be low",
                      md_pipe_beat_ready, md_pipe_dec_valid, apb_pready, md_host_irq));
  end
endfunction

// OBSERVE: APB
function automatic void apb_complete(longint ended);
  apb_now.done_cycle = ended;
  apb_now.slverr = apb_pslverr;
  apb_now.rdata = apb_now.write ? 0 : int'(apb_prdata);
  if (apb_pslverr !== apb_now.expect_slverr) begin
    md_fail($sformatf("APB %s 0x%04h data 0x%08h strb 0x%h: apb_pslverr %b, model %0d",
                      apb_now.write ? "write" : "read", apb_now.addr, apb_now.data, apb_now.strb,
                      apb_pslverr, apb_now.expect_slverr));
  end
  if (!apb_now.write && apb_prdata !== 32'(apb_now.expect_rdata)) begin
    md_fail($sformatf("APB read 0x%04h: apb_prdata 0x%08h, model 0x%08h", apb_now.addr,
                      apb_prdata, apb_now.expect_rdata));
  end
  apb_results[apb_now.id] = apb_now;
  apb_checked++;
  apb_state = 0;
endfunction

function automatic void observe_apb(longint ended);
  int rdata;
  int error;
  if (apb_state == 2) begin
    apb_now.first_cycle = ended;
    error = mdm_apb(ended, int'(apb_now.write), apb_now.addr, apb_now.data, apb_now.strb, rdata);
    apb_now.expect_slverr = error != 0;
    apb_now.expect_rdata = apb_now.write ? 0 : rdata;
    apb_wait = 0;
    if (apb_pready !== 1'b0) begin
      md_fail($sformatf("APB access to 0x%04h: apb_pready %b in the first access cycle, the wait state is missing",
                        apb_now.addr, apb_pready));
      apb_complete(ended);
    end else begin
      apb_state = 3;
    end
  end else if (apb_state == 3) begin
    apb_wait++;
    if (apb_pready === 1'b1) begin
      apb_complete(ended);
    end else if (apb_wait == 1) begin
      md_fail($sformatf("APB access to 0x%04h: apb_pready %b in the second access cycle",
                        apb_now.addr, apb_pready));
    end else if (apb_wait == 64) begin
      md_fail($sformatf("APB access to 0x%04h given up after 64 cycles", apb_now.addr));
      apb_now.aborted = 1'b1;
      apb_results[apb_now.id] = apb_now;
      apb_state = 0;
    end
  end
endfunction

// OBSERVE: BEATS
function automatic void close_block(int p, longint ended);
  pending[p][pending[p].size() - 1].close_cycle = ended;
  port_inside[p] = 1'b0;
endfunction

function automatic void observe_beats(int p, longint ended);
  mrc_md_beat_t beat;
  md_pending_t item;
  int residual[32];
  bit expect_ready;
  bit accepted;
  bit early;

  // ready rule
  expect_ready = (CREDITS - pending[p].size() > 0) && !port_early[p];
  if (CREDITS - pending[p].size() <= 0) credit_empty_cycles[p]++;
  ready_checked++;
  if (md_pipe_beat_ready[p] !== expect_ready) begin
    md_fail($sformatf("port %0d: md_pipe_beat_ready %b, expected %0d (credits free %0d, early first beat in the cycle before %0d)",
                      p, md_pipe_beat_ready[p], expect_ready, CREDITS - pending[p].size(),
                      port_early[p]));
  end

  accepted = pipe_md_beat_valid[p] && md_pipe_beat_ready[p] === 1'b1;
  if (pipe_md_beat_valid[p]) beats_offered[p]++;
  if (rate_window && pipe_md_beat_valid[p]) begin
    rate_offered[p]++;
    if (accepted) begin
      rate_accepted[p]++;
      if (rate_first[p] < 0) rate_first[p] = ended;
      rate_last[p] = ended;
    end else begin
      rate_stalls[p]++;
      if (rate_required && rate_ready_low[p] == 0) begin
        md_fail($sformatf("port %0d: beat offered and not accepted at full load (credits free %0d)",
                          p, CREDITS - pending[p].size()));
      end
    end
  end

  early = 1'b0;
  if (accepted) begin
    beat = pipe_md_beat[p];
    for (int lane = 0; lane < 2; lane++) begin
      for (int i = 0; i < 16; i++) residual[16 * lane + i] = int'($signed(beat.residual[lane][i]));
    end
    mdm_beat(ended, p, int'(beat.first), int'(beat.last), int'(beat.header.stream),
             int'(beat.header.frame), int'(beat.header.block), int'(beat.header.qp),
             int'(beat.header.level), int'(beat.header.count), int'(beat.kind), int'(beat.side),
             residual);
    beats_accepted++;
    port_accepted_total[p]++;
    port_offer[p] = 1'b0;
    port_beat[p]++;
    if (port_beat[p] >= md_block_beats(port_block[p])) port_busy[p] = 1'b0;

    if (beat.first) begin
      if (port_inside[p]) begin
        close_block(p, ended);
        early = 1'b1;
      end
      item.stream = int'(beat.header.stream);
      item.frame = int'(beat.header.frame);
      item.block = int'(beat.header.block);
      item.qp = int'(beat.header.qp);
      item.level = int'(beat.header.level);
      item.count = int'(beat.header.count);
      item.kinds.push_back(int'(beat.kind));
      item.beats = 1;
      item.first_cycle = ended;
      item.close_cycle = -1;
      item.valid_cycle = -1;
      item.late_noted = 1'b0;
      pending[p].push_back(item);
      port_inside[p] = 1'b1;
      port_open_beats[p] = 1;
      first_beats++;
      if (beat.last) close_block(p, ended);
    end else if (port_inside[p]) begin
      if (port_open_beats[p] % 12 == 0 && port_open_beats[p] < 96) begin
        pending[p][pending[p].size() - 1].kinds.push_back(int'(beat.kind));
      end
      port_open_beats[p]++;
      pending[p][pending[p].size() - 1].beats++;
      if (beat.last) close_block(p, ended);
    end
  end
  port_early[p] = early;
endfunction

// OBSERVE: DECISIONS
function automatic void take_decision(int p, longint ended);
  mrc_md_dec_t dec;
  md_pending_t item;
  md_dec_t got;
  md_dec_t want;
  string fields;
  int stream, frame, block, status, best, rate, cbf, zeros;
  longint cost, distortion;

  dec = md_pipe_dec[p];
  item = pending[p].pop_front();
  got = '{port: p, stream: int'(dec.stream), frame: int'(dec.frame), block: int'(dec.block),
          status: int'(dec.status), best: int'(dec.result.best), cost: longint'(dec.result.cost),
          distortion: longint'(dec.result.distortion), rate: int'(dec.result.rate),
          cbf: int'(dec.result.cbf), zeros: int'(dec.result.zeros), first_cycle: item.first_cycle,
          close_cycle: item.close_cycle, valid_cycle: item.valid_cycle, taken_cycle: ended};
  decisions_checked++;
  status_seen[got.status & 7]++;
  if (record_on) records.push_back(got);

  if (!mdm_decision(p, stream, frame, block, status, best, cost, distortion, rate, cbf, zeros)) begin
    md_fail($sformatf("%s: decision %s taken, the model has none", md_case_text(p, item),
                      md_dec_text(got)));
    return;
  end
  want = got;
  want.stream = stream;
  want.frame = frame;
  want.block = block;
  want.status = status;
  want.best = best;
  want.cost = cost;
  want.distortion = distortion;
  want.rate = rate;
  want.cbf = cbf;
  want.zeros = zeros;
  if (md_same_decision(got, want) && $isunknown(dec) == 0) return;

  fields = "";
  if ($isunknown(dec)) fields = " unknown bits in the decision";
  if (got.stream != want.stream) fields = {fields, $sformatf(" stream %0d/%0d", got.stream, want.stream)};
  if (got.frame != want.frame) fields = {fields, $sformatf(" frame %0d/%0d", got.frame, want.frame)};
  if (got.block != want.block) fields = {fields, $sformatf(" block %0d/%0d", got.block, want.block)};
  if (got.status != want.status) fields = {fields, $sformatf(" status %0d/%0d", got.status, want.status)};
  if (got.best != want.best) fields = {fields, $sformatf(" best %0d/%0d", got.best, want.best)};
  if (got.cost != want.cost) fields = {fields, $sformatf(" cost %0d/%0d", got.cost, want.cost)};
  if (got.distortion != want.distortion)
    fields = {fields, $sformatf(" distortion %0d/%0d", got.distortion, want.distortion)};
  if (got.rate != want.rate) fields = {fields, $sformatf(" rate %0d/%0d", got.rate, want.rate)};
  if (got.cbf != want.cbf) fields = {fields, $sformatf(" cbf 0x%06h/0x%06h", got.cbf, want.cbf)};
  if (got.zeros != want.zeros) fields = {fields, $sformatf(" zeros %0d/%0d", got.zeros, want.zeros)};
  md_fail($sformatf("%s: decision differs (got/model):%s", md_case_text(p, item), fields));
endfunction

function automatic void observe_decisions(int p, longint ended);
  int latency;

  if (md_pipe_dec_valid[p] === 1'b1) begin
    if (dec_held[p] && md_pipe_dec[p] !== dec_held_value[p]) begin
      md_fail($sformatf("port %0d: decision payload changed while valid and not taken", p));
    end
    if (pending[p].size() == 0 || pending[p][0].close_cycle < 0) begin
      if (!extra_noted[p]) begin
        md_fail($sformatf("port %0d: decision valid (stream %0d frame %0d block %0d) with no closed block waiting for one",
                          p, md_pipe_dec[p].stream, md_pipe_dec[p].frame, md_pipe_dec[p].block));
      end
      extra_noted[p] = 1'b1;
      dec_held[p] = 1'b0;
    end else begin
      extra_noted[p] = 1'b0;
      if (pending[p][0].valid_cycle < 0) begin
        pending[p][0].valid_cycle = ended;
        if (ready_low_cycle[p] < pending[p][0].close_cycle) begin
          latency = int'(ended - pending[p][0].close_cycle);
          if (latency > latency_max[p]) latency_max[p] = latency;
          if (latency < latency_min[p]) latency_min[p] = latency;
          latency_sum[p] += latency;
          latency_count[p]++;
          if (latency > LATENCY_LIMIT && !pending[p][0].late_noted) begin
            latency_over++;
            md_fail($sformatf("%s: decision valid %0d cycles after the closing beat, limit %0d",
                              md_case_text(p, pending[p][0]), latency, LATENCY_LIMIT));
          end
        end
      end
      if (pipe_md_dec_ready[p]) begin
        take_decision(p, ended);
        dec_held[p] = 1'b0;
      end else begin
        dec_held[p] = 1'b1;
        dec_held_value[p] = md_pipe_dec[p];
      end
    end
  end else begin
    if (md_pipe_dec_valid[p] !== 1'b0) md_fail($sformatf("port %0d: md_pipe_dec_valid %b", p,
                                                         md_pipe_dec_valid[p]));
    if (dec_held[p]) md_fail($sformatf("port %0d: decision valid fell before it was taken", p));
    dec_held[p] = 1'b0;
    extra_noted[p] = 1'b0;
  end

  // a decision overdue with the decision port ready throughout
  for (int k = 0; k < pending[p].size(); k++) begin
    if (pending[p][k].close_cycle < 0 || pending[p][k].valid_cycle >= 0) continue;
    if (pending[p][k].late_noted || ready_low_cycle[p] >= pending[p][k].close_cycle) continue;
    if (ended > pending[p][k].close_cycle + LATENCY_LIMIT) begin
      pending[p][k].late_noted = 1'b1;
      latency_over++;
      md_fail($sformatf("%s: no decision %0d cycles after the closing beat with the decision port ready",
                        md_case_text(p, pending[p][k]), LATENCY_LIMIT));
    end
  end

  if (!pipe_md_dec_ready[p]) begin
    ready_low_cycle[p] = ended;
    if (rate_window) rate_ready_low[p]++;
  end
endfunction

// OBSERVE: INTERRUPT
function automatic void observe_irq(longint ended);
  int expect_irq;
  expect_irq = mdm_irq(ended);
  irq_checked++;
  if (md_host_irq !== (expect_irq != 0)) begin
    md_fail($sformatf("md_host_irq %b, model %0d", md_host_irq, expect_irq != 0));
  end
endfunction

// DRIVE: BEATS
function automatic void drive_beats(int p);
  if (port_offer[p]) return;
  if (!port_busy[p] && port_queue[p].size() > 0 &&
      (port_queue[p][0].at_cycle < 0 || cycle >= port_queue[p][0].at_cycle)) begin
    port_block[p] = port_queue[p].pop_front();
    port_beat[p] = 0;
    port_busy[p] = 1'b1;
    port_gap_left[p] = port_block[p].gap_before;
  end
  if (port_busy[p] && port_gap_left[p] > 0) begin
    port_gap_left[p]--;
  end else if (port_busy[p] && !(port_gap_percent[p] > 0 && md_draw(11, p) % 100 < port_gap_percent[p])) begin
    pipe_md_beat_valid[p] <= 1'b1;
    pipe_md_beat[p] <= md_make_beat(port_block[p], port_beat[p], p);
    port_offer[p] = 1'b1;
    return;
  end
  pipe_md_beat_valid[p] <= 1'b0;
  pipe_md_beat[p] <= {12{md_draw(12, p)}};
endfunction

// DRIVE: DECISION READY
function automatic void drive_dec_ready(int p);
  bit level;
  if (port_ready_percent[p] >= 100) begin
    pipe_md_dec_ready[p] <= 1'b1;
    return;
  end
  if (port_ready_left[p] > 0) begin
    port_ready_left[p]--;
    return;
  end
  level = md_draw(13, p) % 100 < port_ready_percent[p];
  pipe_md_dec_ready[p] <= level;
  port_ready_left[p] = port_ready_stretch[p] - 1;
endfunction

// DRIVE: APB
function automatic void apb_start();
  apb_now = apb_queue.pop_front();
  apb_psel <= 1'b1;
  apb_penable <= 1'b0;
  apb_pwrite <= apb_now.write;
  apb_paddr <= 16'(apb_now.addr);
  apb_pwdata <= apb_now.write ? apb_now.data : md_draw(14);
  apb_pstrb <= 4'(apb_now.strb);
  apb_pprot <= 3'(md_draw(15));
  apb_state = 1;
endfunction

function automatic void drive_apb();
  if (apb_state == 1) begin
    apb_penable <= 1'b1;
    apb_state = 2;
    return;
  end
  if (apb_state != 0) return;
  if (apb_queue.size() > 0 && (apb_queue[0].access_at < 0 || cycle >= apb_queue[0].access_at - 1)) begin
    apb_start();
    return;
  end
  apb_psel <= 1'b0;
  apb_penable <= 1'b0;
endfunction

// DRIVE: IN RESET
// With reset_noise set, every input asks for a transfer throughout the reset, so a port that
// accepted anything would show in the ready check and in the model comparison after release.
function automatic void drive_idle();
  pipe_md_beat_valid <= reset_noise ? '1 : '0;
  for (int p = 0; p < NUM_PORTS; p++) pipe_md_beat[p] <= {12{md_draw(16, p)}};
  pipe_md_dec_ready <= reset_noise ? '1 : '0;
  apb_psel <= reset_noise;
  apb_penable <= reset_noise;
  apb_pwrite <= 1'b1;
  apb_paddr <= 16'(md_stream_reg(0, MD_OFFSET_CTRL));
  apb_pwdata <= MD_CTRL_ENABLE;
  apb_pstrb <= 4'hF;
endfunction

// CYCLE ENGINE
// One process observes every handshake of the cycle that ends, in the model's call order (APB,
// then beats, then decisions, then the interrupt), and then drives the next cycle.
always @(posedge clk) begin : engine
  longint ended;

  total_edges++;
  ended = cycle;
  if (!in_reset && rst_n) begin
    observe_apb(ended);
    for (int p = 0; p < NUM_PORTS; p++) observe_beats(p, ended);
    for (int p = 0; p < NUM_PORTS; p++) observe_decisions(p, ended);
    observe_irq(ended);
  end else begin
    observe_reset();
  end

  if (!rst_n) begin
    if (!in_reset || release_edges > 0) md_flush();
    in_reset = 1'b1;
    release_edges = 0;
  end else if (in_reset) begin
    release_edges++;
    if (release_edges == 2) begin
      in_reset = 1'b0;
      cycle = 0;
      mdm_reset(NUM_PORTS, NUM_STREAMS);
      resets_released++;
      for (int p = 0; p < NUM_PORTS; p++) begin
        ready_low_cycle[p] = -1;
        port_ready_left[p] = 0;
      end
    end
  end else begin
    cycle++;
  end

  if (in_reset) begin
    drive_idle();
    // An access asked for cycle 0 has its setup phase in the last cycle of reset.
    if (release_edges == 1 && apb_state == 0 && apb_queue.size() > 0 && apb_queue[0].access_at == 0)
      apb_start();
  end else begin
    drive_apb();
    for (int p = 0; p < NUM_PORTS; p++) begin
      drive_beats(p);
      drive_dec_ready(p);
    end
  end

  if (total_edges == watchdog_edges) begin
    md_fail($sformatf("watchdog: test still running after %0d clock edges", total_edges));
    md_finish();
  end
end

// SUMMARY
bit finished;

task automatic md_finish();
  int stream, frame, block, status, best, rate, cbf, zeros;
  longint cost, distortion;
  int worst;
  if (finished) return;
  finished = 1'b1;
  if (!in_reset) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < pending[p].size(); k++) begin
        md_fail($sformatf("%s: %s at the end of the test", md_case_text(p, pending[p][k]),
                          pending[p][k].close_cycle < 0 ? "block still open" : "decision never came"));
      end
      for (int k = 0; k < 16; k++) begin
        if (!mdm_decision(p, stream, frame, block, status, best, cost, distortion, rate, cbf, zeros))
          break;
        if (pending[p].size() == 0)
          md_fail($sformatf("port %0d: the model still expects a decision for stream %0d frame %0d block %0d",
                            p, stream, frame, block));
      end
    end
  end
  worst = 0;
  $display("---- summary of %s ----", test_name);
  $display("cycles since last reset %0d, clock edges %0d, resets %0d", cycle, total_edges,
           resets_released);
  $display("beats accepted %0d, first beats %0d, decisions checked %0d, APB accesses checked %0d",
           beats_accepted, first_beats, decisions_checked, apb_checked);
  $display("status OK %0d FORMAT %0d DISABLED %0d WRONG_PORT %0d BAD_COUNT %0d BAD_QP %0d BAD_LEVEL %0d",
           status_seen[0], status_seen[1], status_seen[2], status_seen[3], status_seen[4],
           status_seen[5], status_seen[6]);
  $display("ready rule checks %0d, irq checks %0d", ready_checked, irq_checked);
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (beats_offered[p] == 0) continue;
    $display("port %0d beats accepted in %0.3f of the cycles offered (%0d of %0d), whole test",
             p, real'(port_accepted_total[p]) / beats_offered[p], port_accepted_total[p],
             beats_offered[p]);
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (latency_count[p] == 0) continue;
    if (latency_max[p] > worst) worst = latency_max[p];
    $display("port %0d latency min %0d mean %0.1f max %0d cycles over %0d decisions with the port ready",
             p, latency_min[p], real'(latency_sum[p]) / latency_count[p], latency_max[p],
             latency_count[p]);
  end
  $display("latency max %0d cycles, limit %0d, over the limit %0d", worst, LATENCY_LIMIT,
           latency_over);
  $display("failures %0d", failures);
  if (failures == 0) begin
    $display("TEST PASSED");
  end else begin
    $display("TEST FAILED");
    $error("%s did not pass", test_name);
  end
  $finish;
endtask
