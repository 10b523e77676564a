// REGISTER MAP
localparam int MD_REG_ID = 'h0000;
localparam int MD_REG_BANK_STATUS = 'h0004;
localparam int MD_REG_ERR_STATUS_LO = 'h0010;
localparam int MD_REG_ERR_STATUS_HI = 'h0014;
localparam int MD_REG_ERR_ENABLE_LO = 'h0018;
localparam int MD_REG_ERR_ENABLE_HI = 'h001C;
localparam int MD_REG_DROP_COUNT = 'h0020;  // plus 4 * port

localparam int MD_STREAM_BASE = 'h1000;
localparam int MD_STREAM_STRIDE = 'h40;
localparam int MD_OFFSET_CTRL = 'h00;
localparam int MD_OFFSET_LAMBDA01 = 'h04;
localparam int MD_OFFSET_LAMBDA23 = 'h08;
localparam int MD_OFFSET_LAMBDA4 = 'h0C;
localparam int MD_OFFSET_CHROMA = 'h10;
localparam int MD_OFFSET_ROUNDING = 'h14;
localparam int MD_OFFSET_ACTIVE = 'h24;  // ACTIVE_* of the five shadow words above, same order

localparam int MD_TABLE_BASE = 'h2000;
localparam int MD_OFFSET_CBF = 'h00;
localparam int MD_OFFSET_LAST = 'h10;
localparam int MD_OFFSET_SIG = 'h20;
localparam int MD_OFFSET_ZERO = 'h30;
localparam int MD_OFFSET_MAG = 'h40;

localparam int MD_CTRL_ENABLE = 'h001;
localparam int MD_CTRL_COMMIT = 'h100;

function automatic int md_stream_reg(int stream, int offset);
  return MD_STREAM_BASE + MD_STREAM_STRIDE * stream + offset;
endfunction

// bank 0 or 1, set 0 luma or 1 chroma
function automatic int md_table_reg(int bank, int set, int offset);
  return MD_TABLE_BASE + 'h100 * bank + 'h80 * set + offset;
endfunction

function automatic int md_drop_reg(int port);
  return MD_REG_DROP_COUNT + 4 * port;
endfunction

// RESIDUAL PATTERNS
localparam int MD_RES_RANDOM = 0;  // uniform in -amplitude to amplitude
localparam int MD_RES_FLAT = 1;  // each 4x4 block one random value
localparam int MD_RES_EDGES = 2;  // each 4x4 block a step of +a and -a across a row or column
localparam int MD_RES_FULL_POS = 3;  // every sample +255
localparam int MD_RES_FULL_NEG = 4;  // every sample -256
localparam int MD_RES_FULL_MIX = 5;  // checkerboard of +255 and -256
localparam int MD_RES_ZERO = 6;
localparam int MD_RES_SPARSE = 7;  // a few random samples in each 4x4 block, the rest zero
localparam int MD_RES_EXPLICIT = 8;  // samples[] of the block

// BLOCK DESCRIPTION
// Samples come from a hash of seed, candidate position and sample, so two blocks with the same
// pattern and seed on a candidate carry the same residual, in any run.
typedef struct {
  int stream;
  int frame;
  int block;
  int qp;
  int level;
  int count;  // header count as sent, 0 to 15
  int kind[8];  // kind of candidate k, 3 is unused
  int side[8];  // side bits of candidate k, u12.4
  int residual[8];  // MD_RES_* of candidate k
  int seed[8];  // pattern seed of candidate k
  int amplitude;  // largest magnitude of RANDOM, FLAT, EDGES and SPARSE samples
  int samples[];  // MD_RES_EXPLICIT: 32 a beat, residual[0] then residual[1], beat 0 first
  int beats;  // beats sent, -1 for 12 * count (at least one)
  int last_at;  // beat carrying last, -1 for the final beat, -2 for none
  bit no_first;  // the first beat goes without first, so every beat falls outside a block
  longint at_cycle;  // the first beat is offered no earlier than this cycle, -1 for at once
  int gap_before;  // idle cycles before the first beat
} md_block_t;

// STREAM CONFIGURATION
typedef struct {
  int lambda[5];  // F of levels 0 to 4, u4.8
  int cb_offset;
  int cr_offset;
  int bank;
  int intra_round;
  int inter_round;
} md_cfg_t;

// One rate set, entries in the order of the registers.
typedef struct {
  int cbf0;
  int cbf1;
  int last[16];
  int sig[16];
  int zero[16];
  int mag[16];
} md_rate_set_t;

// APB ACCESS RESULT
typedef struct {
  int id;
  bit write;
  int addr;
  int data;
  int strb;
  longint access_at;  // requested first access-phase cycle, -1 for as soon as the bus is free
  longint first_cycle;  // first access-phase cycle, where the model was called
  longint done_cycle;  // completion cycle
  int rdata;
  bit slverr;
  int expect_rdata;  // from the model
  bit expect_slverr;  // from the model
  bit aborted;  // cut short by a reset
} md_apb_t;

// DECISION RECORD
typedef struct {
  int port;
  int stream;
  int frame;
  int block;
  int status;
  int best;
  longint cost;
  longint distortion;
  int rate;
  int cbf;
  int zeros;
  longint first_cycle;  // the block's first beat accepted
  longint close_cycle;  // its closing beat accepted
  longint valid_cycle;  // the decision first valid
  longint taken_cycle;
} md_dec_t;


// BLOCK ON A PORT, AS ACCEPTED
typedef struct {
  int stream;
  int frame;
  int block;
  int qp;
  int level;
  int count;
  int kinds[$];  // kind of each candidate's first beat seen
  int beats;
  longint first_cycle;
  longint close_cycle;  // -1 while open
  longint valid_cycle;  // -1 until the decision shows
  bit late_noted;
} md_pending_t;
