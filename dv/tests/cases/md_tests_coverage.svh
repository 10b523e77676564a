// FRAMING ON EVERY PORT
// Each port gets the framing faults that other tests send on some ports only: a one-beat block
// with a legal header and one with a header that fails, a later candidate of the unused kind,
// and an early first beat that is also a last beat. Every decision is checked against the model
// as it is taken, and the status of each block is checked here as well.
typedef struct {
  int port;
  int stream;
  int block;
  int status;
  string what;
} coverage_expect_t;

function automatic md_block_t coverage_block(int stream, int block, int count);
  md_block_t b;
  b = md_block(stream, 0, block, 20 + (7 * block) % 32, count, block % 5);
  for (int k = 0; k < 8; k++) b.kind[k] = (k + block) % 3;
  b.amplitude = 64;
  return b;
endfunction

function automatic void coverage_send(ref coverage_expect_t expected[$], input int port,
                                      input md_block_t b, input int status, input string what);
  coverage_expect_t e;
  md_send(port, b);
  e.port = port;
  e.stream = b.stream;
  e.block = b.block;
  e.status = status;
  e.what = what;
  expected.push_back(e);
endfunction

task automatic coverage_test_framing();
  coverage_expect_t expected[$];
  md_block_t b;
  int stream;
  int number;
  int hits;

  md_record(1'b1);
  for (int p = 0; p < NUM_PORTS; p++) md_stream_default(8 + p, p);
  md_wait_idle();

  number = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    stream = 8 + p;

    // ONE-BEAT BLOCKS
    b = coverage_block(stream, number++, 1);
    md_last_at(b, 0);
    b.gap_before = 3;
    coverage_send(expected, p, b, MD_STATUS_FORMAT, "one-beat block, legal header");
    b = coverage_block(40 + p, number++, 1);
    md_last_at(b, 0);
    b.gap_before = 3;
    coverage_send(expected, p, b, MD_STATUS_DISABLED, "one-beat block, disabled stream");
    b = coverage_block(stream, number++, 1);
    b.qp = 52;
    md_last_at(b, 0);
    b.gap_before = 3;
    coverage_send(expected, p, b, MD_STATUS_BAD_QP, "one-beat block, QP 52");

    // UNUSED KIND ON A LATER CANDIDATE
    b = coverage_block(stream, number++, 3);
    b.kind[1] = MD_KIND_UNUSED;
    b.gap_before = 3;
    coverage_send(expected, p, b, MD_STATUS_FORMAT, "candidate 1 of the unused kind");
    b = coverage_block(stream, number++, 8);
    b.kind[7] = MD_KIND_UNUSED;
    coverage_send(expected, p, b, MD_STATUS_FORMAT, "candidate 7 of the unused kind");

    // EARLY FIRST BEAT THAT IS ALSO A LAST BEAT
    b = coverage_block(stream, number++, 2);
    md_cut_block(b, 15);
    coverage_send(expected, p, b, MD_STATUS_FORMAT, "block cut by an early first beat");
    b = coverage_block(stream, number++, 1);
    md_last_at(b, 0);
    coverage_send(expected, p, b, MD_STATUS_FORMAT, "early first beat that is also a last beat");
    b = coverage_block(stream, number++, 2);
    b.gap_before = 2;
    coverage_send(expected, p, b, MD_STATUS_OK, "legal block after the faults");
  end
  md_wait_idle();

  foreach (expected[i]) begin
    hits = 0;
    foreach (records[k]) begin
      if (records[k].stream != expected[i].stream || records[k].block != expected[i].block) continue;
      hits++;
      if (records[k].port != expected[i].port || records[k].status != expected[i].status) begin
        md_fail($sformatf("%s: stream %0d block %0d came on port %0d with status %0d, expected port %0d status %0d",
                          expected[i].what, expected[i].stream, expected[i].block, records[k].port,
                          records[k].status, expected[i].port, expected[i].status));
      end
    end
    if (hits != 1) begin
      md_fail($sformatf("%s: %0d decisions for stream %0d block %0d, expected one",
                        expected[i].what, hits, expected[i].stream, expected[i].block));
    end
  end
  if (records.size() != expected.size()) begin
    md_fail($sformatf("%0d decisions recorded for %0d blocks sent", records.size(), expected.size()));
  end
endtask

// CREDITS AT ZERO WITH NO BEAT WAITING
// Ready is low at zero credits, so a port is idle at zero credits only when the block that took
// the last credit was a one-beat block. Each port in turn takes seven blocks and then a one-beat
// block with its decision ready low, waits with nothing to send, and then takes the decisions
// and one more block.
task automatic coverage_test_credits();
  md_block_t b;
  longint empty_before;
  int number;

  for (int p = 0; p < NUM_PORTS; p++) md_stream_default(8 + p, p);
  md_wait_idle();

  number = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    empty_before = credit_empty_cycles[p];
    md_set_dec_ready(p, 0);
    for (int n = 0; n < CREDITS - 1; n++) md_send(p, coverage_block(8 + p, number++, 1 + n % 2));
    b = coverage_block(8 + p, number++, 1);
    md_last_at(b, 0);
    md_send(p, b);
    md_wait_sent(p);
    md_wait_cycles(60);
    if (credit_empty_cycles[p] - empty_before < 60) begin
      md_fail($sformatf("port %0d: %0d cycles began with no credit free, at least 60 expected", p,
                        credit_empty_cycles[p] - empty_before));
    end
    md_set_dec_ready(p, 100);
    md_send(p, coverage_block(8 + p, number++, 1));
    md_wait_idle();
  end
  if (md_status_count(MD_STATUS_OK) != NUM_PORTS * CREDITS ||
      md_status_count(MD_STATUS_FORMAT) != NUM_PORTS || decisions_checked != NUM_PORTS * (CREDITS + 1)) begin
    md_fail($sformatf("credits at zero: %0d decisions, %0d OK and %0d FORMAT, expected %0d OK and %0d FORMAT",
                      decisions_checked, md_status_count(MD_STATUS_OK),
                      md_status_count(MD_STATUS_FORMAT), NUM_PORTS * CREDITS, NUM_PORTS));
  end
endtask

// TEST SELECTION
task automatic md_coverage_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "md_coverage_framing": fork coverage_test_framing(); join
    "md_coverage_credits": fork coverage_test_credits(); join
    default: found = 1'b0;
  endcase
endtask
