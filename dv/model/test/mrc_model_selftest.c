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
  expect_read(8, 0x001C, 13000, 0xFFFFFFFFu);
  expect_read(10, 0x0024, 0xFFFFFF, 0xFFFFFFFFu);
  expect_read(12, 0x002C, 4, 0xFFFFFFFFu);
  expect_read(14, 0x0030, 32, 0xFFFFFFFFu);
  expect_read(15, 0x0034, 0x00084810u, 0xFFFFFFFFu);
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

  const int unmapped[] = {0x0004, 0x000C, 0x0038, 0x007C, 0x0098, 0x00AC, 0x00F0, 0x0108,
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
  expect("loop limits write", mrcm_apb_write(123, 0x0034, -1, 0xF), 0);
  expect_read(123, 0x0034, 0x000FFF3Fu, 0xFFFFFFFFu);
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

  // buffer clamp to frame_qp + 3, and a frame target of 1920 per block at
  // xi2 = 2048 (s19.4), which puts frame_qp and the block at qp_max
  id[5] = request(205, 2, 4, 0, 0, 400, 1600, 128, 33, STATUS_OK);
  mrcm_response(2, id[5], 0x001);
  request(207, 3, 5, 0, 0, 400, 1600, 128, 45, STATUS_OK);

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

// LEDGER ENTRY AGE
static int status_of(long long cycle, int port, int stream, int frame, int block,
                     int want_status) {
  int qp, status;
  char what[64];
  int id = mrcm_request(cycle, port, stream, frame, block, 400, 1600, 128, &qp, &status);
  snprintf(what, sizeof(what), "status of request at %lld", cycle);
  expect(what, status, want_status);
  return id;
}

// Gated requests of the DISABLED stream 20, one a cycle from the given cycle,
// until the port has accepted the given number of requests. Returns the cycle
// after the last one.
static long long fill_port(long long cycle, int port, long long accepted) {
  while (model.port_requests[port] < accepted) status_of(cycle++, port, 20, 0, 0, STATUS_INACTIVE);
  return cycle;
}

static void test_entry_age(void) {
  int id[9];
  long long c;
  const stream_state* s = &model.streams[2];
  begin_case("entry age");
  mrcm_init(4, 64);
  write_ok(1, 0x0018, 100);
  write_ok(3, 0x001C, 50);
  configure(2, 5, 2, 80000);
  write_ok(30, stream_addr(2, 0x40), 1);

  // port numbers 31 (last of group 0), 32 and 40 (group 1), gated 64 (group
  // 2), gated 96 and 97 (group 3)
  c = fill_port(200, 2, 31);
  id[0] = status_of(c++, 2, 2, 0, 0, STATUS_OK);
  id[1] = status_of(c++, 2, 2, 0, 1, STATUS_OK);
  c = fill_port(c, 2, 40);
  id[2] = status_of(c++, 2, 2, 0, 2, STATUS_OK);
  c = fill_port(c, 2, 64);
  id[3] = status_of(c++, 2, 2, 1, 3, STATUS_FRAME);
  c = fill_port(c, 2, 96);
  id[4] = status_of(c++, 2, 2, 1, 4, STATUS_FRAME);
  id[5] = status_of(c++, 2, 2, 0, 5, STATUS_OK);
  for (int i = 0; i < 6; i++) mrcm_response(2, id[i], 1 + i);
  expect("port number of the first entry", model.requests[id[0]].port_number, 31);
  expect("death of the last request of a group", model.requests[id[0]].death_number, 320);
  expect("death of the first request of a group", model.requests[id[1]].death_number, 352);
  expect("death of a gated request", model.requests[id[3]].death_number, 384);
  write_ok(c + 10, stream_addr(2, 0x54), 0x3FF);
  expect_read(c + 30, stream_addr(2, 0x54), 0, 0xFFFFFFFFu);

  // a long idle port ages nothing, and the feedback in the cycle before the
  // death counts
  c = fill_port(c + 100000, 2, 320);
  mrcm_feedback(c, 2, 0x001, 2, 0, 0, 100);
  c = fill_port(c + 1, 2, 321);
  expect("committed bits after the feedback before the death",
         find_frame(&model.streams[2], 0)->committed, 100);
  expect_read(c + 10, stream_addr(2, 0x50), 30100, 0xFFFFFFFFu);
  expect_read(c + 12, stream_addr(2, 0x54), 0, 0xFFFFFFFFu);

  // feedback in the cycle of the death, after the request that ends the life,
  // and one cycle later, is unknown and changes no counter
  c = fill_port(c + 20, 2, 352);
  {
    int64_t inflight = s->inflight, fullness = s->fullness;
    uint32_t outstanding = find_frame(&model.streams[2], 0)->outstanding;
    status_of(c, 2, 20, 0, 0, STATUS_INACTIVE);
    mrcm_feedback(c, 2, 0x002, 2, 0, 1, 100);
    mrcm_feedback(c + 1, 2, 0x003, 2, 0, 2, 100);
    expect("in-flight total after feedback at the death", s->inflight, inflight);
    expect("fullness after feedback at the death", s->fullness, fullness);
    expect("outstanding blocks after feedback at the death",
           find_frame(&model.streams[2], 0)->outstanding, outstanding);
    expect("committed bits after feedback at the death",
           find_frame(&model.streams[2], 0)->committed, 100);
  }
  expect_read(c + 12, stream_addr(2, 0x54), 0x010, 0xFFFFFFFFu);
  write_ok(c + 20, stream_addr(2, 0x54), 0x3FF);

  // a gated entry dies as a served one does
  c = fill_port(c + 40, 2, 384);
  status_of(c, 2, 20, 0, 0, STATUS_INACTIVE);
  mrcm_feedback(c, 2, 0x004, 2, 1, 3, 100);
  expect_read(c + 12, stream_addr(2, 0x54), 0x010, 0xFFFFFFFFu);
  write_ok(c + 20, stream_addr(2, 0x54), 0x3FF);

  // a gated entry retires one cycle before its death without an error, and
  // the served entry of the same group is unknown in the cycle of the death
  c = fill_port(c + 40, 2, 416);
  mrcm_feedback(c, 2, 0x005, 2, 1, 4, 100);
  expect("gated entry retired", model.requests[id[4]].retired, 1);
  expect("error bits after the gated entry's feedback", s->errors, 0);
  status_of(c + 1, 2, 20, 0, 0, STATUS_INACTIVE);
  mrcm_feedback(c + 1, 2, 0x006, 2, 0, 5, 100);
  expect_read(c + 12, stream_addr(2, 0x54), 0x010, 0xFFFFFFFFu);
  write_ok(c + 20, stream_addr(2, 0x54), 0x3FF);

  // the index of a dead entry is taken again, and only the new owner's
  // feedback matches
  c += 40;
  id[6] = status_of(c, 2, 2, 0, 7, STATUS_OK);
  mrcm_response(2, id[6], 0x203);
  mrcm_feedback(c + 10, 2, 0x003, 2, 0, 2, 100);
  expect_read(c + 30, stream_addr(2, 0x54), 0x010, 0xFFFFFFFFu);
  write_ok(c + 40, stream_addr(2, 0x54), 0x3FF);
  mrcm_feedback(c + 50, 2, 0x203, 2, 0, 7, 100);
  expect("committed bits after the new owner's feedback",
         find_frame(&model.streams[2], 0)->committed, 200);
  expect_read(c + 60, stream_addr(2, 0x54), 0, 0xFFFFFFFFu);

  // repeats of the dead blocks 1 and 2 take their indices again, the first at
  // another reuse count and the second at the dead entry's own, where the
  // late feedback is taken as the repeat's
  id[7] = status_of(c + 62, 2, 2, 0, 1, STATUS_OK);
  mrcm_response(2, id[7], 0x402);
  mrcm_feedback(c + 64, 2, 0x002, 2, 0, 1, 100);
  expect_read(c + 74, stream_addr(2, 0x54), 0x010, 0xFFFFFFFFu);
  write_ok(c + 76, stream_addr(2, 0x54), 0x3FF);
  mrcm_feedback(c + 78, 2, 0x402, 2, 0, 1, 100);
  id[8] = status_of(c + 80, 2, 2, 0, 2, STATUS_OK);
  mrcm_response(2, id[8], 0x003);
  mrcm_feedback(c + 82, 2, 0x003, 2, 0, 2, 100);
  expect("repeat retired by the late feedback", model.requests[id[8]].retired, 1);
  expect("committed bits after the late feedback of the same reuse count",
         find_frame(&model.streams[2], 0)->committed, 400);
  expect_read(c + 92, stream_addr(2, 0x54), 0, 0xFFFFFFFFu);

  // the three dead blocks leave the frame through its timeout
  expect("outstanding blocks before the frame end", find_frame(&model.streams[2], 0)->outstanding,
         3);
  frame_end(c + 100, 1ull << 2);
  expect_read(c + 140, stream_addr(2, 0x54), 0x000, 0xFFFFFFFFu);
  expect_read(c + 160, stream_addr(2, 0x54), 0x100, 0xFFFFFFFFu);
  expect_read(c + 162, stream_addr(2, 0x6C), 0, 0xFFFFFFFFu);
  expect("protocol faults", mrcm_protocol_faults(), 0);
  if (case_failures) mrcm_dump_stream(2);
  end_case();
}

// FLUSH
// A flush makes every entry of the stream stale from the cycle it takes
// effect, and ends the timers of its frames.
static void test_flush_rules(void) {
  int id[4];
  long long c;
  const stream_state* s = &model.streams[1];
  begin_case("flush rules");
  mrcm_init(4, 64);
  write_ok(1, 0x0018, 100);
  write_ok(3, 0x001C, 50);
  configure(1, 5, 1, 80000);
  write_ok(30, stream_addr(1, 0x40), 1);

  // a request in the cycle of the flush write sees ACTIVE, feedback in the
  // cycle the flush takes effect counts nothing
  id[0] = status_of(200, 1, 1, 0, 0, STATUS_OK);
  mrcm_response(1, id[0], 0x001);
  id[1] = status_of(299, 1, 1, 0, 1, STATUS_OK);
  write_ok(299, stream_addr(1, 0x40), 3);
  mrcm_response(1, id[1], 0x002);
  mrcm_feedback(300, 1, 0x001, 1, 0, 0, 100);
  expect("request 0 retired", model.requests[id[0]].retired, 1);
  expect("fullness after feedback as the flush takes effect", s->fullness, 30000);
  status_of(499, 1, 1, 0, 2, STATUS_INACTIVE);
  id[2] = status_of(500, 1, 1, 0, 2, STATUS_OK);
  mrcm_response(1, id[2], 0x003);
  expect_read(520, stream_addr(1, 0x50), 30000, 0xFFFFFFFFu);
  expect_read(522, stream_addr(1, 0x6C), (uint32_t)model.requests[id[2]].alloc, 0xFFFFFFFFu);
  write_ok(524, stream_addr(1, 0x54), 0x3FF);

  // the request accepted in the write cycle is stale, then retired
  mrcm_feedback(530, 1, 0x002, 1, 0, 1, 100);
  expect_read(540, stream_addr(1, 0x54), 0, 0xFFFFFFFFu);
  expect_read(542, stream_addr(1, 0x50), 30000, 0xFFFFFFFFu);
  mrcm_feedback(550, 1, 0x002, 1, 0, 1, 100);
  expect_read(560, stream_addr(1, 0x54), 0x010, 0xFFFFFFFFu);
  write_ok(562, stream_addr(1, 0x54), 0x3FF);

  // a flush taking effect in the cycle of a timeout wins
  frame_end(600, 1ull << 1);
  write_ok(649, stream_addr(1, 0x40), 3);
  expect_read(680, stream_addr(1, 0x54), 0, 0xFFFFFFFFu);
  expect_read(690, stream_addr(1, 0x44), 0x23, 0x0000FFFFu);

  // a timeout one cycle before the flush takes effect sets its error
  id[3] = status_of(850, 1, 1, 0, 3, STATUS_OK);
  mrcm_response(1, id[3], 0x004);
  frame_end(950, 1ull << 1);
  write_ok(1000, stream_addr(1, 0x40), 3);
  expect_read(1020, stream_addr(1, 0x54), 0x100, 0xFFFFFFFFu);
  write_ok(1030, stream_addr(1, 0x54), 0x3FF);

  // an entry of generation 3 is still stale in generation 11
  id[0] = status_of(1201, 1, 1, 0, 9, STATUS_OK);
  mrcm_response(1, id[0], 0x005);
  c = 1300;
  for (int i = 0; i < 8; i++) {
    write_ok(c, stream_addr(1, 0x40), 3);
    c += 201;
    status_of(c - 1, 1, 1, 0, 10 + i, STATUS_INACTIVE);
    status_of(c, 1, 1, 0, 10 + i, STATUS_OK);
    c += 100;
  }
  expect_read(c, stream_addr(1, 0x44), 0x32, 0xFFFFFFFFu);
  write_ok(c + 2, stream_addr(1, 0x54), 0x3FF);
  mrcm_feedback(c + 20, 1, 0x005, 1, 0, 9, 100);
  expect("generation 3 entry retired", model.requests[id[0]].retired, 1);
  expect_read(c + 40, stream_addr(1, 0x54), 0, 0xFFFFFFFFu);
  expect_read(c + 42, stream_addr(1, 0x50), 30000, 0xFFFFFFFFu);
  expect("protocol faults", mrcm_protocol_faults(), 0);
  if (case_failures) mrcm_dump_stream(1);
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

// MODEL FIT
// Entries are {bits_avg, qp_avg, mad_avg, vod_avg}. The expected values were
// worked through the steps of the specification with a calculator.
static level_state* fit_rows(uint32_t g0, int64_t held, const uint32_t rows[][4], int count) {
  stream_state* s = &model.streams[0];
  level_state* lv = &s->levels[0];
  ledger_frame lf;
  memset(lv, 0, sizeof(*lv));
  memset(&lf, 0, sizeof(lf));
  lv->sigma = g0;
  lv->xi2 = held;
  lv->log2_xi1 = 0x7000;
  for (int i = 0; i < count; i++) put_history(lv, rows[i][0], rows[i][1], rows[i][2], rows[i][3]);
  fit_level(s, lv, &lf, 0);
  return lv;
}

static void fit_case_held(const char* name, uint32_t g0, int64_t held, const uint32_t rows[][4],
                          int count, uint32_t sigma, int64_t xi2, int64_t log2_xi1, uint32_t fits,
                          uint32_t mad_pred, uint32_t vod_pred) {
  const level_state* lv = fit_rows(g0, held, rows, count);
  char what[64];
  snprintf(what, sizeof(what), "%s sigma", name);
  expect(what, lv->sigma, sigma);
  snprintf(what, sizeof(what), "%s xi2", name);
  expect(what, lv->xi2, xi2);
  snprintf(what, sizeof(what), "%s log2_xi1", name);
  expect(what, lv->log2_xi1, log2_xi1);
  snprintf(what, sizeof(what), "%s fits", name);
  expect(what, lv->fits, fits);
  if (mad_pred == ~0u) return;
  snprintf(what, sizeof(what), "%s mad_pred", name);
  expect(what, lv->mad_pred, mad_pred);
  snprintf(what, sizeof(what), "%s vod_pred", name);
  expect(what, lv->vod_pred, vod_pred);
  snprintf(what, sizeof(what), "%s qp_last", name);
  expect(what, lv->qp_last, rows[count - 1][1]);
}

// Sigma, xi2 and the fit count alone, for cases about the bounds.
static void fit_bounds_case(const char* name, uint32_t g0, int64_t held, const uint32_t rows[][4],
                            int count, uint32_t sigma, int64_t xi2, uint32_t fits) {
  const level_state* lv = fit_rows(g0, held, rows, count);
  char what[96];
  snprintf(what, sizeof(what), "%s sigma", name);
  expect(what, lv->sigma, sigma);
  snprintf(what, sizeof(what), "%s xi2", name);
  expect(what, lv->xi2, xi2);
  snprintf(what, sizeof(what), "%s fits", name);
  expect(what, lv->fits, fits);
}

static void fit_case_from(const char* name, uint32_t g0, const uint32_t rows[][4], int count,
                          uint32_t sigma, int64_t xi2, int64_t log2_xi1, uint32_t fits,
                          uint32_t mad_pred, uint32_t vod_pred) {
  fit_case_held(name, g0, 0, rows, count, sigma, xi2, log2_xi1, fits, mad_pred, vod_pred);
}

static void fit_case(const char* name, const uint32_t rows[][4], int count, uint32_t sigma,
                     int64_t xi2, int64_t log2_xi1, uint32_t fits, uint32_t mad_pred,
                     uint32_t vod_pred) {
  fit_case_from(name, 4096, rows, count, sigma, xi2, log2_xi1, fits, mad_pred, vod_pred);
}

static void test_fit(void) {
  begin_case("model fit");
  mrcm_init(4, 64);
  model.regs.loop_ctrl = 0x00084408u;  // fit_spread 4

  // QP 4, 10, 12.5 and 16 give A = 524288, 524288, 306575 and 524288 (the
  // third from e = -2, m = 149, E = 49052). Step 2 with sigma 1.0 has
  // Z = 14189, 12953, 10482, 12953, SZ = 50577 and DET = 29008923, below
  // SZ^2 >> 4, so the history is near-singular. xi2 stays at 0, X = 4300,
  // rratio(4300, 50577) = (2786, 15) and log2_xi1 = 46870 - 61440 + 32768.
  // Sigma is kept. The MAD predictor has NP = 200448, DP = 41472 and
  // K = 10439, so (1680 + 10439) / 3 = 4039. The VOD prediction is -1064 and
  // clamps to 0.
  static const uint32_t fitted[4][4] = {{1600, 64, 256, 1024},
                                         {1100, 160, 256, 4096},
                                         {900, 200, 400, 2500},
                                         {700, 256, 1024, 16384}};
  fit_case("near-singular", fitted, 4, 4096, 0, 18198, 1, 4039, 0);

  // With fit_spread 15 and xi2_share 15 the same history is fitted in full.
  // Step 2 gives x = -810, which the bound lifts to 0, so xi1 comes from
  // X = 4300 alone, and the sigma step with (rq, rs) = rratio(50577, 4300)
  // = (6022, 9) gives g1 = 4587. Step 4 has SZ = 52787, x = -750 lifted to 0
  // again, and rratio(4300, 52787) = (2669, 15).
  model.regs.loop_ctrl = 0x0008FF04u;
  fit_case("xi2 at zero", fitted, 4, 4587, 0, 17938, 1, 4039, 0);
  model.regs.loop_ctrl = 0x00084408u;

  // Identical Q and statistics give DET = 0, and the predictors DP = 0.
  static const uint32_t identical[3][4] = {
      {1600, 160, 256, 1024}, {1400, 160, 256, 1024}, {1700, 160, 256, 1024}};
  fit_case("identical", identical, 3, 4096, 0, 0x7000, 0, 256, 1024);

  static const uint32_t single[1][4] = {{1600, 160, 300, 5000}};
  fit_case("single", single, 1, 4096, 0, 0x7000, 0, 300, 5000);

  // More bits at the larger Q: NUM = -8512800, xi1 would be negative.
  static const uint32_t reversed[2][4] = {{400, 64, 256, 1024}, {1600, 256, 300, 2000}};
  fit_case("non-physical", reversed, 2, 4096, 0, 0x7000, 0, 300, 2000);

  // VOD 0 in every entry gives A = 0 and SD = 0, so g1 = g0. B = 131072, 65536
  // and 262144 give Z = 5793, 4096 and 8192, SZ = 18081, DET = 25412226 and
  // NUM = 8671800, a relative spread above 25%. Step 4 has x = -390, lifted
  // to 0, so X = 5000, rratio(5000, 18081) = (4531, 14) and
  // log2_xi1 = 49745 - 57344 + 32768. At g0 = 0 the sigma bound stores 1024.
  static const uint32_t flat[3][4] = {{1600, 160, 256, 0}, {1000, 256, 256, 0}, {2400, 160, 1024, 0}};
  fit_case_from("sigma at its lower bound", 0, flat, 3, 1024, 0, 25169, 1, 1024, 0);
  fit_case_from("flat at sigma 1.0", 4096, flat, 3, 4096, 0, 25169, 1, 1024, 0);

  // Bits of 100 * sqrt(NM / Q) + 8 at QP 20, 28, 36 and 44 with MAD 16 and
  // VOD 256 (NM = 20): the spread of Z is wide, xi2 = 128 lies within
  // [0, XMAX = 436], and the fit returns sigma 4095, xi2 8.0 and
  // log2_xi1 = LOG2(6404) - 57344 + 32768, xi1 = 100.0.
  static const uint32_t wide[4][4] = {
      {2968, 320, 256, 4096}, {1917, 448, 256, 4096}, {1255, 576, 256, 4096}, {838, 704, 256, 4096}};
  fit_case_held("full fit", 4096, 0, wide, 4, 4095, 128, 27213, 1, ~0u, 0);

  // Bits of 20 * sqrt(NM / Q) + 60 at the same QPs: xi2 would be near 60 bits
  // of a mean of 80, and is bounded at XMAX = (4 * 1283) >> 4 = 320. Step 2
  // refits xi1 through the mean, the sigma step gives 2005, and step 4 ends
  // with X = 3853, rratio(3853, 12725) = (4961, 14).
  static const uint32_t high[4][4] = {
      {1528, 320, 256, 4096}, {1318, 448, 256, 4096}, {1185, 576, 256, 4096}, {1102, 704, 256, 4096}};
  fit_case_held("xi2 at its upper bound", 4096, 0, high, 4, 2005, 320, 25707, 1, ~0u, 0);

  // QP 28, 32, 30 and 34 spread Z by about 13%: near-singular. The held xi2
  // is taken as it is (80), clamped to XMAX = 411 (from 2000) or to 0 (from
  // -50), and xi1 = (SS - 4 * xi2) / SZ with SZ = 15526.
  static const uint32_t narrow[4][4] = {
      {1917, 448, 256, 4096}, {1548, 512, 256, 4096}, {1722, 480, 256, 4096}, {1393, 544, 256, 4096}};
  fit_case_held("held xi2", 4096, 80, narrow, 4, 4096, 80, 27388, 1, ~0u, 0);
  fit_case_held("held xi2 above its bound", 4096, 2000, narrow, 4, 4096, 411, 25986, 1, ~0u, 0);
  fit_case_held("held xi2 below zero", 4096, -50, narrow, 4, 4096, 0, 27695, 1, ~0u, 0);

  model.regs.loop_ctrl = 0x00084810u;

  // QP 30 and 32 alternating: Z is 2^(1/12) apart, a relative spread of
  // 5.8%, so at k = 8 both linear steps are near-singular. The sigma step is
  // skipped, and the clamp still brings g0 = 8.0 to 4.0 and g0 = 0.125 to
  // 0.25. The held xi2 of 0 stays.
  static const uint32_t close[4][4] = {
      {1700, 480, 256, 4096}, {1500, 512, 256, 4096}, {1700, 480, 256, 4096}, {1500, 512, 256, 4096}};
  fit_bounds_case("sigma clamp after a near-singular step", 0x8000, 0, close, 4, 16384, 0, 1);
  fit_bounds_case("sigma raised after a near-singular step", 512, 0, close, 4, 1024, 0, 1);

  // Bits near 2^20 per block with xi2_share 15. VOD 0 gives SD = 0, so sigma
  // stays 1.0. The intercept of the full fit is near 15,000,000 (in .4) and
  // 15/16 of the mean is 14,203,125, both above 2^23 - 1, so XMAX and xi2
  // take the cap of 8,388,607 and xi1 is fitted alone.
  static const uint32_t large[4][4] = {{15300000, 320, 256, 0},
                                       {15200000, 448, 256, 0},
                                       {15100000, 576, 256, 0},
                                       {15000000, 704, 256, 0}};
  model.regs.loop_ctrl = 0x0008F810u;
  fit_bounds_case("XMAX at its cap", 4096, 0, large, 4, 4096, (1 << 23) - 1, 1);
  model.regs.loop_ctrl = 0x00084810u;
  end_case();
}

// BUDGET ALLOCATION
static void hgop_case(uint32_t gop_log2, int64_t period, uint32_t hgop, const int64_t want[]) {
  stream_state* s = &model.streams[1];
  char what[64];
  memset(&s->budget, 0, sizeof(s->budget));
  s->cfg.gop_log2 = gop_log2;
  s->cfg.hgops = 2;
  s->cfg.weights_a = 0x10204080u;
  s->cfg.weights_b = 0x0810u;
  s->budget.period = period;
  alloc_step3_hgop(s, hgop);
  for (int l = 0; l < NUM_LEVELS; l++) {
    snprintf(what, sizeof(what), "G %u P %lld Rem[%d]", 1u << gop_log2, (long long)period, l);
    expect(what, s->budget.remaining[l], want[l]);
    snprintf(what, sizeof(what), "G %u left[%d]", 1u << gop_log2, l);
    expect(what, s->budget.left[l], (int)l <= (int)gop_log2 ? frames_of_level(gop_log2, l) : 0);
  }
}

static int64_t record_target(int stream, int frame) {
  long long target;
  if (!mrcm_frame_target(stream, frame, &target)) return -1;
  return target;
}

static void test_allocation(void) {
  begin_case("budget allocation");
  mrcm_init(4, 64);

  // Weights I 8.0, P 4.0, B1 2.0, B2 1.0, B3 1.0, B4 0.5. W = {128, 32, 32}
  // for G = 4, {128, 32, 32, 64} for G = 8 and {128, 32, 32, 64, 64} for
  // G = 16, each level taking its share of what the lower levels leave.
  static const int64_t g4[NUM_LEVELS] = {2666, 667, 667, 0, 0};
  static const int64_t g4_second[NUM_LEVELS] = {2050, 1025, 1025, 0, 0};
  static const int64_t g8[NUM_LEVELS] = {4000, 1000, 1000, 2000, 0};
  static const int64_t g8_negative[NUM_LEVELS] = {-75, -18, -19, -38, 0};
  static const int64_t g16[NUM_LEVELS] = {6400, 1600, 1600, 3200, 3200};
  hgop_case(2, 8000, 0, g4);
  hgop_case(2, 4100, 1, g4_second);
  hgop_case(3, 16000, 0, g8);
  hgop_case(3, -301, 0, g8_negative);
  hgop_case(4, 32000, 0, g16);

  // Tmid is sdiv(F, N_l): 2666, 667 and 333 at G = 4, 1600 for each of the
  // eight frames of level 4 at G = 16.
  {
    stream_state* s = &model.streams[1];
    static const int64_t g4_even[NUM_LEVELS] = {2666, 667, 333, 0, 0};
    hgop_case(2, 8000, 0, g4);
    for (int l = 0; l < NUM_LEVELS; l++) expect("Tmid at G = 4", s->budget.even[l], g4_even[l]);
    hgop_case(4, 32000, 0, g16);
    expect("Tmid of level 4 at G = 16", s->budget.even[4], 400);
    hgop_case(3, -301, 0, g8_negative);
    expect("Tmid of a negative budget", s->budget.even[0], 0);
  }

  // Step 5 against J - Javg of 1.0, -1.0, 0.5 and the clamp at 2047, with
  // Tmid = 500 and target_spread 8, so targets lie in [250, 750].
  budget_state b;
  memset(&b, 0, sizeof(b));
  b.hgops_begun = 3;
  b.seeded[2] = 1;
  b.remaining[2] = 1000;
  b.left[2] = 2;
  b.javg[2] = -1000;
  b.even[2] = 500;
  expect("target at J / Javg = 2", alloc_step5_target(&b, 2, -744), 666);
  expect("target at J / Javg = 1/2", alloc_step5_target(&b, 2, -1256), 333);
  expect("target at J / Javg = 1.41", alloc_step5_target(&b, 2, -872), 585);
  expect("share at the upper bound", alloc_step5_target(&b, 2, 9000), 750);
  expect("share at the lower bound", alloc_step5_target(&b, 2, -9000), 250);
  b.hgops_begun = 2;
  expect("uniform target in the second HGOP", alloc_step5_target(&b, 2, -744), 500);
  b.hgops_begun = 3;
  b.remaining[2] = -5;
  expect("target of a spent level at the lower bound", alloc_step5_target(&b, 2, -744), 250);
  model.regs.loop_ctrl = 0x00004404u;
  expect("target of a spent level at spread 0", alloc_step5_target(&b, 2, -744), 500);
  b.even[2] = 0;
  expect("target at Tmid 0", alloc_step5_target(&b, 2, 9000), 0);
  model.regs.loop_ctrl = 0x000F4404u;
  b.even[2] = 1001;
  b.remaining[2] = 100000;
  expect("share at spread 15", alloc_step5_target(&b, 2, 9000), 1001 + 938);
  model.regs.loop_ctrl = 0x00084408u;

  // Sensitivity and frame QP: NP = 768, LOG2(768) = 39260, QP 28 gives
  // lq = 16384, so J = ((1700 >> 1) - 28672) >> 4 = -1739. With T = 12000 over
  // N = 100, TB = 1920, LOG2(1920) = 44675, lq = 15446 and QP 27.
  {
    stream_state* s = &model.streams[2];
    level_state* lv = &s->levels[1];
    int64_t numerator;
    memset(lv, 0, sizeof(*lv));
    lv->sigma = 4096;
    lv->log2_xi1 = 0x7000;
    lv->mad_pred = 256;
    lv->vod_pred = 1024;
    lv->qp_last = 448;
    lv->fits = 1;
    lv->history_count = 1;
    s->budget.xoff = 0;
    s->cfg.blocks = 100;
    s->cfg.qp_min = 10;
    s->cfg.qp_max = 45;
    expect("sensitivity", alloc_step4_sensitivity(lv, &numerator), -1739);
    expect("predicted numerator", numerator, 768);
    memset(&s->budget, 0, sizeof(s->budget));
    expect("frame QP from the model", alloc_step8_frame_qp(s, lv, 1, 1, 12000, numerator), 27);
    expect("qprev after a record", s->budget.qp_prev[1], 27);
    expect("qvalid after a record", s->budget.qp_valid[1], 1);
    lv->xi2 = 1920;
    expect("frame QP at xi2", alloc_step8_frame_qp(s, lv, 1, 1, 12000, numerator), 45);
    expect("qprev kept by a forced record", s->budget.qp_prev[1], 27);
    expect("qvalid kept by a forced record", s->budget.qp_valid[1], 1);

    // TB = 1920 just above xi2 = 1919 asks for QP 63, which the step of 8
    // holds at 27 + 8, not at the forced 45.
    lv->xi2 = 1919;
    expect("model QP after a forced record", alloc_step8_frame_qp(s, lv, 1, 1, 12000, numerator), 35);
    lv->xi2 = 0;
    s->budget.qp_valid[1] = 0;
    expect("frame QP with a zero numerator", alloc_step8_frame_qp(s, lv, 1, 1, 12000, 0), 10);

    // Step limit 4 around qprev: the model's 27 from 35 down to 31, from 19
    // up to 23, and from 31 or 23 within reach. Other levels are apart.
    model.regs.loop_ctrl = 0x00084404u;
    s->budget.qp_prev[1] = 35;
    expect("frame QP step down at the limit", alloc_step8_frame_qp(s, lv, 1, 1, 12000, numerator), 31);
    expect("frame QP within the step", alloc_step8_frame_qp(s, lv, 1, 1, 12000, numerator), 27);
    s->budget.qp_prev[1] = 19;
    expect("frame QP step up at the limit", alloc_step8_frame_qp(s, lv, 1, 1, 12000, numerator), 23);
    s->budget.qp_prev[1] = 23;
    expect("frame QP at the step", alloc_step8_frame_qp(s, lv, 1, 1, 12000, numerator), 27);
    s->budget.qp_prev[2] = 50;
    s->budget.qp_valid[2] = 1;
    expect("first frame of level 3", alloc_step8_frame_qp(s, lv, 3, 3, 12000, numerator), 27);
    expect("level 2 untouched", s->budget.qp_prev[2], 50);

    // The stream's limits come after the step: qprev 8 below qp_min 10.
    s->budget.qp_prev[1] = 8;
    s->cfg.qp_min = 15;
    expect("QP limit after the step", alloc_step8_frame_qp(s, lv, 1, 1, 12000, numerator), 15);
    s->cfg.qp_min = 10;
    s->budget.qp_prev[1] = 2;
    expect("step from 2 up to 6, then qp_min", alloc_step8_frame_qp(s, lv, 1, 1, 12000, numerator), 10);

    // qp_step 0 holds the level's QP, and 51 never binds.
    model.regs.loop_ctrl = 0x00084400u;
    s->budget.qp_prev[1] = 40;
    expect("frame QP at step 0", alloc_step8_frame_qp(s, lv, 1, 1, 12000, numerator), 40);
    model.regs.loop_ctrl = 0x00084433u;
    expect("frame QP at step 51", alloc_step8_frame_qp(s, lv, 1, 1, 12000, numerator), 27);
    model.regs.loop_ctrl = 0x00084408u;

    // The xi2 rule ignores the step: qprev 20, target at xi2.
    s->budget.qp_prev[1] = 20;
    lv->xi2 = 1920;
    expect("xi2 rule beyond the step", alloc_step8_frame_qp(s, lv, 1, 1, 12000, numerator), 45);
    lv->xi2 = 0;

    // I frames against I frames, at the reset step of 16: the model's 27
    // from an I frame at 50 gives 34, with the P slot at 27 untouched, and
    // the next P frame is limited against 27, not against the I frame.
    model.regs.loop_ctrl = 0x00084810u;
    s->budget.qp_prev[0] = 27;
    s->budget.qp_valid[0] = 1;
    s->budget.qp_prev[STEP_SLOT_I] = 50;
    s->budget.qp_valid[STEP_SLOT_I] = 1;
    expect("I frame against the previous I", alloc_step8_frame_qp(s, lv, 0, STEP_SLOT_I, 12000, numerator), 34);
    expect("qprev of the I slot", s->budget.qp_prev[STEP_SLOT_I], 34);
    expect("qprev of the P slot kept", s->budget.qp_prev[0], 27);
    s->budget.qp_prev[0] = 5;
    expect("P frame against the previous P", alloc_step8_frame_qp(s, lv, 0, 0, 12000, numerator), 21);
    expect("qprev of the I slot after a P", s->budget.qp_prev[STEP_SLOT_I], 34);

    // An initial-rule record (hist_count 0) leaves the slot: cleared stays
    // cleared, and a set slot keeps its QP.
    lv->history_count = 0;
    s->budget.qp_valid[1] = 0;
    s->budget.qp_prev[1] = 0;
    alloc_step8_frame_qp(s, lv, 1, 1, 12000, numerator);
    expect("qvalid kept by an initial-rule record", s->budget.qp_valid[1], 0);
    s->budget.qp_valid[1] = 1;
    s->budget.qp_prev[1] = 33;
    alloc_step8_frame_qp(s, lv, 1, 1, 12000, numerator);
    expect("qprev kept by an initial-rule record", s->budget.qp_prev[1], 33);
    lv->history_count = 1;
  }

  // Model offset. One entry at QP 4 (Q = 1) with MAD and VOD of 1.0 gives
  // A = B = 65536 and, at sigma 1.0, Z = isqrt(131072 << 8) = 5792. With 200
  // bits per block, LOG2(3200) = 47693 and LOG2(5792) = 51199, so
  // xoff = 47693 - 51199 + 32768 - 28672 = 590, log2(200 / sqrt(2)) - 7 in
  // s.12. The frame QP case above then moves from lq = 15446 to 16626, QP 28.
  {
    stream_state* s = &model.streams[3];
    level_state* lv = &s->levels[0];
    memset(lv, 0, sizeof(*lv));
    memset(&s->budget, 0, sizeof(s->budget));
    lv->sigma = 4096;
    lv->log2_xi1 = 0x7000;
    lv->history[0].bits_avg = 3200;
    lv->history[0].qp_avg = 64;
    lv->history[0].mad_avg = 16;
    lv->history[0].vod_avg = 16;
    lv->history_count = 1;
    lv->history_next = 1;
    alloc_model_offset(s, lv);
    expect("model offset", s->budget.xoff, 590);
    lv->xi2 = 3200;
    alloc_model_offset(s, lv);
    expect("model offset kept when S <= xi2", s->budget.xoff, 590);
    lv->xi2 = 0;
    lv->mad_pred = 256;
    lv->vod_pred = 1024;
    s->cfg.blocks = 100;
    s->cfg.qp_min = 10;
    s->cfg.qp_max = 45;
    s->budget.qp_valid[1] = 0;
    expect("frame QP with the offset", alloc_step8_frame_qp(s, lv, 1, 1, 12000, 768), 28);
    s->budget.xoff = -4 * 4096;
    lv->log2_xi1 = -(1 << 19) + 100;
    expect("offset slope at its clamp", offset_log2_xi1(&s->budget, lv), -(1 << 19));
  }

  // A stream of G = 4, two HGOPs per period, 1,000 bits per frame and N = 10
  // sends one block per frame and returns the bits below. Record 0 gets level
  // 0's 2666 of H = 4000, and job 0 gives back D = 666 to P and Rem[0]. Record
  // 4 opens the second HGOP with H = P = 4366 and the P weight, so Rem is
  // {2183, 1091, 1092}. Record 8 opens a period with P = -66 + 8000 and
  // H = 3967, and levels 0 and 1 take all of their budget from there. Level
  // 2's xi2 of 532 puts record 2 (TB = 532) at qp_max 45. Record 3 (TB = 534)
  // takes the initial-QP rule, 35 + 3, unlimited because neither record
  // writes the step state of level 2. Record 8 begins a period and writes
  // the I slot, and level 0's own slot keeps the QP of record 4. Every
  // target lies within Tmid +- Tmid / 2 of its level.
  {
    static const int bits[8] = {2000, 1000, 300, 400, 2183, 1091, 546, 546};
    static const int64_t targets[10] = {2666, 667, 333, 334, 2183, 1091, 546, 546, 2644, 661};
    uint32_t words[SHADOW_WORDS] = {0x022D0A22u, 0x0200000Au, 1000, 1000000, 0, 0x7FFFFFFF, 0,
                                    0x10204080u, 0x0810u};
    long long cycle = 1;
    int qp, status, p_frame_qp = -1;
    write_ok(cycle++, 0x0018, 100);
    write_ok(cycle++, 0x001C, 50);
    write_ok(cycle++, 0x00A4 + 32, 532);
    for (int i = 0; i < SHADOW_WORDS; i++) write_ok(cycle++, stream_addr(6, 4 * i), words[i]);
    write_ok(cycle++, stream_addr(6, 0x40), 1);
    cycle = 200;
    for (int f = 0; f < 8; f++) {
      char what[48];
      snprintf(what, sizeof(what), "target of frame %d", f);
      expect(what, record_target(6, f), targets[f]);
      if (f == 2 || f == 3) {
        snprintf(what, sizeof(what), "frame QP of frame %d", f);
        expect(what, find_record(&model.streams[6], (uint64_t)f)->frame_qp, f == 2 ? 45 : 38);
        expect("level 2 slot after forced and initial records", model.streams[6].budget.qp_valid[2], 0);
      }
      if (f == 5) p_frame_qp = (int)find_record(&model.streams[6], 4)->frame_qp;
      int id = mrcm_request(cycle, 2, 6, f, 0, 256, 1024, 0, &qp, &status);
      mrcm_response(2, id, 0x040 + f);
      mrcm_feedback(cycle + 10, 2, 0x040 + f, 6, f, 0, bits[f]);
      frame_end(cycle + 20, 1ull << 6);
      cycle += 200;
    }
    expect("target of frame 8", record_target(6, 8), targets[8]);
    expect("target of frame 9", record_target(6, 9), targets[9]);
    expect("I slot written by record 8", model.streams[6].budget.qp_valid[STEP_SLOT_I], 1);
    expect("I slot holds record 8", model.streams[6].budget.qp_prev[STEP_SLOT_I],
           find_record(&model.streams[6], 8)->frame_qp);
    expect("P slot holds record 4", model.streams[6].budget.qp_prev[0], p_frame_qp);
    expect("protocol faults", mrcm_protocol_faults(), 0);
  }
  end_case();
}

// COMMIT GROUPS
// G = 4 and two HGOPs per period. A commit written during frame 5 is carried
// by frame end 5, both groups apply at record 8 (job 6), and CTRL.commit
// clears with job 7.
static void test_commit(void) {
  begin_case("commit");
  mrcm_init(4, 64);
  uint32_t words[SHADOW_WORDS] = {0x022D0A21u, 0x0200000Au, 1000, 1000000, 0, 0x7FFFFFFF, 0,
                                  0x10204080u, 0x0810u};
  long long cycle = 1;
  write_ok(cycle++, 0x0018, 100);
  write_ok(cycle++, 0x001C, 50);
  for (int i = 0; i < SHADOW_WORDS; i++) write_ok(cycle++, stream_addr(7, 4 * i), words[i]);
  write_ok(cycle++, stream_addr(7, 0x40), 1);

  for (int f = 0; f < 9; f++) {
    long long end = 220 + 200 * f;
    if (f == 5) {
      write_ok(end - 100, stream_addr(7, 0x00), 0x02280A21u);
      write_ok(end - 98, stream_addr(7, 0x04), 0x02000014u);
      write_ok(end - 96, stream_addr(7, 0x40), 5);
      expect_read(end - 80, stream_addr(7, 0x40), 5, 0xFFFFFFFFu);
      expect("shadow write while pending", mrcm_apb_write(end - 70, stream_addr(7, 0x08), 9, 0xF),
             1);
    }
    if (f == 7) {
      expect_read(end - 100, stream_addr(7, 0x40), 5, 0xFFFFFFFFu);
      expect("shadow write before job 7", mrcm_apb_write(end - 90, stream_addr(7, 0x08), 9, 0xF),
             1);
    }
    if (f == 8) {
      expect_read(end - 190, stream_addr(7, 0x40), 1, ~4u);
      expect_read(end - 90, stream_addr(7, 0x40), 1, 0xFFFFFFFFu);
      expect("shadow write after job 7", mrcm_apb_write(end - 80, stream_addr(7, 0x08), 9, 0xF),
             0);
    }
    frame_end(end, 1ull << 7);
  }

  const frame_record* before = find_record(&model.streams[7], 7);
  const frame_record* after = find_record(&model.streams[7], 8);
  expect("record 7 qp_max", before ? before->qp_max : 0, 45);
  expect("record 7 N", before ? before->blocks : 0, 10);
  expect("record 8 qp_max", after ? after->qp_max : 0, 40);
  expect("record 8 N", after ? after->blocks : 0, 20);
  expect("protocol faults", mrcm_protocol_faults(), 0);
  end_case();
}

// GUARD WAITS
// Each wait takes the GUARD_CYCLES value in force in its first cycle, and 0
// acts as 1.
static void expect_frame(const char* what, int stream, uint64_t frame) {
  expect(what, (long long)model.streams[stream].frame, (long long)frame);
}

static void test_guard_waits(void) {
  const stream_state* s = &model.streams[0];
  begin_case("guard waits");
  mrcm_init(4, 64);
  write_ok(1, 0x0018, 100);
  write_ok(3, 0x001C, 50);
  configure(0, 5, 0, 80000);
  configure(1, 22, 1, 80000);

  // STARTING under 100 raised to 500, and under 500 lowered to 50
  write_ok(40, stream_addr(0, 0x40), 1);
  write_ok(42, 0x0018, 500);
  write_ok(44, stream_addr(1, 0x40), 1);
  write_ok(46, 0x0018, 50);
  status_of(140, 0, 0, 0, 0, STATUS_INACTIVE);
  status_of(141, 0, 0, 0, 0, STATUS_OK);
  status_of(544, 1, 1, 0, 0, STATUS_INACTIVE);
  status_of(545, 1, 1, 0, 0, STATUS_OK);

  // frame-end spacing taken under 500 and lowered to 50, then under 50 and
  // lowered to 0, then under 0
  write_ok(590, 0x0018, 500);
  frame_end(600, 1);
  write_ok(610, 0x0018, 50);
  frame_end(1099, 1);
  expect_frame("frame after the frame end at 1099", 0, 1);
  expect("FE_IGNORED at 1099", s->error_set_cycle[ERR_FE_IGNORED], 1099);
  frame_end(1100, 1);
  expect_frame("frame after the frame end at 1100", 0, 2);
  write_ok(1110, 0x0018, 0);
  frame_end(1149, 1);
  expect("FE_IGNORED at 1149", s->error_set_cycle[ERR_FE_IGNORED], 1149);
  frame_end(1150, 1);
  frame_end(1151, 1);
  expect_frame("frame after frame ends one cycle apart at guard 0", 0, 4);

  // FLUSHING under 300 lowered to 0, and a start under 0
  write_ok(1160, 0x0018, 300);
  write_ok(1170, stream_addr(0, 0x40), 0);
  write_ok(1180, 0x0018, 0);
  expect_read(1460, stream_addr(0, 0x44), 0x13, 0x0000FFFFu);
  expect_read(1480, stream_addr(0, 0x44), 0x10, 0x0000FFFFu);
  write_ok(1500, stream_addr(0, 0x40), 1);
  status_of(1501, 0, 0, 0, 1, STATUS_INACTIVE);
  status_of(1502, 0, 0, 0, 1, STATUS_OK);

  // a spacing begun under 0 is not lengthened by a write in its cycle
  frame_end(1600, 1);
  write_ok(1600, 0x0018, 400);
  frame_end(1601, 1);
  frame_end(2000, 1);
  expect("FE_IGNORED at 2000", s->error_set_cycle[ERR_FE_IGNORED], 2000);
  frame_end(2001, 1);
  expect_frame("frame of the restarted stream", 0, 3);

  // FLUSHING under 100 raised to 600
  write_ok(2100, 0x0018, 100);
  write_ok(2110, stream_addr(1, 0x40), 0);
  write_ok(2120, 0x0018, 600);
  expect_read(2200, stream_addr(1, 0x44), 0x13, 0x0000FFFFu);
  expect_read(2220, stream_addr(1, 0x44), 0x10, 0x0000FFFFu);
  expect("protocol faults", mrcm_protocol_faults(), 0);
  if (case_failures) mrcm_dump_stream(0);
  end_case();
}

// FRAME END MEETING A FLUSH
// The frame end is taken, its job is dropped with the old generation, and the
// stream leaves FLUSHING after the guard.
static void test_frame_end_flush(void) {
  int id[3];
  const stream_state* s2 = &model.streams[2];
  const stream_state* s3 = &model.streams[3];
  begin_case("frame end meeting a flush");
  mrcm_init(4, 64);
  write_ok(1, 0x0018, 100);
  write_ok(3, 0x001C, 1000);
  configure(2, 5, 2, 80000);
  configure(3, 22, 3, 80000);
  write_ok(40, stream_addr(2, 0x40), 1);
  write_ok(42, stream_addr(3, 0x40), 1);

  // enable cleared in the cycle of the frame end, with block 0 outstanding
  id[0] = status_of(200, 2, 2, 0, 0, STATUS_OK);
  mrcm_response(2, id[0], 0x001);
  id[1] = status_of(205, 3, 3, 0, 0, STATUS_OK);
  mrcm_response(3, id[1], 0x011);
  id[2] = status_of(210, 2, 2, 0, 1, STATUS_OK);
  mrcm_response(2, id[2], 0x002);
  mrcm_feedback(220, 2, 0x002, 2, 0, 1, 500);
  expect_read(230, stream_addr(2, 0x50), 30500, 0xFFFFFFFFu);
  frame_end(300, 1ull << 2);
  write_ok(300, stream_addr(2, 0x40), 0);
  expect_frame("frame of stream 2 after the frame end", 2, 1);
  expect("FE_IGNORED of stream 2", s2->error_set_cycle[ERR_FE_IGNORED], NO_CYCLE);
  expect_read(310, stream_addr(2, 0x44), 0x13, 0x0000FFFFu);
  expect_read(312, stream_addr(2, 0x48), 0, 0);
  mrcm_feedback(330, 2, 0x001, 2, 0, 0, 700);
  expect("stale entry retired", model.requests[id[0]].retired, 1);
  expect("history entries after the dropped job", s2->levels[0].history_count, 0);
  expect("level 0 fits after the dropped job", s2->levels[0].fits, 0);
  expect_read(399, stream_addr(2, 0x44), 0x13, 0x0000FFFFu);
  expect_read(420, stream_addr(2, 0x44), 0x10, 0x0000FFFFu);
  expect_read(422, stream_addr(2, 0x54), 0, 0xFFFFFFFFu);

  // flush with enable in the cycle of the frame end, then the restart
  frame_end(500, 1ull << 3);
  write_ok(500, stream_addr(3, 0x40), 3);
  expect_frame("frame of stream 3 after the frame end", 3, 1);
  status_of(700, 3, 3, 0, 0, STATUS_INACTIVE);
  id[2] = status_of(701, 3, 3, 0, 0, STATUS_OK);
  mrcm_response(3, id[2], 0x012);
  mrcm_feedback(710, 3, 0x011, 3, 0, 0, 900);
  expect("old generation entry retired", model.requests[id[1]].retired, 1);
  expect_read(720, stream_addr(3, 0x50), 30000, 0xFFFFFFFFu);
  expect_read(722, stream_addr(3, 0x6C), (uint32_t)model.requests[id[2]].alloc, 0xFFFFFFFFu);
  expect_read(724, stream_addr(3, 0x54), 0x002, 0xFFFFFFFFu);
  expect("history entries of the restart", s3->levels[0].history_count, 0);
  expect("protocol faults", mrcm_protocol_faults(), 0);
  if (case_failures) mrcm_dump_stream(3);
  end_case();
}

// SIGNED BUFFER
// CFG0 with port p, G = 1, qp 10 to 51 and a step of 15, N = 4 with one
// HGOP, 40,000 bits per frame, so frame 0 has frame_qp 15 from the initial-QP
// rule and a buffer clamp gives QP 30 above the high mark and 10 below the
// low one.
static void configure_buffer(int stream, long long cycle, uint32_t size, uint32_t init,
                             uint32_t high, uint32_t low) {
  uint32_t words[SHADOW_WORDS] = {0x0F330A00u | (uint32_t)(stream & 3), 0x01000004u, 40000, size,
                                  init, high, low, 0, 0};
  for (int i = 0; i < SHADOW_WORDS; i++) write_ok(cycle + i, stream_addr(stream, 4 * i), words[i]);
  write_ok(cycle + SHADOW_WORDS, stream_addr(stream, 0x40), 1);
}

static void test_signed_buffer(void) {
  int id[4], qp, status;
  begin_case("signed buffer");
  mrcm_init(4, 64);
  write_ok(1, 0x0018, 100);
  write_ok(3, 0x001C, 1000);
  configure_buffer(4, 10, 0x7FFFFFFEu, 0x7FF00000u, 0x7FFFFFFFu, 0x80000000u);
  configure_buffer(5, 30, 0xFFFFFFFFu, 0x7FFFFF00u, 0xFFFFFFFFu, 0x80000000u);
  configure_buffer(6, 50, 0, 0xFFFE7960u, 0x7FFFFFFFu, 0xFFFFFC18u);
  configure_buffer(7, 70, 0, 0x80000000u, 0x7FFFFFFFu, 0x80000000u);
  configure_buffer(8, 90, 0x7FFFFFFFu, 0x7FFFFFFFu, 0x7FFFFFFFu, 0x80000000u);

  // feedback saturates at 2^31 - 1, above a size of 2^31 - 2, and PF above
  // 2^31 - 1 is above a high mark of 2^31 - 1
  id[0] = status_of(200, 0, 4, 0, 0, STATUS_OK);
  mrcm_response(0, id[0], 0x001);
  id[1] = status_of(210, 0, 4, 0, 1, STATUS_OK);
  mrcm_response(0, id[1], 0x002);
  expect("allocation of block 1", model.requests[id[1]].alloc > 0, 1);
  mrcm_feedback(220, 0, 0x001, 4, 0, 0, 0xFFFFF);
  expect_read(230, stream_addr(4, 0x50), 0x7FFFFFFFu, 0xFFFFFFFFu);
  expect_read(232, stream_addr(4, 0x54), 0x040, 0xFFFFFFFFu);
  id[2] = request(240, 0, 4, 0, 2, 400, 1600, 128, 30, STATUS_OK);
  mrcm_response(0, id[2], 0x003);
  mrcm_feedback(250, 0, 0x002, 4, 0, 1, 0xFFFFF);
  expect_read(260, stream_addr(4, 0x50), 0x7FFFFFFFu, 0xFFFFFFFFu);
  // block 2 was given nothing, so PF = 2^31 - 1 is not above the mark and
  // the raw QP of 51 takes the frame clamp
  id[3] = request(270, 0, 4, 0, 3, 400, 1600, 128, 17, STATUS_OK);

  // a size of 2^32 - 1 is never exceeded, and a high mark of -1 is below a
  // fullness of 0
  mrcm_feedback(280, 1, 0x7FF, 5, 0, 0, 1);
  id[0] = request(290, 1, 5, 0, 0, 400, 1600, 128, 30, STATUS_OK);
  mrcm_response(1, id[0], 0x021);
  mrcm_feedback(300, 1, 0x021, 5, 0, 0, 0x1000);
  expect_read(310, stream_addr(5, 0x50), 0x7FFFFFFFu, 0xFFFFFFFFu);
  expect_read(312, stream_addr(5, 0x54), 0x010, 0xFFFFFFFFu);
  frame_end(320, 1ull << 5);
  id[1] = request(330, 1, 5, 1, 0, 400, 1600, 128, 30, STATUS_OK);

  // a negative fullness is never above a size of 0, and below a low mark of
  // -1000; the frame end clamps it to 0
  expect_read(340, stream_addr(6, 0x50), 0xFFFE7960u, 0xFFFFFFFFu);
  id[2] = request(350, 2, 6, 0, 0, 400, 1600, 128, 10, STATUS_OK);
  mrcm_response(2, id[2], 0x031);
  mrcm_feedback(360, 2, 0x031, 6, 0, 0, 500);
  expect_read(370, stream_addr(6, 0x50), 0xFFFE7B54u, 0xFFFFFFFFu);
  expect_read(372, stream_addr(6, 0x54), 0, 0xFFFFFFFFu);
  frame_end(380, 1ull << 6);
  expect_read(390, stream_addr(6, 0x50), 0, 0xFFFFFFFFu);
  expect_read(392, stream_addr(6, 0x54), 0x080, 0xFFFFFFFFu);

  // BUF_INIT of -2^31
  expect_read(400, stream_addr(7, 0x50), 0x80000000u, 0xFFFFFFFFu);
  id[3] = mrcm_request(410, 3, 7, 0, 0, 400, 1600, 128, &qp, &status);
  expect("status at a fullness of -2^31", status, STATUS_OK);

  // the overflow check takes the sum before the saturation, so a full buffer
  // of 2^31 - 1 is exceeded by one more bit
  id[0] = request(420, 0, 8, 0, 0, 400, 1600, 128, 13, STATUS_OK);
  mrcm_response(0, id[0], 0x041);
  mrcm_feedback(430, 0, 0x041, 8, 0, 0, 1);
  expect_read(440, stream_addr(8, 0x50), 0x7FFFFFFFu, 0xFFFFFFFFu);
  expect_read(442, stream_addr(8, 0x54), 0x040, 0xFFFFFFFFu);
  expect("protocol faults", mrcm_protocol_faults(), 0);
  if (case_failures) mrcm_dump_stream(4);
  end_case();
}

int main(void) {
  test_tables();
  test_ratio();
  test_register_map();
  test_stream_flow();
  test_same_cycle();
  test_ledger_invariant();
  test_entry_age();
  test_flush_rules();
  test_twin();
  test_fit();
  test_allocation();
  test_commit();
  test_guard_waits();
  test_frame_end_flush();
  test_signed_buffer();
  printf("%d passed, %d failed\n", cases_passed, cases_failed);
  return cases_failed ? 1 : 0;
}
