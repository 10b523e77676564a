// Budget state of a stream, kept as four words of the budgets bank.
package mrc_alloc_pkg;
  import mrc_pkg::*;

  localparam int unsigned BUDGET_W = 46;  // P and Rem, signed, magnitude below 2^45
  localparam int unsigned TARGET_W = 31;  // frame target, 0 to 2^31 - 1
  localparam int unsigned LEFT_W = 4;  // frames of a level left in the HGOP, 0 to 8
  localparam int unsigned SENS_W = 16;  // log2 sensitivity, s7.8
  localparam int unsigned POSITION_W = 4;
  localparam int unsigned BEGUN_W = 2;
  localparam int unsigned LEVEL_WEIGHT_W = 11;  // W[l], at most 255 * 8
  localparam int unsigned WEIGHT_SUM_W = 12;  // W[l] + ... + W[L], at most 255 * 16

  // Word {stream, 0}
  typedef struct packed {
    logic signed [BUDGET_W-1:0] period;  // P
    logic [1:0][TARGET_W-1:0] pending;  // Tpend by frame bit 0
    logic [NUM_LEVELS-1:0][LEFT_W-1:0] left;
    logic [NUM_LEVELS-1:0][SENS_W-1:0] sens_avg;  // Javg
    logic [NUM_LEVELS-1:0] seeded;
    logic [BEGUN_W-1:0] hgops_begun;
    logic [POSITION_W-1:0] position;  // of the next record to prepare
    logic [HGOPS_W-1:0] hgop;  // HGOP index of the next record
    logic signed [XOFF_W-1:0] xoff;  // offset of every level's log2 xi1
  } mrc_budget_lo_t;

  // Word {stream, 1}
  typedef struct packed {logic [NUM_LEVELS-1:0][BUDGET_W-1:0] remaining;} mrc_budget_hi_t;

  // Word {stream, 2}: a carried commit and the groups already applied
  typedef struct packed {
    logic valid;
    logic limits_done;
    logic rate_done;
    // weights and limits
    logic [5:0][WEIGHT_W-1:0] weight;
    logic [QP_W-1:0] qp_min;
    logic [QP_W-1:0] qp_max;
    logic signed [FBITS_W-1:0] buf_high;
    logic signed [FBITS_W-1:0] buf_low;
    logic [STEP_W-1:0] buf_step;
    // rate and structure
    logic [FBITS_W-1:0] bits_per_frame;
    logic [GOP_LOG2_W-1:0] gop_log2;
    logic [HGOPS_W-1:0] hgops;
    logic [BLOCK_W-1:0] blocks;
    logic [1:0] res_class;
    logic [FBITS_W-1:0] buf_size;
  } mrc_budget_commit_t;

  // Word {stream, 3}: centres of the target bounds and the last model QPs.
  // Slots 0 to 4 hold the levels' QPs and slot 5 that of the intra frames.
  localparam int unsigned QP_SLOTS = NUM_LEVELS + 1;
  localparam logic [LEVEL_W-1:0] SLOT_INTRA = LEVEL_W'(NUM_LEVELS);

  typedef struct packed {
    logic [NUM_LEVELS-1:0][TARGET_W-1:0] even;  // Tmid
    logic [QP_SLOTS-1:0][QP_W-1:0] qp_prev;  // qprev
    logic [QP_SLOTS-1:0] qp_prev_valid;  // qvalid
  } mrc_budget_limit_t;

  localparam logic [1:0] WORD_LOW = 2'd0;
  localparam logic [1:0] WORD_HIGH = 2'd1;
  localparam logic [1:0] WORD_COMMIT = 2'd2;
  localparam logic [1:0] WORD_LIMIT = 2'd3;

endpackage
