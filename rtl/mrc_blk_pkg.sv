// Widths, in-flight table entries and helpers shared by the stages of mrc_blk.
package mrc_blk_pkg;
  import mrc_pkg::*;

  // WIDTHS
  localparam int unsigned SLOTS = 8;  // requests in flight, at most six at one issue per four cycles
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned SHORT_SLOTS = 4;  // tables written at stage 5 or later
  localparam int unsigned SHORT_SLOT_W = $clog2(SHORT_SLOTS);
  localparam int unsigned RECORD_ADDR_W = STREAM_W + 1;
  localparam int unsigned MAD_ROOT_W = (MAD_W + 8) / 2;
  localparam int unsigned SUM_ROOT_W = ROOT_W + 1;
  localparam int unsigned CPROD_W = SUM_ROOT_W + INV1P0_W;
  localparam int unsigned NUM_W = C_W + BLOCK_W;
  localparam int unsigned DEN_W = SUMC_W + BLOCK_W + 1;
  localparam int unsigned HALF_SUMC_W = SUMC_W / 2;
  localparam int unsigned REST_PROD_W = HALF_SUMC_W + BLOCK_W;
  localparam int unsigned SCAN_W = LOG2_SCAN_W;  // leading-one scans and normalized operands
  localparam int unsigned MSB_W = LOG2_MSB_W;
  localparam int unsigned SHIFT_W = 7;
  localparam int unsigned EXP_W = 5;  // log2 integer part of NM and X
  localparam int unsigned LOG_IDX_W = EXP_W + LOG2_FRAC;
  localparam int unsigned KEY_W = 26;  // signed rounding key of the QP, 6 * log2 Q in s.12
  localparam int unsigned X_W = ALLOC_W + XI2_FRAC + 2;  // signed (B << 4) - xi2
  localparam int unsigned LIMIT_W = 8;  // signed QP bounds while the clamps are folded
  localparam logic signed [KEY_W-1:0] KEY_OFFSET = KEY_W'(67584);  // 6 * 8192 + 16384 + 2048

  // IN-FLIGHT TABLE ENTRIES
  typedef struct packed {
    logic [PORT_W-1:0]         port;
    mrc_tag_t                  tag;
    logic [STREAM_W-1:0]       stream;
    logic [FRAME_W-1:0]        frame;
    logic [BLOCK_W-1:0]        block;
    mrc_status_e               gate;
    logic [QP_W-1:0]           fallback_qp;
    logic [CAP_W-1:0]          block_cap;
    logic [MAD_W-1:0]          mad;
    logic [VOD_W-1:0]          vod;
    logic [P0_W-1:0]           p0;
    logic                      stat_clamped;
    logic signed [FBITS_W-1:0] correction;
  } blk_meta_t;

  typedef struct packed {
    logic                         kill;
    mrc_status_e                  status;
    logic                         bits_positive;
    logic [FBITS_W-1:0]           bits;             // remaining bits R when positive
    logic signed [XI2_W-1:0]      xi2;
    logic signed [LOG2_W-1:0]     log2_xi1;
    logic [FBITS_W-1:0]           alloc;
    logic [QP_W+BLOCK_W-1:0]      sum_qp;
    logic [QP_W+BLOCK_W-QP_W-1:0] sum_qp_high_inc;
    logic [MAD_W+BLOCK_W-1:0]     sum_mad;
    logic [VOD_W+BLOCK_W-1:0]     sum_vod;
    logic [P0_W+BLOCK_W-1:0]      sum_p0;
    logic [BLOCK_W-1:0]           count;
  } blk_record_t;

  typedef struct packed {
    logic signed [KEY_W-1:0] key;
    logic signed [KEY_W-1:0] key_low;
    logic signed [KEY_W-1:0] key_high;
    logic [QP_W-1:0]         qp_low;
    logic [QP_W-1:0]         qp_high;
    logic [QP_W-1:0]         qp_at_min;
    logic [QP_W-1:0]         qp_at_max;
    logic                    nm_zero;
  } blk_qp_key_t;

  typedef struct packed {
    logic [ALLOC_W-1:0] alloc;
    logic [FBITS_W-1:0] alloc_sum;
  } blk_target_t;

  typedef enum logic [1:0] {
    SHARE_BLOCK = 2'd0,  // C * v over C * v + SumC * (N - v - 1)
    SHARE_CPREV = 2'd1,  // first block against the level's previous complexity
    SHARE_EVEN  = 2'd2,  // first block without history, 1 / N
    SHARE_REST  = 2'd3   // zero divisor, 1 / (N - v)
  } blk_share_e;

  // HELPERS
  // Shifts the highest set bit onto bit 15, dropping the bits shifted out.
  function automatic logic [MANT_W-1:0] norm16(input logic [SCAN_W-1:0] value,
                                               input logic [MSB_W-1:0] msb);
    norm16 = MANT_W'({value, (MANT_W - 1)'(0)} >> msb);
  endfunction

  function automatic logic signed [LIMIT_W-1:0] smax(input logic signed [LIMIT_W-1:0] a,
                                                     input logic signed [LIMIT_W-1:0] b);
    smax = (a > b) ? a : b;
  endfunction

  function automatic logic signed [LIMIT_W-1:0] smin(input logic signed [LIMIT_W-1:0] a,
                                                     input logic signed [LIMIT_W-1:0] b);
    smin = (a < b) ? a : b;
  endfunction

endpackage
