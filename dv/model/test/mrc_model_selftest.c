#include "../mrc_model.c"

static int cases_passed, cases_failed, case_failures;
static const char* case_name;

static void expect(const char* what, long long got, long long want) {
  if (got == want) return;
  case_failures++;
  printf("  %s: %s is %lld (0x%llx), expected %lld (0x%llx)\n", case_name, what, got,
         (unsigned long long)got, want, (unsigned long long)want);
}

static void begin_case(const char* name) {
  case_name = name;
  case_failures = 0;
}

static void end_case(void) {
  if (case_failures) {
    cases_failed++;
    printf("FAIL %s\n", case_name);
  } else {
    cases_passed++;
    printf("pass %s\n", case_name);
  }
}

static void write_ok(long long cycle, int addr, uint32_t data) {
  int slverr = mrcm_apb_write(cycle, addr, (int)data, 0xF);
  if (slverr != 0) expect("write PSLVERR", slverr, 0);
}

static void expect_read(long long cycle, int addr, uint32_t data, uint32_t mask) {
  int got_data, got_mask;
  char what[64];
  int slverr = mrcm_apb_read(cycle, addr, &got_data, &got_mask);
  snprintf(what, sizeof(what), "PSLVERR of read %04x", addr);
  expect(what, slverr, 0);
  snprintf(what, sizeof(what), "mask of read %04x at %lld", addr, cycle);
  expect(what, (uint32_t)got_mask, mask);
  snprintf(what, sizeof(what), "data of read %04x at %lld", addr, cycle);
  expect(what, (uint32_t)got_data, data & mask);
}

static int stream_addr(int stream, int offset) { return 0x2000 + 0x80 * stream + offset; }

static int request(long long cycle, int port, int stream, int frame, int block, int mad, int vod,
                   int p0, int want_qp, int want_status) {
  int qp, status;
  char what[64];
  int id = mrcm_request(cycle, port, stream, frame, block, mad, vod, p0, &qp, &status);
  snprintf(what, sizeof(what), "QP of request %d", id);
  expect(what, qp, want_qp);
  snprintf(what, sizeof(what), "status of request %d", id);
  expect(what, status, want_status);
  return id;
}

static void frame_end(long long cycle, uint64_t streams) {
  svBitVecVal mask[2];
  mask[0] = (svBitVecVal)(streams & 0xFFFFFFFFu);
  mask[1] = (svBitVecVal)(streams >> 32);
  mrcm_frame_end(cycle, mask);
}

// Shadow words of the base stream, nine APB cycles apart by two.
static void configure(int stream, long long cycle, uint32_t port, uint32_t buf_high) {
  uint32_t words[SHADOW_WORDS] = {0x032D0A20u | port, 0x02000064u, 12000, 100000, 30000,
                                  buf_high, 10000, 0, 0};
  for (int i = 0; i < SHADOW_WORDS; i++) write_ok(cycle + 2 * i, stream_addr(stream, 4 * i), words[i]);
}

// TABLES
static void test_tables(void) {
  begin_case("tables");
  mrcm_init(4, 64);
  expect("INV1P0[0]", model.inv1p0[0], 32768);
  expect("INV1P0[128]", model.inv1p0[128], 21845);
  expect("INV1P0[255]", model.inv1p0[255], 16416);
  expect("LOG2_TAB[0]", model.log2_tab[0], 0);
  expect("LOG2_TAB[128]", model.log2_tab[128], 2396);
  expect("LOG2_TAB[255]", model.log2_tab[255], 4084);
  expect("EXP2_TAB[0]", model.exp2_tab[0], 32768);
  expect("EXP2_TAB[128]", model.exp2_tab[128], 46341);
  expect("LOG2(1)", log2_fixed(1), 0);
  expect("LOG2(256)", log2_fixed(256), 8 * 4096);
  expect("LOG2(3)", log2_fixed(3), 4096 + 2396);
  expect("LOG2(960)", log2_fixed(960), 40579);
  expect("LOG2(1904)", log2_fixed(1904), 44625);
  expect("LOG2(2715)", log2_fixed(2715), 46715);
  end_case();
}

static void test_ratio(void) {
  ratio_value r;
  begin_case("ratio");
  r = step6_ratio(1, 100);
  expect("q of 1/100", r.q, 2621);
  expect("s of 1/100", r.s, 18);
  r = step6_ratio(4, 100);
  expect("q of 4/100", r.q, 2621);
  expect("s of 4/100", r.s, 16);
  r = step6_ratio(639, 63261);
  expect("q of 639/63261", r.q, 2647);
  expect("s of 639/63261", r.s, 18);
  r = step6_ratio(10860, 253680);
  expect("q of 10860/253680", r.q, 2805);
  expect("s of 10860/253680", r.s, 16);
  r = step6_ratio(0, 100);
  expect("q of 0/100", r.q, 0);
  r = step6_ratio(7, 7);
  expect("q of 7/7", r.q, 4096);
  expect("s of 7/7", r.s, 12);
  end_case();
}

// REGISTERS
static void test_register_map(void) {
  int data, mask;
  begin_case("register map");
  mrcm_init(4, 64);
  expect_read(2, 0x0000, 0x4D524301u, 0xFFFFFFFFu);
  expect_read(4, 0x0008, 0, 0);
  expect_read(6, 0x0018, 30000, 0xFFFFFFFFu);
  expect_read(8, 0x001C, 16000, 0xFFFFFFFFu);
  expect_read(10, 0x0024, 0xFFFFFF, 0xFFFFFFFFu);
  expect_read(12, 0x002C, 4, 0xFFFFFFFFu);
  expect_read(14, 0x0030, 32, 0xFFFFFFFFu);
  expect_read(16, 0x0040 + 4 * 7, 256, 0xFFFFFFFFu);
  expect_read(18, 0x0040 + 4 * 14, 768, 0xFFFFFFFFu);
  expect_read(20, 0x0080 + 4 * 3, 25, 0xFFFFFFFFu);
  expect_read(22, 0x00A0 + 32, 0x1000, 0xFFFFFFFFu);
  expect_read(24, 0x00A8 + 32, 0x7000, 0xFFFFFFFFu);
  expect_read(26, 0x0104, 0, 0xFFFFFFFFu);
  expect_read(28, 0x0120, 0, 0xFFFFFFFFu);
  expect_read(30, stream_addr(7, 0x44), 0, 0x0000FFFFu);
  expect_read(32, stream_addr(7, 0x40), 0, 0xFFFFFFFFu);
  expect_read(34, stream_addr(7, 0x00), 0, 0xF0C0C080u);

  const int unmapped[] = {0x0004, 0x000C, 0x0034, 0x007C, 0x0098, 0x00AC, 0x00F0, 0x0108,
                          0x0140, 0x1FFC, stream_addr(63, 0x24), stream_addr(0, 0x5C),
                          stream_addr(0, 0x70), 0x4000, 0xFFFC};
  for (unsigned i = 0; i < sizeof(unmapped) / sizeof(unmapped[0]); i++) {
    char what[48];
    snprintf(what, sizeof(what), "PSLVERR of read %04x", unmapped[i]);
    expect(what, mrcm_apb_read(40 + 4 * i, unmapped[i], &data, &mask), 1);
    expect("mask of unmapped read", mask, 0);
    snprintf(what, sizeof(what), "PSLVERR of write %04x", unmapped[i]);
    expect(what, mrcm_apb_write(42 + 4 * i, unmapped[i], 0x12345678, 0xF), 1);
  }
  expect_read(110, 0x0018, 30000, 0xFFFFFFFFu);

  expect("write to ID", mrcm_apb_write(112, 0x0000, 0, 0xF), 0);
  expect_read(114, 0x0000, 0x4D524301u, 0xFFFFFFFFu);
  expect("byte write", mrcm_apb_write(116, 0x0018, -1, 0x1), 0);
  expect_read(118, 0x0018, 0x75FF, 0xFFFFFFFFu);
  expect("masked write", mrcm_apb_write(120, 0x0024, -1, 0xF), 0);
  expect_read(122, 0x0024, 0xFFFFFF, 0xFFFFFFFFu);
  expect("address bits 1:0", mrcm_apb_write(124, 0x0031, 7, 0xF), 0);
  expect_read(126, 0x0032, 7, 0xFFFFFFFFu);
  expect("partial shadow", mrcm_apb_write(128, stream_addr(7, 0x04), 0x3F03FFFF, 0x3), 0);
  expect_read(130, stream_addr(7, 0x04), 0xFFFF, 0xC0FCFFFFu);
  end_case();
}

// BLOCK QP AND LEDGER
static void test_stream_flow(void) {
  int id[8];
  begin_case("stream flow");
  mrcm_init(4, 64);
  write_ok(1, 0x0018, 100);
  write_ok(3, 0x001C, 50);
  configure(3, 5, 1, 80000);
  write_ok(30, stream_addr(3, 0x40), 1);
  configure(4, 32, 2, 1000);
  expect("shadow write while STARTING", mrcm_apb_write(50, stream_addr(3, 0x08), 1, 0xF), 1);
  write_ok(60, stream_addr(4, 0x40), 1);
  write_ok(62, 0x00A4, 0x800);
  configure(5, 64, 3, 80000);
  write_ok(90, stream_addr(5, 0x40), 1);

  expect_read(100, stream_addr(3, 0x44), 1, 0x0000FFFFu);
  expect_read(142, stream_addr(3, 0x44), 2, 0xFFFFFFFFu);
  expect_read(144, stream_addr(3, 0x50), 30000, 0xFFFFFFFFu);

  // QP 29 from B = 119 at frame_qp 30
  id[0] = request(150, 1, 3, 0, 0, 400, 1600, 128, 29, STATUS_OK);
  mrcm_response(1, id[0], 0x005);
  id[1] = request(160, 1, 3, 0, 1, 400, 1600, 128, 29, STATUS_OK);
  mrcm_response(1, id[1], 0x006);
  mrcm_feedback(170, 1, 0x005, 3, 0, 0, 200);
  id[2] = request(180, 1, 3, 0, 2, 400, 1600, 128, 29, STATUS_OK);
  mrcm_response(1, id[2], 0x007);
  write_ok(185, 0x0020, 400);
  id[3] = request(190, 1, 3, 0, 3, 0xFFFF, 1600, 128, 29, STATUS_CLAMPED);
  mrcm_response(1, id[3], 0x208);
  write_ok(195, 0x0020, 0xFFFF);
  id[4] = request(200, 1, 3, 0, 4, 3200, 12800, 0, 28, STATUS_OK);
  mrcm_response(1, id[4], 0x009);
  expect("allocation of request 4", model.requests[id[4]].alloc, 476);
  expect("twin QP of request 0", mrcm_twin_qp(id[0]), 29);

  // buffer clamp to frame_qp + 3 and the xi2 limit to qp_max, then frame_qp + 2
  id[5] = request(205, 2, 4, 0, 0, 400, 1600, 128, 33, STATUS_OK);
  mrcm_response(2, id[5], 0x001);
  request(207, 3, 5, 0, 0, 400, 1600, 128, 32, STATUS_OK);

  expect_read(215, stream_addr(3, 0x60), 952, 0xFFFFFFFFu);
  expect_read(217, stream_addr(3, 0x64), 200, 0xFFFFFFFFu);
  expect_read(219, stream_addr(3, 0x68), 4, 0xFFFFFFFFu);
  expect_read(221, stream_addr(3, 0x6C), 833, 0xFFFFFFFFu);
  expect_read(223, stream_addr(3, 0x50), 30200, 0xFFFFFFFFu);
  expect_read(225, stream_addr(3, 0x54), 0x001, 0xFFFFFFFFu);


  // gating
  request(230, 0, 3, 0, 5, 400, 1600, 128, 32, STATUS_PORT);
  request(232, 1, 3, 1, 5, 400, 1600, 128, 32, STATUS_FRAME);
  request(234, 1, 10, 0, 0, 400, 1600, 128, 32, STATUS_INACTIVE);
  write_ok(238, stream_addr(10, 0x54), 0x002);
  expect_read(250, stream_addr(3, 0x54), 0x00D, 0xFFFFFFFFu);
  expect_read(252, stream_addr(10, 0x54), 0, 0xFFFFFFFDu);
  write_ok(254, stream_addr(3, 0x54), 0x001);
  expect_read(264, stream_addr(3, 0x54), 0x00C, 0xFFFFFFFFu);

  // interrupt
  expect("irq before enable", mrcm_irq(265), 0);
  write_ok(266, stream_addr(3, 0x58), 0x004);
  expect("irq while settling", mrcm_irq(268), MRCM_UNKNOWN);
  expect("irq after enable", mrcm_irq(280), 1);
  expect_read(282, 0x0010, 0x8, 0xFFFFFFFFu);
  expect_read(284, 0x0014, 0, 0xFFFFFFFFu);

  // frame end, timeout and history
  frame_end(300, 1ull << 3);
  frame_end(310, 1ull << 3);
  mrcm_feedback(349, 1, 0x006, 3, 0, 1, 300);
  mrcm_feedback(350, 1, 0x007, 3, 0, 2, 300);
  mrcm_feedback(360, 1, 0x123, 3, 0, 2, 300);
  expect_read(370, stream_addr(3, 0x50), 18500, 0xFFFFFFFFu);
  expect_read(372, stream_addr(3, 0x6C), 0, 0xFFFFFFFFu);
  expect_read(374, stream_addr(3, 0x44), 0x00010002, 0xFFFFFFFFu);
  expect_read(376, stream_addr(3, 0x60), 0, 0xFFFFFFFFu);
  expect_read(378, stream_addr(3, 0x54), 0x13C, 0xFFFFFFFFu);
  {
    const level_state* lv = &model.streams[3].levels[0];
    const history_entry* h = &lv->history[0];
    expect("history entries", lv->history_count, 1);
    expect("history bits", h->bits_avg, 3884);
    expect("history qp", h->qp_avg, 460);
    expect("history mad", h->mad_avg, 960);
    expect("history vod", h->vod_avg, 3840);
    expect("cprev of level 0", (long long)lv->cprev, 1054);
    expect("record 2 frame_qp", find_record(&model.streams[3], 2)->frame_qp, 33);
  }

  // frame 1 is level 1 with frame_qp 32
  id[6] = request(380, 1, 3, 1, 0, 400, 1600, 128, 30, STATUS_OK);
  mrcm_response(1, id[6], 0x010);
  frame_end(400, 1ull << 3);
  frame_end(500, 1ull << 3);
  expect_read(520, stream_addr(3, 0x50), 0, 0xFFFFFFFFu);
  expect_read(522, stream_addr(3, 0x54), 0x1BC, 0xFFFFFFFFu);

  // overflow
  mrcm_feedback(530, 2, 0x001, 4, 0, 0, 80000);
  expect_read(540, stream_addr(4, 0x50), 110000, 0xFFFFFFFFu);
  expect_read(542, stream_addr(4, 0x54), 0x040, 0xFFFFFFFFu);

  // commit blocks shadow writes
  write_ok(560, stream_addr(4, 0x40), 5);
  expect("shadow write with commit pending", mrcm_apb_write(570, stream_addr(4, 0x08), 1, 0xF), 1);
  expect_read(580, stream_addr(4, 0x40), 5, 0xFFFFFFFFu);

  // flush and restart at a new rate
  write_ok(600, stream_addr(3, 0x40), 3);
  request(605, 1, 3, 3, 0, 400, 1600, 128, 32, STATUS_INACTIVE);
  expect_read(640, stream_addr(3, 0x44), 0x13, 0x0000FFFFu);
  write_ok(650, stream_addr(3, 0x08), 24000);
  expect("shadow write while restarting", mrcm_apb_write(720, stream_addr(3, 0x08), 1, 0xF), 1);
  expect_read(750, stream_addr(3, 0x44), 0x11, 0x0000FFFFu);
  expect_read(820, stream_addr(3, 0x44), 0x12, 0xFFFFFFFFu);
  request(830, 1, 3, 0, 0, 400, 1600, 128, 17, STATUS_OK);
  mrcm_feedback(840, 1, 0x010, 3, 1, 0, 5000);
  expect_read(850, stream_addr(3, 0x50), 30000, 0xFFFFFFFFu);
  expect_read(852, stream_addr(3, 0x6C), 239, 0xFFFFFFFFu);
  expect("protocol faults", mrcm_protocol_faults(), 0);
  if (case_failures) mrcm_dump_stream(3);
  end_case();
}

// ORDERING INSIDE ONE CYCLE
static void test_same_cycle(void) {
  int id, qp, status;
  begin_case("same cycle");
  mrcm_init(4, 64);
  write_ok(1, 0x0018, 100);
  write_ok(3, 0x001C, 50);
  configure(0, 5, 0, 80000);
  write_ok(30, stream_addr(0, 0x40), 1);
  // frame end and request of one cycle: the request is in frame 1
  frame_end(140, 1);
  request(140, 0, 0, 1, 0, 400, 1600, 128, 30, STATUS_OK);
  // request and flush in one cycle: the request sees ACTIVE
  id = mrcm_request(160, 0, 0, 1, 1, 400, 1600, 128, &qp, &status);
  expect("status of request with flush", status, STATUS_OK);
  write_ok(160, stream_addr(0, 0x40), 0);
  request(161, 0, 0, 1, 2, 400, 1600, 128, 32, STATUS_INACTIVE);
  mrcm_response(0, id, 0x001);
  // W1C in the cycle of the event keeps the bit
  write_ok(161, stream_addr(0, 0x54), 0x002);
  expect_read(180, stream_addr(0, 0x54), 0x002, 0xFFFFFFFFu);
  expect("protocol faults", mrcm_protocol_faults(), 0);
  end_case();
}

// LEDGER INVARIANT UNDER RANDOM TRAFFIC
// The in-flight total must equal the allocations of the live, counting entries.
static int64_t live_allocations(int stream) {
  stream_state* s = &model.streams[stream];
  int64_t sum = 0;
  for (int port = 0; port < MAX_PORTS; port++) {
    for (int index = 0; index < TAG_SLOTS; index++) {
      int id = model.live[port][index];
      if (id < 0) continue;
      const request_entry* e = &model.requests[id];
      if (e->stream == stream && e->served && e->generation == s->generation &&
          find_frame(s, e->frame_count))
        sum += e->alloc;
    }
  }
  return sum;
}

static void test_ledger_invariant(void) {
  int pending[MAX_PORTS][TAG_SLOTS];
  int pending_count[MAX_PORTS] = {0, 0, 0, 0};
  int next_tag[MAX_PORTS] = {0, 0, 0, 0};
  int frame[MAX_STREAMS], next_block[MAX_STREAMS];
  long long cycle = 1, last_fe = 0;
  uint32_t seed = 12345;
  begin_case("ledger invariant");
  mrcm_init(4, 64);
  write_ok(cycle++, 0x0018, 2000);
  write_ok(cycle++, 0x001C, 1000);
  for (int s = 0; s < MAX_STREAMS; s++) {
    uint32_t words[SHADOW_WORDS] = {(uint32_t)(s & 3) | ((uint32_t)(s % 5) << 4) | 0x022D0500u,
                                    0x01000000u | (uint32_t)(50 + s), 8000u + 100u * s, 200000,
                                    50000, 150000, 10000, 0, 0};
    for (int i = 0; i < SHADOW_WORDS; i++) write_ok(cycle++, stream_addr(s, 4 * i), words[i]);
    write_ok(cycle++, stream_addr(s, 0x40), 1);
    frame[s] = next_block[s] = 0;
  }
  for (cycle = 5000; cycle < 120000; cycle++) {
    int port = (int)(cycle % 4);
    seed = seed * 1103515245u + 12345u;
    if (cycle - last_fe >= 2100) {
      frame_end(cycle, ~0ull);
      for (int s = 0; s < MAX_STREAMS; s++) {
        frame[s]++;
        next_block[s] = 0;
      }
      last_fe = cycle;
    }
    if (cycle % 3 == 0 && pending_count[port] < 300) {
      int stream = port + 4 * (int)((seed >> 8) % 16);
      int qp, status, tag;
      int id = mrcm_request(cycle, port, stream, frame[stream] & 0xFFFF, next_block[stream]++,
                            (int)((seed >> 4) & 0xFFFF), (int)(seed & 0xFFFFFF),
                            (int)((seed >> 20) & 0xFF), &qp, &status);
      do tag = next_tag[port]++ & (TAG_SLOTS - 1); while (model.live[port][tag] >= 0);
      mrcm_response(port, id, tag);
      pending[port][pending_count[port]++] = id;
    }
    if (cycle % 5 == 0 && pending_count[port] > 0) {
      int k = (int)((seed >> 3) % (uint32_t)pending_count[port]);
      const request_entry* e = &model.requests[pending[port][k]];
      pending[port][k] = pending[port][--pending_count[port]];
      mrcm_feedback(cycle, port, e->tag, e->stream, e->frame, e->block,
                    (int)(e->alloc + (seed >> 24) % 64));
    }
    if (cycle % 1000 == 0) {
      for (int s = 0; s < MAX_STREAMS; s++) {
        char what[64];
        snprintf(what, sizeof(what), "in-flight total of stream %d at %lld", s, cycle);
        expect(what, model.streams[s].inflight, live_allocations(s));
      }
    }
  }
  expect("protocol faults", mrcm_protocol_faults(), 0);
  end_case();
}

// REAL-VALUED TWIN
static void put_history(level_state* lv, uint32_t bits_avg, uint32_t qp_avg, uint32_t mad_avg,
                        uint32_t vod_avg) {
  history_entry* h = &lv->history[lv->history_next];
  h->bits_avg = bits_avg;
  h->qp_avg = qp_avg;
  h->mad_avg = mad_avg;
  h->vod_avg = vod_avg;
  lv->history_next = (lv->history_next + 1) % HISTORY_DEPTH;
  if (lv->history_count < HISTORY_DEPTH) lv->history_count++;
}

static void test_twin(void) {
  level_state lv;
  twin_inputs in;
  begin_case("twin");

  // Q = 2, 4, 8 and 16 with MAD 16, VOD 64, sigma 2, xi1 64 and xi2 8 give
  // 8 + 64 * sqrt(20 / Q) bits, stored to 1/16 bit. With one MAD and VOD only
  // xi1 * sqrt(8 sigma + 4) is defined, so the fit keeps sigma at 1 and finds
  // xi1 = 64 * sqrt(20 / 12) = 82.62.
  memset(&lv, 0, sizeof(lv));
  lv.twin_sigma = 1.0;
  lv.twin_xi1 = 1.0;
  lv.twin_xi2 = 0.0;
  for (int i = 0; i < 4; i++) {
    double q = pow(2.0, i + 1);
    uint32_t bits = (uint32_t)floor(16.0 * (8.0 + 64.0 * sqrt(20.0 / q)) + 0.5);
    put_history(&lv, bits, (uint32_t)(16 * (10 + 6 * i)), 256, 1024);
  }
  twin_fit(&lv);
  expect("twin xi1 times 10", (long long)floor(lv.twin_xi1 * 10 + 0.5), 826);
  expect("twin sigma times 1000", (long long)floor(lv.twin_sigma * 1000 + 0.5), 1000);
  expect("twin xi2 times 10", (long long)floor(lv.twin_xi2 * 10 + 0.5), 80);

  // Identical entries leave the parameters as they were.
  memset(&lv, 0, sizeof(lv));
  lv.twin_sigma = 1.5;
  lv.twin_xi1 = 100.0;
  lv.twin_xi2 = 3.0;
  for (int i = 0; i < 5; i++) put_history(&lv, 1600, 480, 256, 1024);
  twin_fit(&lv);
  expect("twin sigma kept", (long long)(lv.twin_sigma * 1000), 1500);
  expect("twin xi1 kept", (long long)(lv.twin_xi1 * 1000), 100000);

  // One block of a fresh frame: NM = 2 * 4 + 2 = 10, B = 9600 / 96 = 100,
  // Q = 10 * 64^2 / (100 - 8)^2 = 4.839, QP = round(6 * 2.275 + 4) = 18,
  // then clamped up to frame_qp - 2 = 28.
  memset(&in, 0, sizeof(in));
  in.target = 9600;
  in.sigma = 2.0;
  in.xi1 = 64.0;
  in.xi2 = 8.0;
  in.blocks = 96;
  in.block_cap = 4;
  in.mad = 64;
  in.vod = 256;
  in.frame_qp = 30;
  in.qp_max = 51;
  in.buf_high = 1e9;
  in.buf_low = -1e9;
  expect("twin QP", twin_qp(&in), 28);
  in.frame_qp = 18;
  expect("twin QP unclamped", twin_qp(&in), 18);
  in.xi2 = 100;
  expect("twin QP at xi2", twin_qp(&in), 20);
  end_case();
}

int main(void) {
  test_tables();
  test_ratio();
  test_register_map();
  test_stream_flow();
  test_same_cycle();
  test_ledger_invariant();
  test_twin();
  printf("%d passed, %d failed\n", cases_passed, cases_failed);
  return cases_failed ? 1 : 0;
}
