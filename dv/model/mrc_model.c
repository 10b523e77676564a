#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mrc_model.h"

// BUILD LIMITS
enum {
  MAX_PORTS = 4,
  MAX_STREAMS = 64,
  NUM_LEVELS = 5,
  STEP_SLOTS = 6,
  STEP_SLOT_I = 5,
  NUM_CLASSES = 3,
  NUM_THRESHOLDS = 5,
  TAG_SLOTS = 512,
  HISTORY_DEPTH = 16,
  FRAME_SLOTS = 4,
  RECORD_SLOTS = 4,
  SHADOW_WORDS = 9,
  WATCH_DEPTH = 16,
  TRACE_LINES = 48,
  TRACE_WIDTH = 160
};

#define NO_CYCLE (-1LL)
#define ALLOC_LIMIT ((1LL << 20) - 1)
#define AGE_GROUP_SHIFT 5  // a port's requests age in groups of 32
#define ENTRY_AGE_GROUPS 10

enum { STATE_DISABLED = 0, STATE_STARTING = 1, STATE_ACTIVE = 2, STATE_FLUSHING = 3 };

enum {
  STATUS_OK = 0,
  STATUS_CLAMPED = 1,
  STATUS_INACTIVE = 2,
  STATUS_PORT = 3,
  STATUS_FRAME = 4,
  STATUS_NO_RECORD = 5,
  STATUS_STREAM = 6
};

enum {
  ERR_STAT_CLAMPED = 0,
  ERR_NOT_ACTIVE = 1,
  ERR_WRONG_PORT = 2,
  ERR_BAD_FRAME = 3,
  ERR_UNKNOWN_FB = 4,
  ERR_FE_IGNORED = 5,
  ERR_BUF_OVERFLOW = 6,
  ERR_BUF_UNDERFLOW = 7,
  ERR_FB_TIMEOUT = 8,
  ERR_NO_RECORD = 9,
  ERR_COUNT = 10
};

#define ERR_MASK ((1u << ERR_COUNT) - 1)

// Per-stream words that change without an APB write of their own.
enum {
  WORD_STATUS,
  WORD_CTRL,
  WORD_JOB_FRAME,
  WORD_FULLNESS,
  WORD_ERROR,
  WORD_LEDGER_ALLOC,
  WORD_LEDGER_COMMITTED,
  WORD_LEDGER_OUTSTANDING,
  WORD_LEDGER_INFLIGHT,
  WORD_COUNT
};

enum { GLOBAL_IRQ_LO, GLOBAL_IRQ_HI, GLOBAL_IRQ_LINE, GLOBAL_WORD_COUNT };

// SPECIFICATION READINGS
// Open values that recur across the model are decided here.

// Error bits, status and ledger words may trail their event by this many
// cycles, so bits that changed within the window are not predicted.
#define READING_SETTLE_CYCLES 8

// Resolution class 3 takes the thresholds of class 2.
static uint32_t reading_resolution_class(uint32_t res_class) {
  return res_class > 2 ? 2 : res_class;
}

// The fullness, BUF_INIT and the watermarks are two's complement words.
static int64_t reading_signed_word(uint32_t word) { return (int64_t)(int32_t)word; }

#define FULLNESS_MAX ((1LL << 31) - 1)

// LOOP_CTRL fields
#define LOOP_CTRL_MASK 0x000FFF3Fu
#define LOOP_CTRL_RESET 0x00084810u
#define XI2_MAX ((1LL << 23) - 1)
#define SIGMA_LOW 1024
#define SIGMA_HIGH 16384
static uint32_t loop_qp_step(void);
static uint32_t loop_fit_spread(void);
static uint32_t loop_xi2_share(void);
static uint32_t loop_target_spread(void);

// A committed configuration is checked like a started one.
typedef struct {
  uint32_t port, res_class, gop_log2, qp_min, qp_max, buf_step;
  uint32_t blocks, hgops;
  uint32_t bits_per_frame, buf_size, buf_init, buf_high, buf_low;
  uint32_t weights_a, weights_b;
} stream_config;

static void reading_check_config(stream_config* cfg) {
  if (cfg->blocks == 0) cfg->blocks = 1;
  if (cfg->gop_log2 > 4) cfg->gop_log2 = 4;
  if (cfg->hgops == 0) cfg->hgops = 1;
  if (cfg->qp_max > 51) cfg->qp_max = 51;
  if (cfg->qp_min > cfg->qp_max) cfg->qp_min = cfg->qp_max;
}

// MODEL STATE
typedef struct {
  int valid;
  uint64_t frame;
  uint32_t level;
  int64_t target;
  uint32_t blocks, frame_qp, qp_min, qp_max;
  uint32_t sigma;
  int64_t xi2, log2_xi1;
  int64_t xoff;                       // offset inside log2_xi1, for the accuracy log
  int cprev_valid;
  uint64_t cprev;
  double cprev_real;
  double twin_sigma, twin_xi1, twin_xi2;
  int64_t buf_high, buf_low;
  uint32_t buf_step;
} frame_record;

typedef struct {
  int used;
  uint64_t frame;
  uint32_t level;
  int closed;
  long long end_cycle, timeout_cycle;
  int64_t alloc;
  int64_t committed;
  int64_t counted_alloc;
  int64_t outstanding_alloc;
  uint32_t outstanding;
  uint64_t sum_c, sum_mad, sum_vod, sum_p0, sum_qp;
  uint32_t count;
  double sum_c_real;
} ledger_frame;

typedef struct {
  uint64_t frame;
  int timed_out;
  uint32_t bits_avg, qp_avg, mad_avg, vod_avg;
} history_entry;

typedef struct {
  uint32_t sigma;
  int64_t xi2, log2_xi1;
  int cprev_valid;
  uint64_t cprev;
  double cprev_real;
  double twin_sigma, twin_xi1, twin_xi2;
  uint32_t fits, mad_pred, vod_pred, qp_last;
  history_entry history[HISTORY_DEPTH];
  int history_count, history_next;
} level_state;

typedef struct {
  int64_t period;                     // P
  int64_t remaining[NUM_LEVELS];      // Rem
  uint32_t left[NUM_LEVELS];
  int64_t javg[NUM_LEVELS];           // s7.8
  int seeded[NUM_LEVELS];
  int64_t pending_target[2];          // Tpend
  uint32_t hgops_begun;
  uint64_t anchor;
  int64_t xoff;                       // s3.12
  double twin_xoff;                   // log2 of the twin's xi1 factor
  int64_t even[NUM_LEVELS];           // Tmid
  uint32_t qp_prev[STEP_SLOTS];       // qprev, levels 0 to 4 and I
  int qp_valid[STEP_SLOTS];           // qvalid
} budget_state;

typedef struct {
  uint32_t value, known, volatile_bits;
  long long cycle[WATCH_DEPTH];
  uint32_t diff[WATCH_DEPTH];
  int next, count;
} watch;

typedef struct {
  int state;
  long long state_since, next_change;
  uint64_t generation;
  uint32_t ctrl_enable;
  uint32_t shadow[SHADOW_WORDS], shadow_known[SHADOW_WORDS];
  stream_config cfg;
  int config_unknown;
  uint64_t frame;
  int fe_taken;
  long long last_fe, fe_allowed;  // the next frame end is taken from fe_allowed on
  frame_record records[RECORD_SLOTS];
  level_state levels[NUM_LEVELS];
  budget_state budget;
  ledger_frame frames[FRAME_SLOTS];
  int64_t fullness, inflight;
  uint32_t ledger_bits_per_frame, ledger_buf_size;
  int ledger_update_pending;
  uint64_t ledger_update_frame;
  uint32_t ledger_next_bits_per_frame, ledger_next_buf_size;
  uint32_t errors, errors_unsure, error_enable;
  long long error_set_cycle[ERR_COUNT];
  int commit_pending, commit_carried, commit_limits_done, commit_rate_done;
  long long commit_write_cycle, commit_unknown_until;
  uint64_t commit_frame, commit_clear_frame;
  int commit_clear_known;
  stream_config commit_cfg;
  uint32_t job_frame_word;
  long long job_pending_until;
  int job_frame_uncertain;
  watch words[WORD_COUNT];
  char trace[TRACE_LINES][TRACE_WIDTH];
  int trace_next, trace_count;
} stream_state;

typedef struct {
  long long cycle;
  int port, stream, frame, block;
  uint32_t mad, vod, p0;
  uint64_t generation, frame_count;
  int served;
  int64_t alloc;
  int qp, status, twin_qp;
  int bound, tag, retired;
  long long port_number;   // requests its port accepted before it since reset
  long long death_number;  // the port's request whose acceptance ends its entry
} request_entry;

typedef struct {
  uint32_t guard_cycles, fb_timeout;
  uint32_t mad_max, vod_max, p0_max, block_cap, fallback_qp, loop_ctrl;
  uint32_t initqp_thresh[NUM_CLASSES][NUM_THRESHOLDS];
  uint32_t initqp_qp[NUM_THRESHOLDS + 1];
  uint32_t def_sigma[NUM_LEVELS], def_xi2[NUM_LEVELS], def_log2_xi1[NUM_LEVELS];
  uint32_t ctx_dbg_addr;
  int ctx_dbg_used;
} global_regs;

static struct {
  int num_ports, num_streams;
  long long now;
  global_regs regs;
  stream_state streams[MAX_STREAMS];
  request_entry* requests;
  int request_count, request_capacity;
  long long port_requests[MAX_PORTS];
  int live[MAX_PORTS][TAG_SLOTS];
  watch global_words[GLOBAL_WORD_COUNT];
  int faults;
  uint32_t inv1p0[256];
  uint32_t log2_tab[256];
  uint32_t exp2_tab[256];
} model;

// HELPERS
static int msb64(uint64_t x) { return 63 - __builtin_clzll(x); }

static uint32_t loop_qp_step(void) { return model.regs.loop_ctrl & 0x3F; }
static uint32_t loop_fit_spread(void) { return (model.regs.loop_ctrl >> 8) & 0xF; }
static uint32_t loop_xi2_share(void) { return (model.regs.loop_ctrl >> 12) & 0xF; }
static uint32_t loop_target_spread(void) { return (model.regs.loop_ctrl >> 16) & 0xF; }

static int64_t shift_right_floor(int64_t x, int s) {
  if (s >= 63) return x < 0 ? -1 : 0;
  return x >= 0 ? (x >> s) : ~((~x) >> s);
}

static int64_t clamp64(int64_t x, int64_t lo, int64_t hi) {
  return x < lo ? lo : (x > hi ? hi : x);
}

static int64_t min64(int64_t a, int64_t b) { return a < b ? a : b; }
static int64_t max64(int64_t a, int64_t b) { return a > b ? a : b; }

static uint64_t isqrt64(uint64_t x) {
  uint64_t root = 0;
  uint64_t bit = 1ull << 62;
  while (bit > x) bit >>= 2;
  while (bit != 0) {
    if (x >= root + bit) {
      x -= root + bit;
      root = (root >> 1) + bit;
    } else {
      root >>= 1;
    }
    bit >>= 2;
  }
  return root;
}

static uint32_t strobe_mask(int strb) {
  uint32_t mask = 0;
  for (int i = 0; i < 4; i++)
    if (strb & (1 << i)) mask |= 0xFFu << (8 * i);
  return mask;
}

static uint32_t merge_write(uint32_t old, uint32_t data, int strb, uint32_t field) {
  uint32_t bytes = strobe_mask(strb);
  return ((old & ~bytes) | (data & bytes)) & field;
}

static int64_t sign_extend(uint32_t value, int width) {
  uint64_t sign = 1ull << (width - 1);
  uint64_t v = value & ((1ull << width) - 1);
  return (int64_t)(v ^ sign) - (int64_t)sign;
}

static void fault(const char* fmt, ...) {
  va_list args;
  model.faults++;
  fprintf(stderr, "mrcm error: ");
  va_start(args, fmt);
  vfprintf(stderr, fmt, args);
  va_end(args);
  fprintf(stderr, "\n");
}

static void trace(stream_state* s, long long cycle, const char* fmt, ...) {
  va_list args;
  char* line = s->trace[s->trace_next];
  int used = snprintf(line, TRACE_WIDTH, "%10lld  ", cycle);
  va_start(args, fmt);
  vsnprintf(line + used, (size_t)(TRACE_WIDTH - used), fmt, args);
  va_end(args);
  s->trace_next = (s->trace_next + 1) % TRACE_LINES;
  if (s->trace_count < TRACE_LINES) s->trace_count++;
}

// TABLES
static void build_tables(void) {
  for (int p = 0; p < 256; p++) {
    uint64_t d = 256 + (uint64_t)p;
    model.inv1p0[p] = (uint32_t)(((1ull << 23) + d / 2) / d);
  }
  for (int m = 0; m < 256; m++) {
    model.log2_tab[m] = (uint32_t)floor(4096.0 * log2(1.0 + m / 256.0) + 0.5);
    model.exp2_tab[m] = (uint32_t)floor(32768.0 * pow(2.0, m / 256.0) + 0.5);
  }
}

static int64_t log2_fixed(uint64_t x) {
  int e = msb64(x);
  uint32_t m = e < 8 ? (uint32_t)((x << (8 - e)) & 255) : (uint32_t)((x >> (e - 8)) & 255);
  return 4096 * (int64_t)e + model.log2_tab[m];
}

// CODING STRUCTURE
static uint32_t level_of_position(uint32_t gop_log2, uint32_t position) {
  static const uint8_t g2[2] = {0, 1};
  static const uint8_t g4[4] = {0, 1, 2, 2};
  static const uint8_t g8[8] = {0, 1, 2, 3, 3, 2, 3, 3};
  static const uint8_t g16[16] = {0, 1, 2, 3, 4, 4, 3, 4, 4, 2, 3, 4, 4, 3, 4, 4};
  switch (gop_log2) {
    case 0: return 0;
    case 1: return g2[position & 1];
    case 2: return g4[position & 3];
    case 3: return g8[position & 7];
    default: return g16[position & 15];
  }
}

// Positions count from the anchor, the stream start or the first frame of a
// committed structure.
static uint32_t frame_position(const stream_state* s, uint64_t frame) {
  return (uint32_t)((frame - s->budget.anchor) & ((1ull << s->cfg.gop_log2) - 1));
}

static uint32_t frame_hgop(const stream_state* s, uint64_t frame) {
  return (uint32_t)(((frame - s->budget.anchor) >> s->cfg.gop_log2) % s->cfg.hgops);
}

// WATCHED WORDS
static void watch_reset(watch* w, uint32_t value, uint32_t known, uint32_t volatile_bits) {
  memset(w, 0, sizeof(*w));
  w->value = value;
  w->known = known;
  w->volatile_bits = volatile_bits;
}

static void watch_update(watch* w, long long cycle, uint32_t value, uint32_t known) {
  uint32_t diff = ((w->value ^ value) | (w->known ^ known)) & w->volatile_bits;
  w->value = value;
  w->known = known;
  if (diff == 0) return;
  w->cycle[w->next] = cycle;
  w->diff[w->next] = diff;
  w->next = (w->next + 1) % WATCH_DEPTH;
  if (w->count < WATCH_DEPTH) w->count++;
}

static uint32_t watch_unsettled(const watch* w, long long cycle) {
  uint32_t unsettled = 0;
  long long oldest = NO_CYCLE;
  for (int i = 0; i < w->count; i++) {
    if (w->cycle[i] > cycle - READING_SETTLE_CYCLES) unsettled |= w->diff[i];
    if (oldest == NO_CYCLE || w->cycle[i] < oldest) oldest = w->cycle[i];
  }
  if (w->count == WATCH_DEPTH && oldest > cycle - READING_SETTLE_CYCLES) unsettled = w->volatile_bits;
  return unsettled;
}

static ledger_frame* find_frame(stream_state* s, uint64_t frame) {
  for (int i = 0; i < FRAME_SLOTS; i++)
    if (s->frames[i].used && s->frames[i].frame == frame) return &s->frames[i];
  return NULL;
}

static void stream_words(stream_state* s, long long cycle, uint32_t value[], uint32_t known[]) {
  int active = s->state == STATE_ACTIVE;
  ledger_frame* current = active ? find_frame(s, s->frame) : NULL;

  value[WORD_STATUS] = (uint32_t)s->state | (uint32_t)((s->generation & 7) << 4);
  known[WORD_STATUS] = 0xFFFFFFFFu;
  if (active)
    value[WORD_STATUS] |= (uint32_t)((s->frame & 0xFFFF) << 16);
  else
    known[WORD_STATUS] = 0x0000FFFFu;

  value[WORD_CTRL] = s->ctrl_enable | (s->commit_pending ? 4u : 0u);
  known[WORD_CTRL] = cycle < s->commit_unknown_until ? ~4u : 0xFFFFFFFFu;

  value[WORD_JOB_FRAME] = s->job_frame_word;
  known[WORD_JOB_FRAME] =
      (cycle < s->job_pending_until || s->job_frame_uncertain) ? 0u : 0xFFFFFFFFu;

  value[WORD_FULLNESS] = (uint32_t)s->fullness;
  value[WORD_LEDGER_INFLIGHT] = (uint32_t)s->inflight;
  value[WORD_LEDGER_ALLOC] = current ? (uint32_t)current->alloc : 0;
  value[WORD_LEDGER_COMMITTED] = current ? (uint32_t)current->committed : 0;
  value[WORD_LEDGER_OUTSTANDING] = current ? (current->outstanding & 0x3FFFF) : 0;
  known[WORD_FULLNESS] = active ? 0xFFFFFFFFu : 0;
  known[WORD_LEDGER_INFLIGHT] = known[WORD_FULLNESS];
  known[WORD_LEDGER_ALLOC] = known[WORD_FULLNESS];
  known[WORD_LEDGER_COMMITTED] = known[WORD_FULLNESS];
  known[WORD_LEDGER_OUTSTANDING] = known[WORD_FULLNESS];

  value[WORD_ERROR] = s->errors;
  known[WORD_ERROR] = ~s->errors_unsure;
}

// IRQ summary per stream: bit 0 value, bit 1 known.
static int stream_irq(const stream_state* s) {
  uint32_t sure = s->errors & ~s->errors_unsure & s->error_enable;
  uint32_t maybe = s->errors_unsure & s->error_enable;
  if (sure) return 3;
  if (maybe) return 0;
  return 2;
}

static void global_words(uint32_t value[], uint32_t known[]) {
  int line_sure = 0, line_maybe = 0;
  for (int i = 0; i < GLOBAL_WORD_COUNT; i++) value[i] = known[i] = 0;
  for (int i = 0; i < model.num_streams; i++) {
    int irq = stream_irq(&model.streams[i]);
    int word = i < 32 ? GLOBAL_IRQ_LO : GLOBAL_IRQ_HI;
    uint32_t bit = 1u << (i & 31);
    if (irq & 1) value[word] |= bit;
    if (irq & 2) known[word] |= bit;
    if (irq == 3) line_sure = 1;
    if (irq == 0) line_maybe = 1;
  }
  for (int i = model.num_streams; i < MAX_STREAMS; i++)
    known[i < 32 ? GLOBAL_IRQ_LO : GLOBAL_IRQ_HI] |= 1u << (i & 31);
  value[GLOBAL_IRQ_LINE] = (uint32_t)line_sure;
  known[GLOBAL_IRQ_LINE] = (line_sure || !line_maybe) ? 1u : 0u;
}

static void refresh(stream_state* s, long long cycle) {
  uint32_t value[WORD_COUNT], known[WORD_COUNT];
  uint32_t gvalue[GLOBAL_WORD_COUNT], gknown[GLOBAL_WORD_COUNT];
  stream_words(s, cycle, value, known);
  for (int i = 0; i < WORD_COUNT; i++) watch_update(&s->words[i], cycle, value[i], known[i]);
  global_words(gvalue, gknown);
  for (int i = 0; i < GLOBAL_WORD_COUNT; i++)
    watch_update(&model.global_words[i], cycle, gvalue[i], gknown[i]);
}

// ERROR BITS
static void set_error(stream_state* s, int bit, long long cycle) {
  s->errors |= 1u << bit;
  s->errors_unsure &= ~(1u << bit);
  s->error_set_cycle[bit] = cycle;
  trace(s, cycle, "set errbit %d", bit);
  refresh(s, cycle);
}

// A W1C in the cycles after an event may meet the bit still on its way in,
// so the result is left open until the next event or a later W1C.
static void clear_errors(stream_state* s, uint32_t bits, long long cycle) {
  for (int bit = 0; bit < ERR_COUNT; bit++) {
    uint32_t one = 1u << bit;
    if (!(bits & one) || !((s->errors | s->errors_unsure) & one)) continue;
    if (s->error_set_cycle[bit] == cycle) continue;
    s->errors &= ~one;
    if (s->error_set_cycle[bit] != NO_CYCLE &&
        cycle - s->error_set_cycle[bit] < READING_SETTLE_CYCLES)
      s->errors_unsure |= one;
    else
      s->errors_unsure &= ~one;
  }
  trace(s, cycle, "w1c %03x -> errbits %03x unsure %03x", bits, s->errors, s->errors_unsure);
  refresh(s, cycle + 1);
}

// CONFIGURATION
static const uint32_t shadow_fields[SHADOW_WORDS] = {
    0x0F3F3F7Fu, 0x3F03FFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu,
    0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0x0000FFFFu};

static stream_config decode_shadow(const uint32_t shadow[]) {
  stream_config cfg;
  cfg.port = shadow[0] & 3;
  cfg.res_class = (shadow[0] >> 2) & 3;
  cfg.gop_log2 = (shadow[0] >> 4) & 7;
  cfg.qp_min = (shadow[0] >> 8) & 63;
  cfg.qp_max = (shadow[0] >> 16) & 63;
  cfg.buf_step = (shadow[0] >> 24) & 15;
  cfg.blocks = shadow[1] & 0x3FFFF;
  cfg.hgops = (shadow[1] >> 24) & 63;
  cfg.bits_per_frame = shadow[2];
  cfg.buf_size = shadow[3];
  cfg.buf_init = shadow[4];
  cfg.buf_high = shadow[5];
  cfg.buf_low = shadow[6];
  cfg.weights_a = shadow[7];
  cfg.weights_b = shadow[8];
  reading_check_config(&cfg);
  return cfg;
}

// REAL-VALUED FIT
// The twin's sigma, xi1 and xi2 come from the paper's three steps in double
// precision over the level's history, and are kept when the result is singular
// or not physical.
typedef struct {
  double bits, q, sqrt_mad, sqrt_vod;
} twin_point;

static int twin_points(const level_state* lv, twin_point points[]) {
  int count = lv->history_count;
  for (int i = 0; i < count; i++) {
    const history_entry* h =
        &lv->history[(lv->history_next - count + i + HISTORY_DEPTH) % HISTORY_DEPTH];
    points[i].bits = h->bits_avg / 16.0;
    points[i].q = pow(2.0, (h->qp_avg / 16.0 - 4.0) / 6.0);
    points[i].sqrt_mad = sqrt(h->mad_avg / 16.0);
    points[i].sqrt_vod = sqrt(h->vod_avg / 16.0);
  }
  return count;
}

// A history whose Z hardly varies cannot split xi1 from xi2, so the twin
// keeps xi2 and fits xi1 through the mean, as the bit-exact fit does.
static int twin_fit_xi(const twin_point points[], int count, double sigma, double held,
                       double* xi1, double* xi2, int* near_singular) {
  double sum_s = 0, sum_z = 0, sum_sz = 0, sum_zz = 0;
  for (int i = 0; i < count; i++) {
    const twin_point* p = &points[i];
    double z = sqrt((sigma * p->sqrt_vod + p->sqrt_mad) / p->q);
    sum_s += p->bits;
    sum_z += z;
    sum_sz += p->bits * z;
    sum_zz += z * z;
  }
  double det = count * sum_zz - sum_z * sum_z;
  double bound = fmin((sum_s / count) * loop_xi2_share() / 16.0, XI2_MAX / 16.0);
  if (!(det > 1e-9 * count * sum_zz)) return 0;
  *near_singular = det <= sum_z * sum_z / (double)(1u << loop_fit_spread());
  if (*near_singular) {
    *xi2 = fmin(fmax(held, 0.0), bound);
  } else {
    *xi1 = (count * sum_sz - sum_s * sum_z) / det;
    if (!(*xi1 > 0)) return 0;
    *xi2 = (sum_s - *xi1 * sum_z) / count;
    if (*xi2 >= 0 && *xi2 <= bound) return 1;
    *xi2 = fmin(fmax(*xi2, 0.0), bound);
  }
  *xi1 = (sum_s - count * *xi2) / sum_z;
  return *xi1 > 0;
}

static void twin_fit_sigma(const twin_point points[], int count, double xi1, double xi2,
                           double* sigma) {
  double num = 0, den = 0;
  for (int i = 0; i < count; i++) {
    const twin_point* p = &points[i];
    double y = (p->bits - xi2) / xi1;
    num += y * y * p->sqrt_vod / p->q - p->sqrt_vod * p->sqrt_mad / (p->q * p->q);
    den += p->sqrt_vod * p->sqrt_vod / (p->q * p->q);
  }
  if (den > 0) *sigma = num / den;
}

static void twin_fit(level_state* lv) {
  twin_point points[HISTORY_DEPTH];
  int count = twin_points(lv, points);
  double sigma = lv->twin_sigma, xi1, xi2;
  int near_singular;
  if (count < 2) return;
  if (!twin_fit_xi(points, count, sigma, lv->twin_xi2, &xi1, &xi2, &near_singular)) return;
  if (!near_singular) twin_fit_sigma(points, count, xi1, xi2, &sigma);
  if (!(sigma > 0)) return;
  sigma = fmin(fmax(sigma, SIGMA_LOW / 4096.0), SIGMA_HIGH / 4096.0);
  if (!twin_fit_xi(points, count, sigma, lv->twin_xi2, &xi1, &xi2, &near_singular)) return;
  lv->twin_sigma = sigma;
  lv->twin_xi1 = xi1;
  lv->twin_xi2 = xi2;
}

// The twin's offset is the same correction in double precision: the factor
// on xi1 that makes the level's real-valued model meet the newest entry.
static void twin_model_offset(stream_state* s, const level_state* lv) {
  twin_point points[HISTORY_DEPTH];
  int count = twin_points(lv, points);
  if (count == 0) return;
  const twin_point* p = &points[count - 1];
  double z = sqrt((lv->twin_sigma * p->sqrt_vod + p->sqrt_mad) / p->q);
  double x = p->bits - lv->twin_xi2;
  if (!(z > 0) || !(x > 0) || !(lv->twin_xi1 > 0)) return;
  s->budget.twin_xoff = fmin(fmax(log2(x / (z * lv->twin_xi1)), -4.0), 4.0);
}

// FRAME RECORDS
static int64_t initial_frame_qp(const stream_config* cfg, uint32_t level) {
  const global_regs* regs = &model.regs;
  uint32_t res_class = reading_resolution_class(cfg->res_class);
  int met = 0;
  for (int i = 0; i < NUM_THRESHOLDS; i++)
    if ((uint64_t)cfg->bits_per_frame >= (uint64_t)regs->initqp_thresh[res_class][i] * cfg->blocks)
      met++;
  int64_t qp0 = regs->initqp_qp[met];
  return level == 0 ? qp0 : qp0 + level + 1;
}

static void prepare_record(stream_state* s, uint64_t record, long long cycle);
static void fit_level(stream_state* s, level_state* lv, const ledger_frame* lf,
                      long long cycle);
static void alloc_charge(stream_state* s, uint64_t frame, int64_t bits);
static void alloc_model_offset(stream_state* s, const level_state* lv);

static void write_history(stream_state* s, ledger_frame* lf, int64_t bits, int timed_out) {
  if (lf->count == 0) return;
  level_state* lv = &s->levels[lf->level];
  history_entry* h = &lv->history[lv->history_next];
  h->frame = lf->frame;
  h->timed_out = timed_out;
  h->bits_avg = (uint32_t)((16 * (uint64_t)bits) / lf->count);
  h->qp_avg = (uint32_t)((16 * lf->sum_qp) / lf->count);
  h->mad_avg = (uint32_t)(lf->sum_mad / lf->count);
  h->vod_avg = (uint32_t)(lf->sum_vod / lf->count);
  lv->history_next = (lv->history_next + 1) % HISTORY_DEPTH;
  if (lv->history_count < HISTORY_DEPTH) lv->history_count++;
}

static const frame_record* find_record(const stream_state* s, uint64_t frame) {
  const frame_record* rec = &s->records[frame % RECORD_SLOTS];
  return (rec->valid && rec->frame == frame) ? rec : NULL;
}

static ledger_frame* open_frame(stream_state* s, uint64_t frame) {
  const frame_record* rec = find_record(s, frame);
  for (int i = 0; i < FRAME_SLOTS; i++) {
    if (!s->frames[i].used) {
      ledger_frame* lf = &s->frames[i];
      memset(lf, 0, sizeof(*lf));
      lf->used = 1;
      lf->frame = frame;
      lf->level = rec ? rec->level : level_of_position(s->cfg.gop_log2, frame_position(s, frame));
      return lf;
    }
  }
  fault("stream %d has more open frames than the guard allows", (int)(s - model.streams));
  return NULL;
}

// ENTRY AGE
// Each port numbers its accepted requests, gated ones included, and the entry
// of request n dies when the port accepts the first request of age group
// floor(n / 32) + 10.
static long long entry_death(long long port_number) {
  return ((port_number >> AGE_GROUP_SHIFT) + ENTRY_AGE_GROUPS) << AGE_GROUP_SHIFT;
}

// Each wait takes the GUARD_CYCLES value in force in its first cycle, and 0
// counts as 1.
static long long guard_wait(void) {
  return model.regs.guard_cycles == 0 ? 1 : (long long)model.regs.guard_cycles;
}

// STREAM STATES
static void start_stream(stream_state* s, long long cycle) {
  int index = (int)(s - model.streams);
  const global_regs* regs = &model.regs;

  s->config_unknown = 0;
  for (int i = 0; i < SHADOW_WORDS; i++)
    if ((s->shadow_known[i] & shadow_fields[i]) != shadow_fields[i]) s->config_unknown = 1;
  if (s->config_unknown)
    fprintf(stderr, "mrcm: stream %d started with unwritten shadow bits, taken as zero\n", index);
  s->cfg = decode_shadow(s->shadow);

  s->state = STATE_STARTING;
  s->state_since = cycle;
  s->next_change = cycle + guard_wait();
  s->frame = 0;
  s->fe_taken = 0;
  s->last_fe = NO_CYCLE;
  s->fe_allowed = NO_CYCLE;

  s->fullness = reading_signed_word(s->cfg.buf_init);
  s->inflight = 0;
  s->ledger_bits_per_frame = s->cfg.bits_per_frame;
  s->ledger_buf_size = s->cfg.buf_size;
  s->ledger_update_pending = 0;
  memset(s->frames, 0, sizeof(s->frames));

  memset(&s->budget, 0, sizeof(s->budget));
  for (int l = 0; l < NUM_LEVELS; l++) {
    level_state* lv = &s->levels[l];
    memset(lv, 0, sizeof(*lv));
    lv->sigma = regs->def_sigma[l] & 0xFFFF;
    lv->xi2 = sign_extend(regs->def_xi2[l], 24);
    lv->log2_xi1 = sign_extend(regs->def_log2_xi1[l], 20);
    lv->twin_sigma = lv->sigma / 4096.0;
    lv->twin_xi1 = pow(2.0, (double)lv->log2_xi1 / 4096.0);
    lv->twin_xi2 = (double)lv->xi2 / 16.0;
  }

  s->commit_pending = 0;
  s->commit_carried = 0;
  memset(s->records, 0, sizeof(s->records));
  prepare_record(s, 0, cycle);
  prepare_record(s, 1, cycle);

  trace(s, cycle, "STARTING port %u N %u G %u bpf %u init %lld guard %lld", s->cfg.port,
        s->cfg.blocks, 1u << s->cfg.gop_log2, s->cfg.bits_per_frame, (long long)s->fullness,
        s->next_change - cycle);
  refresh(s, cycle);
}

static void enter_flush(stream_state* s, long long cycle) {
  s->state = STATE_FLUSHING;
  s->state_since = cycle;
  s->next_change = cycle + guard_wait();
  s->generation++;
  memset(s->frames, 0, sizeof(s->frames));
  s->inflight = 0;
  s->commit_pending = 0;
  s->commit_carried = 0;
  s->job_frame_uncertain = 1;
  trace(s, cycle, "FLUSHING generation %llu", (unsigned long long)s->generation);
  refresh(s, cycle);
}

static void stream_transition(stream_state* s) {
  long long cycle = s->next_change;
  s->next_change = NO_CYCLE;
  if (s->state == STATE_STARTING) {
    s->state = STATE_ACTIVE;
    s->state_since = cycle;
    s->frame = 0;
    open_frame(s, 0);
    trace(s, cycle, "ACTIVE");
    refresh(s, cycle);
  } else if (s->state == STATE_FLUSHING) {
    s->state = STATE_DISABLED;
    s->state_since = cycle;
    trace(s, cycle, "DISABLED");
    refresh(s, cycle);
    if (s->ctrl_enable) start_stream(s, cycle);
  }
}

// LEDGER
static void run_job(stream_state* s, ledger_frame* lf, int64_t bits, long long cycle);

// The job of a frame needs the frame's bits, so it runs when the frame closes.
static void complete_frame(stream_state* s, ledger_frame* lf, int64_t bits, int timed_out,
                           long long cycle) {
  write_history(s, lf, bits, timed_out);
  run_job(s, lf, bits, cycle);
  lf->used = 0;
}

static void frame_timeout(stream_state* s, ledger_frame* lf) {
  long long cycle = lf->timeout_cycle;
  int64_t estimate = lf->committed + lf->outstanding_alloc;
  s->inflight -= lf->outstanding_alloc;
  trace(s, cycle, "timeout frame %llu outstanding %u estimate %lld",
        (unsigned long long)lf->frame, lf->outstanding, (long long)estimate);
  complete_frame(s, lf, estimate, 1, cycle);
  set_error(s, ERR_FB_TIMEOUT, cycle);
}

static void count_feedback(stream_state* s, ledger_frame* lf, const request_entry* entry,
                           uint32_t bits, long long cycle) {
  lf->committed += bits;
  lf->counted_alloc += entry->alloc;
  lf->outstanding_alloc -= entry->alloc;
  lf->outstanding--;
  s->inflight -= entry->alloc;
  int64_t sum = s->fullness + bits;
  s->fullness = min64(sum, FULLNESS_MAX);
  trace(s, cycle, "feedback frame %llu block %d bits %u alloc %lld fullness %lld",
        (unsigned long long)lf->frame, entry->block, bits, (long long)entry->alloc,
        (long long)s->fullness);
  if (sum > (int64_t)s->ledger_buf_size) set_error(s, ERR_BUF_OVERFLOW, cycle);
  if (lf->closed && lf->outstanding == 0) complete_frame(s, lf, lf->committed, 0, cycle);
  refresh(s, cycle);
}

// TIMED EVENTS
// Stream transitions of cycle t come before every transfer of cycle t.
// Timeouts of cycle t come after its requests and before its feedback.
static void advance(long long cycle, int include_timeouts_now) {
  if (cycle < model.now) fault("cycle %lld is earlier than cycle %lld", cycle, model.now);
  model.now = cycle;
  for (int i = 0; i < model.num_streams; i++) {
    stream_state* s = &model.streams[i];
    for (;;) {
      ledger_frame* due = NULL;
      for (int j = 0; j < FRAME_SLOTS; j++) {
        ledger_frame* lf = &s->frames[j];
        if (!lf->used || !lf->closed || lf->outstanding == 0) continue;
        if (lf->timeout_cycle > cycle || (lf->timeout_cycle == cycle && !include_timeouts_now))
          continue;
        if (!due || lf->timeout_cycle < due->timeout_cycle) due = lf;
      }
      int transition = s->next_change != NO_CYCLE && s->next_change <= cycle;
      if (transition && (!due || s->next_change <= due->timeout_cycle))
        stream_transition(s);
      else if (due)
        frame_timeout(s, due);
      else
        break;
    }
  }
}

// COMMIT
static void apply_limits(stream_state* s) {
  s->cfg.weights_a = s->commit_cfg.weights_a;
  s->cfg.weights_b = s->commit_cfg.weights_b;
  s->cfg.qp_min = s->commit_cfg.qp_min;
  s->cfg.qp_max = s->commit_cfg.qp_max;
  s->cfg.buf_high = s->commit_cfg.buf_high;
  s->cfg.buf_low = s->commit_cfg.buf_low;
  s->cfg.buf_step = s->commit_cfg.buf_step;
  s->commit_limits_done = 1;
}

static void apply_rate(stream_state* s, uint64_t frame) {
  s->cfg.bits_per_frame = s->commit_cfg.bits_per_frame;
  s->cfg.gop_log2 = s->commit_cfg.gop_log2;
  s->cfg.hgops = s->commit_cfg.hgops;
  s->cfg.blocks = s->commit_cfg.blocks;
  s->cfg.res_class = s->commit_cfg.res_class;
  s->cfg.buf_size = s->commit_cfg.buf_size;
  s->ledger_update_pending = 1;
  s->ledger_update_frame = frame;
  s->ledger_next_bits_per_frame = s->commit_cfg.bits_per_frame;
  s->ledger_next_buf_size = s->commit_cfg.buf_size;
  s->budget.anchor = frame;
  s->budget.hgops_begun = 0;
  memset(s->budget.seeded, 0, sizeof(s->budget.seeded));
  memset(s->budget.qp_valid, 0, sizeof(s->budget.qp_valid));
  s->commit_rate_done = 1;
}

// Both boundaries are found with the structure in force before either group
// is applied.
static void alloc_step1_commit(stream_state* s, uint64_t record, long long cycle) {
  if (!s->commit_pending || !s->commit_carried || record < s->commit_frame + 2) return;
  int begins_hgop = frame_position(s, record) == 0;
  int begins_period = begins_hgop && frame_hgop(s, record) == 0;
  if (!s->commit_limits_done && begins_hgop) apply_limits(s);
  if (!s->commit_rate_done && begins_period) apply_rate(s, record);
  if (s->commit_limits_done && s->commit_rate_done && !s->commit_clear_known) {
    s->commit_clear_known = 1;
    s->commit_clear_frame = record - 1;
    trace(s, cycle, "commit applied from record %llu", (unsigned long long)record);
  }
}

// FRAME END AND JOBS
static void run_job(stream_state* s, ledger_frame* lf, int64_t bits, long long cycle) {
  level_state* lv = &s->levels[lf->level];
  if (lf->count > 0) {
    lv->cprev = lf->sum_c / lf->count;
    lv->cprev_real = lf->sum_c_real / lf->count;
    lv->cprev_valid = 1;
    fit_level(s, lv, lf, cycle);
    twin_fit(lv);
    alloc_model_offset(s, lv);
    twin_model_offset(s, lv);
  }
  alloc_charge(s, lf->frame, bits);
  prepare_record(s, lf->frame + 2, cycle);
  trace(s, cycle, "job %llu done", (unsigned long long)lf->frame);
}

static int frame_end_taken(const stream_state* s, long long cycle) {
  if (s->state != STATE_ACTIVE) return 0;
  if (s->fe_taken && cycle < s->fe_allowed) return 0;
  return 1;
}

static void take_frame_end(stream_state* s, long long cycle) {
  ledger_frame* closing = find_frame(s, s->frame);
  if (!closing) {
    fault("stream %d has no ledger frame %llu", (int)(s - model.streams),
          (unsigned long long)s->frame);
    return;
  }

  s->fullness -= s->ledger_bits_per_frame;
  if (s->fullness < 0) {
    s->fullness = 0;
    set_error(s, ERR_BUF_UNDERFLOW, cycle);
  }

  if (s->commit_pending && !s->commit_carried && s->commit_write_cycle < cycle) {
    s->commit_carried = 1;
    s->commit_frame = s->frame;
    s->commit_cfg = decode_shadow(s->shadow);
  }

  if (s->commit_pending && s->commit_clear_known && s->frame == s->commit_clear_frame) {
    s->commit_pending = 0;
    s->commit_unknown_until = cycle + guard_wait();
    trace(s, cycle, "commit retires with job %llu", (unsigned long long)s->frame);
  }

  closing->closed = 1;
  closing->end_cycle = cycle;
  closing->timeout_cycle = cycle + model.regs.fb_timeout;
  s->job_frame_word = 0x80000000u | (uint32_t)(closing->frame & 0xFFFF);
  s->job_pending_until = cycle + guard_wait();
  s->job_frame_uncertain = 0;
  trace(s, cycle, "frame end %llu taken, count %u alloc %lld fullness %lld",
        (unsigned long long)s->frame, closing->count, (long long)closing->alloc,
        (long long)s->fullness);
  if (closing->outstanding == 0) complete_frame(s, closing, closing->committed, 0, cycle);

  s->frame++;
  s->fe_taken = 1;
  s->last_fe = cycle;
  s->fe_allowed = cycle + guard_wait();
  open_frame(s, s->frame);
  if (s->ledger_update_pending && s->ledger_update_frame == s->frame) {
    s->ledger_bits_per_frame = s->ledger_next_bits_per_frame;
    s->ledger_buf_size = s->ledger_next_buf_size;
    s->ledger_update_pending = 0;
  }
  refresh(s, cycle);
}

void mrcm_frame_end(long long cycle, const svBitVecVal* mask) {
  advance(cycle, 0);
  for (int i = 0; i < model.num_streams; i++) {
    if (!((mask[i / 32] >> (i % 32)) & 1)) continue;
    stream_state* s = &model.streams[i];
    if (frame_end_taken(s, cycle)) {
      take_frame_end(s, cycle);
    } else {
      trace(s, cycle, "frame end ignored in state %d", s->state);
      set_error(s, ERR_FE_IGNORED, cycle);
    }
  }
}

// BLOCK QP
typedef struct {
  uint32_t mad, vod, p0, block;
  const frame_record* rec;
  int64_t a, sum_c, d, fullness, inflight;
  uint32_t mad_max, vod_max, p0_max, block_cap;
} block_inputs;

typedef struct {
  uint32_t mad, vod, p0, v;
  int clamped;
  int64_t sm, sv, c, nm;
  int64_t r, rem;
  int64_t num, den;
  int64_t q;
  int s;
  int64_t bs, bc, b;
  int64_t raw, qp;
} block_result;

typedef struct {
  int64_t q;
  int s;
} ratio_value;

static void step1_clamp(const block_inputs* in, block_result* out) {
  uint32_t n = in->rec->blocks;
  out->mad = in->mad > in->mad_max ? in->mad_max : in->mad;
  out->vod = in->vod > in->vod_max ? in->vod_max : in->vod;
  out->p0 = in->p0 > in->p0_max ? in->p0_max : in->p0;
  out->v = in->block >= n ? n - 1 : in->block;
  out->clamped = in->mad > in->mad_max || in->vod > in->vod_max || in->p0 > in->p0_max ||
                 in->block >= n;
}

static void step2_square_roots(block_result* out) {
  out->sm = (int64_t)isqrt64((uint64_t)out->mad << 8);
  out->sv = (int64_t)isqrt64((uint64_t)out->vod << 8);
}

static void step3_complexity(const block_inputs* in, block_result* out) {
  out->c = ((out->sv + out->sm) * (int64_t)model.inv1p0[out->p0]) >> 15;
  out->nm = (((int64_t)in->rec->sigma * out->sv) >> 12) + out->sm;
}

static void step4_remaining_bits(const block_inputs* in, block_result* out) {
  out->r = in->rec->target - in->a - in->d;
  out->rem = (int64_t)in->rec->blocks - out->v;
}

static void step5_share_operands(const block_inputs* in, block_result* out) {
  int64_t n = in->rec->blocks;
  int64_t v = out->v;
  if (v == 0 && in->rec->cprev_valid) {
    out->num = out->c;
    out->den = out->c + (int64_t)in->rec->cprev * (n - 1);
  } else if (v == 0) {
    out->num = 1;
    out->den = n;
  } else {
    out->num = out->c * v;
    out->den = out->c * v + in->sum_c * (n - v - 1);
  }
  if (out->den == 0) {
    out->num = 1;
    out->den = out->rem;
  }
}

static int64_t norm16(int64_t x) {
  int e = msb64((uint64_t)x);
  return e <= 15 ? x << (15 - e) : x >> (e - 15);
}

static ratio_value step6_ratio(int64_t num, int64_t den) {
  ratio_value r;
  if (num == 0) {
    r.q = 0;
    r.s = 0;
    return r;
  }
  int64_t mn = norm16(num);
  int64_t md = norm16(den);
  r.q = (mn * 4096) / md;
  r.s = 12 + msb64((uint64_t)den) - msb64((uint64_t)num);
  return r;
}

static void step7_block_target(const block_inputs* in, block_result* out) {
  ratio_value share = step6_ratio(out->num, out->den);
  out->q = share.q;
  out->s = share.s;
  if (out->r <= 0) {
    out->bs = out->bc = out->b = 0;
    return;
  }
  out->bs = shift_right_floor(out->r * share.q, share.s);
  if ((int64_t)in->block_cap < out->rem) {
    ratio_value cap = step6_ratio(in->block_cap, out->rem);
    out->bc = shift_right_floor(out->r * cap.q, cap.s);
  } else {
    out->bc = out->r;
  }
  out->b = min64(min64(out->bs, out->bc), ALLOC_LIMIT);
}

static void step8_model_inversion(const block_inputs* in, block_result* out) {
  const frame_record* rec = in->rec;
  if (out->nm == 0) {
    out->raw = rec->qp_min;
  } else if ((out->b << 4) <= rec->xi2) {
    out->raw = rec->qp_max;
  } else {
    int64_t x = (out->b << 4) - rec->xi2;
    int64_t lq = log2_fixed((uint64_t)out->nm) - 6 * 4096 -
                 2 * (log2_fixed((uint64_t)x) - 4 * 4096 - rec->log2_xi1);
    int64_t q12 = 6 * lq + 4 * 4096;
    out->raw = clamp64(shift_right_floor(q12 + 2048, 12), 0, 63);
  }
}

static void step9_clamps(const block_inputs* in, block_result* out) {
  const frame_record* rec = in->rec;
  int64_t frame_qp = rec->frame_qp;
  int64_t qp = clamp64(out->raw, frame_qp - 2, frame_qp + 2);
  int64_t predicted = in->fullness + in->inflight;
  if (predicted > rec->buf_high)
    qp = max64(qp, frame_qp + rec->buf_step);
  else if (predicted < rec->buf_low)
    qp = min64(qp, frame_qp - rec->buf_step);
  out->qp = clamp64(qp, rec->qp_min, rec->qp_max);
}

static void block_qp(const block_inputs* in, block_result* out) {
  memset(out, 0, sizeof(*out));
  step1_clamp(in, out);
  step2_square_roots(out);
  step3_complexity(in, out);
  step4_remaining_bits(in, out);
  step5_share_operands(in, out);
  step7_block_target(in, out);
  step8_model_inversion(in, out);
  step9_clamps(in, out);
}

static void step10_update(stream_state* s, ledger_frame* lf, const block_result* out,
                          double c_real) {
  lf->alloc += out->b;
  lf->outstanding_alloc += out->b;
  lf->outstanding++;
  s->inflight += out->b;
  lf->sum_c += (uint64_t)out->c;
  lf->sum_c_real += c_real;
  lf->sum_mad += out->mad;
  lf->sum_vod += out->vod;
  lf->sum_p0 += out->p0;
  lf->sum_qp += (uint64_t)out->qp;
  lf->count++;
}

// MODEL FIT
enum { FIT_OK, FIT_SINGULAR, FIT_NON_PHYSICAL };

#define FIT_BOUND (1LL << 44)

typedef struct {
  int64_t s, a, b;
} fit_entry;

typedef struct {
  int near_singular;
  int64_t xi2;
  ratio_value xi1, inverse;
} linear_fit;

static int64_t floor_div(int64_t a, int64_t b) {
  int64_t q = a / b;
  return (a % b != 0 && (a < 0) != (b < 0)) ? q - 1 : q;
}

static int64_t sign_of(int64_t x) { return x > 0 ? 1 : (x < 0 ? -1 : 0); }

// min(x * 2^k, bound) for x >= 0, with the bound taken on the exact value.
static int64_t scale_bounded(int64_t x, int k, int64_t bound) {
  if (k < 0) return min64(shift_right_floor(x, -k), bound);
  if (x == 0) return 0;
  if (k >= 62 || x > (bound >> k)) return bound;
  return min64(x << k, bound);
}

// ROUNDING
// The fit rounds its square roots, ratios and right shifts to nearest, ties up.
static int64_t isqrt_round(uint64_t x) { return (int64_t)((isqrt64(x << 2) + 1) >> 1); }

static int64_t scale_round(int64_t x, int k, int64_t bound) {
  if (k >= 0) return scale_bounded(x, k, bound);
  if (-k >= 63) return 0;
  return min64((x + (1LL << (-k - 1))) >> -k, bound);
}

static ratio_value ratio_round(int64_t num, int64_t den) {
  ratio_value r = step6_ratio(num, den);
  if (num == 0) return r;
  int64_t mn = norm16(num);
  int64_t md = norm16(den);
  r.q = min64((mn * 8192 + md) / (2 * md), 8191);
  return r;
}

static const history_entry* history_at(const level_state* lv, int i, int n) {
  return &lv->history[(lv->history_next - n + i + 2 * HISTORY_DEPTH) % HISTORY_DEPTH];
}

static int fit_entries(const level_state* lv, fit_entry entries[]) {
  int n = lv->history_count;
  for (int i = 0; i < n; i++) {
    const history_entry* h = history_at(lv, i, n);
    int64_t sv = isqrt_round((uint64_t)h->vod_avg << 8);
    int64_t sm = isqrt_round((uint64_t)h->mad_avg << 8);
    int64_t t = 64 - (int64_t)h->qp_avg;
    int64_t e = floor_div(t, 96);
    int64_t r = t - 96 * e;
    int64_t m = (8 * r) / 3;
    int64_t exp2 = model.exp2_tab[m];
    entries[i].s = h->bits_avg;
    entries[i].a = (sv * exp2) >> (5 - e);
    entries[i].b = (sm * exp2) >> (5 - e);
  }
  return n;
}

static int64_t fit_regressor(const fit_entry* entry, uint32_t sigma) {
  int64_t w = (((int64_t)sigma * entry->a) >> 12) + entry->b;
  return isqrt_round((uint64_t)w << 8);
}

static int fit_linear_step(const fit_entry entries[], int n, uint32_t sigma, int64_t held,
                           linear_fit* out) {
  int64_t sz = 0, ss = 0, szz = 0, szs = 0;
  for (int i = 0; i < n; i++) {
    int64_t z = fit_regressor(&entries[i], sigma);
    sz += z;
    ss += entries[i].s;
    szz += z * z;
    szs += z * entries[i].s;
  }
  int64_t det = n * szz - sz * sz;
  int64_t num = n * szs - sz * ss;
  if (det <= ((n * szz) >> 10)) return FIT_SINGULAR;
  int64_t bound = min64((floor_div(ss, n) * (int64_t)loop_xi2_share()) >> 4, XI2_MAX);

  out->near_singular = det <= ((sz * sz) >> loop_fit_spread());
  if (out->near_singular) {
    out->xi2 = clamp64(held, 0, bound);
  } else {
    if (num <= 0) return FIT_NON_PHYSICAL;
    out->xi1 = ratio_round(num, det);
    int64_t p = scale_round(out->xi1.q * sz, -out->xi1.s, FIT_BOUND);
    int64_t x = floor_div(ss - p + n / 2, n);
    if (n % 2 == 0 && x * n == ss - p + n / 2 && (x & 1)) x--;
    out->xi2 = clamp64(x, 0, bound);
    if (x == out->xi2) {
      out->inverse = ratio_round(det, num);
      return FIT_OK;
    }
  }

  // xi1 alone
  int64_t rest = ss - n * out->xi2;
  if (rest <= 0) return FIT_NON_PHYSICAL;
  out->xi1 = ratio_round(rest, sz);
  out->inverse = ratio_round(sz, rest);
  return FIT_OK;
}

static int fit_sigma_step(const fit_entry entries[], int n, const linear_fit* first,
                          uint32_t g0, uint32_t* g1) {
  int64_t sn = 0, sd = 0;
  for (int i = 0; i < n; i++) {
    int64_t d = entries[i].s - first->xi2;
    int64_t magnitude = d < 0 ? -d : d;
    int64_t u = sign_of(d) *
                scale_round(magnitude * first->inverse.q, -first->inverse.s, (1LL << 20) - 1);
    int64_t t = (u * u + 128) >> 8;
    sn += (t - entries[i].b) * entries[i].a;
    sd += entries[i].a * entries[i].a;
  }
  if (sd == 0) {
    *g1 = g0;
    return FIT_OK;
  }
  if (sn <= 0) return FIT_NON_PHYSICAL;
  ratio_value sigma = ratio_round(sn, sd);
  *g1 = (uint32_t)scale_round(sigma.q, 12 - sigma.s, 65535);
  return *g1 == 0 ? FIT_NON_PHYSICAL : FIT_OK;
}

static int fit_model(level_state* lv) {
  fit_entry entries[HISTORY_DEPTH];
  linear_fit first, last;
  uint32_t g0 = lv->sigma, g1 = g0;
  int n = fit_entries(lv, entries);
  int result;

  if (n < 2) return FIT_SINGULAR;
  result = fit_linear_step(entries, n, g0, lv->xi2, &first);
  if (result == FIT_OK && !first.near_singular)
    result = fit_sigma_step(entries, n, &first, g0, &g1);
  if (result != FIT_OK) return result;
  g1 = (uint32_t)clamp64(g1, SIGMA_LOW, SIGMA_HIGH);
  result = fit_linear_step(entries, n, g1, lv->xi2, &last);
  if (result != FIT_OK) return result;

  lv->sigma = g1;
  lv->xi2 = last.xi2;
  lv->log2_xi1 = clamp64(log2_fixed((uint64_t)last.xi1.q) - 4096 * (int64_t)last.xi1.s + 8 * 4096,
                         -(1LL << 19), (1LL << 19) - 1);
  if (lv->fits < 31) lv->fits++;
  return FIT_OK;
}

static int64_t fit_predictor(const level_state* lv, int statistic, int64_t max) {
  int n = lv->history_count;
  int64_t x[HISTORY_DEPTH] = {0};
  if (n == 0) return 0;
  for (int i = 0; i < n; i++) {
    const history_entry* h = history_at(lv, i, n);
    x[i] = statistic ? h->vod_avg : h->mad_avg;
  }
  int64_t last = x[n - 1];
  int64_t prediction = last;
  if (n >= 3) {
    int64_t p = n - 1, sx = 0, sy = 0, sxx = 0, sxy = 0;
    for (int i = 0; i < p; i++) {
      sx += x[i];
      sy += x[i + 1];
      sxx += x[i] * x[i];
      sxy += x[i] * x[i + 1];
    }
    int64_t dp = p * sxx - sx * sx;
    int64_t np = p * sxy - sx * sy;
    if (dp > ((p * sxx) >> 10)) {
      int64_t g = p * last - sx;
      int64_t k = 0;
      if (np != 0 && g != 0) {
        ratio_value slope = step6_ratio(np < 0 ? -np : np, dp);
        int64_t magnitude = g < 0 ? -g : g;
        k = sign_of(np) * sign_of(g) * scale_bounded(slope.q * magnitude, -slope.s, FIT_BOUND);
      }
      prediction = floor_div(sy + k, p);
    }
  }
  return clamp64(prediction, 0, max);
}

static void fit_level(stream_state* s, level_state* lv, const ledger_frame* lf,
                      long long cycle) {
  int result = fit_model(lv);
  lv->mad_pred = (uint32_t)fit_predictor(lv, 0, (1LL << 16) - 1);
  lv->vod_pred = (uint32_t)fit_predictor(lv, 1, (1LL << 24) - 1);
  lv->qp_last = lv->history[(lv->history_next + HISTORY_DEPTH - 1) % HISTORY_DEPTH].qp_avg;
  trace(s, cycle, "fit level %u frame %llu: %s sigma %u xi2 %lld log2_xi1 %lld mad %u vod %u",
        lf->level, (unsigned long long)lf->frame,
        result == FIT_OK ? "fitted" : (result == FIT_SINGULAR ? "singular" : "non-physical"),
        lv->sigma, (long long)lv->xi2, (long long)lv->log2_xi1, lv->mad_pred, lv->vod_pred);
}

// BUDGET ALLOCATION
static uint32_t frames_of_level(uint32_t gop_log2, uint32_t level) {
  if (level == 0) return 1;
  return level <= gop_log2 ? 1u << (level - 1) : 0;
}

// The newest entry's regressor is taken with the sigma that the fit stored.
static void alloc_model_offset(stream_state* s, const level_state* lv) {
  fit_entry entries[HISTORY_DEPTH];
  int n = fit_entries(lv, entries);
  if (n == 0) return;
  int64_t z = fit_regressor(&entries[n - 1], lv->sigma);
  int64_t x = entries[n - 1].s - lv->xi2;
  if (z <= 0 || x <= 0) return;
  s->budget.xoff = clamp64(log2_fixed((uint64_t)x) - log2_fixed((uint64_t)z) + 8 * 4096 -
                               lv->log2_xi1,
                           -4 * 4096, 4 * 4096);
}

static int64_t offset_log2_xi1(const budget_state* b, const level_state* lv) {
  return clamp64(lv->log2_xi1 + b->xoff, -(1LL << 19), (1LL << 19) - 1);
}

static void alloc_charge(stream_state* s, uint64_t frame, int64_t bits) {
  budget_state* b = &s->budget;
  int64_t spent = (int64_t)(int32_t)(uint32_t)bits;
  int64_t difference = b->pending_target[frame & 1] - spent;
  uint32_t position = frame_position(s, frame + 2);
  b->period += difference;
  if (position >= 2) b->remaining[level_of_position(s->cfg.gop_log2, position - 2)] += difference;
}

static void alloc_step2_intra_period(stream_state* s) {
  budget_state* b = &s->budget;
  int64_t period = (int64_t)s->cfg.bits_per_frame * (1LL << s->cfg.gop_log2) * s->cfg.hgops;
  b->period = clamp64(b->period, -period, period) + period;
}

static void alloc_step3_hgop(stream_state* s, uint32_t hgop) {
  budget_state* b = &s->budget;
  uint32_t top = s->cfg.gop_log2;
  int64_t weight[NUM_LEVELS], share[NUM_LEVELS];
  uint32_t codes[NUM_LEVELS] = {
      hgop == 0 ? (s->cfg.weights_a & 0xFF) : ((s->cfg.weights_a >> 8) & 0xFF),
      (s->cfg.weights_a >> 16) & 0xFF, (s->cfg.weights_a >> 24) & 0xFF,
      s->cfg.weights_b & 0xFF, (s->cfg.weights_b >> 8) & 0xFF};

  if (b->hgops_begun < 3) b->hgops_begun++;
  int64_t left_over = b->period / (int64_t)(s->cfg.hgops - hgop);
  for (uint32_t l = 0; l <= top; l++)
    share[l] = (int64_t)(codes[l] < 1 ? 1 : codes[l]) * frames_of_level(top, l);
  for (uint32_t l = 0; l < NUM_LEVELS; l++) {
    if (l > top) {
      b->remaining[l] = 0;
      b->left[l] = 0;
      b->even[l] = 0;
      continue;
    }
    int64_t total = 0;
    for (uint32_t k = l; k <= top; k++) total += share[k];
    weight[l] = share[l] * left_over / total;
    b->remaining[l] = weight[l];
    b->left[l] = frames_of_level(top, l);
    b->even[l] = clamp64(weight[l] / (int64_t)frames_of_level(top, l), 0, (1LL << 31) - 1);
    left_over -= weight[l];
  }
}

static int64_t alloc_step4_sensitivity(const level_state* lv, int64_t* numerator) {
  int64_t sm = (int64_t)isqrt64((uint64_t)lv->mad_pred << 8);
  int64_t sv = (int64_t)isqrt64((uint64_t)lv->vod_pred << 8);
  int64_t np = (((int64_t)lv->sigma * sv) >> 12) + sm;
  int64_t lq = shift_right_floor(((int64_t)lv->qp_last - 64) * 10923, 8);
  int64_t half = shift_right_floor(lq - log2_fixed((uint64_t)max64(np, 1)) + 6 * 4096, 1);
  *numerator = np;
  return clamp64(shift_right_floor(half - lv->log2_xi1, 4), -(1LL << 15), (1LL << 15) - 1);
}

static int64_t alloc_step5_target(const budget_state* b, uint32_t level, int64_t sensitivity) {
  int64_t remaining = b->remaining[level];
  int64_t frames = b->left[level] < 1 ? 1 : b->left[level];
  int64_t target;
  if (remaining <= 0) {
    target = 0;
  } else if (b->hgops_begun <= 2 || !b->seeded[level]) {
    target = remaining / frames;
  } else {
    int64_t d = clamp64(sensitivity - b->javg[level], -2048, 2047);
    int64_t w = (int64_t)model.exp2_tab[d & 255] << (shift_right_floor(d, 8) + 8);
    unsigned __int128 product = (unsigned __int128)remaining * (uint64_t)w;
    target = (int64_t)(product / (uint64_t)(w + (frames - 1) * (1LL << 23)));
  }
  int64_t even = b->even[level];
  int64_t spread = (even * (int64_t)loop_target_spread()) >> 4;
  return min64(clamp64(target, even - spread, even + spread), (1LL << 31) - 1);
}

static void alloc_step6_average(budget_state* b, uint32_t level, int64_t sensitivity) {
  if (!b->seeded[level]) {
    b->javg[level] = sensitivity;
    b->seeded[level] = 1;
  } else {
    int shift = level == 0 ? 0 : (int)level - 1;
    b->javg[level] += shift_right_floor(sensitivity - b->javg[level], shift);
  }
}

static void alloc_step7_provisional_charge(budget_state* b, uint32_t level, uint64_t record,
                                           int64_t target) {
  b->period -= target;
  b->remaining[level] -= target;
  if (b->left[level] > 0) b->left[level]--;
  b->pending_target[record & 1] = target;
}

// Only a QP that the model gave becomes the reference of the step limit, so a
// forced qp_max or an initial-rule QP leaves the slot as it was.
static uint32_t alloc_step8_frame_qp(stream_state* s, const level_state* lv, uint32_t level,
                                     uint32_t slot, int64_t target, int64_t numerator) {
  const stream_config* cfg = &s->cfg;
  budget_state* b = &s->budget;
  int64_t per_block = 16 * target / cfg->blocks;
  int64_t qp;
  uint32_t frame_qp;
  int from_model = 1;

  if (per_block <= lv->xi2) return cfg->qp_max;

  if (lv->history_count == 0) {
    qp = initial_frame_qp(cfg, level);
    from_model = 0;
  } else if (numerator == 0) {
    qp = cfg->qp_min;
  } else {
    int64_t x = per_block - lv->xi2;
    int64_t lq = log2_fixed((uint64_t)numerator) - 6 * 4096 -
                 2 * (log2_fixed((uint64_t)x) - 4 * 4096 - offset_log2_xi1(b, lv));
    int64_t q12 = 6 * lq + 4 * 4096;
    qp = clamp64(shift_right_floor(q12 + 2048, 12), 0, 63);
  }

  if (b->qp_valid[slot]) {
    int64_t step = loop_qp_step();
    qp = clamp64(qp, (int64_t)b->qp_prev[slot] - step, (int64_t)b->qp_prev[slot] + step);
  }
  frame_qp = (uint32_t)clamp64(qp, cfg->qp_min, cfg->qp_max);

  if (from_model) {
    b->qp_prev[slot] = frame_qp;
    b->qp_valid[slot] = 1;
  }
  return frame_qp;
}

static void prepare_record(stream_state* s, uint64_t record, long long cycle) {
  frame_record* rec = &s->records[record % RECORD_SLOTS];
  budget_state* b = &s->budget;

  alloc_step1_commit(s, record, cycle);
  uint32_t position = frame_position(s, record);
  uint32_t hgop = frame_hgop(s, record);
  uint32_t level = level_of_position(s->cfg.gop_log2, position);
  const level_state* lv = &s->levels[level];

  if (position == 0 && hgop == 0) alloc_step2_intra_period(s);
  if (position == 0) alloc_step3_hgop(s, hgop);
  int64_t numerator;
  int64_t sensitivity = alloc_step4_sensitivity(lv, &numerator);
  int64_t target = alloc_step5_target(b, level, sensitivity);
  alloc_step6_average(b, level, sensitivity);
  alloc_step7_provisional_charge(b, level, record, target);

  memset(rec, 0, sizeof(*rec));
  rec->valid = 1;
  rec->frame = record;
  rec->level = level;
  rec->target = target;
  rec->blocks = s->cfg.blocks;
  uint32_t slot = position == 0 && hgop == 0 ? (uint32_t)STEP_SLOT_I : level;
  rec->frame_qp = alloc_step8_frame_qp(s, lv, level, slot, target, numerator);
  rec->qp_min = s->cfg.qp_min;
  rec->qp_max = s->cfg.qp_max;
  rec->sigma = lv->sigma;
  rec->xi2 = lv->xi2;
  rec->log2_xi1 = offset_log2_xi1(b, lv);
  rec->xoff = b->xoff;
  rec->cprev_valid = lv->cprev_valid;
  rec->cprev = lv->cprev;
  rec->cprev_real = lv->cprev_real;
  rec->twin_sigma = lv->twin_sigma;
  rec->twin_xi1 = lv->twin_xi1 * pow(2.0, b->twin_xoff);
  rec->twin_xi2 = lv->twin_xi2;
  rec->buf_high = reading_signed_word(s->cfg.buf_high);
  rec->buf_low = reading_signed_word(s->cfg.buf_low);
  rec->buf_step = s->cfg.buf_step;
  trace(s, cycle, "record %llu level %u T %lld frame_qp %u J %lld P %lld Rem %lld left %u",
        (unsigned long long)record, level, (long long)target, rec->frame_qp,
        (long long)sensitivity, (long long)b->period, (long long)b->remaining[level],
        b->left[level]);
}

// REAL-VALUED TWIN
// The twin takes the state the bit-exact model holds when the request is
// served and evaluates the paper's equations on it in double precision.
typedef struct {
  double target, a, d, fullness, inflight;
  double sigma, xi1, xi2;
  int cprev_valid;
  double cprev, sum_c;
  double blocks, v, block_cap;
  double mad, vod, p0;
  int frame_qp, qp_min, qp_max, buf_step;
  double buf_high, buf_low;
} twin_inputs;

static double twin_complexity(uint32_t mad, uint32_t vod, uint32_t p0) {
  return (sqrt(vod / 16.0) + sqrt(mad / 16.0)) / (1.0 + p0 / 256.0);
}

static double twin_block_target(const twin_inputs* in, double c) {
  double r = in->target - in->a - in->d;
  double rem = in->blocks - in->v;
  double num, den;

  if (in->v == 0 && in->cprev_valid) {
    num = c;
    den = c + in->cprev * (in->blocks - 1);
  } else if (in->v == 0) {
    num = 1;
    den = in->blocks;
  } else {
    num = c * in->v;
    den = c * in->v + in->sum_c * (in->blocks - in->v - 1);
  }
  if (den <= 0) {
    num = 1;
    den = rem;
  }

  if (r <= 0) return 0;
  double share = r * num / den;
  double cap = in->block_cap < rem ? r * in->block_cap / rem : r;
  return fmin(fmin(share, cap), (double)ALLOC_LIMIT);
}

static int twin_qp(const twin_inputs* in) {
  double c = twin_complexity((uint32_t)in->mad, (uint32_t)in->vod, (uint32_t)in->p0);
  double nm = in->sigma * sqrt(in->vod / 16.0) + sqrt(in->mad / 16.0);
  double b = twin_block_target(in, c);
  double raw;

  if (nm <= 0) {
    raw = in->qp_min;
  } else if (b <= in->xi2) {
    raw = in->qp_max;
  } else {
    double q = nm * in->xi1 * in->xi1 / ((b - in->xi2) * (b - in->xi2));
    raw = fmin(fmax(floor(6.0 * log2(q) + 4.0 + 0.5), 0.0), 63.0);
  }

  int64_t qp = clamp64((int64_t)raw, in->frame_qp - 2, in->frame_qp + 2);
  double predicted = in->fullness + in->inflight;
  if (predicted > in->buf_high)
    qp = max64(qp, in->frame_qp + in->buf_step);
  else if (predicted < in->buf_low)
    qp = min64(qp, in->frame_qp - in->buf_step);
  return (int)clamp64(qp, in->qp_min, in->qp_max);
}

static int twin_request_qp(const block_inputs* in, const ledger_frame* lf,
                           const block_result* fixed) {
  const frame_record* rec = in->rec;
  twin_inputs t;
  t.target = (double)rec->target;
  t.a = (double)in->a;
  t.d = (double)in->d;
  t.fullness = (double)in->fullness;
  t.inflight = (double)in->inflight;
  t.sigma = rec->twin_sigma;
  t.xi1 = rec->twin_xi1;
  t.xi2 = rec->twin_xi2;
  t.cprev_valid = rec->cprev_valid;
  t.cprev = rec->cprev_real;
  t.sum_c = lf->sum_c_real;
  t.blocks = rec->blocks;
  t.v = fixed->v;
  t.block_cap = in->block_cap;
  t.mad = fixed->mad;
  t.vod = fixed->vod;
  t.p0 = fixed->p0;
  t.frame_qp = (int)rec->frame_qp;
  t.qp_min = (int)rec->qp_min;
  t.qp_max = (int)rec->qp_max;
  t.buf_step = (int)rec->buf_step;
  t.buf_high = (double)rec->buf_high;
  t.buf_low = (double)rec->buf_low;
  return twin_qp(&t);
}

// REQUESTS
static request_entry* new_request(void) {
  if (model.request_count == model.request_capacity) {
    int capacity = model.request_capacity ? 2 * model.request_capacity : 4096;
    request_entry* grown =
        (request_entry*)realloc(model.requests, (size_t)capacity * sizeof(request_entry));
    if (!grown) {
      fprintf(stderr, "mrcm error: out of memory for requests\n");
      exit(2);
    }
    model.requests = grown;
    model.request_capacity = capacity;
  }
  request_entry* entry = &model.requests[model.request_count++];
  memset(entry, 0, sizeof(*entry));
  return entry;
}

static int gate_request(stream_state* s, int port, int frame) {
  if (s->state != STATE_ACTIVE) {
    set_error(s, ERR_NOT_ACTIVE, model.now);
    return STATUS_INACTIVE;
  }
  if ((uint32_t)port != s->cfg.port) {
    set_error(s, ERR_WRONG_PORT, model.now);
    return STATUS_PORT;
  }
  if ((uint32_t)frame != (uint32_t)(s->frame & 0xFFFF)) {
    set_error(s, ERR_BAD_FRAME, model.now);
    return STATUS_FRAME;
  }
  if (!find_record(s, s->frame)) {
    fault("stream %d has no record for frame %llu", (int)(s - model.streams),
          (unsigned long long)s->frame);
    set_error(s, ERR_NO_RECORD, model.now);
    return STATUS_NO_RECORD;
  }
  return STATUS_OK;
}

int mrcm_request(long long cycle, int port, int stream, int frame, int block, int mad, int vod,
                 int p0, int* qp, int* status) {
  advance(cycle, 0);
  request_entry* entry = new_request();
  int id = model.request_count - 1;
  entry->cycle = cycle;
  entry->port = port;
  entry->stream = stream & 63;
  entry->frame = frame & 0xFFFF;
  entry->block = block & 0x3FFFF;
  entry->mad = (uint32_t)mad & 0xFFFF;
  entry->vod = (uint32_t)vod & 0xFFFFFF;
  entry->p0 = (uint32_t)p0 & 0xFF;
  entry->tag = -1;
  if (port < 0 || port >= model.num_ports) {
    fault("request on port %d", port);
    entry->death_number = NO_CYCLE;
  } else {
    entry->port_number = model.port_requests[port]++;
    entry->death_number = entry_death(entry->port_number);
  }

  if (entry->stream >= model.num_streams) {
    entry->status = STATUS_STREAM;
  } else {
    stream_state* s = &model.streams[entry->stream];
    entry->status = gate_request(s, port, entry->frame);
    if (entry->status == STATUS_OK) {
      ledger_frame* lf = find_frame(s, s->frame);
      block_inputs in;
      block_result out;
      in.mad = entry->mad;
      in.vod = entry->vod;
      in.p0 = entry->p0;
      in.block = (uint32_t)entry->block;
      in.rec = find_record(s, s->frame);
      in.a = lf->alloc;
      in.sum_c = (int64_t)lf->sum_c;
      in.d = lf->committed - lf->counted_alloc;
      in.fullness = s->fullness;
      in.inflight = s->inflight;
      in.mad_max = model.regs.mad_max;
      in.vod_max = model.regs.vod_max;
      in.p0_max = model.regs.p0_max;
      in.block_cap = model.regs.block_cap;
      block_qp(&in, &out);
      entry->twin_qp = twin_request_qp(&in, lf, &out);
      step10_update(s, lf, &out, twin_complexity(out.mad, out.vod, out.p0));

      entry->served = 1;
      entry->generation = s->generation;
      entry->frame_count = s->frame;
      entry->alloc = out.b;
      entry->qp = (int)out.qp;
      entry->status = out.clamped ? STATUS_CLAMPED : STATUS_OK;
      trace(s, cycle,
            "req %d v %u C %lld NM %lld R %lld num %lld den %lld B %lld raw %lld qp %lld PF %lld",
            id, out.v, (long long)out.c, (long long)out.nm, (long long)out.r,
            (long long)out.num, (long long)out.den, (long long)out.b, (long long)out.raw,
            (long long)out.qp, (long long)(in.fullness + in.inflight));
      if (out.clamped) set_error(s, ERR_STAT_CLAMPED, cycle);
      refresh(s, cycle);
    } else {
      trace(s, cycle, "req %d port %d frame %d gated status %d", id, port, entry->frame,
            entry->status);
    }
  }
  if (!entry->served) {
    entry->qp = (int)model.regs.fallback_qp;
    entry->twin_qp = entry->qp;
  }
  *qp = entry->qp;
  *status = entry->status;
  return id;
}

// The entry that holds a tag index, or -1. An entry is dead from the
// acceptance of its port's request death_number on, and gives its index up
// whether or not its feedback ever comes.
static int live_entry(int port, int index) {
  int id = model.live[port][index];
  if (id >= 0 && model.port_requests[port] > model.requests[id].death_number) {
    model.live[port][index] = -1;
    id = -1;
  }
  return id;
}

void mrcm_response(int port, int id, int tag) {
  if (id < 0 || id >= model.request_count) {
    fault("response for unknown request id %d", id);
    return;
  }
  request_entry* entry = &model.requests[id];
  int index = tag & (TAG_SLOTS - 1);
  if (port != entry->port) fault("request %d answered on port %d, sent on %d", id, port, entry->port);
  if (entry->bound) fault("request %d answered twice", id);
  if (port < 0 || port >= MAX_PORTS) return;
  int holder = live_entry(port, index);
  if (holder >= 0)
    fault("tag %03x on port %d given to request %d while request %d holds it", tag & 0xFFF, port,
          id, holder);
  entry->bound = 1;
  entry->tag = tag & 0xFFF;
  model.live[port][index] = id;
}

// FEEDBACK
void mrcm_feedback(long long cycle, int port, int tag, int stream, int frame, int block, int bits) {
  advance(cycle, 1);
  if (port < 0 || port >= model.num_ports) {
    fault("feedback on port %d", port);
    return;
  }
  int index = tag & (TAG_SLOTS - 1);
  int id = live_entry(port, index);
  request_entry* entry = id >= 0 ? &model.requests[id] : NULL;
  int matches = entry && entry->tag == (tag & 0xFFF) && entry->stream == (stream & 63) &&
                entry->frame == (frame & 0xFFFF) && entry->block == (block & 0x3FFFF);

  if (!matches) {
    if ((stream & 63) < model.num_streams) {
      stream_state* s = &model.streams[stream & 63];
      trace(s, cycle, "unknown feedback port %d tag %03x frame %d block %d", port, tag & 0xFFF,
            frame & 0xFFFF, block & 0x3FFFF);
      set_error(s, ERR_UNKNOWN_FB, cycle);
    }
    return;
  }

  model.live[port][index] = -1;
  entry->retired = 1;
  stream_state* s = &model.streams[entry->stream];
  ledger_frame* lf = NULL;
  if (entry->served && entry->generation == s->generation) lf = find_frame(s, entry->frame_count);
  if (lf)
    count_feedback(s, lf, entry, (uint32_t)bits & 0xFFFFF, cycle);
  else
    trace(s, cycle, "stale feedback req %d", id);
}

// REGISTERS
static int global_write(int addr, uint32_t data, int strb, long long cycle) {
  global_regs* regs = &model.regs;
  (void)cycle;
  switch (addr) {
    case 0x0000: case 0x0008: case 0x0010: case 0x0014: case 0x0104:
      return 0;
    case 0x0018: regs->guard_cycles = merge_write(regs->guard_cycles, data, strb, 0x7FFF); return 0;
    case 0x001C: regs->fb_timeout = merge_write(regs->fb_timeout, data, strb, 0x7FFF); return 0;
    case 0x0020: regs->mad_max = merge_write(regs->mad_max, data, strb, 0xFFFF); return 0;
    case 0x0024: regs->vod_max = merge_write(regs->vod_max, data, strb, 0xFFFFFF); return 0;
    case 0x0028: regs->p0_max = merge_write(regs->p0_max, data, strb, 0xFF); return 0;
    case 0x002C: regs->block_cap = merge_write(regs->block_cap, data, strb, 0xFF); return 0;
    case 0x0030: regs->fallback_qp = merge_write(regs->fallback_qp, data, strb, 0x3F); return 0;
    case 0x0034: regs->loop_ctrl = merge_write(regs->loop_ctrl, data, strb, LOOP_CTRL_MASK); return 0;
    case 0x0100:
      regs->ctx_dbg_addr = merge_write(regs->ctx_dbg_addr, data, strb, 0x70001FFF);
      regs->ctx_dbg_used = 1;
      return 0;
    default: break;
  }
  if (addr >= 0x0040 && addr < 0x0040 + 4 * NUM_CLASSES * NUM_THRESHOLDS) {
    int n = (addr - 0x0040) / 4;
    uint32_t* reg = &regs->initqp_thresh[n / NUM_THRESHOLDS][n % NUM_THRESHOLDS];
    *reg = merge_write(*reg, data, strb, 0xFFF);
    return 0;
  }
  if (addr >= 0x0080 && addr < 0x0080 + 4 * (NUM_THRESHOLDS + 1)) {
    uint32_t* reg = &regs->initqp_qp[(addr - 0x0080) / 4];
    *reg = merge_write(*reg, data, strb, 0x3F);
    return 0;
  }
  if (addr >= 0x00A0 && addr < 0x00A0 + 16 * NUM_LEVELS) {
    int level = (addr - 0x00A0) / 16;
    switch ((addr - 0x00A0) % 16) {
      case 0: regs->def_sigma[level] = merge_write(regs->def_sigma[level], data, strb, 0xFFFF); return 0;
      case 4: regs->def_xi2[level] = merge_write(regs->def_xi2[level], data, strb, 0xFFFFFF); return 0;
      case 8: regs->def_log2_xi1[level] = merge_write(regs->def_log2_xi1[level], data, strb, 0xFFFFF); return 0;
      default: return 1;
    }
  }
  if (addr >= 0x0120 && addr < 0x0140) return 0;
  return 1;
}

static int global_read(int addr, long long cycle, uint32_t* data, uint32_t* mask) {
  const global_regs* regs = &model.regs;
  *mask = 0xFFFFFFFFu;
  switch (addr) {
    case 0x0000: *data = 0x4D524301u; return 0;
    case 0x0008: *data = 0; *mask = 0; return 0;
    case 0x0010:
    case 0x0014: {
      const watch* w = &model.global_words[addr == 0x0010 ? GLOBAL_IRQ_LO : GLOBAL_IRQ_HI];
      *data = w->value;
      *mask = w->known & ~watch_unsettled(w, cycle);
      return 0;
    }
    case 0x0018: *data = regs->guard_cycles; return 0;
    case 0x001C: *data = regs->fb_timeout; return 0;
    case 0x0020: *data = regs->mad_max; return 0;
    case 0x0024: *data = regs->vod_max; return 0;
    case 0x0028: *data = regs->p0_max; return 0;
    case 0x002C: *data = regs->block_cap; return 0;
    case 0x0030: *data = regs->fallback_qp; return 0;
    case 0x0034: *data = regs->loop_ctrl; return 0;
    case 0x0100: *data = regs->ctx_dbg_addr; return 0;
    case 0x0104: *data = 0; *mask = regs->ctx_dbg_used ? ~1u : 0xFFFFFFFFu; return 0;
    default: break;
  }
  if (addr >= 0x0040 && addr < 0x0040 + 4 * NUM_CLASSES * NUM_THRESHOLDS) {
    int n = (addr - 0x0040) / 4;
    *data = regs->initqp_thresh[n / NUM_THRESHOLDS][n % NUM_THRESHOLDS];
    return 0;
  }
  if (addr >= 0x0080 && addr < 0x0080 + 4 * (NUM_THRESHOLDS + 1)) {
    *data = regs->initqp_qp[(addr - 0x0080) / 4];
    return 0;
  }
  if (addr >= 0x00A0 && addr < 0x00A0 + 16 * NUM_LEVELS) {
    int level = (addr - 0x00A0) / 16;
    switch ((addr - 0x00A0) % 16) {
      case 0: *data = regs->def_sigma[level]; return 0;
      case 4: *data = regs->def_xi2[level]; return 0;
      case 8: *data = regs->def_log2_xi1[level]; return 0;
      default: break;
    }
  }
  if (addr >= 0x0120 && addr < 0x0140) {
    *data = 0;
    *mask = regs->ctx_dbg_used ? 0 : 0xFFFFFFFFu;
    return 0;
  }
  *data = 0;
  *mask = 0;
  return 1;
}

static void ctrl_write(stream_state* s, uint32_t data, int strb, long long cycle) {
  if (!(strb & 1)) return;
  int enable = data & 1;
  int flush = (data >> 1) & 1;
  int commit = (data >> 2) & 1;
  long long effect = cycle + 1;

  s->ctrl_enable = (uint32_t)enable;
  trace(s, cycle, "ctrl enable %d flush %d commit %d", enable, flush, commit);
  if (commit && !s->commit_pending &&
      (s->state == STATE_STARTING || s->state == STATE_ACTIVE)) {
    s->commit_pending = 1;
    s->commit_carried = 0;
    s->commit_limits_done = 0;
    s->commit_rate_done = 0;
    s->commit_clear_known = 0;
    s->commit_write_cycle = cycle;
  }
  switch (s->state) {
    case STATE_DISABLED:
      if (enable) start_stream(s, effect);
      break;
    case STATE_STARTING:
    case STATE_ACTIVE:
      if (flush || !enable) enter_flush(s, effect);
      break;
    default:
      break;
  }
  refresh(s, effect);
}

static int stream_write(stream_state* s, int offset, uint32_t data, int strb, long long cycle) {
  if (offset <= 0x20) {
    int word = offset / 4;
    if (s->state == STATE_STARTING || s->commit_pending) return 1;
    uint32_t bytes = strobe_mask(strb) & shadow_fields[word];
    if (cycle < s->commit_unknown_until) {
      s->shadow_known[word] &= ~bytes;
      trace(s, cycle, "shadow write %02x during commit retirement, not predicted", offset);
      return MRCM_UNKNOWN;
    }
    s->shadow[word] = merge_write(s->shadow[word], data, strb, shadow_fields[word]);
    s->shadow_known[word] |= bytes;
    return 0;
  }
  switch (offset) {
    case 0x40: ctrl_write(s, data, strb, cycle); return 0;
    case 0x44: case 0x48: case 0x4C: case 0x50:
    case 0x60: case 0x64: case 0x68: case 0x6C:
      return 0;
    case 0x54: clear_errors(s, data & strobe_mask(strb) & ERR_MASK, cycle); return 0;
    case 0x58:
      s->error_enable = merge_write(s->error_enable, data, strb, ERR_MASK);
      refresh(s, cycle + 1);
      return 0;
    default: return 1;
  }
}

static void read_watched(const stream_state* s, int word, long long cycle, uint32_t* data,
                         uint32_t* mask) {
  uint32_t value[WORD_COUNT], known[WORD_COUNT];
  stream_words((stream_state*)s, cycle, value, known);
  *data = value[word];
  *mask = known[word] & ~watch_unsettled(&s->words[word], cycle);
}

static int stream_read(const stream_state* s, int offset, long long cycle, uint32_t* data,
                       uint32_t* mask) {
  *mask = 0xFFFFFFFFu;
  if (offset <= 0x20) {
    int word = offset / 4;
    *data = s->shadow[word] & shadow_fields[word];
    *mask = s->shadow_known[word] | ~shadow_fields[word];
    return 0;
  }
  switch (offset) {
    case 0x40: read_watched(s, WORD_CTRL, cycle, data, mask); return 0;
    case 0x44: read_watched(s, WORD_STATUS, cycle, data, mask); return 0;
    case 0x48: read_watched(s, WORD_JOB_FRAME, cycle, data, mask); return 0;
    case 0x4C: *data = 0; *mask = 0; return 0;
    case 0x50: read_watched(s, WORD_FULLNESS, cycle, data, mask); return 0;
    case 0x54: read_watched(s, WORD_ERROR, cycle, data, mask); return 0;
    case 0x58: *data = s->error_enable; return 0;
    case 0x60: read_watched(s, WORD_LEDGER_ALLOC, cycle, data, mask); return 0;
    case 0x64: read_watched(s, WORD_LEDGER_COMMITTED, cycle, data, mask); return 0;
    case 0x68: read_watched(s, WORD_LEDGER_OUTSTANDING, cycle, data, mask); return 0;
    case 0x6C: read_watched(s, WORD_LEDGER_INFLIGHT, cycle, data, mask); return 0;
    default: *data = 0; *mask = 0; return 1;
  }
}

static stream_state* stream_at(int addr, int* offset) {
  if (addr < 0x2000) return NULL;
  int index = (addr - 0x2000) / 0x80;
  if (index >= model.num_streams) return NULL;
  *offset = (addr - 0x2000) % 0x80;
  return &model.streams[index];
}

int mrcm_apb_write(long long cycle, int addr, int data, int strb) {
  int offset = 0;
  int word = addr & 0xFFFC;
  advance(cycle, 1);
  if (word < 0x2000) return global_write(word, (uint32_t)data, strb & 15, cycle);
  stream_state* s = stream_at(word, &offset);
  if (!s) return 1;
  return stream_write(s, offset, (uint32_t)data, strb & 15, cycle);
}

int mrcm_apb_read(long long cycle, int addr, int* data, int* mask) {
  uint32_t value = 0, known = 0;
  int offset = 0, slverr;
  int word = addr & 0xFFFC;
  advance(cycle, 1);
  if (word < 0x2000) {
    slverr = global_read(word, cycle, &value, &known);
  } else {
    stream_state* s = stream_at(word, &offset);
    slverr = s ? stream_read(s, offset, cycle, &value, &known) : 1;
  }
  *data = (int)(value & known);
  *mask = (int)known;
  return slverr;
}

int mrcm_irq(long long cycle) {
  advance(cycle, 1);
  const watch* w = &model.global_words[GLOBAL_IRQ_LINE];
  if (!(w->known & 1) || (watch_unsettled(w, cycle) & 1)) return MRCM_UNKNOWN;
  return (int)(w->value & 1);
}

// INIT
static void reset_globals(void) {
  global_regs* regs = &model.regs;
  static const uint32_t thresholds[NUM_CLASSES][NUM_THRESHOLDS] = {
      {77, 102, 128, 154, 179}, {77, 179, 256, 358, 435}, {154, 256, 307, 614, 768}};
  static const uint32_t initial_qp[NUM_THRESHOLDS + 1] = {40, 35, 30, 25, 20, 15};
  memset(regs, 0, sizeof(*regs));
  regs->guard_cycles = 30000;
  regs->fb_timeout = 13000;
  regs->mad_max = 0xFFFF;
  regs->vod_max = 0xFFFFFF;
  regs->p0_max = 0xFF;
  regs->block_cap = 4;
  regs->fallback_qp = 32;
  regs->loop_ctrl = LOOP_CTRL_RESET;
  memcpy(regs->initqp_thresh, thresholds, sizeof(thresholds));
  memcpy(regs->initqp_qp, initial_qp, sizeof(initial_qp));
  for (int l = 0; l < NUM_LEVELS; l++) {
    regs->def_sigma[l] = 0x1000;
    regs->def_xi2[l] = 0;
    regs->def_log2_xi1[l] = 0x07000;
  }
}

void mrcm_init(int num_ports, int num_streams) {
  if (num_ports < 1 || num_ports > MAX_PORTS || num_streams < 1 || num_streams > MAX_STREAMS)
    fault("unsupported size: %d ports, %d streams", num_ports, num_streams);
  model.num_ports = num_ports < 1 ? 1 : (num_ports > MAX_PORTS ? MAX_PORTS : num_ports);
  model.num_streams = num_streams < 1 ? 1 : (num_streams > MAX_STREAMS ? MAX_STREAMS : num_streams);
  model.now = 0;
  model.request_count = 0;
  build_tables();
  reset_globals();
  memset(model.live, 0xFF, sizeof(model.live));
  memset(model.port_requests, 0, sizeof(model.port_requests));
  memset(model.streams, 0, sizeof(model.streams));
  for (int i = 0; i < MAX_STREAMS; i++) {
    stream_state* s = &model.streams[i];
    s->next_change = NO_CYCLE;
    s->last_fe = NO_CYCLE;
    s->fe_allowed = NO_CYCLE;
    s->job_pending_until = NO_CYCLE;
    s->commit_unknown_until = NO_CYCLE;
    for (int b = 0; b < ERR_COUNT; b++) s->error_set_cycle[b] = NO_CYCLE;
    watch_reset(&s->words[WORD_STATUS], 0, 0x0000FFFFu, 0xFFFFFFFFu);
    watch_reset(&s->words[WORD_CTRL], 0, 0xFFFFFFFFu, 4u);
    watch_reset(&s->words[WORD_JOB_FRAME], 0, 0xFFFFFFFFu, 0xFFFFFFFFu);
    watch_reset(&s->words[WORD_ERROR], 0, 0xFFFFFFFFu, ERR_MASK);
    for (int w = WORD_FULLNESS; w < WORD_COUNT; w++)
      if (w != WORD_ERROR) watch_reset(&s->words[w], 0, 0, 0xFFFFFFFFu);
  }
  for (int i = 0; i < GLOBAL_WORD_COUNT; i++)
    watch_reset(&model.global_words[i], 0, 0xFFFFFFFFu, 0xFFFFFFFFu);
}

// DEBUG AND ACCURACY
int mrcm_twin_qp(int id) {
  if (id < 0 || id >= model.request_count) {
    fault("twin QP of unknown request id %d", id);
    return MRCM_UNKNOWN;
  }
  return model.requests[id].twin_qp;
}

int mrcm_frame_target(int stream, int frame, long long* target) {
  *target = 0;
  if (stream < 0 || stream >= model.num_streams) return 0;
  const stream_state* s = &model.streams[stream];
  for (int i = 0; i < RECORD_SLOTS; i++) {
    const frame_record* rec = &s->records[i];
    if (rec->valid && (rec->frame & 0xFFFF) == ((uint32_t)frame & 0xFFFF)) {
      *target = (long long)rec->target;
      return 1;
    }
  }
  return 0;
}

int mrcm_frame_record(int stream, int frame, int* level, long long* target, int* frame_qp,
                      int* sigma, int* xi2, int* log2_xi1, int* xoff) {
  *level = *frame_qp = *sigma = *xi2 = *log2_xi1 = *xoff = 0;
  if (!mrcm_frame_target(stream, frame, target)) return 0;
  const stream_state* s = &model.streams[stream];
  for (int i = 0; i < RECORD_SLOTS; i++) {
    const frame_record* rec = &s->records[i];
    if (!rec->valid || (rec->frame & 0xFFFF) != ((uint32_t)frame & 0xFFFF)) continue;
    *level = (int)rec->level;
    *frame_qp = (int)rec->frame_qp;
    *sigma = (int)rec->sigma;
    *xi2 = (int)rec->xi2;
    *log2_xi1 = (int)rec->log2_xi1;
    *xoff = (int)rec->xoff;
  }
  return 1;
}

int mrcm_protocol_faults(void) { return model.faults; }

void mrcm_dump_stream(int stream) {
  if (stream < 0 || stream >= model.num_streams) return;
  stream_state* s = &model.streams[stream];
  const stream_config* cfg = &s->cfg;
  printf("mrcm stream %d at cycle %lld: state %d since %lld, next %lld, generation %llu\n", stream,
         model.now, s->state, s->state_since, s->next_change, (unsigned long long)s->generation);
  printf("  config: port %u class %u G %u hgops %u N %u qp %u..%u step %u bpf %u size %u\n",
         cfg->port, cfg->res_class, 1u << cfg->gop_log2, cfg->hgops, cfg->blocks, cfg->qp_min,
         cfg->qp_max, cfg->buf_step, cfg->bits_per_frame, cfg->buf_size);
  printf("  frame %llu, last frame end %lld, fullness %lld, inflight %lld\n",
         (unsigned long long)s->frame, s->last_fe, (long long)s->fullness,
         (long long)s->inflight);
  printf("  errbits %03x unsure %03x enable %03x, commit pending %d\n", s->errors,
         s->errors_unsure, s->error_enable, s->commit_pending);
  for (int i = 0; i < FRAME_SLOTS; i++) {
    const ledger_frame* lf = &s->frames[i];
    if (!lf->used) continue;
    printf("  ledger frame %llu%s: count %u alloc %lld committed %lld outstanding %u (%lld)\n",
           (unsigned long long)lf->frame, lf->closed ? " closed" : "", lf->count,
           (long long)lf->alloc, (long long)lf->committed, lf->outstanding,
           (long long)lf->outstanding_alloc);
  }
  for (int i = 0; i < RECORD_SLOTS; i++) {
    const frame_record* rec = &s->records[i];
    if (!rec->valid) continue;
    printf("  record %llu: level %u T %lld N %u frame_qp %u cprev %s%llu\n",
           (unsigned long long)rec->frame, rec->level, (long long)rec->target, rec->blocks,
           rec->frame_qp, rec->cprev_valid ? "" : "(none) ", (unsigned long long)rec->cprev);
  }
  for (int l = 0; l < NUM_LEVELS; l++) {
    const level_state* lv = &s->levels[l];
    if (lv->history_count == 0) continue;
    const history_entry* h = &lv->history[(lv->history_next + HISTORY_DEPTH - 1) % HISTORY_DEPTH];
    printf("  level %d history %d, last frame %llu bits %u qp %u mad %u vod %u%s\n", l,
           lv->history_count, (unsigned long long)h->frame, h->bits_avg, h->qp_avg, h->mad_avg,
           h->vod_avg, h->timed_out ? " (timed out)" : "");
  }
  for (int i = 0; i < s->trace_count; i++) {
    int line = (s->trace_next - s->trace_count + i + TRACE_LINES) % TRACE_LINES;
    printf("  %s\n", s->trace[line]);
  }
}
