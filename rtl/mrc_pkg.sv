// Shared types, field widths and number formats of Minnow-RC.
package mrc_pkg;

  // SIZES OF THE SHIPPED BUILD
  localparam int unsigned DEF_NUM_PORTS = 4;
  localparam int unsigned DEF_NUM_STREAMS = 64;
  localparam int unsigned MAX_PORTS = 4;
  localparam int unsigned MAX_STREAMS = 64;
  localparam int unsigned LEDGER_DEPTH = 384;
  localparam int unsigned HISTORY_DEPTH = 16;
  localparam int unsigned NUM_LEVELS = 5;
  localparam int unsigned LEVEL_SLOTS = 8;  // level index is padded to 3 bits in ctx addresses

  // FIELD WIDTHS
  localparam int unsigned PORT_W = 2;
  localparam int unsigned STREAM_W = 6;
  localparam int unsigned FRAME_W = 16;
  localparam int unsigned BLOCK_W = 18;
  localparam int unsigned MAD_W = 16;  // u12.4
  localparam int unsigned VOD_W = 24;  // u20.4
  localparam int unsigned P0_W = 8;  // u0.8
  localparam int unsigned QP_W = 6;
  localparam int unsigned QP_MAX_LEGAL = 51;
  localparam int unsigned STATUS_W = 3;
  localparam int unsigned TAG_INDEX_W = 9;
  localparam int unsigned TAG_REUSE_W = 3;
  localparam int unsigned TAG_W = TAG_INDEX_W + TAG_REUSE_W;
  localparam int unsigned BITS_W = 20;  // actual bits of one block
  localparam int unsigned ALLOC_W = 20;  // allocation of one block, saturated
  localparam int unsigned GEN_W = 3;
  localparam int unsigned AGE_GROUP_LSB = 5;  // a port's requests age in groups of 32
  localparam int unsigned AGE_GROUP_W = 4;  // groups compare modulo 16
  localparam int unsigned ENTRY_AGE_GROUPS = 10;  // an entry dies when its group + 10 begins
  localparam int unsigned LEVEL_W = 3;
  localparam int unsigned GOP_LOG2_W = 3;
  localparam int unsigned HGOPS_W = 6;
  localparam int unsigned TIME_W = 32;
  localparam int unsigned WORD_W = 256;  // ctx and shadow word
  localparam int unsigned HIST_W = 78;

  // NUMBER FORMATS
  localparam int unsigned ROOT_W = 16;  // square roots, u10.6
  localparam int unsigned C_W = 18;  // block complexity, u12.6
  localparam int unsigned SUMC_W = 36;  // frame complexity sum, u30.6
  localparam int unsigned NM_W = 21;  // model numerator sigma*sqrt(VOD)+sqrt(MAD), u15.6
  localparam int unsigned SIGMA_W = 16;  // u4.12
  localparam int unsigned SIGMA_FRAC = 12;
  localparam int unsigned XI2_W = 24;  // s19.4 bits per block
  localparam int unsigned XI2_FRAC = 4;
  localparam int unsigned LOG2_W = 20;  // s7.12 base-2 logarithm
  localparam int unsigned LOG2_FRAC = 12;
  localparam int unsigned XOFF_W = 16;  // s3.12 offset of log2 xi1, -4 to 4
  localparam int unsigned FIT_Z_W = 20;  // regressor Z of a history entry, u8.12
  localparam int unsigned INV1P0_W = 16;  // u1.15
  localparam int unsigned RATIO_W = 13;  // divider quotient mantissa, u1.12
  localparam int unsigned RATIO_FRAC = 12;
  localparam int unsigned MANT_W = 16;  // normalized divider operands
  localparam int unsigned FBITS_W = 32;  // frame targets, totals and buffer levels, signed
  localparam int unsigned REM_W = 34;  // remaining bits R = T - A - D, signed
  localparam int unsigned THRESH_W = 12;  // bits per pixel, u4.8
  localparam int unsigned WEIGHT_W = 8;  // level weight, u4.4
  localparam int unsigned STEP_W = 4;  // buffer-clamp QP step
  localparam int unsigned CAP_W = 8;  // block-target cap multiple
  localparam int unsigned CYCLES_W = 16;

  // PIPELINE CONTRACTS
  localparam int unsigned ISSUE_INTERVAL = 4;  // mrc_arb issues at most one request per 4 cycles
  localparam int unsigned BLK_LATENCY = 22;  // issue cycle to response and writeback cycle
  localparam int unsigned CTX_READ_LATENCY = 2;  // ctx request cycle to read data cycle
  localparam int unsigned SAMPLE_LATENCY = 3;  // ledger sample request to sample data
  localparam int unsigned REQ_FIFO_DEPTH = 8;
  localparam int unsigned RSP_FIFO_DEPTH = 8;
  localparam int unsigned SWEEP_PERIOD = MAX_STREAMS;

  // CTX BANKS
  typedef enum logic [2:0] {
    BANK_FPARAM = 3'd0,  // 128 x 256, word {stream, frame[0]}
    BANK_FSUM   = 3'd1,  // 128 x 256, word {stream, frame[0]}
    BANK_LEVEL  = 3'd2,  // 512 x 256, word {stream, level}
    BANK_HIST   = 3'd3,  // 5120 x 78, word stream*80 + level*16 + entry
    BANK_STREAM = 3'd4,  // 64 x 256, word stream
    BANK_BUDGET = 3'd5   // 256 x 256, word {stream, word[1:0]}
  } mrc_bank_e;

  localparam int unsigned CTX_ADDR_W = 13;

  typedef enum logic [1:0] {
    PHASE_BLK_READ  = 2'd0,
    PHASE_BLK_WRITE = 2'd1,
    PHASE_ALLOC     = 2'd2,
    PHASE_FIT       = 2'd3
  } mrc_phase_e;

  // STREAM STATE
  typedef enum logic [1:0] {
    STREAM_DISABLED = 2'd0,
    STREAM_STARTING = 2'd1,
    STREAM_ACTIVE   = 2'd2,
    STREAM_FLUSHING = 2'd3
  } mrc_stream_state_e;

  // RESPONSE STATUS
  typedef enum logic [STATUS_W-1:0] {
    STATUS_OK        = 3'd0,
    STATUS_CLAMPED   = 3'd1,
    STATUS_INACTIVE  = 3'd2,
    STATUS_PORT      = 3'd3,
    STATUS_FRAME     = 3'd4,
    STATUS_NO_RECORD = 3'd5,
    STATUS_STREAM    = 3'd6
  } mrc_status_e;

  // PER-STREAM ERROR BITS
  typedef enum int unsigned {
    ERR_STAT_CLAMPED = 0,
    ERR_NOT_ACTIVE   = 1,
    ERR_WRONG_PORT   = 2,
    ERR_BAD_FRAME    = 3,
    ERR_UNKNOWN_FB   = 4,
    ERR_FE_IGNORED   = 5,
    ERR_BUF_OVERFLOW = 6,
    ERR_BUF_UNDERFLOW = 7,
    ERR_FB_TIMEOUT   = 8,
    ERR_NO_RECORD    = 9
  } mrc_err_e;

  localparam int unsigned ERR_COUNT = 10;

  // one set mask per error bit, one bit per stream
  typedef logic [ERR_COUNT-1:0][MAX_STREAMS-1:0] mrc_err_vec_t;

  // PORT PAYLOADS
  typedef struct packed {
    logic [TAG_REUSE_W-1:0] reuse;
    logic [TAG_INDEX_W-1:0] index;
  } mrc_tag_t;

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [FRAME_W-1:0] frame;
    logic [BLOCK_W-1:0] block;
    logic [MAD_W-1:0] mad;
    logic [VOD_W-1:0] vod;
    logic [P0_W-1:0] p0;
  } mrc_req_t;

  typedef struct packed {
    logic [QP_W-1:0] qp;
    mrc_status_e status;
    mrc_tag_t tag;
    logic [STREAM_W-1:0] stream;
    logic [FRAME_W-1:0] frame;
    logic [BLOCK_W-1:0] block;
  } mrc_rsp_t;

  typedef struct packed {
    mrc_tag_t tag;
    logic [STREAM_W-1:0] stream;
    logic [FRAME_W-1:0] frame;
    logic [BLOCK_W-1:0] block;
    logic [BITS_W-1:0] bits;
  } mrc_fb_t;

  // GLOBAL CONFIGURATION
  typedef struct packed {
    logic [SIGMA_W-1:0] sigma;
    logic signed [XI2_W-1:0] xi2;
    logic signed [LOG2_W-1:0] log2_xi1;
  } mrc_model_t;

  typedef struct packed {
    logic [CYCLES_W-1:0] guard_cycles;
    logic [CYCLES_W-1:0] fb_timeout;
    logic [MAD_W-1:0] mad_max;
    logic [VOD_W-1:0] vod_max;
    logic [P0_W-1:0] p0_max;
    logic [CAP_W-1:0] block_cap;
    logic [QP_W-1:0] fallback_qp;
    logic [QP_W-1:0] qp_step;  // LOOP_CTRL
    logic [3:0] fit_spread;
    logic [3:0] xi2_share;
    logic [3:0] target_spread;
    logic [2:0][4:0][THRESH_W-1:0] initqp_thresh;  // [class][threshold]
    logic [5:0][QP_W-1:0] initqp_qp;
    logic [NUM_LEVELS-1:0][$bits(mrc_model_t)-1:0] def_model;  // mrc_model_t per level
  } mrc_gcfg_t;

  // PER-STREAM SHADOW CONFIGURATION, ONE 256-BIT WORD
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [1:0] res_class;
    logic [GOP_LOG2_W-1:0] gop_log2;  // G = 1 << gop_log2, 0 to 4
    logic [HGOPS_W-1:0] hgops;  // HGOPs per intra period, 1 to 63
    logic [BLOCK_W-1:0] blocks;  // blocks per frame N, 1 to 138,240
    logic [QP_W-1:0] qp_min;
    logic [QP_W-1:0] qp_max;
    logic [STEP_W-1:0] buf_step;
    logic [FBITS_W-1:0] bits_per_frame;
    logic [FBITS_W-1:0] buf_size;
    logic signed [FBITS_W-1:0] buf_init;
    logic signed [FBITS_W-1:0] buf_high;
    logic signed [FBITS_W-1:0] buf_low;
    logic [5:0][WEIGHT_W-1:0] weight;  // I, P, B1, B2, B3, B4
  } mrc_scfg_t;

  // CTX WORDS
  // Frame parameters: written by mrc_alloc, read by mrc_blk.
  typedef struct packed {
    logic valid;
    logic [FRAME_W-1:0] frame;
    logic signed [FBITS_W-1:0] target;
    logic [QP_W-1:0] frame_qp;
    logic [QP_W-1:0] qp_min;
    logic [QP_W-1:0] qp_max;
    logic [BLOCK_W-1:0] blocks;
    logic [LEVEL_W-1:0] level;
    mrc_model_t model;
    logic cprev_valid;
    logic [C_W-1:0] cprev;
    logic signed [FBITS_W-1:0] buf_high;
    logic signed [FBITS_W-1:0] buf_low;
    logic [STEP_W-1:0] buf_step;
  } mrc_fparam_t;

  // Frame running sums: read and written by mrc_blk, read by mrc_fit.
  typedef struct packed {
    logic valid;
    logic [FRAME_W-1:0] frame;
    logic [FBITS_W-1:0] alloc;
    logic [SUMC_W-1:0] sum_c;
    logic [MAD_W+BLOCK_W-1:0] sum_mad;
    logic [VOD_W+BLOCK_W-1:0] sum_vod;
    logic [P0_W+BLOCK_W-1:0] sum_p0;
    logic [QP_W+BLOCK_W-1:0] sum_qp;
    logic [BLOCK_W-1:0] count;
  } mrc_fsum_t;

  // Level state: written by mrc_fit, read by mrc_alloc.
  typedef struct packed {
    mrc_model_t model;
    logic [4:0] fits;  // completed fits, saturating
    logic [4:0] hist_count;  // history entries, 0 to 16
    logic [3:0] hist_next;  // ring write pointer
    logic cavg_valid;
    logic [C_W-1:0] cavg;  // previous frame's average complexity
    logic [MAD_W-1:0] mad_pred;
    logic [VOD_W-1:0] vod_pred;
    logic [9:0] qp_last;  // mean QP of the level's last frame, u6.4
  } mrc_level_t;

  // History entry, one per frame and level.
  typedef struct packed {
    logic valid;
    logic [23:0] bits_avg;  // u20.4 bits per block
    logic [9:0] qp_avg;  // u6.4
    logic [MAD_W-1:0] mad_avg;
    logic [VOD_W-1:0] vod_avg;
    logic [2:0] spare;
  } mrc_hist_t;

  // Stream state: the active configuration, written by mrc_alloc.
  typedef struct packed {
    logic valid;
    mrc_scfg_t cfg;
  } mrc_sstate_t;

  // INTERNAL TRANSFERS
  // Sampled at acceptance from mrc_ledger.
  typedef struct packed {
    logic signed [FBITS_W-1:0] correction;  // D: committed minus allocation of fed-back blocks
    logic signed [FBITS_W-1:0] fullness;
    logic [FBITS_W-1:0] fb_alloc_total;  // modular
  } mrc_sample_t;

  // mrc_arb to mrc_blk, one cycle
  typedef struct packed {
    logic [PORT_W-1:0] port;
    mrc_tag_t tag;
    mrc_req_t req;
    logic [GEN_W-1:0] gen;
    mrc_status_e gate;  // STATUS_OK for a served request
    mrc_sample_t sample;
  } mrc_issue_t;

  // mrc_arb to mrc_ledger with a take, kept by the entry in flops
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [AGE_GROUP_W-1:0] group;  // age group of the request's acceptance
    logic stale;  // the stream was flushed after the request's acceptance
  } mrc_take_t;

  // mrc_blk to mrc_ledger, the ledger entry write
  typedef struct packed {
    logic [PORT_W-1:0] port;
    mrc_tag_t tag;
    logic [STREAM_W-1:0] stream;
    logic [FRAME_W-1:0] frame;
    logic [BLOCK_W-1:0] block;
    logic [ALLOC_W-1:0] alloc;
    logic kill;
  } mrc_wb_t;

  // mrc_blk to mrc_arb
  typedef struct packed {
    logic [PORT_W-1:0] port;
    mrc_rsp_t rsp;
  } mrc_blk_rsp_t;

  // single ctx client request
  typedef struct packed {
    logic write;
    mrc_bank_e bank;
    logic [CTX_ADDR_W-1:0] addr;
    logic [WORD_W-1:0] wdata;
  } mrc_ctx_req_t;

  // frame-end job
  typedef enum logic {
    JOB_START = 1'b0,
    JOB_FRAME = 1'b1
  } mrc_job_kind_e;

  typedef struct packed {
    mrc_job_kind_e kind;
    logic [STREAM_W-1:0] stream;
    logic [FRAME_W-1:0] frame;  // frame that ended
    logic [GEN_W-1:0] gen;
    logic commit;  // the frame end carried the stream's pending commit
    logic signed [FBITS_W-1:0] bits;  // the frame's bits, exact or estimated
  } mrc_job_t;

  // fit result of a job, handed over after its level word is written
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [FRAME_W-1:0] frame;
    logic xoff_valid;  // the fit asks for a new model offset
    logic signed [XOFF_W-1:0] xoff;
  } mrc_job_result_t;

  // closing-slot totals from mrc_ledger to mrc_fit
  typedef struct packed {
    logic closed;  // complete, or timed out
    logic [FRAME_W-1:0] frame;
    logic signed [FBITS_W-1:0] bits;  // exact total, or committed plus outstanding allocations
  } mrc_slot_status_t;

  // per-stream ledger counters for debug and status reads
  typedef struct packed {
    logic signed [FBITS_W-1:0] fullness;
    logic [FBITS_W-1:0] alloc;
    logic [FBITS_W-1:0] committed;
    logic [BLOCK_W-1:0] outstanding;
    logic [FBITS_W-1:0] inflight;
  } mrc_ledger_dbg_t;

  // ledger stream set-up at stream start
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [FBITS_W-1:0]  bits_per_frame;
    logic [FBITS_W-1:0]  buf_size;
    logic signed [FBITS_W-1:0] buf_init;
  } mrc_ledger_cfg_t;

  // committed rate and buffer size for the ledger
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [FBITS_W-1:0]  bits_per_frame;
    logic [FBITS_W-1:0]  buf_size;
  } mrc_ledger_update_t;

  // LOG2 OF AN UNSIGNED INTEGER
  // Every unit scans at the widest width and casts its operands and results to its own.
  localparam int unsigned LOG2_SCAN_W = 56;  // the block share divisor needs 55 bits
  localparam int unsigned LOG2_MSB_W = $clog2(LOG2_SCAN_W);

  function automatic logic [LOG2_MSB_W-1:0] msb_index(input logic [LOG2_SCAN_W-1:0] value);
    msb_index = '0;
    for (int unsigned bit_index = 0; bit_index < LOG2_SCAN_W; bit_index++) begin
      if (value[bit_index]) begin
        msb_index = LOG2_MSB_W'(bit_index);
      end
    end
  endfunction

  // The eight bits below the highest set bit, the index of mrc_log2_rom.
  function automatic logic [7:0] log2_index(input logic [LOG2_SCAN_W-1:0] value,
                                            input logic [LOG2_MSB_W-1:0] msb);
    log2_index = 8'({value, 8'd0} >> msb);
  endfunction

  // TEMPORAL LEVEL OF A CODING-ORDER POSITION
  // Position 0 is the HGOP's key frame, the rest follow the dyadic coding order.
  function automatic logic [LEVEL_W-1:0] level_of_position(input logic [GOP_LOG2_W-1:0] gop_log2,
                                                           input logic [3:0] position);
    logic [15:0][LEVEL_W-1:0] table_g16;
    logic [ 7:0][LEVEL_W-1:0] table_g8;
    logic [ 3:0][LEVEL_W-1:0] table_g4;
    table_g16 = {
      3'd4, 3'd4, 3'd3, 3'd4, 3'd4, 3'd3, 3'd2, 3'd4, 3'd4, 3'd3, 3'd4, 3'd4, 3'd3, 3'd2, 3'd1, 3'd0
    };
    table_g8 = {3'd3, 3'd3, 3'd2, 3'd3, 3'd3, 3'd2, 3'd1, 3'd0};
    table_g4 = {3'd2, 3'd2, 3'd1, 3'd0};
    case (gop_log2)
      3'd0: level_of_position = 3'd0;
      3'd1: level_of_position = {2'b00, position[0]};
      3'd2: level_of_position = table_g4[position[1:0]];
      3'd3: level_of_position = table_g8[position[2:0]];
      default: level_of_position = table_g16[position];
    endcase
  endfunction

endpackage
