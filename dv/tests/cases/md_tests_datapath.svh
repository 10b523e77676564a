// SHARED STEPS
// Candidate kinds drawn from intra, inter and skip, with skip the rarest.
function automatic int md_random_kind();
  int draw;
  draw = $urandom_range(9);
  return draw < 4 ? MD_KIND_INTRA : (draw < 8 ? MD_KIND_INTER : MD_KIND_SKIP);
endfunction

function automatic int md_random_pattern();
  int draw;
  draw = $urandom_range(99);
  if (draw < 55) return MD_RES_RANDOM;
  if (draw < 65) return MD_RES_FLAT;
  if (draw < 75) return MD_RES_EDGES;
  if (draw < 80) return MD_RES_SPARSE;
  if (draw < 84) return MD_RES_FULL_POS;
  if (draw < 88) return MD_RES_FULL_NEG;
  if (draw < 92) return MD_RES_FULL_MIX;
  return MD_RES_ZERO;
endfunction

// A legal block of random kinds, side bits, patterns and amplitude.
function automatic md_block_t md_random_block(int stream, int frame, int block, int qp, int count);
  md_block_t b;
  int amplitudes[5] = '{4, 16, 48, 128, 256};
  b = md_block(stream, frame, block, qp, count, $urandom_range(4));
  b.amplitude = amplitudes[$urandom_range(4)];
  for (int k = 0; k < 8; k++) begin
    b.kind[k] = md_random_kind();
    b.side[k] = $urandom_range(16 * 40);
    b.residual[k] = md_random_pattern();
  end
  return b;
endfunction

// A configuration with random lambda factors, rounding and chroma offsets, bank 0.
function automatic md_cfg_t md_random_cfg();
  md_cfg_t cfg;
  cfg = md_default_cfg();
  foreach (cfg.lambda[level]) cfg.lambda[level] = $urandom_range(4095);
  cfg.cb_offset = $urandom_range(24) - 12;
  cfg.cr_offset = $urandom_range(24) - 12;
  cfg.intra_round = $urandom_range(511);
  cfg.inter_round = $urandom_range(511);
  return cfg;
endfunction

// Fails unless every decision since the counts began had status OK, and count came.
function automatic void md_expect_ok(longint count, string what);
  if (decisions_checked != count) begin
    md_fail($sformatf("%s: %0d decisions checked, %0d blocks sent", what, decisions_checked, count));
  end
  if (status_seen[MD_STATUS_OK] != decisions_checked) begin
    md_fail($sformatf("%s: %0d of %0d decisions OK, every block sent was legal", what,
                      status_seen[MD_STATUS_OK], decisions_checked));
  end
endfunction

// Fails when a port's measured beat rate is below one a cycle.
function automatic void md_expect_full_rate(string what);
  md_report_rates();
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (rate_offered[p] == 0) md_fail($sformatf("%s: port %0d offered no beat", what, p));
    else if (rate_accepted[p] != rate_offered[p])
      md_fail($sformatf("%s: port %0d took %0d beats in %0d cycles offered, one a cycle is required",
                        what, p, rate_accepted[p], rate_offered[p]));
  end
endfunction

// SMOKE
task automatic md_test_smoke();
  int data;
  md_block_t b;
  md_apb_read(MD_REG_ID, data);
  md_stream_default(0, 0);
  for (int n = 0; n < 4; n++) begin
    b = md_random_block(0, 0, n, 20 + 6 * n, n + 1);
    b.level = n;
    md_send(0, b);
  end
  md_wait_idle();
  md_expect_ok(4, "smoke");
endtask

// FULL LOAD
// Every port sends four-candidate blocks back to back with its decision port ready, so the
// engine must take one beat a cycle on each.
task automatic md_test_full_load();
  localparam int BLOCKS = 640;  // per port
  int next_block[NUM_STREAMS];
  int stream;
  md_block_t b;
  for (int s = 0; s < NUM_STREAMS; s++) begin
    if (s % 4 == 0) md_stream_setup(s, s % NUM_PORTS, md_random_cfg());
    else md_stream_default(s, s % NUM_PORTS);
    next_block[s] = 0;
  end
  md_wait_idle();
  md_measure_start(1'b1);
  for (int n = 0; n < BLOCKS; n++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      stream = p + NUM_PORTS * (n % (NUM_STREAMS / NUM_PORTS));
      b = md_random_block(stream, n / 64, next_block[stream]++, $urandom_range(51), 4);
      md_send(p, b);
    end
  end
  for (int p = 0; p < NUM_PORTS; p++) md_wait_sent(p);
  md_measure_stop();
  md_wait_idle();
  md_expect_ok(BLOCKS * NUM_PORTS, "full_load");
  md_expect_full_rate("full_load");
endtask

// ONE AND EIGHT CANDIDATES
task automatic md_test_one_and_eight();
  md_block_t b;
  for (int s = 0; s < 8; s++) md_stream_setup(s, s % NUM_PORTS, md_random_cfg());
  md_wait_idle();

  md_measure_start(1'b1);
  for (int n = 0; n < 256; n++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      b = md_random_block(p + NUM_PORTS * (n % 2), n / 32, n, $urandom_range(51), 1);
      md_send(p, b);
    end
  end
  for (int p = 0; p < NUM_PORTS; p++) md_wait_sent(p);
  md_measure_stop();
  md_wait_idle();
  $display("one-candidate blocks:");
  md_expect_full_rate("one-candidate blocks");

  md_measure_start(1'b1);
  for (int n = 0; n < 40; n++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      b = md_random_block(p + NUM_PORTS * (n % 2), 10 + n / 8, 1000 + n, $urandom_range(51), 8);
      md_send(p, b);
    end
  end
  for (int p = 0; p < NUM_PORTS; p++) md_wait_sent(p);
  md_measure_stop();
  md_wait_idle();
  $display("eight-candidate blocks:");
  md_expect_full_rate("eight-candidate blocks");
  md_expect_ok(NUM_PORTS * 296, "one_and_eight");
endtask

// QP SWEEP
// Streams 0 to 2 carry Cb and Cr offsets of -12, 0 and 12 (Cr of stream 0 at +12 so that the
// planes differ), one per port, and every QP is sent on each with random residuals.
task automatic md_test_qp_sweep();
  md_cfg_t cfg;
  md_block_t b;
  int offsets[3] = '{-12, 0, 12};
  for (int s = 0; s < 3; s++) begin
    cfg = md_default_cfg();
    cfg.cb_offset = offsets[s];
    cfg.cr_offset = (s == 0) ? 12 : offsets[s];
    md_stream_setup(s, s, cfg);
  end
  cfg = md_random_cfg();
  cfg.cb_offset = -12;
  cfg.cr_offset = 12;
  md_stream_setup(3, 3, cfg);
  for (int pass = 0; pass < 6; pass++) begin
    for (int qp = 0; qp <= 51; qp++) begin
      for (int s = 0; s < 4; s++) begin
        b = md_random_block(s, pass * 8 + qp / 8, 64 * pass + qp, qp, 1 + (qp + s + pass) % 4);
        b.level = (qp + s + pass) % 5;
        md_send(s, b);
      end
    end
  end
  md_wait_idle();
  md_expect_ok(6 * 52 * 4, "qp_sweep");
endtask

// SKIP AGAINST CODED
// Each block carries one prediction twice, once as inter and once as skip, in both orders.
// At low QP the coded candidate should win on distortion and at high QP the skip candidate on
// rate. The model decides every block, and the test asks that both outcomes were seen.
task automatic md_test_skip_vs_coded();
  md_block_t b;
  int coded_wins;
  int skip_wins;
  int skip_index;
  md_stream_default(0, 0);
  md_stream_default(1, 1);
  md_record(1'b1);
  for (int qp = 0; qp <= 51; qp++) begin
    for (int order = 0; order < 2; order++) begin
      b = md_block(order, qp / 12, qp, qp, 2);
      b.amplitude = 8 + 4 * (qp % 4);
      b.kind[0] = order == 0 ? MD_KIND_INTER : MD_KIND_SKIP;
      b.kind[1] = order == 0 ? MD_KIND_SKIP : MD_KIND_INTER;
      b.side[0] = 32;
      b.side[1] = 32;
      b.residual[1] = b.residual[0];
      b.seed[1] = b.seed[0];
      md_send(order, b);
    end
  end
  md_wait_idle();
  md_record(1'b0);
  coded_wins = 0;
  skip_wins = 0;
  foreach (records[i]) begin
    skip_index = records[i].port == 0 ? 1 : 0;
    if (records[i].status != MD_STATUS_OK) continue;
    if (records[i].best == skip_index) skip_wins++;
    else coded_wins++;
  end
  $display("skip against coded: coded won %0d blocks, skip %0d", coded_wins, skip_wins);
  if (coded_wins == 0 || skip_wins == 0)
    md_fail($sformatf("skip against coded: coded won %0d and skip %0d, both outcomes are expected",
                      coded_wins, skip_wins));
  md_expect_ok(2 * 52, "skip_vs_coded");
endtask

// IDENTICAL CANDIDATES
// Blocks of 2 to 8 equal candidates, where the tie goes to candidate 0, and blocks where a
// different candidate 0 is followed by equal ones, where the winner is never a later copy.
task automatic md_test_identical_candidates();
  md_block_t b;
  int copies_from[$];
  md_stream_default(0, 0);
  md_stream_default(1, 1);
  md_record(1'b1);
  for (int n = 0; n < 112; n++) begin
    b = md_random_block(n % 2, 0, n, 4 + (n * 7) % 48, 2 + n % 7);
    if (n % 4 == 1) begin
      b.samples = new[12 * 8 * 32];
      for (int i = 0; i < 12 * 32; i++) b.samples[i] = $urandom_range(511) - 256;
      for (int i = 12 * 32; i < b.samples.size(); i++) b.samples[i] = b.samples[i % (12 * 32)];
      b.residual[0] = MD_RES_EXPLICIT;
    end
    if (n % 4 == 3) begin
      b.kind[0] = md_random_kind();
      for (int k = 2; k < 8; k++) begin
        b.kind[k] = b.kind[1];
        b.side[k] = b.side[1];
        b.residual[k] = b.residual[1];
        b.seed[k] = b.seed[1];
      end
      copies_from.push_back(1);
    end else begin
      for (int k = 1; k < 8; k++) begin
        b.kind[k] = b.kind[0];
        b.side[k] = b.side[0];
        b.residual[k] = b.residual[0];
        b.seed[k] = b.seed[0];
      end
      copies_from.push_back(0);
    end
    md_send(n % 2, b);
  end
  md_wait_idle();
  md_record(1'b0);
  foreach (records[i]) begin
    if (records[i].best > copies_from[records[i].block]) begin
      md_fail($sformatf("identical candidates: block %0d won by candidate %0d, a copy of candidate %0d",
                        records[i].block, records[i].best, copies_from[records[i].block]));
    end
  end
  md_expect_ok(112, "identical_candidates");
endtask

// DECISION BACKPRESSURE
// Decision ready is low for long stretches on every port, so the credits run out and the ready
// rule is checked at zero credits as well.
task automatic md_test_backpressure();
  md_block_t b;
  int count;
  int sent;
  for (int s = 0; s < 8; s++) md_stream_setup(s, s % NUM_PORTS, md_random_cfg());
  md_wait_idle();
  // Low stretches of 150 cycles outlast eight one-candidate blocks.
  for (int p = 0; p < NUM_PORTS; p++) begin
    md_set_dec_ready(p, 25 + 10 * p, 150);
    md_set_beat_gaps(p, 5 * p);
  end
  sent = 0;
  for (int n = 0; n < 400; n++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      count = (n % 5 == 0) ? 1 + $urandom_range(7) : 1;
      b = md_random_block(p + NUM_PORTS * (n % 2), n / 40, n, $urandom_range(51), count);
      md_send(p, b);
      sent++;
    end
  end
  md_wait_idle();
  for (int p = 0; p < NUM_PORTS; p++) begin
    $display("port %0d: %0d cycles began with no credit free", p, credit_empty_cycles[p]);
    if (credit_empty_cycles[p] == 0) md_fail($sformatf("backpressure: port %0d never ran out of credits", p));
    md_set_dec_ready(p, 100);
  end
  md_expect_ok(sent, "backpressure");
endtask

// RANDOM START
// The make target starts every state element of the engine at a random value. The reset must
// clear them all: the register reads and the traffic after it are judged by a fresh model.
task automatic md_test_random_init();
  int data;
  md_block_t b;
  md_apb_read(MD_REG_ID, data);
  md_apb_read(MD_REG_BANK_STATUS, data);
  md_apb_read(MD_REG_ERR_STATUS_LO, data);
  md_apb_read(MD_REG_ERR_STATUS_HI, data);
  for (int p = 0; p < NUM_PORTS; p++) md_apb_read(md_drop_reg(p), data);
  for (int s = 0; s < NUM_STREAMS; s += 9) begin
    md_apb_read(md_stream_reg(s, MD_OFFSET_CTRL), data);
    md_apb_read(md_stream_reg(s, MD_OFFSET_ACTIVE + 4 * (s % 5)), data);
  end
  for (int s = 0; s < 4; s++) md_stream_default(s, s);
  for (int n = 0; n < 40; n++) begin
    for (int p = 0; p < NUM_PORTS; p++) md_send(p, md_random_block(p, n / 10, n, $urandom_range(51), 1 + n % 8));
  end
  md_wait_idle();
  md_expect_ok(40 * NUM_PORTS, "random_init");
endtask

// RESET IN THE MIDDLE OF BLOCKS
// Reset falls while every port is inside a block and an access is on the bus, with every input
// asking for a transfer while it is low. Right after release an APB access and a first beat on
// every port fall in cycle 0, and the traffic that follows is judged by a freshly reset model.
task automatic md_test_reset_mid_block();
  md_block_t b;
  int id;
  md_apb_t result;
  longint start_count;
  for (int round = 0; round < 6; round++) begin
    for (int s = 0; s < 8; s++) md_stream_setup(s, s % NUM_PORTS, md_random_cfg());
    md_wait_idle();
    for (int n = 0; n < 4; n++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        md_send(p, md_random_block(p + NUM_PORTS * (n % 2), round, n, $urandom_range(51), 4));
      end
    end
    md_wait_cycles(30 + 29 * round);
    void'(md_apb_post(1'b1, md_stream_reg(5, MD_OFFSET_LAMBDA01), 32'h0123_0456));
    md_wait_cycles(1);
    start_count = decisions_checked;
    md_set_reset_noise(1'b1);
    md_reset_assert();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_queue[p].size() != 0 || pending[p].size() != 0)
        md_fail($sformatf("reset: port %0d still holds queued blocks or expectations", p));
    end
    md_wait_cycles(3 + round % 3);

    // queued during reset, so the access's setup phase and the first beats fall in cycle 0
    if (round % 2 == 1) id = md_apb_post(1'b1, md_stream_reg(0, MD_OFFSET_CTRL), MD_CTRL_ENABLE, 'hF, 1);
    else id = md_apb_post(1'b0, md_stream_reg(round, MD_OFFSET_CTRL), 0, 'hF, 1);
    for (int p = 0; p < NUM_PORTS; p++) md_send(p, md_random_block(p, 0, 1000 + p, 30, 1 + p));
    md_reset_release();
    md_set_reset_noise(1'b0);
    md_apb_wait(id, result);
    if (result.first_cycle != 1 || result.aborted)
      md_fail($sformatf("reset: the access set up in cycle 0 began its access phase in cycle %0d%s",
                        result.first_cycle, result.aborted ? " and did not complete" : ""));
    md_wait_idle();
    if (decisions_checked - start_count != NUM_PORTS)
      md_fail($sformatf("reset: %0d decisions after release, %0d first beats were sent",
                        decisions_checked - start_count, NUM_PORTS));

    // traffic on a fresh configuration
    start_count = decisions_checked;
    for (int s = 0; s < 4; s++) md_stream_setup(s, s, md_random_cfg());
    for (int n = 0; n < 3; n++) begin
      for (int p = 0; p < NUM_PORTS; p++) md_send(p, md_random_block(p, 1, n, $urandom_range(51), 2));
    end
    md_wait_idle();
    if (decisions_checked - start_count != 3 * NUM_PORTS)
      md_fail($sformatf("reset: %0d decisions of %0d blocks after the set-up", decisions_checked - start_count,
                        3 * NUM_PORTS));
    md_stream_ctrl(0, 1'b0, 0);
  end
endtask

// APB ACCESS ACROSS RESET RELEASE
// rst_n is high while the engine still waits out its synchronizer, so a bus master may begin an
// access then. Its setup phase falls in the last cycle of reset and its access phase in cycle 0,
// and the access must complete in cycle 1 like any other.
task automatic md_test_reset_apb_straddle();
  int id;
  md_apb_t result;
  for (int round = 0; round < 2; round++) begin
    md_reset_assert();
    md_wait_cycles(3);
    if (round == 0) id = md_apb_post(1'b0, MD_REG_ID, 0, 'hF, 0);
    else id = md_apb_post(1'b1, md_stream_reg(0, MD_OFFSET_CTRL), MD_CTRL_ENABLE, 'hF, 0);
    md_reset_release();
    md_apb_wait(id, result);
    if (result.first_cycle != 0 || result.done_cycle != 1 || result.aborted)
      md_fail($sformatf("%s 0x%04h with its access phase from cycle %0d: completed in cycle %0d%s",
                        result.write ? "write" : "read", result.addr, result.first_cycle,
                        result.done_cycle, result.aborted ? ", given up" : ""));
    md_stream_default(0, 0);
    md_send(0, md_random_block(0, round, 0, 30, 2));
    md_wait_idle();
  end
endtask

// REGISTER HEADER
// The C side walks sw/include/mrc_md_regs.h. Every address it lists is read right after reset,
// before any write, and each read is judged by the header and by the model.
import "DPI-C" function int md_regs_header_count();
import "DPI-C" function int unsigned md_regs_header_address(input int index);
import "DPI-C" function int md_regs_header_check(input int index, input int unsigned read_data,
                                                input int read_error);

task automatic md_test_regs_header();
  md_apb_t result;
  int count;
  int disagree;
  count = md_regs_header_count();
  if (count <= 0) begin
    md_fail($sformatf("the register header check has %0d entries", count));
    return;
  end
  disagree = 0;
  for (int i = 0; i < count; i++) begin
    md_apb_access(1'b0, int'(md_regs_header_address(i)), 0, 0, result);
    disagree += md_regs_header_check(i, result.rdata, int'(result.slverr));
  end
  $display("register header: %0d addresses read, %0d disagree with the header", count, disagree);
  if (disagree != 0) md_fail($sformatf("%0d reads disagree with the register header", disagree));
endtask
