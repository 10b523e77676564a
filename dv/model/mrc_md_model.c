#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mrc_md_model.h"

// BUILD LIMITS
enum {
  MAX_PORTS = 4,
  MAX_STREAMS = 64,
  NUM_LEVELS = 5,
  NUM_BANKS = 2,
  NUM_SETS = 2,
  MAX_CANDIDATES = 8,
  BEATS_PER_CANDIDATE = 12,
  QUEUE_DEPTH = 64,
  EFFECT_SLOTS = 256,
  IRQ_HISTORY = 16
};

#define BANK_HOLD 16
#define DROP_MAX 65535
#define NO_CYCLE (-1000000LL)

enum {
  STATUS_OK = 0,
  STATUS_FORMAT = 1,
  STATUS_DISABLED = 2,
  STATUS_WRONG_PORT = 3,
  STATUS_BAD_COUNT = 4,
  STATUS_BAD_QP = 5,
  STATUS_BAD_LEVEL = 6
};

enum { KIND_INTRA = 0, KIND_INTER = 1, KIND_SKIP = 2, KIND_UNUSED = 3 };

// ARITHMETIC CONSTANTS
static const int core_transform[4][4] = {
    {64, 64, 64, 64}, {83, 36, -36, -83}, {64, -64, -64, 64}, {36, -83, 83, -36}};
static const long long quant_scale[6] = {26214, 23302, 20560, 18396, 16384, 14564};
static const long long dequant_scale[6] = {40, 45, 51, 57, 64, 72};
static const long long mantissa[3] = {16384, 20643, 26008};
static const int zigzag[16] = {0, 1, 4, 8, 5, 2, 3, 6, 9, 12, 13, 10, 7, 11, 14, 15};
static const int chroma_qp_table[14] = {29, 30, 31, 32, 33, 33, 34, 34, 35, 35, 36, 36, 37, 37};

// Offsets of the tables inside a rate set
enum { RATE_CBF0 = 0, RATE_CBF1 = 1, RATE_LAST = 2, RATE_SIG = 18, RATE_ZERO = 34, RATE_MAG = 50,
       RATE_SET_SIZE = 66 };

// HELPERS
static long long shift_floor(long long value, int shift) {
  return value >= 0 ? value >> shift : ~((~value) >> shift);
}

static long long clip(long long value, long long low, long long high) {
  return value < low ? low : (value > high ? high : value);
}

static long long clip16(long long value) { return clip(value, -32768, 32767); }

static int floor_div3(int x) { return x >= 0 ? x / 3 : -((2 - x) / 3); }

static int floor_log2(long long value) {
  int result = 0;
  while (value > 1) {
    value >>= 1;
    result++;
  }
  return result;
}

// Value times 2^(x/3), rounded, for x of -12 or more.
static long long third_power(long long value, int x) {
  int e = floor_div3(x);
  int m = x - 3 * e;
  return (value * mantissa[m] * (1LL << (e + 4)) + (1LL << 17)) >> 18;
}

// 4X4 FUNCTIONS
void mdm_forward(const int* residual, int* coef) {
  long long rows[4][4];

  for (int r = 0; r < 4; r++)
    for (int k = 0; k < 4; k++) {
      long long sum = 0;
      for (int c = 0; c < 4; c++) sum += core_transform[k][c] * (long long)residual[4 * r + c];
      rows[r][k] = shift_floor(sum + 1, 1);
    }

  for (int k = 0; k < 4; k++)
    for (int l = 0; l < 4; l++) {
      long long sum = 0;
      for (int r = 0; r < 4; r++) sum += core_transform[k][r] * rows[r][l];
      coef[4 * k + l] = (int)clip16(shift_floor(sum + 128, 8));
    }
}

void mdm_quantize(const int* coef, int qp, int rounding, int skip, int* level) {
  int period = qp / 6;

  for (int i = 0; i < 16; i++) {
    long long magnitude = coef[i] < 0 ? -(long long)coef[i] : coef[i];
    long long value = (magnitude * quant_scale[qp % 6] + ((long long)rounding << (10 + period))) >>
                      (19 + period);
    if (coef[i] < 0) value = -value;
    level[i] = skip ? 0 : (int)clip16(value);
  }
}

void mdm_dequantize(const int* level, int qp, int* dequant) {
  long long scale = 16 * dequant_scale[qp % 6] * (1LL << (qp / 6));

  for (int i = 0; i < 16; i++) dequant[i] = (int)clip16(shift_floor(level[i] * scale + 16, 5));
}

void mdm_inverse(const int* dequant, int* recon) {
  long long columns[4][4];

  for (int r = 0; r < 4; r++)
    for (int l = 0; l < 4; l++) {
      long long sum = 0;
      for (int k = 0; k < 4; k++) sum += core_transform[k][r] * (long long)dequant[4 * k + l];
      columns[r][l] = clip16(shift_floor(sum + 64, 7));
    }

  for (int r = 0; r < 4; r++)
    for (int c = 0; c < 4; c++) {
      long long sum = 0;
      for (int l = 0; l < 4; l++) sum += core_transform[l][c] * columns[r][l];
      recon[4 * r + c] = (int)clip16(shift_floor(sum + 2048, 12));
    }
}

long long mdm_sse(const int* residual, const int* recon) {
  long long sum = 0;
  for (int i = 0; i < 16; i++) {
    long long error = (long long)residual[i] - recon[i];
    sum += error * error;
  }
  return sum;
}

int mdm_block_rate(const int* level, const int* rate_set) {
  int last = -1;
  int rate;

  for (int k = 0; k < 16; k++)
    if (level[zigzag[k]] != 0) last = k;
  if (last < 0) return rate_set[RATE_CBF0];

  rate = rate_set[RATE_CBF1] + rate_set[RATE_LAST + last];
  for (int k = 0; k <= last; k++) {
    int magnitude = abs(level[zigzag[k]]);
    if (magnitude == 0) {
      rate += rate_set[RATE_ZERO + k];
      continue;
    }
    rate += rate_set[RATE_SIG + k] + rate_set[RATE_MAG + (magnitude < 16 ? magnitude : 16) - 1];
    if (magnitude >= 16) rate += 32 * floor_log2(magnitude - 15);
  }
  return rate;
}

int mdm_chroma_qp(int qp, int offset) {
  int index = (int)clip(qp + offset, 0, 57);
  if (index < 30) return index;
  if (index > 43) return index - 6;
  return chroma_qp_table[index - 30];
}

long long mdm_lambda(int factor, int qp) { return third_power(factor, qp - 12); }

long long mdm_weight(long long distortion, int qp_difference) {
  return third_power(distortion, qp_difference);
}

void mdm_lane(const int* residual, int qp, int rounding, int skip, const int* rate_set,
              long long* sse, int* rate, int* cbf, int* zeros) {
  int coef[16], level[16], dequant[16], recon[16];
  int count = 0;

  mdm_forward(residual, coef);
  mdm_quantize(coef, qp, rounding, skip, level);
  mdm_dequantize(level, qp, dequant);
  mdm_inverse(dequant, recon);
  *sse = mdm_sse(residual, recon);

  for (int i = 0; i < 16; i++)
    if (level[i] == 0) count++;
  *zeros = count;
  *cbf = count < 16;
  *rate = skip ? 0 : mdm_block_rate(level, rate_set);
}

// MODEL STATE
typedef struct {
  int factor[NUM_LEVELS];
  int cb_offset, cr_offset;
  int bank;
  int intra_round, inter_round;
} md_config;

typedef struct {
  int enable, port, commit_pending;
  int frame_valid, frame;
  md_config shadow, active;
} stream_state;

typedef struct {
  int kind, side;
  long long luma, cb, cr;
  int rate, cbf, zeros;
} candidate_sums;

typedef struct {
  int stream, frame, block, status;
  int header_ok, malformed;
  int count, beats;
  int qp, qpc_cb, qpc_cr, factor, intra_round, inter_round, bank;
  int rate_sets[NUM_SETS][RATE_SET_SIZE];
  long long first_cycle;
  candidate_sums candidates[MAX_CANDIDATES];
} block_state;

typedef struct {
  int stream, frame, block, status, best, rate, cbf, zeros;
  long long cost, distortion;
} decision;

typedef struct {
  int inside;
  block_state block;
  long long last_close[NUM_BANKS];  // closing beat of the newest block that used the bank
  decision queue[QUEUE_DEPTH];
  int queue_head, queue_count;
} port_state;

// Effects that land at the end of one cycle are applied in this order. A block's
// commit and frame update go before a write, so a commit request written in the
// cycle after a block applies the last one stays pending. Error bits and drops go
// after it, so they win over a clear of the same cycle.
enum { EFFECT_BLOCK_START, EFFECT_WRITE, EFFECT_ERROR, EFFECT_DROP };

typedef struct {
  long long cycle;
  int kind, index;
  long long sequence;
  int frame, apply_commit;
  md_config copy;
  int address;
  unsigned data;
  int strobe;
} deferred_effect;

typedef struct {
  long long cycle;
  int level;
} irq_change;

static struct {
  int num_ports, num_streams;
  long long applied;  // every effect up to the end of this cycle is in the state
  long long sequence;
  stream_state streams[MAX_STREAMS];
  port_state ports[MAX_PORTS];
  int tables[NUM_BANKS][NUM_SETS][RATE_SET_SIZE];
  unsigned long long errors, error_enable;
  int drops[MAX_PORTS];
  deferred_effect effects[EFFECT_SLOTS];
  int effect_count;
  irq_change irq_history[IRQ_HISTORY];
  int irq_next, irq_level;
} model;

static void fault(const char* message, long long cycle) {
  fprintf(stderr, "mdm error: %s (cycle %lld)\n", message, cycle);
}

static unsigned long long stream_mask(void) {
  return model.num_streams >= 64 ? ~0ULL : (1ULL << model.num_streams) - 1;
}

static int sign_extend(unsigned value, int width) {
  unsigned sign = 1u << (width - 1);
  unsigned field = value & ((1u << width) - 1);
  return (int)(field ^ sign) - (int)sign;
}

// CONFIGURATION WORDS
static void default_config(md_config* config) {
  for (int l = 0; l < NUM_LEVELS; l++) config->factor[l] = 146;
  config->cb_offset = 0;
  config->cr_offset = 0;
  config->bank = 0;
  config->intra_round = 171;
  config->inter_round = 85;
}

static unsigned config_word(const md_config* config, int word) {
  switch (word) {
    case 0: return (unsigned)config->factor[0] | (unsigned)config->factor[1] << 16;
    case 1: return (unsigned)config->factor[2] | (unsigned)config->factor[3] << 16;
    case 2: return (unsigned)config->factor[4];
    case 3:
      return ((unsigned)config->cb_offset & 0x1F) | ((unsigned)config->cr_offset & 0x1F) << 8 |
             (unsigned)config->bank << 16;
    default: return (unsigned)config->intra_round | (unsigned)config->inter_round << 16;
  }
}

static void config_write(md_config* config, int word, unsigned data) {
  switch (word) {
    case 0:
    case 1:
      config->factor[2 * word] = (int)(data & 0xFFF);
      config->factor[2 * word + 1] = (int)((data >> 16) & 0xFFF);
      break;
    case 2: config->factor[4] = (int)(data & 0xFFF); break;
    case 3:
      config->cb_offset = sign_extend(data, 5);
      config->cr_offset = sign_extend(data >> 8, 5);
      config->bank = (int)((data >> 16) & 1);
      break;
    default:
      config->intra_round = (int)(data & 0x1FF);
      config->inter_round = (int)((data >> 16) & 0x1FF);
      break;
  }
}

// RATE TABLES
static void default_tables(void) {
  for (int bank = 0; bank < NUM_BANKS; bank++)
    for (int set = 0; set < NUM_SETS; set++) {
      int* table = model.tables[bank][set];
      table[RATE_CBF0] = 8;
      table[RATE_CBF1] = 24;
      for (int i = 0; i < 16; i++) {
        table[RATE_LAST + i] = 16 + 6 * i;
        table[RATE_SIG + i] = 20 + 2 * i;
        table[RATE_ZERO + i] = 8 + i;
        table[RATE_MAG + i] = 16 + 14 * i;
      }
    }
}

// Entry held in a byte of the word at a set's offset, or -1 for none.
static int table_entry(int offset, int byte) {
  if (offset == 0) return byte < 2 ? byte : -1;
  return RATE_LAST + 16 * ((offset >> 4) - 1) + 4 * ((offset >> 2) & 3) + byte;
}

static int table_offset_listed(int offset) { return offset == 0 || (offset >= 0x10 && offset <= 0x4C); }

// DEFERRED EFFECTS
static int effect_before(const deferred_effect* a, const deferred_effect* b) {
  if (a->cycle != b->cycle) return a->cycle < b->cycle;
  if (a->kind != b->kind) return a->kind < b->kind;
  return a->sequence < b->sequence;
}

static void apply_write(const deferred_effect* effect);

static void apply_effect(const deferred_effect* effect) {
  switch (effect->kind) {
    case EFFECT_BLOCK_START: {
      stream_state* s = &model.streams[effect->index];
      s->frame = effect->frame;
      s->frame_valid = 1;
      if (effect->apply_commit) {
        s->active = effect->copy;
        s->commit_pending = 0;
      }
      break;
    }
    case EFFECT_WRITE: apply_write(effect); break;
    case EFFECT_ERROR: model.errors |= 1ULL << effect->index; break;
    default:
      if (model.drops[effect->index] < DROP_MAX) model.drops[effect->index]++;
      break;
  }
}

static deferred_effect* schedule(long long cycle, int kind, int index) {
  deferred_effect effect;
  int position;

  if (model.effect_count == EFFECT_SLOTS) {
    fault("too many deferred effects, the oldest is applied early", cycle);
    apply_effect(&model.effects[0]);
    model.effect_count--;
    memmove(&model.effects[0], &model.effects[1], sizeof(deferred_effect) * model.effect_count);
  }
  memset(&effect, 0, sizeof(effect));
  effect.cycle = cycle;
  effect.kind = kind;
  effect.index = index;
  effect.sequence = model.sequence++;

  position = model.effect_count;
  while (position > 0 && effect_before(&effect, &model.effects[position - 1])) position--;
  memmove(&model.effects[position + 1], &model.effects[position],
          sizeof(deferred_effect) * (model.effect_count - position));
  model.effects[position] = effect;
  model.effect_count++;
  return &model.effects[position];
}

static void record_irq(long long cycle) {
  int level = (model.errors & model.error_enable) != 0;
  if (level == model.irq_level) return;
  model.irq_level = level;
  model.irq_history[model.irq_next].cycle = cycle;
  model.irq_history[model.irq_next].level = level;
  model.irq_next = (model.irq_next + 1) % IRQ_HISTORY;
}

// Brings the state to the end of the given cycle. The line follows the bits
// two cycles later, so every group of effects logs its level from then on.
static void advance(long long cycle) {
  while (model.effect_count > 0 && model.effects[0].cycle <= cycle) {
    long long group = model.effects[0].cycle;
    while (model.effect_count > 0 && model.effects[0].cycle == group) {
      deferred_effect effect = model.effects[0];
      model.effect_count--;
      memmove(&model.effects[0], &model.effects[1], sizeof(deferred_effect) * model.effect_count);
      apply_effect(&effect);
    }
    record_irq(group + 2);
  }
  if (cycle > model.applied) model.applied = cycle;
}

// BANKS
static int bank_in_use(int bank, long long cycle) {
  for (int i = 0; i < model.num_streams; i++) {
    const stream_state* s = &model.streams[i];
    if (s->enable && s->active.bank == bank) return 1;
    if (s->commit_pending && s->shadow.bank == bank) return 1;
  }
  for (int p = 0; p < model.num_ports; p++) {
    const port_state* port = &model.ports[p];
    if (port->inside && port->block.header_ok && port->block.bank == bank &&
        port->block.first_cycle < cycle)
      return 1;
    if (port->last_close[bank] >= cycle - BANK_HOLD) return 1;
  }
  return 0;
}

// REGISTERS
enum {
  REG_NONE,
  REG_ID,
  REG_BANK_STATUS,
  REG_ERR_STATUS,
  REG_ERR_ENABLE,
  REG_DROP_COUNT,
  REG_STREAM_CTRL,
  REG_SHADOW,
  REG_ACTIVE,
  REG_TABLE
};

typedef struct {
  int kind;
  int index;   // half of a 64-bit word, port, stream or bank
  int word;    // configuration word, or table set
  int offset;  // offset inside a table set
} register_place;

static register_place decode(int address) {
  register_place place;
  memset(&place, 0, sizeof(place));
  place.kind = REG_NONE;

  if (address < 0x1000) {
    if (address == 0x0000) place.kind = REG_ID;
    if (address == 0x0004) place.kind = REG_BANK_STATUS;
    if (address == 0x0010 || address == 0x0014) place.kind = REG_ERR_STATUS;
    if (address == 0x0018 || address == 0x001C) place.kind = REG_ERR_ENABLE;
    place.index = (address >> 2) & 1;
    if (address >= 0x0020 && address < 0x0020 + 4 * model.num_ports) {
      place.kind = REG_DROP_COUNT;
      place.index = (address - 0x0020) / 4;
    }
  } else if (address < 0x2000) {
    int offset = address & 0x3F;
    place.index = (address - 0x1000) / 0x40;
    if (place.index < model.num_streams) {
      if (offset == 0x00) place.kind = REG_STREAM_CTRL;
      if (offset >= 0x04 && offset <= 0x14) place.kind = REG_SHADOW;
      if (offset >= 0x24 && offset <= 0x34) place.kind = REG_ACTIVE;
      place.word = (offset & 0x1F) / 4 - 1;
    }
  } else if (address < 0x2200) {
    place.index = (address >> 8) & 1;
    place.word = (address >> 7) & 1;
    place.offset = address & 0x7F;
    if (table_offset_listed(place.offset)) place.kind = REG_TABLE;
  }
  return place;
}

static unsigned read_register(const register_place* place, long long cycle) {
  const stream_state* s = &model.streams[place->index];
  const int* table;
  unsigned value = 0;

  switch (place->kind) {
    case REG_ID: return 0x4D440100u;
    case REG_BANK_STATUS: return (unsigned)(bank_in_use(0, cycle) | bank_in_use(1, cycle) << 1);
    case REG_ERR_STATUS: return (unsigned)(model.errors >> (32 * place->index));
    case REG_ERR_ENABLE: return (unsigned)(model.error_enable >> (32 * place->index));
    case REG_DROP_COUNT: return (unsigned)model.drops[place->index];
    case REG_STREAM_CTRL:
      return (unsigned)(s->enable | s->port << 4 | s->commit_pending << 8);
    case REG_SHADOW: return config_word(&s->shadow, place->word);
    case REG_ACTIVE: return config_word(&s->active, place->word);
    case REG_TABLE:
      table = model.tables[place->index][place->word];
      for (int byte = 0; byte < 4; byte++) {
        int entry = table_entry(place->offset, byte);
        if (entry >= 0) value |= (unsigned)table[entry] << (8 * byte);
      }
      return value;
    default: return 0;
  }
}

// Decided on the state at the start of the access phase.
static int write_refused(const register_place* place, unsigned data, long long cycle) {
  const stream_state* s = &model.streams[place->index];
  int port = (int)((data >> 4) & 3);
  int cb_offset = sign_extend(data, 5);
  int cr_offset = sign_extend(data >> 8, 5);

  switch (place->kind) {
    case REG_NONE: return 1;
    case REG_STREAM_CTRL: return port >= model.num_ports || (s->enable && port != s->port);
    case REG_SHADOW:
      return place->word == 3 && (cb_offset < -12 || cb_offset > 12 || cr_offset < -12 || cr_offset > 12);
    case REG_TABLE: return bank_in_use(place->index, cycle);
    default: return 0;
  }
}

static void write_stream_ctrl(stream_state* s, unsigned data) {
  int enable = (int)(data & 1);
  int commit = (int)((data >> 8) & 1);

  if (enable && !s->enable) s->frame_valid = 0;
  if (!enable && s->enable && s->commit_pending) {
    s->active = s->shadow;
    s->commit_pending = 0;
  }
  s->enable = enable;
  s->port = (int)((data >> 4) & 3);

  if (commit && enable) s->commit_pending = 1;
  if (commit && !enable) s->active = s->shadow;
}

static void apply_write(const deferred_effect* effect) {
  register_place place = decode(effect->address);
  stream_state* s = &model.streams[place.index];
  unsigned long long bits = (unsigned long long)effect->data << (32 * place.index);

  switch (place.kind) {
    case REG_ERR_STATUS: model.errors &= ~bits; break;
    case REG_ERR_ENABLE:
      model.error_enable &= ~(0xFFFFFFFFULL << (32 * place.index));
      model.error_enable |= bits & stream_mask();
      break;
    case REG_DROP_COUNT: model.drops[place.index] = 0; break;
    case REG_STREAM_CTRL: write_stream_ctrl(s, effect->data); break;
    case REG_SHADOW: config_write(&s->shadow, place.word, effect->data); break;
    case REG_TABLE:
      for (int byte = 0; byte < 4; byte++) {
        int entry = table_entry(place.offset, byte);
        if (entry >= 0 && (effect->strobe >> byte & 1))
          model.tables[place.index][place.word][entry] = (int)((effect->data >> (8 * byte)) & 0xFF);
      }
      break;
    default: break;
  }
}

int mdm_apb(long long cycle, int write, int addr, int wdata, int strb, int* rdata) {
  register_place place;
  int address = addr & 0xFFFC;
  int refused;
  unsigned value = 0;

  if (cycle <= model.applied) fault("APB access after the beats of its cycle", cycle);
  advance(cycle - 1);
  place = decode(address);

  if (write) {
    refused = write_refused(&place, (unsigned)wdata, cycle);
    if (!refused) {
      deferred_effect* effect = schedule(cycle + 1, EFFECT_WRITE, 0);
      effect->address = address;
      effect->data = (unsigned)wdata;
      effect->strobe = strb & 0xF;
    }
  } else {
    refused = place.kind == REG_NONE;
    value = read_register(&place, cycle);
  }
  if (rdata) *rdata = (int)value;
  return refused;
}

// BLOCKS
static int header_status(int port, int stream, int qp, int level, int count) {
  const stream_state* s = &model.streams[stream];
  if (stream >= model.num_streams || !s->enable) return STATUS_DISABLED;
  if (s->port != port) return STATUS_WRONG_PORT;
  if (count == 0 || count > MAX_CANDIDATES) return STATUS_BAD_COUNT;
  if (qp > 51) return STATUS_BAD_QP;
  if (level > 4) return STATUS_BAD_LEVEL;
  return STATUS_OK;
}

static void open_block(int port, long long cycle, int stream, int frame, int block, int qp,
                       int level, int count) {
  port_state* p = &model.ports[port];
  block_state* b = &p->block;
  stream_state* s = &model.streams[stream];
  const md_config* config;
  deferred_effect* effect;
  int new_frame, apply_commit;

  memset(b, 0, sizeof(*b));
  p->inside = 1;
  b->stream = stream;
  b->frame = frame;
  b->block = block;
  b->first_cycle = cycle;
  b->status = header_status(port, stream, qp, level, count);
  b->header_ok = b->status == STATUS_OK;
  if (!b->header_ok) return;

  // Configuration the block uses, and the commit and frame update it makes
  new_frame = !s->frame_valid || s->frame != frame;
  apply_commit = new_frame && s->commit_pending;
  config = apply_commit ? &s->shadow : &s->active;
  effect = schedule(cycle + 1, EFFECT_BLOCK_START, stream);
  effect->frame = frame;
  effect->apply_commit = apply_commit;
  effect->copy = *config;

  b->count = count;
  b->qp = qp;
  b->qpc_cb = mdm_chroma_qp(qp, config->cb_offset);
  b->qpc_cr = mdm_chroma_qp(qp, config->cr_offset);
  b->factor = config->factor[level];
  b->intra_round = config->intra_round;
  b->inter_round = config->inter_round;
  b->bank = config->bank;
  memcpy(b->rate_sets, model.tables[config->bank], sizeof(b->rate_sets));
}

static void take_beat(block_state* b, int kind, int side, const int* residual) {
  int number = b->beats++;
  int beat = number % BEATS_PER_CANDIDATE;
  candidate_sums* c;

  if (!b->header_ok || number >= BEATS_PER_CANDIDATE * b->count) return;
  c = &b->candidates[number / BEATS_PER_CANDIDATE];
  if (beat == 0) {
    c->kind = kind;
    c->side = side;
    if (kind == KIND_UNUSED) b->malformed = 1;
  }

  for (int half = 0; half < 2; half++) {
    int index = 2 * beat + half;
    int samples[16];
    int qp = index < 16 ? b->qp : (index < 20 ? b->qpc_cb : b->qpc_cr);
    int rounding = c->kind == KIND_INTER ? b->inter_round : b->intra_round;
    long long sse;
    int rate, cbf, zeros;

    for (int i = 0; i < 16; i++) samples[i] = sign_extend((unsigned)residual[16 * half + i], 9);
    mdm_lane(samples, qp, rounding, c->kind == KIND_SKIP, b->rate_sets[index < 16 ? 0 : 1], &sse,
             &rate, &cbf, &zeros);
    if (index < 16)
      c->luma += sse;
    else if (index < 20)
      c->cb += sse;
    else
      c->cr += sse;
    c->rate += rate;
    c->cbf |= cbf << index;
    c->zeros += zeros;
  }
}

static void decide(const block_state* b, decision* d) {
  long long lambda = mdm_lambda(b->factor, b->qp);

  for (int i = 0; i < b->count; i++) {
    const candidate_sums* c = &b->candidates[i];
    long long distortion =
        c->luma + mdm_weight(c->cb, b->qp - b->qpc_cb) + mdm_weight(c->cr, b->qp - b->qpc_cr);
    int rate = c->side + c->rate;
    long long cost = distortion + ((lambda * rate + (1LL << 11)) >> 12);

    if (i == 0 || cost < d->cost) {
      d->best = i;
      d->cost = cost;
      d->distortion = distortion;
      d->rate = rate;
      d->cbf = c->cbf;
      d->zeros = c->zeros;
    }
  }
}

static void close_block(int port, long long cycle, int by_last, int error_delay) {
  port_state* p = &model.ports[port];
  block_state* b = &p->block;
  decision* d;

  if (b->header_ok) {
    if (!by_last || b->malformed || b->beats != BEATS_PER_CANDIDATE * b->count)
      b->status = STATUS_FORMAT;
    if (cycle > p->last_close[b->bank]) p->last_close[b->bank] = cycle;
  }
  if (b->status != STATUS_OK && b->stream < model.num_streams)
    schedule(cycle + error_delay, EFFECT_ERROR, b->stream);

  if (p->queue_count == QUEUE_DEPTH) {
    fault("decision queue overflows, the oldest decision is lost", cycle);
    p->queue_head = (p->queue_head + 1) % QUEUE_DEPTH;
    p->queue_count--;
  }
  d = &p->queue[(p->queue_head + p->queue_count) % QUEUE_DEPTH];
  p->queue_count++;
  memset(d, 0, sizeof(*d));
  d->stream = b->stream;
  d->frame = b->frame;
  d->block = b->block;
  d->status = b->status;
  if (b->status == STATUS_OK) decide(b, d);
  p->inside = 0;
}

void mdm_beat(long long cycle, int port, int first, int last, int stream, int frame, int block,
              int qp, int level, int count, int kind, int side, const int* residual) {
  port_state* p;
  int early = 0;

  if (port < 0 || port >= model.num_ports) {
    fault("beat on a port outside the build", cycle);
    return;
  }
  if (cycle < model.applied) fault("beat out of cycle order", cycle);
  advance(cycle);
  p = &model.ports[port];

  if (first) {
    early = p->inside;
    if (p->inside) close_block(port, cycle, 0, 1);
    open_block(port, cycle, stream & 0x3F, frame & 0xFFFF, block & 0x3FFFF, qp & 0x3F, level & 7,
               count & 0xF);
  } else if (!p->inside) {
    schedule(cycle + 1, EFFECT_DROP, port);
    return;
  }

  take_beat(&p->block, kind & 3, side & 0xFFFF, residual);
  // The one-beat block that an early last beat opens is handled a cycle later.
  if (last) close_block(port, cycle, 1, early ? 2 : 1);
}

int mdm_decision(int port, int* stream, int* frame, int* block, int* status, int* best,
                 long long* cost, long long* distortion, int* rate, int* cbf, int* zeros) {
  port_state* p;
  const decision* d;

  if (port < 0 || port >= model.num_ports) return 0;
  p = &model.ports[port];
  if (p->queue_count == 0) return 0;
  d = &p->queue[p->queue_head];
  p->queue_head = (p->queue_head + 1) % QUEUE_DEPTH;
  p->queue_count--;

  *stream = d->stream;
  *frame = d->frame;
  *block = d->block;
  *status = d->status;
  *best = d->best;
  *cost = d->cost;
  *distortion = d->distortion;
  *rate = d->rate;
  *cbf = d->cbf;
  *zeros = d->zeros;
  return 1;
}

// INTERRUPT
int mdm_irq(long long cycle) {
  int level = 0;
  long long newest = NO_CYCLE;

  advance(cycle - 2);
  for (int i = 0; i < IRQ_HISTORY; i++) {
    const irq_change* change = &model.irq_history[i];
    if (change->cycle <= cycle && change->cycle > newest) {
      newest = change->cycle;
      level = change->level;
    }
  }
  return level;
}

// RESET
void mdm_reset(int num_ports, int num_streams) {
  memset(&model, 0, sizeof(model));
  model.num_ports = (int)clip(num_ports, 1, MAX_PORTS);
  model.num_streams = (int)clip(num_streams, 1, MAX_STREAMS);
  model.applied = -1;

  for (int i = 0; i < MAX_STREAMS; i++) {
    default_config(&model.streams[i].shadow);
    default_config(&model.streams[i].active);
  }
  for (int p = 0; p < MAX_PORTS; p++)
    for (int bank = 0; bank < NUM_BANKS; bank++) model.ports[p].last_close[bank] = NO_CYCLE;
  for (int i = 0; i < IRQ_HISTORY; i++) model.irq_history[i].cycle = NO_CYCLE;
  default_tables();
}
