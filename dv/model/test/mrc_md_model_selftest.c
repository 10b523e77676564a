#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../mrc_md_model.h"

#ifdef __cplusplus
extern "C" {
#endif
int md_regs_header_count(void);
unsigned int md_regs_header_address(int index);
int md_regs_header_check(int index, unsigned int read_data, int read_error);
#ifdef __cplusplus
}
#endif

static int cases_passed, cases_failed, case_failures, checks;
static const char* case_name;

static void expect(const char* what, long long got, long long want) {
  checks++;
  if (got == want) return;
  // Only the first failures of a case are printed, to keep the log readable.
  if (++case_failures > 20) return;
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
    printf("FAIL %s (%d failed checks)\n", case_name, case_failures);
  } else {
    cases_passed++;
    printf("pass %s\n", case_name);
  }
}

// REGISTER MAP
enum {
  MD_ID = 0x0000,
  BANK_STATUS = 0x0004,
  ERR_STATUS_LO = 0x0010,
  ERR_STATUS_HI = 0x0014,
  ERR_ENABLE_LO = 0x0018,
  ERR_ENABLE_HI = 0x001C
};

static int drop_count(int port) { return 0x0020 + 4 * port; }
static int stream_reg(int stream, int offset) { return 0x1000 + 0x40 * stream + offset; }
static int ctrl(int stream) { return stream_reg(stream, 0x00); }
static int lambda01(int stream) { return stream_reg(stream, 0x04); }
static int lambda4(int stream) { return stream_reg(stream, 0x0C); }
static int chroma(int stream) { return stream_reg(stream, 0x10); }
static int rounding(int stream) { return stream_reg(stream, 0x14); }
static int active(int stream, int word) { return stream_reg(stream, 0x24 + 4 * word); }
static int table_word(int bank, int set, int offset) { return 0x2000 + 0x100 * bank + 0x80 * set + offset; }

// APB
static void write_strobe(long long cycle, int addr, unsigned data, int strb, int want_error) {
  char what[80];
  int rdata = 0;
  snprintf(what, sizeof(what), "pslverr of write %04x at %lld", addr, cycle);
  expect(what, mdm_apb(cycle, 1, addr, (int)data, strb, &rdata), want_error);
}

static void write_ok(long long cycle, int addr, unsigned data) { write_strobe(cycle, addr, data, 0xF, 0); }
static void write_refused(long long cycle, int addr, unsigned data) { write_strobe(cycle, addr, data, 0xF, 1); }

static void expect_read(long long cycle, int addr, unsigned want) {
  char what[80];
  int rdata = -1;
  int error = mdm_apb(cycle, 0, addr, 0, 0, &rdata);
  snprintf(what, sizeof(what), "pslverr of read %04x at %lld", addr, cycle);
  expect(what, error, 0);
  snprintf(what, sizeof(what), "read %04x at %lld", addr, cycle);
  expect(what, (unsigned)rdata, want);
}

static void expect_unmapped(long long cycle, int addr) {
  char what[80];
  int rdata = -1;
  int error = mdm_apb(cycle, 0, addr, 0, 0, &rdata);
  snprintf(what, sizeof(what), "pslverr of read %04x", addr);
  expect(what, error, 1);
  snprintf(what, sizeof(what), "read %04x", addr);
  expect(what, rdata, 0);
}

static void expect_irq(long long cycle, int want) {
  char what[64];
  snprintf(what, sizeof(what), "md_host_irq at %lld", cycle);
  expect(what, mdm_irq(cycle), want);
}

// BEATS
typedef struct {
  int stream, frame, block, qp, level, count;
} block_header;

// A candidate is its kind, side bits and 24 blocks of samples (zero when NULL).
typedef struct {
  int kind, side;
  const int (*blocks)[16];
} candidate_input;

static const candidate_input zero_intra = {0, 0, NULL};

static void beat(long long cycle, int port, int first, int last, const block_header* h, int kind,
                 int side, const int* residual) {
  static const int zeros[32] = {0};
  mdm_beat(cycle, port, first, last, h->stream, h->frame, h->block, h->qp, h->level, h->count,
           kind, side, residual ? residual : zeros);
}

// Sends beats from to to - 1 of a block of total beats, one a cycle from the given
// cycle on, and returns the cycle after the last one sent. Beats past the candidates
// given repeat the last candidate.
static long long send_beats(long long cycle, int port, const block_header* h,
                            const candidate_input* candidates, int given, int from, int to,
                            int total) {
  for (int n = from; n < to; n++) {
    int index = n / 12 < given ? n / 12 : given - 1;
    const candidate_input* c = &candidates[index];
    int b = n % 12;
    int residual[32] = {0};
    if (c->blocks) {
      memcpy(residual, c->blocks[2 * b], sizeof(int) * 16);
      memcpy(residual + 16, c->blocks[2 * b + 1], sizeof(int) * 16);
    }
    beat(cycle++, port, n == 0, n == total - 1, h, c->kind, c->side, residual);
  }
  return cycle;
}

// A whole block of h->count candidates; returns the cycle of its closing beat.
static long long send_block(long long cycle, int port, const block_header* h,
                            const candidate_input* candidates) {
  int total = 12 * h->count;
  return send_beats(cycle, port, h, candidates, h->count, 0, total, total) - 1;
}

static long long send_zero_block(long long cycle, int port, const block_header* h) {
  candidate_input candidates[8];
  for (int i = 0; i < 8; i++) candidates[i] = zero_intra;
  return send_block(cycle, port, h, candidates);
}

// DECISIONS
typedef struct {
  int stream, frame, block, status, best;
  long long cost, distortion;
  int rate, cbf, zeros;
} expected_decision;

static void expect_decision(int port, expected_decision want) {
  int stream, frame, block, status, best, rate, cbf, zeros;
  long long cost, distortion;
  char what[64];

  snprintf(what, sizeof(what), "decision waiting on port %d", port);
  expect(what, mdm_decision(port, &stream, &frame, &block, &status, &best, &cost, &distortion,
                            &rate, &cbf, &zeros),
         1);
  snprintf(what, sizeof(what), "stream of block %d", want.block);
  expect(what, stream, want.stream);
  snprintf(what, sizeof(what), "frame of block %d", want.block);
  expect(what, frame, want.frame);
  snprintf(what, sizeof(what), "block index of block %d", want.block);
  expect(what, block, want.block);
  snprintf(what, sizeof(what), "status of block %d", want.block);
  expect(what, status, want.status);
  snprintf(what, sizeof(what), "best of block %d", want.block);
  expect(what, best, want.best);
  snprintf(what, sizeof(what), "cost of block %d", want.block);
  expect(what, cost, want.cost);
  snprintf(what, sizeof(what), "distortion of block %d", want.block);
  expect(what, distortion, want.distortion);
  snprintf(what, sizeof(what), "rate of block %d", want.block);
  expect(what, rate, want.rate);
  snprintf(what, sizeof(what), "cbf of block %d", want.block);
  expect(what, cbf, want.cbf);
  snprintf(what, sizeof(what), "zeros of block %d", want.block);
  expect(what, zeros, want.zeros);
}

// A decision with a status other than OK carries no result.
static void expect_status(int port, int stream, int frame, int block, int status) {
  expected_decision want = {stream, frame, block, status, 0, 0, 0, 0, 0, 0};
  expect_decision(port, want);
}

// An all-zero intra candidate at QP 12 with reset tables: 24 blocks of Tcbf0 and
// lambda equal to the factor.
static void expect_zero_block(int port, int stream, int frame, int block, int factor) {
  expected_decision want = {stream, frame, block, 0, 0, (factor * 192LL + 2048) >> 12, 0, 192, 0,
                            384};
  expect_decision(port, want);
}

static void expect_no_decision(int port) {
  int stream, frame, block, status, best, rate, cbf, zeros;
  long long cost, distortion;
  expect("decisions left on the port",
         mdm_decision(port, &stream, &frame, &block, &status, &best, &cost, &distortion, &rate,
                      &cbf, &zeros),
         0);
}

// SECOND ROUTE FOR THE 4X4 ARITHMETIC
// Matrix products and floor division, written apart from the model.
static const long long transform_matrix[4][4] = {
    {64, 64, 64, 64}, {83, 36, -36, -83}, {64, -64, -64, 64}, {36, -83, 83, -36}};

static void multiply(const long long a[4][4], const long long b[4][4], long long out[4][4]) {
  for (int i = 0; i < 4; i++)
    for (int j = 0; j < 4; j++) {
      out[i][j] = 0;
      for (int k = 0; k < 4; k++) out[i][j] += a[i][k] * b[k][j];
    }
}

static void transpose(const long long a[4][4], long long out[4][4]) {
  for (int i = 0; i < 4; i++)
    for (int j = 0; j < 4; j++) out[j][i] = a[i][j];
}

static long long divide_floor(long long value, long long divisor) {
  long long quotient = value / divisor;
  if (value % divisor != 0 && value < 0) quotient--;
  return quotient;
}

static long long saturate16(long long value) {
  if (value > 32767) return 32767;
  if (value < -32768) return -32768;
  return value;
}

static void second_forward(const int* residual, int* coef) {
  long long x[4][4], ct[4][4], t[4][4], y[4][4];
  for (int i = 0; i < 16; i++) x[i / 4][i % 4] = residual[i];
  transpose(transform_matrix, ct);
  multiply(x, ct, t);
  for (int i = 0; i < 16; i++) t[i / 4][i % 4] = divide_floor(t[i / 4][i % 4] + 1, 2);
  multiply(transform_matrix, t, y);
  for (int i = 0; i < 16; i++) coef[i] = (int)saturate16(divide_floor(y[i / 4][i % 4] + 128, 256));
}

static void second_inverse(const int* dequant, int* recon) {
  long long w[4][4], ct[4][4], u[4][4], z[4][4];
  for (int i = 0; i < 16; i++) w[i / 4][i % 4] = dequant[i];
  transpose(transform_matrix, ct);
  multiply(ct, w, u);
  for (int i = 0; i < 16; i++) u[i / 4][i % 4] = saturate16(divide_floor(u[i / 4][i % 4] + 64, 128));
  multiply(u, transform_matrix, z);
  for (int i = 0; i < 16; i++) recon[i] = (int)saturate16(divide_floor(z[i / 4][i % 4] + 2048, 4096));
}

static int second_level(int coef, int qp, int rounding_offset) {
  static const long long scale[6] = {26214, 23302, 20560, 18396, 16384, 14564};
  long long magnitude = coef < 0 ? -(long long)coef : coef;
  long long value = (magnitude * scale[qp % 6] + rounding_offset * (1LL << (10 + qp / 6))) /
                    (1LL << (19 + qp / 6));
  return (int)(coef < 0 ? -value : value);
}

static int second_dequant(int level, int qp) {
  static const long long scale[6] = {40, 45, 51, 57, 64, 72};
  return (int)saturate16(divide_floor(level * 16 * scale[qp % 6] * (1LL << (qp / 6)) + 16, 32));
}

// Rate with the scan given as a path through the block: right, down-left, down,
// up-right and so on, instead of a position table.
static int second_rate(const int* level, const int* set) {
  int scan[16], rate = 0, last = -1;
  int row = 0, column = 0, up = 1;
  for (int k = 0; k < 16; k++) {
    scan[k] = 4 * row + column;
    if (up) {
      if (column == 3) { row++; up = 0; }
      else if (row == 0) { column++; up = 0; }
      else { row--; column++; }
    } else {
      if (row == 3) { column++; up = 1; }
      else if (column == 0) { row++; up = 1; }
      else { row++; column--; }
    }
  }
  for (int k = 0; k < 16; k++)
    if (level[scan[k]]) last = k;
  if (last < 0) return set[0];
  rate = set[1] + set[2 + last];
  for (int k = 0; k <= last; k++) {
    int magnitude = abs(level[scan[k]]);
    if (magnitude == 0) {
      rate += set[34 + k];
    } else {
      rate += set[18 + k] + set[50 + (magnitude > 16 ? 16 : magnitude) - 1];
      if (magnitude >= 16)
        for (int bits = magnitude - 15; bits >= 2; bits /= 2) rate += 32;
    }
  }
  return rate;
}

static void reset_rate_set(int* set) {
  set[0] = 8;
  set[1] = 24;
  for (int i = 0; i < 16; i++) {
    set[2 + i] = 16 + 6 * i;
    set[18 + i] = 20 + 2 * i;
    set[34 + i] = 8 + i;
    set[50 + i] = 16 + 14 * i;
  }
}

// Lambda and plane weights with the power split by a loop instead of floor division.
static long long second_third_power(long long value, int x) {
  static const long long mantissas[3] = {16384, 20643, 26008};
  int e = 0;
  while (x < 0) {
    x += 3;
    e--;
  }
  while (x >= 3) {
    x -= 3;
    e++;
  }
  return (value * mantissas[x] * (1LL << (e + 4)) + (1LL << 17)) / (1LL << 18);
}

static int second_chroma_qp(int qp, int offset) {
  static const int mapped[58] = {
      0,  1,  2,  3,  4,  5,  6,  7,  8,  9,  10, 11, 12, 13, 14, 15, 16, 17, 18, 19,
      20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 29, 30, 31, 32, 33, 33, 34, 34, 35, 35,
      36, 36, 37, 37, 38, 39, 40, 41, 42, 43, 44, 45, 46, 47, 48, 49, 50, 51};
  int index = qp + offset;
  return mapped[index < 0 ? 0 : (index > 57 ? 57 : index)];
}

typedef struct {
  int factor, cb_offset, cr_offset, intra_round, inter_round;
  int luma[66], chroma[66];
} second_config;

typedef struct {
  long long cost, distortion;
  int rate, cbf, zeros;
} second_result;

// One candidate of a block at the given QP, from its 24 blocks of samples.
static second_result second_candidate(const int (*blocks)[16], int kind, int side, int qp,
                                      const second_config* config) {
  second_result result = {0, 0, side, 0, 0};
  long long plane[3] = {0, 0, 0};
  int qpc[3];
  qpc[0] = qp;
  qpc[1] = second_chroma_qp(qp, config->cb_offset);
  qpc[2] = second_chroma_qp(qp, config->cr_offset);

  for (int index = 0; index < 24; index++) {
    int p = index < 16 ? 0 : (index < 20 ? 1 : 2);
    int coef[16], level[16], dequant[16], recon[16], nonzero = 0;
    second_forward(blocks[index], coef);
    for (int i = 0; i < 16; i++) {
      int offset = kind == 1 ? config->inter_round : config->intra_round;
      level[i] = kind == 2 ? 0 : second_level(coef[i], qpc[p], offset);
      dequant[i] = second_dequant(level[i], qpc[p]);
      nonzero += level[i] != 0;
    }
    second_inverse(dequant, recon);
    for (int i = 0; i < 16; i++)
      plane[p] += (long long)(blocks[index][i] - recon[i]) * (blocks[index][i] - recon[i]);
    if (kind != 2) result.rate += second_rate(level, p ? config->chroma : config->luma);
    if (nonzero) result.cbf |= 1 << index;
    result.zeros += 16 - nonzero;
  }
  result.distortion = plane[0] + second_third_power(plane[1], qp - qpc[1]) +
                      second_third_power(plane[2], qp - qpc[2]);
  result.cost = result.distortion +
                (second_third_power(config->factor, qp - 12) * result.rate + 2048) / 4096;
  return result;
}

static unsigned long long random_state = 0x2545F4914F6CDD1DULL;

static int random_below(int limit) {
  random_state ^= random_state << 13;
  random_state ^= random_state >> 7;
  random_state ^= random_state << 17;
  return (int)(random_state % (unsigned long long)limit);
}

// 4X4 CASES
static void test_forward(void) {
  int flat[16], impulse[16] = {0}, coef[16];
  begin_case("forward transform");

  for (int v = -256; v <= 255; v += 17) {
    for (int i = 0; i < 16; i++) flat[i] = v;
    mdm_forward(flat, coef);
    expect("DC of a flat block", coef[0], 128 * v);
    for (int i = 1; i < 16; i++) expect("AC of a flat block", coef[i], 0);
  }

  impulse[0] = 1;
  mdm_forward(impulse, coef);
  expect("Y[0][0] of an impulse", coef[0], 8);
  expect("Y[0][1] of an impulse", coef[1], 11);
  expect("Y[1][0] of an impulse", coef[4], 10);
  expect("Y[1][1] of an impulse", coef[5], 14);
  expect("Y[3][3] of an impulse", coef[15], 3);

  for (int n = 0; n < 3000; n++) {
    int residual[16], want[16];
    for (int i = 0; i < 16; i++) residual[i] = random_below(512) - 256;
    if (n % 7 == 0)
      for (int i = 0; i < 16; i++) residual[i] = (i & 1) ^ (i >> 2 & 1) ? 255 : -256;
    mdm_forward(residual, coef);
    second_forward(residual, want);
    for (int i = 0; i < 16; i++) expect("coefficient against the matrix product", coef[i], want[i]);
  }
  end_case();
}

static void test_quantize(void) {
  int coef[16] = {0}, level[16], dequant[16];
  begin_case("quantization");

  coef[0] = 1280;
  coef[1] = -1280;
  mdm_quantize(coef, 4, 171, 0, level);
  expect("level of 1280 at QP 4", level[0], 40);
  expect("level of -1280 at QP 4", level[1], -40);
  mdm_quantize(coef, 16, 171, 0, level);
  expect("level of 1280 at QP 16", level[0], 10);
  mdm_quantize(coef, 4, 171, 1, level);
  expect("skip level", level[0], 0);
  expect("skip level of a negative value", level[1], 0);

  for (int i = 0; i < 16; i++) level[i] = 0;
  level[0] = 1;
  level[1] = -1;
  level[2] = 5000;
  mdm_dequantize(level, 0, dequant);
  expect("dequantized 1 at QP 0", dequant[0], 20);
  expect("dequantized -1 at QP 0", dequant[1], -20);
  mdm_dequantize(level, 51, dequant);
  expect("dequantized 1 at QP 51", dequant[0], 7296);
  expect("dequantized 5000 at QP 51 clips", dequant[2], 32767);
  mdm_dequantize(level, 4, dequant);
  expect("dequantized 1 at QP 4", dequant[0], 32);

  for (int n = 0; n < 3000; n++) {
    int qp = random_below(52), offset = random_below(512);
    for (int i = 0; i < 16; i++) coef[i] = random_below(65536) - 32768;
    mdm_quantize(coef, qp, offset, 0, level);
    mdm_dequantize(level, qp, dequant);
    for (int i = 0; i < 16; i++) {
      expect("level against the division", level[i], second_level(coef[i], qp, offset));
      expect("dequantized value against the division", dequant[i], second_dequant(level[i], qp));
    }
  }
  end_case();
}

static void test_inverse(void) {
  int dequant[16] = {0}, recon[16], want[16];
  begin_case("inverse transform");

  dequant[0] = 1280;
  mdm_inverse(dequant, recon);
  for (int i = 0; i < 16; i++) expect("reconstruction of DC 1280", recon[i], 10);

  for (int i = 0; i < 16; i++) dequant[i] = 32767;
  mdm_inverse(dequant, recon);
  second_inverse(dequant, want);
  for (int i = 0; i < 16; i++) expect("clipped reconstruction", recon[i], want[i]);

  for (int n = 0; n < 3000; n++) {
    for (int i = 0; i < 16; i++) dequant[i] = random_below(65536) - 32768;
    if (n % 2) for (int i = 4; i < 16; i++) dequant[i] = 0;
    mdm_inverse(dequant, recon);
    second_inverse(dequant, want);
    for (int i = 0; i < 16; i++) expect("reconstruction against the matrix product", recon[i], want[i]);
  }
  end_case();
}

static void test_rate(void) {
  int set[66], level[16] = {0}, full[66];
  begin_case("block rate");
  reset_rate_set(set);

  expect("rate of an empty block", mdm_block_rate(level, set), 8);
  level[0] = 1;
  expect("rate of DC 1", mdm_block_rate(level, set), 76);
  level[0] = 16;
  expect("rate of DC 16", mdm_block_rate(level, set), 286);
  level[0] = -17;
  expect("rate of DC -17", mdm_block_rate(level, set), 318);
  level[0] = 0;
  level[15] = 1;
  expect("rate of a last coefficient at position 15", mdm_block_rate(level, set), 421);
  level[15] = 0;
  level[0] = 2;
  level[4] = -1;
  expect("rate of two levels with a zero between", mdm_block_rate(level, set), 151);

  for (int i = 0; i < 66; i++) full[i] = 255;
  for (int i = 0; i < 16; i++) level[i] = -32768;
  expect("largest block rate", mdm_block_rate(level, full), 15838);

  for (int n = 0; n < 3000; n++) {
    int spread = n % 3 == 0 ? 3 : (n % 3 == 1 ? 40 : 65536);
    for (int i = 0; i < 66; i++) full[i] = random_below(256);
    for (int i = 0; i < 16; i++) level[i] = random_below(4) ? 0 : random_below(spread) - spread / 2;
    expect("rate against the scan path", mdm_block_rate(level, full), second_rate(level, full));
  }
  end_case();
}

static void test_lane(void) {
  int residual[16], set[66];
  long long sse;
  int rate, cbf, zeros;
  begin_case("lane");
  reset_rate_set(set);

  for (int i = 0; i < 16; i++) residual[i] = 10;
  mdm_lane(residual, 4, 171, 0, set, &sse, &rate, &cbf, &zeros);
  expect("SSE of flat 10 at QP 4", sse, 0);
  expect("rate of flat 10 at QP 4", rate, 414);
  expect("cbf of flat 10 at QP 4", cbf, 1);
  expect("zeros of flat 10 at QP 4", zeros, 15);

  mdm_lane(residual, 4, 171, 1, set, &sse, &rate, &cbf, &zeros);
  expect("SSE of a skip block", sse, 1600);
  expect("rate of a skip block", rate, 0);
  expect("cbf of a skip block", cbf, 0);
  expect("zeros of a skip block", zeros, 16);

  for (int i = 0; i < 16; i++) residual[i] = i - 8;
  mdm_lane(residual, 51, 0, 0, set, &sse, &rate, &cbf, &zeros);
  expect("SSE of a ramp quantized away", sse, 344);
  expect("rate of a ramp quantized away", rate, 8);
  expect("cbf of a ramp quantized away", cbf, 0);

  for (int n = 0; n < 2000; n++) {
    int qp = random_below(52), offset = random_below(512), skip = random_below(4) == 0;
    int coef[16], level[16], dequant[16], recon[16], nonzero = 0;
    long long want_sse = 0;
    for (int i = 0; i < 16; i++) residual[i] = random_below(64) - 32;
    mdm_lane(residual, qp, offset, skip, set, &sse, &rate, &cbf, &zeros);
    second_forward(residual, coef);
    for (int i = 0; i < 16; i++) {
      level[i] = skip ? 0 : second_level(coef[i], qp, offset);
      dequant[i] = second_dequant(level[i], qp);
      nonzero += level[i] != 0;
    }
    second_inverse(dequant, recon);
    for (int i = 0; i < 16; i++) want_sse += (long long)(residual[i] - recon[i]) * (residual[i] - recon[i]);
    expect("lane SSE", sse, want_sse);
    expect("lane rate", rate, skip ? 0 : second_rate(level, set));
    expect("lane cbf", cbf, nonzero > 0);
    expect("lane zeros", zeros, 16 - nonzero);
  }
  end_case();
}

static void test_qp_and_scaling(void) {
  begin_case("chroma QP, lambda and weight");
  expect("QPc of 29", mdm_chroma_qp(29, 0), 29);
  expect("QPc of 30", mdm_chroma_qp(30, 0), 29);
  expect("QPc of 35", mdm_chroma_qp(30, 5), 33);
  expect("QPc of 36", mdm_chroma_qp(36, 0), 34);
  expect("QPc of 43", mdm_chroma_qp(40, 3), 37);
  expect("QPc of 44", mdm_chroma_qp(44, 0), 38);
  expect("QPc of 51", mdm_chroma_qp(51, 0), 45);
  expect("QPc clipped at 57", mdm_chroma_qp(51, 12), 51);
  expect("QPc clipped at 0", mdm_chroma_qp(5, -12), 0);

  for (int factor = 0; factor < 4096; factor += 91) {
    expect("lambda at QP 12", mdm_lambda(factor, 12), factor);
    expect("lambda at QP 15", mdm_lambda(factor, 15), 2 * factor);
    expect("lambda at QP 18", mdm_lambda(factor, 18), 4 * factor);
  }
  expect("lambda of 160 at QP 0", mdm_lambda(160, 0), 10);
  expect("lambda of 256 at QP 13", mdm_lambda(256, 13), 323);
  expect("lambda of 146 at QP 4", mdm_lambda(146, 4), 23);
  expect("lambda of 146 at QP 30", mdm_lambda(146, 30), 9344);
  expect("lambda of 4095 at QP 51", mdm_lambda(4095, 51), 33546240);

  for (long long s = 0; s < 100000; s += 997) {
    expect("weight at difference 0", mdm_weight(s, 0), s);
    expect("weight at difference 3", mdm_weight(s, 3), 2 * s);
    expect("weight at difference -3", mdm_weight(s, -3), (s + 1) / 2);
    expect("weight at difference -12", mdm_weight(s, -12), (s + 8) / 16);
  }
  expect("weight of 144 at difference 1", mdm_weight(144, 1), 181);
  expect("weight of 1000 at difference 16", mdm_weight(1000, 16), 40318);
  expect("weight of the largest plane", mdm_weight(1LL << 37, 15), 1LL << 42);
  end_case();
}

// ENGINE CASES
static void test_reset_values(void) {
  begin_case("reset values and decode");
  mdm_reset(4, 64);

  expect_read(0, MD_ID, 0x4D440100u);
  expect_read(2, BANK_STATUS, 0);
  expect_read(4, ERR_STATUS_HI, 0);
  expect_read(6, drop_count(3), 0);
  expect_read(8, ctrl(63), 0);
  expect_read(10, lambda01(63), 0x00920092u);
  expect_read(12, lambda4(0), 0x92);
  expect_read(14, rounding(9), 0x005500ABu);
  expect_read(16, active(9, 4), 0x005500ABu);
  expect_read(18, table_word(1, 1, 0x00), 0x1808);
  expect_read(20, table_word(0, 0, 0x10), 0x221C1610u);
  expect_read(22, table_word(0, 1, 0x24), 0x22201E1Cu);
  expect_read(24, table_word(1, 0, 0x3C), 0x17161514u);
  expect_read(26, table_word(1, 1, 0x4C), 0xE2D4C6B8u);
  expect_read(28, lambda4(0) + 3, 0x92);

  expect_unmapped(30, 0x0008);
  expect_unmapped(32, 0x0030);
  expect_unmapped(34, stream_reg(0, 0x18));
  expect_unmapped(36, stream_reg(5, 0x20));
  expect_unmapped(38, stream_reg(63, 0x38));
  expect_unmapped(40, table_word(0, 0, 0x04));
  expect_unmapped(42, table_word(1, 0, 0x50));
  expect_unmapped(44, 0x2200);
  expect_unmapped(46, 0xFFFC);
  write_refused(48, 0x0008, 0x1);
  write_refused(50, stream_reg(2, 0x1C), 0x1);

  // Header against model
  {
    int count = md_regs_header_count();
    int failures = 0;
    expect("registers and probes listed in the header", count, 808);
    for (int i = 0; i < count; i++) {
      int rdata = 0;
      int error = mdm_apb(100 + 2 * i, 0, (int)md_regs_header_address(i), 0, 0, &rdata);
      failures += md_regs_header_check(i, (unsigned)rdata, error);
    }
    expect("header entries the model disagrees with", failures, 0);
  }
  end_case();
}

static void test_register_fields(void) {
  begin_case("register fields and refusals");
  mdm_reset(4, 64);

  write_ok(0, ctrl(3), 0x21);
  expect_read(1, ctrl(3), 0);
  expect_read(2, ctrl(3), 0x21);
  write_refused(4, ctrl(3), 0x31);
  expect_read(6, ctrl(3), 0x21);
  write_ok(8, ctrl(3), 0x20);
  expect_read(10, ctrl(3), 0x20);
  write_ok(12, ctrl(3), 0x30);
  expect_read(14, ctrl(3), 0x30);
  write_ok(16, ctrl(3), 0xFFFFFEF1u);
  expect_read(18, ctrl(3), 0x31);

  write_ok(20, lambda01(5), 0xFFFFFFFFu);
  expect_read(22, lambda01(5), 0x0FFF0FFFu);
  write_strobe(24, lambda4(5), 0x00000345u, 0x0, 0);
  expect_read(26, lambda4(5), 0x345);
  write_ok(28, rounding(5), 0xFFFFFFFFu);
  expect_read(30, rounding(5), 0x01FF01FFu);
  write_ok(32, chroma(5), 0xFFFFFFFFu);
  expect_read(34, chroma(5), 0x00011F1Fu);
  write_refused(36, chroma(5), 13);
  write_refused(38, chroma(5), 0x13u << 8);
  write_refused(40, chroma(5), 0x10);
  expect_read(42, chroma(5), 0x00011F1Fu);
  write_ok(44, chroma(5), 0x0C | 0x14u << 8);
  expect_read(46, chroma(5), 0x0000140Cu);

  expect_read(48, active(5, 0), 0x00920092u);
  expect_read(50, active(5, 3), 0);
  write_ok(52, active(5, 3), 0x5);
  expect_read(54, active(5, 3), 0);
  write_ok(56, MD_ID, 0);
  expect_read(58, MD_ID, 0x4D440100u);
  write_ok(60, BANK_STATUS, 3);
  expect_read(62, BANK_STATUS, 1);

  write_ok(64, ERR_ENABLE_HI, 0x80000001u);
  expect_read(66, ERR_ENABLE_HI, 0x80000001u);
  expect_read(68, ERR_ENABLE_LO, 0);
  end_case();
}

static void test_commit_disabled(void) {
  begin_case("commit of a disabled stream");
  mdm_reset(4, 64);

  write_ok(0, lambda01(7), 0x01000200u);
  write_ok(2, ctrl(7), 0x100);
  expect_read(3, active(7, 0), 0x00920092u);
  expect_read(4, active(7, 0), 0x01000200u);
  expect_read(6, ctrl(7), 0);

  write_ok(8, ctrl(7), 0x1);
  write_ok(10, lambda4(7), 0x77);
  write_ok(12, ctrl(7), 0x101);
  expect_read(14, ctrl(7), 0x101);
  expect_read(16, active(7, 2), 0x92);
  write_ok(18, ctrl(7), 0);
  expect_read(20, active(7, 2), 0x77);
  expect_read(22, ctrl(7), 0);
  end_case();
}

static void test_commit_frames(void) {
  block_header a = {0, 5, 1, 12, 0, 1};
  block_header b = {0, 5, 2, 12, 0, 1};
  block_header c = {0, 6, 3, 12, 0, 1};
  block_header d = {0, 6, 4, 12, 1, 1};
  candidate_input one[1] = {zero_intra};
  long long close;
  begin_case("commit at a frame start");
  mdm_reset(4, 64);

  write_ok(0, ctrl(0), 0x1);
  write_ok(2, lambda01(0), 2048);
  write_ok(4, ctrl(0), 0x101);
  expect_read(6, ctrl(0), 0x101);

  // A applies the request at the end of the cycle after its first beat
  send_beats(10, 0, &a, one, 1, 0, 1, 12);
  expect_read(11, active(0, 0), 0x00920092u);
  send_beats(11, 0, &a, one, 1, 1, 2, 12);
  expect_read(12, active(0, 0), 2048);
  expect_read(12, ctrl(0), 0x1);
  send_beats(12, 0, &a, one, 1, 2, 12, 12);
  expect_zero_block(0, 0, 5, 1, 2048);

  // B continues frame 5, so the new request waits for C
  write_ok(24, lambda01(0), 4095);
  write_ok(26, ctrl(0), 0x101);
  close = send_zero_block(30, 0, &b);
  expect("closing cycle of B", close, 41);
  expect_zero_block(0, 0, 5, 2, 2048);
  expect_read(44, ctrl(0), 0x101);
  send_zero_block(50, 0, &c);
  expect_zero_block(0, 0, 6, 3, 4095);
  expect_read(64, ctrl(0), 0x1);
  expect_read(66, active(0, 0), 4095);

  // D takes the factor of level 1, written as 0
  send_zero_block(70, 0, &d);
  expect_zero_block(0, 0, 6, 4, 0);
  expect_no_decision(0);
  end_case();
}

static void test_enable_and_frames(void) {
  block_header a = {1, 7, 1, 12, 0, 1};
  begin_case("enable and frame index");
  mdm_reset(4, 64);

  write_ok(0, ctrl(1), 0x11);
  send_zero_block(10, 1, &a);
  expect_zero_block(1, 1, 7, 1, 146);

  // An enabled stream written with enable and commit keeps its frame
  write_ok(30, lambda01(1), 1024);
  write_ok(32, ctrl(1), 0x111);
  a.block = 2;
  send_zero_block(40, 1, &a);
  expect_zero_block(1, 1, 7, 2, 146);
  expect_read(60, ctrl(1), 0x111);

  // Disabling applies the request, and enabling forgets frame 7
  write_ok(62, ctrl(1), 0x10);
  expect_read(64, active(1, 0), 1024);
  write_ok(66, lambda01(1), 2048);
  write_ok(68, ctrl(1), 0x111);
  expect_read(70, ctrl(1), 0x111);
  a.block = 3;
  send_zero_block(80, 1, &a);
  expect_zero_block(1, 1, 7, 3, 2048);
  expect_read(100, ctrl(1), 0x11);
  end_case();
}

static void test_meetings(void) {
  block_header a = {0, 1, 1, 12, 0, 1};
  block_header late = {1, 1, 2, 12, 0, 1};
  block_header c = {0, 2, 3, 12, 0, 1};
  block_header d = {0, 3, 4, 12, 0, 1};
  begin_case("same-cycle meetings");
  mdm_reset(4, 64);

  // An enable that completes in the cycle of the first beat is seen
  write_ok(9, ctrl(0), 0x1);
  send_zero_block(10, 0, &a);
  expect_zero_block(0, 0, 1, 1, 146);

  // One that completes a cycle later is not
  write_ok(30, ctrl(1), 0x1);
  beat(30, 0, 1, 1, &late, 0, 0, NULL);
  expect_status(0, 1, 1, 2, 2);

  // A request completing in the cycle after a block applies the last one stays
  write_ok(40, lambda01(0), 1024);
  write_ok(42, ctrl(0), 0x101);
  write_ok(50, ctrl(0), 0x101);
  send_zero_block(50, 0, &c);
  expect_zero_block(0, 0, 2, 3, 1024);
  expect_read(64, ctrl(0), 0x101);
  expect_read(66, active(0, 0), 1024);

  // A shadow write in the cycle after is not in the copy
  write_ok(68, lambda01(0), 2048);
  write_ok(70, lambda01(0), 4095);
  send_zero_block(70, 0, &d);
  expect_zero_block(0, 0, 3, 4, 2048);
  expect_read(84, active(0, 0), 2048);
  expect_read(86, lambda01(0), 4095);
  expect_read(88, ctrl(0), 0x1);
  end_case();
}

static void test_header_checks(void) {
  block_header h = {3, 9, 1, 60, 0, 0};
  begin_case("header checks");
  mdm_reset(4, 64);

  write_ok(0, ctrl(2), 0x11);
  write_ok(2, lambda4(2), 0x44);
  write_ok(4, ctrl(2), 0x111);

  beat(10, 1, 1, 1, &h, 0, 0, NULL);
  expect_status(1, 3, 9, 1, 2);

  h.stream = 2;
  h.block = 2;
  beat(11, 0, 1, 1, &h, 0, 0, NULL);
  expect_status(0, 2, 9, 2, 3);

  h.block = 3;
  h.count = 9;
  h.qp = 52;
  beat(12, 1, 1, 1, &h, 0, 0, NULL);
  expect_status(1, 2, 9, 3, 4);

  h.block = 30;
  h.count = 0;
  beat(13, 1, 1, 1, &h, 0, 0, NULL);
  expect_status(1, 2, 9, 30, 4);

  h.block = 4;
  h.count = 8;
  h.level = 5;
  beat(14, 1, 1, 1, &h, 0, 0, NULL);
  expect_status(1, 2, 9, 4, 5);

  h.block = 5;
  h.qp = 51;
  beat(15, 1, 1, 1, &h, 0, 0, NULL);
  expect_status(1, 2, 9, 5, 6);

  // Failed headers leave the request pending, a malformed block takes it
  expect_read(17, ctrl(2), 0x111);
  h.block = 6;
  h.level = 4;
  beat(20, 1, 1, 1, &h, 0, 0, NULL);
  expect_status(1, 2, 9, 6, 1);
  expect_read(22, ctrl(2), 0x11);
  expect_read(24, active(2, 2), 0x44);
  expect_read(26, ERR_STATUS_LO, 0x0C);
  end_case();
}

static void test_errors_and_irq(void) {
  block_header h = {4, 1, 1, 12, 0, 1};
  begin_case("error bits and interrupt");
  mdm_reset(4, 64);

  write_ok(0, ERR_ENABLE_LO, 0x10);
  expect_irq(5, 0);
  beat(10, 0, 1, 1, &h, 0, 0, NULL);
  expect_status(0, 4, 1, 1, 2);
  expect_read(11, ERR_STATUS_LO, 0);
  expect_irq(12, 0);
  expect_read(12, ERR_STATUS_LO, 0x10);
  expect_irq(12, 0);
  expect_irq(13, 1);

  write_ok(20, ERR_STATUS_LO, 0x10);
  expect_irq(22, 1);
  expect_read(22, ERR_STATUS_LO, 0);
  expect_irq(23, 0);

  // A clear in the cycle the bit is set leaves it set
  write_ok(30, ERR_STATUS_LO, 0xFFFFFFFFu);
  h.block = 2;
  beat(30, 0, 1, 1, &h, 0, 0, NULL);
  expect_read(32, ERR_STATUS_LO, 0x10);
  expect_irq(33, 1);

  write_ok(40, ERR_ENABLE_LO, 0);
  expect_irq(42, 1);
  expect_irq(43, 0);

  h.stream = 36;
  h.block = 3;
  beat(50, 2, 1, 1, &h, 0, 0, NULL);
  expect_read(52, ERR_STATUS_HI, 0x10);
  write_ok(54, ERR_ENABLE_HI, 0x10);
  expect_irq(56, 0);
  expect_irq(57, 1);
  expect_read(58, ERR_STATUS_LO, 0x10);
  end_case();
}

static void test_drops(void) {
  block_header h = {0, 1, 1, 12, 0, 1};
  candidate_input one[1] = {zero_intra};
  begin_case("dropped beats");
  mdm_reset(4, 64);

  beat(5, 2, 0, 0, &h, 0, 0, NULL);
  expect_read(6, drop_count(2), 0);
  expect_read(7, drop_count(2), 1);
  beat(8, 2, 0, 1, &h, 0, 0, NULL);
  expect_read(10, drop_count(2), 2);

  // The drop of the clearing cycle counts after the clear
  write_ok(11, drop_count(2), 0);
  beat(11, 2, 0, 0, &h, 0, 0, NULL);
  expect_read(14, drop_count(2), 1);
  expect_read(16, drop_count(0), 0);
  expect_no_decision(2);

  // Beats past the block's candidates belong to it
  write_ok(18, ctrl(0), 0x21);
  send_beats(20, 2, &h, one, 1, 0, 14, 14);
  expect_status(2, 0, 1, 1, 1);
  expect_read(40, drop_count(2), 1);

  for (int i = 0; i < 65540; i++) beat(100 + i, 3, 0, 0, &h, 0, 0, NULL);
  expect_read(100 + 65540 + 2, drop_count(3), 65535);
  end_case();
}

static void test_framing(void) {
  block_header h = {0, 1, 1, 12, 0, 1};
  candidate_input two[2] = {zero_intra, zero_intra};
  long long cycle;
  begin_case("framing");
  mdm_reset(4, 64);
  write_ok(0, ctrl(0), 0x1);

  // An early first beat ends a malformed block and opens a good one
  send_beats(10, 0, &h, two, 1, 0, 5, 12);
  expect_no_decision(0);
  h.block = 2;
  cycle = send_zero_block(15, 0, &h);
  expect("closing cycle", cycle, 26);
  expect_status(0, 0, 1, 1, 1);
  expect_zero_block(0, 0, 1, 2, 146);

  // last on the wrong beat
  h.block = 3;
  send_beats(30, 0, &h, two, 1, 0, 11, 11);
  expect_status(0, 0, 1, 3, 1);
  h.block = 4;
  send_beats(50, 0, &h, two, 1, 0, 13, 13);
  expect_status(0, 0, 1, 4, 1);
  h.block = 5;
  beat(70, 0, 1, 1, &h, 0, 0, NULL);
  expect_status(0, 0, 1, 5, 1);

  // an unused candidate
  h.block = 6;
  h.count = 2;
  two[1].kind = 3;
  send_block(80, 0, &h, two);
  expect_status(0, 0, 1, 6, 1);

  // two equal candidates go to the first
  h.block = 7;
  two[1].kind = 0;
  send_block(110, 0, &h, two);
  {
    expected_decision want = {0, 1, 7, 0, 0, 7, 0, 192, 0, 384};
    expect_decision(0, want);
  }
  beat(140, 0, 0, 0, &h, 0, 0, NULL);
  expect_read(142, drop_count(0), 1);
  expect_read(144, ERR_STATUS_LO, 1);

  // a malformed block applies its commit
  write_ok(150, lambda4(0), 0x55);
  write_ok(152, ctrl(0), 0x101);
  h.frame = 2;
  h.block = 8;
  beat(160, 0, 1, 1, &h, 0, 0, NULL);
  expect_status(0, 0, 2, 8, 1);
  expect_read(162, ctrl(0), 0x1);
  expect_read(164, active(0, 2), 0x55);
  expect_no_decision(0);
  end_case();
}

static void test_decisions(void) {
  static int flat_luma[24][16], negative_luma[24][16], flat_cb[24][16], flat_cr[24][16];
  block_header h = {0, 1, 1, 4, 0, 2};
  candidate_input pair[2];
  begin_case("decision arithmetic");
  mdm_reset(4, 64);

  for (int i = 0; i < 16; i++) {
    flat_luma[0][i] = 10;
    negative_luma[0][i] = 0x1F6;  // -10 as a 9-bit field
    flat_cb[16][i] = 3;
    flat_cr[23][i] = 2;
  }
  write_ok(0, ctrl(0), 0x1);

  // Intra codes the DC exactly, skip pays its distortion
  pair[0].kind = 0;
  pair[0].side = 0;
  pair[0].blocks = flat_luma;
  pair[1].kind = 2;
  pair[1].side = 0;
  pair[1].blocks = flat_luma;
  send_block(10, 0, &h, pair);
  {
    expected_decision want = {0, 1, 1, 0, 0, 3, 0, 598, 1, 383};
    expect_decision(0, want);
  }

  pair[0].kind = 2;
  pair[0].blocks = negative_luma;
  pair[1].kind = 1;
  pair[1].blocks = negative_luma;
  h.block = 2;
  send_block(40, 0, &h, pair);
  {
    expected_decision want = {0, 1, 2, 0, 1, 3, 0, 598, 1, 383};
    expect_decision(0, want);
  }

  // Skip against a costly side field
  pair[0].kind = 2;
  pair[0].blocks = negative_luma;
  pair[1].kind = 0;
  pair[1].side = 0xFFFF;
  pair[1].blocks = NULL;
  h.block = 3;
  h.qp = 12;
  send_block(70, 0, &h, pair);
  {
    expected_decision want = {0, 1, 3, 0, 0, 1600, 1600, 0, 0, 384};
    expect_decision(0, want);
  }
  pair[0].side = 0xFFFF;
  pair[0].kind = 0;
  pair[0].blocks = NULL;
  h.block = 4;
  h.count = 1;
  send_block(100, 0, &h, pair);
  {
    expected_decision want = {0, 1, 4, 0, 0, 2343, 0, 65727, 0, 384};
    expect_decision(0, want);
  }

  // Cb plane weighted at QP 30 against QPc 29
  pair[0].kind = 2;
  pair[0].side = 16;
  pair[0].blocks = flat_cb;
  h.block = 5;
  h.qp = 30;
  send_block(120, 0, &h, pair);
  {
    expected_decision want = {0, 1, 5, 0, 0, 218, 181, 16, 0, 384};
    expect_decision(0, want);
  }

  // Cr offset of -12 brings QPc to 18, four thirds of a power of two below
  write_ok(140, ctrl(0), 0);
  write_ok(142, chroma(0), 0x14u << 8);
  write_ok(144, ctrl(0), 0x100);
  write_ok(146, ctrl(0), 0x1);
  pair[0].side = 0;
  pair[0].blocks = flat_cr;
  h.block = 6;
  send_block(150, 0, &h, pair);
  {
    expected_decision want = {0, 1, 6, 0, 0, 1024, 1024, 0, 0, 384};
    expect_decision(0, want);
  }
  expect_no_decision(0);
  end_case();
}

// Random blocks against the second route, with random configurations and tables.
static void test_random_decisions(void) {
  static int samples[8][24][16];
  candidate_input candidates[8];
  second_config config;
  block_header h = {6, 0, 0, 0, 0, 1};
  long long cycle = 10;
  begin_case("random decisions");
  mdm_reset(4, 64);
  write_ok(0, ctrl(6), 0x21);

  for (int n = 0; n < 300; n++) {
    int factors[5], best = 0;
    second_result results[8];
    unsigned set_word[2][17];

    // New configuration and tables, loaded while the stream is disabled
    for (int l = 0; l < 5; l++) factors[l] = random_below(4096);
    config.cb_offset = random_below(25) - 12;
    config.cr_offset = random_below(25) - 12;
    config.intra_round = random_below(512);
    config.inter_round = random_below(512);
    h.level = random_below(5);
    config.factor = factors[h.level];
    for (int set = 0; set < 2; set++) {
      int* entries = set ? config.chroma : config.luma;
      reset_rate_set(entries);
      if (n % 4)
        for (int i = 0; i < 66; i++) entries[i] = random_below(256);
      set_word[set][0] = (unsigned)(entries[0] | entries[1] << 8);
      for (int w = 0; w < 16; w++)
        set_word[set][1 + w] = (unsigned)(entries[2 + 4 * w] | entries[3 + 4 * w] << 8 |
                                          entries[4 + 4 * w] << 16 | entries[5 + 4 * w] << 24);
    }

    write_ok(cycle, ctrl(6), 0x20);
    cycle += 2;
    write_ok(cycle, lambda01(6), (unsigned)(factors[0] | factors[1] << 16));
    write_ok(cycle + 2, stream_reg(6, 0x08), (unsigned)(factors[2] | factors[3] << 16));
    write_ok(cycle + 4, lambda4(6), (unsigned)factors[4]);
    write_ok(cycle + 6, chroma(6),
             (unsigned)(config.cb_offset & 0x1F) | (unsigned)(config.cr_offset & 0x1F) << 8 |
                 (unsigned)(n & 1) << 16);
    write_ok(cycle + 8, rounding(6), (unsigned)(config.intra_round | config.inter_round << 16));
    write_ok(cycle + 10, ctrl(6), 0x120);
    cycle += 12;
    for (int set = 0; set < 2; set++) {
      write_ok(cycle, table_word(n & 1, set, 0), set_word[set][0]);
      cycle += 2;
      for (int w = 0; w < 16; w++) {
        write_ok(cycle, table_word(n & 1, set, 0x10 + 4 * w), set_word[set][1 + w]);
        cycle += 2;
      }
    }
    write_ok(cycle, ctrl(6), 0x21);
    cycle += 2;

    // A block of random candidates, some with quiet residuals
    h.count = 1 + random_below(8);
    h.qp = random_below(52);
    h.frame = n;
    h.block = n;
    for (int i = 0; i < h.count; i++) {
      int spread = 1 << random_below(9);
      for (int b = 0; b < 24; b++)
        for (int k = 0; k < 16; k++) samples[i][b][k] = random_below(2 * spread) - spread;
      if (i > 0 && random_below(4) == 0) memcpy(samples[i], samples[i - 1], sizeof(samples[i]));
      candidates[i].kind = random_below(3);
      candidates[i].side = random_below(4) ? random_below(512) : random_below(65536);
      candidates[i].blocks = samples[i];
      results[i] = second_candidate(samples[i], candidates[i].kind, candidates[i].side, h.qp, &config);
      if (results[i].cost < results[best].cost) best = i;
    }
    cycle = send_block(cycle, 2, &h, candidates) + 1;
    {
      expected_decision want = {6, n, n, 0, best, results[best].cost, results[best].distortion,
                                results[best].rate, results[best].cbf, results[best].zeros};
      expect_decision(2, want);
    }
    cycle += 20;
  }
  end_case();
}

static void test_banks(void) {
  block_header h = {1, 1, 1, 12, 0, 1};
  candidate_input one[1] = {zero_intra};
  long long close;
  begin_case("rate-table banks");
  mdm_reset(4, 64);

  expect_read(0, BANK_STATUS, 0);
  write_ok(2, table_word(0, 0, 0x40), 0x04030201u);
  expect_read(4, table_word(0, 0, 0x40), 0x04030201u);
  write_ok(6, table_word(0, 0, 0x00), 0xFFFFFFFFu);
  expect_read(8, table_word(0, 0, 0x00), 0xFFFF);

  // Configurations hold banks
  write_ok(10, ctrl(0), 0x1);
  expect_read(12, BANK_STATUS, 1);
  write_refused(14, table_word(0, 1, 0x20), 0);
  expect_read(16, table_word(0, 1, 0x20), 0x1A181614u);
  write_strobe(18, table_word(1, 1, 0x24), 0xAABBCCDDu, 0x5, 0);
  expect_read(20, table_word(1, 1, 0x24), 0x22BB1EDDu);
  write_ok(22, chroma(0), 0x10000);
  write_ok(24, ctrl(0), 0x101);
  expect_read(26, BANK_STATUS, 3);
  write_refused(28, table_word(1, 0, 0x44), 0);
  write_ok(30, ctrl(0), 0);
  expect_read(32, BANK_STATUS, 0);
  expect_read(34, active(0, 3), 0x10000);
  write_ok(36, table_word(1, 0, 0x44), 0);

  // A block holds its bank while open and 16 cycles after its closing beat
  write_ok(38, chroma(1), 0x10000);
  write_ok(40, ctrl(1), 0x100);
  write_ok(42, ctrl(1), 0x1);
  expect_read(44, BANK_STATUS, 2);
  send_beats(50, 0, &h, one, 1, 0, 1, 12);
  write_ok(51, ctrl(1), 0);
  send_beats(51, 0, &h, one, 1, 1, 4, 12);
  write_refused(54, table_word(1, 0, 0x00), 0x1828);
  send_beats(54, 0, &h, one, 1, 4, 6, 12);
  expect_read(56, BANK_STATUS, 2);
  close = send_beats(56, 0, &h, one, 1, 6, 12, 12) - 1;
  expect("closing cycle", close, 61);
  expect_zero_block(0, 1, 1, 1, 146);
  expect_read(75, BANK_STATUS, 2);
  write_refused(77, table_word(1, 0, 0x00), 0x1828);
  expect_read(78, BANK_STATUS, 0);
  write_ok(79, table_word(1, 0, 0x00), 0x1828);
  expect_read(81, table_word(1, 0, 0x00), 0x1828);

  // The next block sees the new table
  write_ok(82, ctrl(1), 0x1);
  h.block = 2;
  send_zero_block(84, 0, &h);
  {
    expected_decision want = {1, 1, 2, 0, 0, 25, 0, 704, 0, 384};
    expect_decision(0, want);
  }
  expect_no_decision(0);
  end_case();
}

static void test_reduced_build(void) {
  block_header h = {5, 1, 1, 12, 0, 1};
  begin_case("reduced build");
  mdm_reset(2, 4);

  expect_read(0, ctrl(3), 0);
  expect_unmapped(2, ctrl(4));
  expect_unmapped(4, lambda01(63));
  expect_read(6, drop_count(1), 0);
  expect_unmapped(8, drop_count(2));
  write_refused(10, ctrl(0), 0x20);
  write_ok(12, ctrl(0), 0x11);
  expect_read(14, ctrl(0), 0x11);
  write_ok(16, ERR_ENABLE_LO, 0xFFFFFFFFu);
  expect_read(18, ERR_ENABLE_LO, 0xF);

  beat(20, 1, 1, 1, &h, 0, 0, NULL);
  expect_status(1, 5, 1, 1, 2);
  expect_read(22, ERR_STATUS_LO, 0);
  h.stream = 3;
  beat(24, 1, 1, 1, &h, 0, 0, NULL);
  expect_status(1, 3, 1, 1, 2);
  expect_read(26, ERR_STATUS_LO, 0x8);
  expect_irq(27, 1);
  expect_no_decision(2);
  end_case();
}

static void test_ports_and_reset(void) {
  block_header first = {0, 1, 1, 12, 0, 1};
  block_header second = {1, 1, 1, 12, 0, 1};
  candidate_input one[1] = {zero_intra};
  begin_case("ports, order and reset");
  mdm_reset(4, 64);

  write_ok(0, ctrl(0), 0x01);
  write_ok(2, ctrl(1), 0x31);
  for (int n = 0; n < 3; n++) {
    for (int b = 0; b < 12; b++) {
      long long cycle = 10 + 12 * n + b;
      send_beats(cycle, 3, &second, one, 1, b, b + 1, 12);
      send_beats(cycle, 0, &first, one, 1, b, b + 1, 12);
    }
    first.block++;
    second.block++;
  }
  for (int n = 0; n < 3; n++) {
    expect_zero_block(0, 0, 1, 1 + n, 146);
    expect_zero_block(3, 1, 1, 1 + n, 146);
  }
  expect_no_decision(0);
  expect_no_decision(3);

  send_beats(60, 0, &first, one, 1, 0, 5, 12);
  write_ok(70, ERR_ENABLE_LO, 1);
  beat(70, 3, 1, 1, &first, 0, 0, NULL);
  expect_irq(80, 1);

  mdm_reset(4, 64);
  expect_no_decision(3);
  expect_irq(0, 0);
  expect_read(0, ctrl(1), 0);
  expect_read(2, ERR_STATUS_LO, 0);
  expect_read(4, ERR_ENABLE_LO, 0);
  expect_read(6, BANK_STATUS, 0);
  beat(10, 0, 0, 1, &first, 0, 0, NULL);
  expect_no_decision(0);
  expect_read(12, drop_count(0), 1);
  end_case();
}

int main(void) {
  test_forward();
  test_quantize();
  test_inverse();
  test_rate();
  test_lane();
  test_qp_and_scaling();
  test_reset_values();
  test_register_fields();
  test_commit_disabled();
  test_commit_frames();
  test_enable_and_frames();
  test_meetings();
  test_header_checks();
  test_errors_and_irq();
  test_drops();
  test_framing();
  test_decisions();
  test_random_decisions();
  test_banks();
  test_reduced_build();
  test_ports_and_reset();

  printf("%d cases passed, %d failed, %d checks\n", cases_passed, cases_failed, checks);
  return cases_failed ? 1 : 0;
}
