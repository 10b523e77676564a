// BLOCKS
// A block with the defaults: random residuals of full amplitude, inter candidates, side 0.
function automatic md_block_t md_block(int stream, int frame, int block, int qp, int count,
                                       int level = 0);
  md_block_t b;
  b.stream = stream;
  b.frame = frame;
  b.block = block;
  b.qp = qp;
  b.level = level;
  b.count = count;
  for (int k = 0; k < 8; k++) begin
    b.kind[k] = MD_KIND_INTER;
    b.side[k] = 0;
    b.residual[k] = MD_RES_RANDOM;
    b.seed[k] = int'(md_mix(tb_seed, stream, frame * 8 + k, block));
  end
  b.amplitude = 255;
  b.beats = -1;
  b.last_at = -1;
  b.no_first = 1'b0;
  b.at_cycle = -1;
  b.gap_before = 0;
  return b;
endfunction

// Ends the block after n beats without last, so the next block of the port opens early.
function automatic void md_cut_block(ref md_block_t b, input int n);
  b.beats = n;
  b.last_at = -2;
endfunction

// Puts last on beat n and sends n + 1 beats.
function automatic void md_last_at(ref md_block_t b, input int n);
  b.beats = n + 1;
  b.last_at = n;
endfunction

// Queues a block on a port and returns at once. The port sends queued blocks back to back.
function automatic void md_send(int port, md_block_t b);
  port_queue[port].push_back(b);
endfunction

// Queues n beats without first on a port, the last of them with last when with_last is set.
function automatic void md_send_stray(int port, int n, bit with_last = 1'b0,
                                      longint at_cycle = -1);
  md_block_t b;
  b = md_block(0, 0, 0, 0, 1);
  b.no_first = 1'b1;
  b.beats = n;
  b.last_at = with_last ? n - 1 : -2;
  b.at_cycle = at_cycle;
  port_queue[port].push_back(b);
endfunction

// Idle cycles drawn between the beats of a port: percent of the cycles with a beat to send.
function automatic void md_set_beat_gaps(int port, int percent);
  port_gap_percent[port] = percent;
endfunction

// DECISION BACKPRESSURE
// pipe_md_dec_ready of the port is high in percent of the cycles, drawn anew every stretch
// cycles. 100 holds it high.
function automatic void md_set_dec_ready(int port, int percent, int stretch = 1);
  port_ready_percent[port] = percent;
  port_ready_stretch[port] = stretch < 1 ? 1 : stretch;
endfunction

// WAITS
function automatic longint md_cycle();
  return cycle;
endfunction

function automatic bit md_in_reset();
  return in_reset;
endfunction

task automatic md_wait_cycles(int count);
  repeat (count) @(negedge clk);
endtask

// Returns in the cycle given (at its falling edge), or at once when it has passed.
task automatic md_wait_until(longint target);
  while (in_reset || cycle < target) @(negedge clk);
endtask

// True when no beat is left to send and every closed block has its decision.
function automatic bit md_idle();
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (port_queue[p].size() > 0 || port_busy[p] || port_offer[p]) return 1'b0;
    for (int k = 0; k < pending[p].size(); k++) if (pending[p][k].close_cycle >= 0) return 1'b0;
  end
  return apb_queue.size() == 0 && apb_state == 0;
endfunction

// Waits until md_idle() holds, then settle more cycles.
task automatic md_wait_idle(int settle = 4);
  while (in_reset || !md_idle()) @(negedge clk);
  repeat (settle) @(negedge clk);
endtask

// Waits until every beat queued on the port has been accepted.
task automatic md_wait_sent(int port);
  while (in_reset || port_queue[port].size() > 0 || port_busy[port] || port_offer[port])
    @(negedge clk);
endtask

// APB
// Queues an access and returns its id at once. access_at asks for the first access-phase cycle,
// which the bus gives when it is free by then.
function automatic int md_apb_post(bit write, int addr, int data = 0, int strb = 'hF,
                                   longint access_at = -1);
  md_apb_t access;
  access = '{default: 0};
  access.id = apb_issued++;
  access.write = write;
  access.addr = addr;
  access.data = data;
  access.strb = strb;
  access.access_at = access_at;
  access.first_cycle = -1;
  access.done_cycle = -1;
  apb_queue.push_back(access);
  return access.id;
endfunction

// Waits for a posted access. PSLVERR and read data were checked against the model at completion.
task automatic md_apb_wait(input int id, output md_apb_t result);
  while (!apb_results.exists(id)) @(negedge clk);
  result = apb_results[id];
endtask

task automatic md_apb_access(input bit write, input int addr, input int data, input int strb,
                             output md_apb_t result);
  md_apb_wait(md_apb_post(write, addr, data, strb), result);
endtask

task automatic md_apb_write(input int addr, input int data, input int strb = 'hF);
  md_apb_t result;
  md_apb_access(1'b1, addr, data, strb, result);
endtask

task automatic md_apb_read(input int addr, output int data);
  md_apb_t result;
  md_apb_access(1'b0, addr, 0, 0, result);
  data = result.rdata;
endtask

// CONFIGURATION
function automatic md_cfg_t md_default_cfg();
  md_cfg_t cfg;
  foreach (cfg.lambda[level]) cfg.lambda[level] = 146;
  cfg.cb_offset = 0;
  cfg.cr_offset = 0;
  cfg.bank = 0;
  cfg.intra_round = 171;
  cfg.inter_round = 85;
  return cfg;
endfunction

function automatic md_rate_set_t md_default_rate_set();
  md_rate_set_t set;
  set.cbf0 = 8;
  set.cbf1 = 24;
  for (int i = 0; i < 16; i++) begin
    set.last[i] = 16 + 6 * i;
    set.sig[i] = 20 + 2 * i;
    set.zero[i] = 8 + i;
    set.mag[i] = 16 + 14 * i;
  end
  return set;
endfunction

// Writes the five shadow words of a stream.
task automatic md_write_shadow(int stream, md_cfg_t cfg);
  md_apb_write(md_stream_reg(stream, MD_OFFSET_LAMBDA01),
               (cfg.lambda[0] & 'hFFF) | ((cfg.lambda[1] & 'hFFF) << 16));
  md_apb_write(md_stream_reg(stream, MD_OFFSET_LAMBDA23),
               (cfg.lambda[2] & 'hFFF) | ((cfg.lambda[3] & 'hFFF) << 16));
  md_apb_write(md_stream_reg(stream, MD_OFFSET_LAMBDA4), cfg.lambda[4] & 'hFFF);
  md_apb_write(md_stream_reg(stream, MD_OFFSET_CHROMA),
               (cfg.cb_offset & 'h1F) | ((cfg.cr_offset & 'h1F) << 8) | ((cfg.bank & 1) << 16));
  md_apb_write(md_stream_reg(stream, MD_OFFSET_ROUNDING),
               (cfg.intra_round & 'h1FF) | ((cfg.inter_round & 'h1FF) << 16));
endtask

// STREAM_CTRL with the given fields.
task automatic md_stream_ctrl(int stream, bit enable, int port, bit commit = 1'b0);
  md_apb_write(md_stream_reg(stream, MD_OFFSET_CTRL),
               (enable ? MD_CTRL_ENABLE : 0) | ((port & 3) << 4) | (commit ? MD_CTRL_COMMIT : 0));
endtask

// Disables the stream, writes its shadow words, commits them at once, binds it to the port and
// enables it.
task automatic md_stream_setup(int stream, int port, md_cfg_t cfg);
  int ctrl;
  md_apb_read(md_stream_reg(stream, MD_OFFSET_CTRL), ctrl);
  md_stream_ctrl(stream, 1'b0, (ctrl >> 4) & 3);
  md_write_shadow(stream, cfg);
  md_stream_ctrl(stream, 1'b0, port, 1'b1);
  md_stream_ctrl(stream, 1'b1, port);
endtask

// The same with the reset configuration: bind and enable only.
task automatic md_stream_default(int stream, int port);
  md_stream_ctrl(stream, 1'b1, port);
endtask

// Writes one rate set whole.
task automatic md_table_load(int bank, int set, md_rate_set_t table_set);
  md_apb_write(md_table_reg(bank, set, MD_OFFSET_CBF), table_set.cbf0 | (table_set.cbf1 << 8));
  for (int word = 0; word < 4; word++) begin
    md_apb_write(md_table_reg(bank, set, MD_OFFSET_LAST + 4 * word), md_table_word(table_set.last, word));
    md_apb_write(md_table_reg(bank, set, MD_OFFSET_SIG + 4 * word), md_table_word(table_set.sig, word));
    md_apb_write(md_table_reg(bank, set, MD_OFFSET_ZERO + 4 * word), md_table_word(table_set.zero, word));
    md_apb_write(md_table_reg(bank, set, MD_OFFSET_MAG + 4 * word), md_table_word(table_set.mag, word));
  end
endtask

function automatic int md_table_word(int entries[16], int word);
  return (entries[4 * word] & 'hFF) | ((entries[4 * word + 1] & 'hFF) << 8) |
         ((entries[4 * word + 2] & 'hFF) << 16) | ((entries[4 * word + 3] & 'hFF) << 24);
endfunction

// RECORDING
// While recording is on, every decision taken is appended to records in the order taken.
function automatic void md_record(bit on);
  record_on = on;
endfunction

function automatic void md_clear_records();
  records.delete();
endfunction

// Compares two recordings port by port in decision order, every field but the cycles. Returns
// the number of differences, each printed as a failure under the given name.
function automatic int md_compare_records(md_dec_t a[$], md_dec_t b[$], string what);
  md_dec_t by_port_a[NUM_PORTS][$];
  md_dec_t by_port_b[NUM_PORTS][$];
  int differences;
  differences = 0;
  foreach (a[i]) by_port_a[a[i].port].push_back(a[i]);
  foreach (b[i]) by_port_b[b[i].port].push_back(b[i]);
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (by_port_a[p].size() != by_port_b[p].size()) begin
      md_fail($sformatf("%s: port %0d has %0d decisions against %0d", what, p,
                        by_port_a[p].size(), by_port_b[p].size()));
      differences++;
      continue;
    end
    for (int k = 0; k < by_port_a[p].size(); k++) begin
      if (!md_same_decision(by_port_a[p][k], by_port_b[p][k])) begin
        md_fail($sformatf("%s: port %0d decision %0d differs: %s against %s", what, p, k,
                          md_dec_text(by_port_a[p][k]), md_dec_text(by_port_b[p][k])));
        differences++;
      end
    end
  end
  return differences;
endfunction

// RESET
// Drops rst_n at a falling edge and returns after the next rising edge, when every queue,
// expectation and open block has been flushed. Blocks and accesses queued from then on are
// sent from cycle 0 after release.
task automatic md_reset_assert();
  @(negedge clk);
  rst_n = 1'b0;
  @(posedge clk);
  #0;
endtask

// Raises rst_n at a falling edge and returns at the falling edge inside cycle 0, with the model
// reset.
task automatic md_reset_release();
  @(negedge clk);
  rst_n = 1'b1;
  while (in_reset) @(posedge clk);
  @(negedge clk);
endtask

task automatic md_reset(int hold = 4);
  md_reset_assert();
  repeat (hold) @(negedge clk);
  md_reset_release();
endtask

// MEASUREMENT
// Beat rates count the cycles with a beat offered and those with one accepted, per port, from
// start to stop. With full_rate set, a beat offered and not accepted in the window fails the
// test unless the port's decision ready was low in that cycle or earlier in the window.
function automatic void md_measure_start(bit full_rate = 1'b0);
  for (int p = 0; p < NUM_PORTS; p++) begin
    rate_offered[p] = 0;
    rate_accepted[p] = 0;
    rate_stalls[p] = 0;
    rate_first[p] = -1;
    rate_last[p] = -1;
    rate_ready_low[p] = 0;
  end
  rate_window = 1'b1;
  rate_required = full_rate;
endfunction

function automatic void md_measure_stop();
  rate_window = 1'b0;
endfunction

// Prints the beat rate of every port with traffic in the last window.
function automatic void md_report_rates();
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (rate_accepted[p] == 0) continue;
    $display("port %0d beat rate %0.3f a cycle offered (%0d beats in %0d cycles offered), %0.3f from first to last beat",
             p, real'(rate_accepted[p]) / rate_offered[p], rate_accepted[p], rate_offered[p],
             real'(rate_accepted[p]) / (rate_last[p] - rate_first[p] + 1));
  end
endfunction

// Lowest beat rate of any port with traffic in the last window, accepted over offered.
function automatic real md_min_rate();
  real lowest;
  lowest = 1.0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (rate_offered[p] == 0) continue;
    if (real'(rate_accepted[p]) / rate_offered[p] < lowest)
      lowest = real'(rate_accepted[p]) / rate_offered[p];
  end
  return lowest;
endfunction

// With noise on, every input asks for a transfer with random payloads while the engine is in
// reset.
function automatic void md_set_reset_noise(bit on);
  reset_noise = on;
endfunction

// Clock edges after which the test fails and ends.
function automatic void md_set_watchdog(longint edges);
  watchdog_edges = edges;
endfunction

// REPORTING
// Counts a failure and prints it.
function automatic void md_fail(string text);
  failures++;
  if (failures <= REPORT_LIMIT) $display("MISMATCH @%0d: %s", cycle, text);
endfunction

function automatic void md_note(string text);
  $display("note @%0d: %s", cycle, text);
endfunction

// Status codes of the decisions taken since reset of the counts, by code.
function automatic int md_status_count(int status);
  return status_seen[status & 7];
endfunction
