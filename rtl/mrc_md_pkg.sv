// Shared types, field widths and contracts of the mode-decision engine.
package mrc_md_pkg;

  // SIZES OF THE SHIPPED BUILD
  localparam int unsigned MD_DEF_NUM_PORTS = 4;
  localparam int unsigned MD_DEF_NUM_STREAMS = 64;
  localparam int unsigned MD_MAX_PORTS = 4;
  localparam int unsigned MD_MAX_STREAMS = 64;
  localparam int unsigned MD_MAX_CANDIDATES = 8;
  localparam int unsigned MD_NUM_LEVELS = 5;
  localparam int unsigned MD_NUM_BANKS = 2;
  localparam int unsigned MD_NUM_SETS = 2;  // luma and chroma tables of a bank

  // BEAT FRAMING
  localparam int unsigned MD_BEATS_PER_CAND = 12;
  localparam int unsigned MD_BLOCKS_PER_BEAT = 2;
  localparam int unsigned MD_COEFFS = 16;  // samples of one 4x4 block
  localparam int unsigned MD_BLOCKS_PER_CAND = 24;  // 16 luma, 4 Cb, 4 Cr
  localparam int unsigned MD_LUMA_BEATS = 8;
  localparam int unsigned MD_CB_BEATS = 2;

  // FIELD WIDTHS
  localparam int unsigned MD_PORT_W = 2;
  localparam int unsigned MD_STREAM_W = 6;
  localparam int unsigned MD_FRAME_W = 16;
  localparam int unsigned MD_BLOCK_W = 18;
  localparam int unsigned MD_QP_W = 6;
  localparam int unsigned MD_QP_MAX = 51;
  localparam int unsigned MD_LEVEL_W = 3;
  localparam int unsigned MD_LEVEL_MAX = 4;
  localparam int unsigned MD_COUNT_W = 4;
  localparam int unsigned MD_CAND_W = 3;  // candidate index 0 to 7
  localparam int unsigned MD_BEAT_INDEX_W = 4;  // beat of a candidate, 0 to 11
  localparam int unsigned MD_SIDE_W = 16;  // side bits, u12.4
  localparam int unsigned MD_SAMPLE_W = 9;  // residual sample, two's complement
  localparam int unsigned MD_STATUS_W = 3;

  // NUMBER FORMATS
  localparam int unsigned MD_COEF_W = 16;  // transform coefficients, levels, dequantized values
  localparam int unsigned MD_ROUND_W = 9;  // rounding offset in 1/512
  localparam int unsigned MD_LAMBDA_F_W = 12;  // lambda factor per level, u4.8
  localparam int unsigned MD_QP_OFFSET_W = 5;  // chroma QP offset, -12 to 12
  localparam int unsigned MD_TABLE_W = 8;  // rate table entry, 1/16 bit
  localparam int unsigned MD_SSE_W = 36;  // distortion of one 4x4 block
  localparam int unsigned MD_BLOCK_RATE_W = 14;  // rate of one 4x4 block, 1/16 bit
  localparam int unsigned MD_ZEROS4_W = 5;  // zero levels of one 4x4 block, 0 to 16
  localparam int unsigned MD_DIST_W = 48;  // candidate D
  localparam int unsigned MD_COST_W = 48;  // candidate J
  localparam int unsigned MD_RATE_W = 20;  // candidate R, u16.4
  localparam int unsigned MD_CBF_W = 24;
  localparam int unsigned MD_ZEROS_W = 9;  // zero levels of a candidate, 0 to 384
  localparam int unsigned MD_LAMBDA_W = 26;  // lambda, u18.8
  localparam int unsigned MD_MANT_W = 15;  // 2^(m/3) mantissa, u1.14

  // PIPELINE CONTRACTS
  // A unit samples its input at the edge that ends cycle t and presents the
  // result in cycle t + its latency. The lane is the four units in a row, and
  // every rate-table read of an input is made before its result leaves.
  localparam int unsigned MD_FWD_LATENCY = 2;
  localparam int unsigned MD_QUANT_LATENCY = 3;  // levels and dequantized values together
  localparam int unsigned MD_RATE_LATENCY = 3;
  localparam int unsigned MD_INV_LATENCY = 5;
  localparam int unsigned MD_LANE_LATENCY = 10;
  // The cost unit presents the result of a block MD_COST_LATENCY cycles after
  // the lanes present the results of the block's closing slot.
  localparam int unsigned MD_COST_LATENCY = 8;
  localparam int unsigned MD_DEC_DEPTH = 8;  // decision credits and queue entries per port
  // A block holds its bank until this many cycles after its closing beat.
  localparam int unsigned MD_BANK_HOLD = 16;
  localparam int unsigned MD_DROP_W = 16;
  localparam int unsigned MD_CLAIM_W = 5;  // per-port claim count of one bank

  // ARITHMETIC CONSTANTS
  localparam logic [MD_MANT_W-1:0] MD_MANTISSA[3] = '{15'd16384, 15'd20643, 15'd26008};
  localparam int unsigned MD_QUANT_SCALE[6] = '{26214, 23302, 20560, 18396, 16384, 14564};
  localparam int unsigned MD_DEQUANT_SCALE[6] = '{40, 45, 51, 57, 64, 72};
  // zigzag position k to raster index 4 * row + column
  localparam logic [3:0] MD_ZIGZAG[16] = '{
      4'd0, 4'd1, 4'd4, 4'd8, 4'd5, 4'd2, 4'd3, 4'd6,
      4'd9, 4'd12, 4'd13, 4'd10, 4'd7, 4'd11, 4'd14, 4'd15
  };

  // STATUS
  typedef enum logic [MD_STATUS_W-1:0] {
    MD_STATUS_OK         = 3'd0,
    MD_STATUS_FORMAT     = 3'd1,
    MD_STATUS_DISABLED   = 3'd2,
    MD_STATUS_WRONG_PORT = 3'd3,
    MD_STATUS_BAD_COUNT  = 3'd4,
    MD_STATUS_BAD_QP     = 3'd5,
    MD_STATUS_BAD_LEVEL  = 3'd6
  } mrc_md_status_e;

  typedef enum logic [1:0] {
    MD_KIND_INTRA  = 2'd0,
    MD_KIND_INTER  = 2'd1,
    MD_KIND_SKIP   = 2'd2,
    MD_KIND_UNUSED = 2'd3
  } mrc_md_kind_e;

  // PORT PAYLOADS
  typedef logic signed [MD_SAMPLE_W-1:0] mrc_md_sample_t;
  typedef mrc_md_sample_t [MD_COEFFS-1:0] mrc_md_block4_t;  // [raster index]

  typedef struct packed {
    logic [MD_STREAM_W-1:0] stream;
    logic [MD_FRAME_W-1:0] frame;
    logic [MD_BLOCK_W-1:0] block;
    logic [MD_QP_W-1:0] qp;
    logic [MD_LEVEL_W-1:0] level;
    logic [MD_COUNT_W-1:0] count;
  } mrc_md_header_t;

  typedef struct packed {
    logic first;
    logic last;
    mrc_md_header_t header;  // read on a block's first beat
    mrc_md_kind_e kind;  // read on a candidate's first beat
    logic [MD_SIDE_W-1:0] side;  // read on a candidate's first beat
    mrc_md_block4_t [MD_BLOCKS_PER_BEAT-1:0] residual;
  } mrc_md_beat_t;

  typedef struct packed {
    logic [MD_CAND_W-1:0] best;
    logic [MD_COST_W-1:0] cost;
    logic [MD_DIST_W-1:0] distortion;
    logic [MD_RATE_W-1:0] rate;
    logic [MD_CBF_W-1:0] cbf;
    logic [MD_ZEROS_W-1:0] zeros;
  } mrc_md_result_t;

  typedef struct packed {
    logic [MD_STREAM_W-1:0] stream;
    logic [MD_FRAME_W-1:0] frame;
    logic [MD_BLOCK_W-1:0] block;
    mrc_md_status_e status;
    mrc_md_result_t result;
  } mrc_md_dec_t;

  // CONFIGURATION
  typedef struct packed {
    logic [MD_NUM_LEVELS-1:0][MD_LAMBDA_F_W-1:0] lambda_factor;
    logic signed [MD_QP_OFFSET_W-1:0] cb_offset;
    logic signed [MD_QP_OFFSET_W-1:0] cr_offset;
    logic bank;
    logic [MD_ROUND_W-1:0] intra_round;
    logic [MD_ROUND_W-1:0] inter_round;
  } mrc_md_cfg_t;

  typedef struct packed {
    logic [MD_TABLE_W-1:0] cbf0;
    logic [MD_TABLE_W-1:0] cbf1;
    logic [MD_COEFFS-1:0][MD_TABLE_W-1:0] last;  // [zigzag position]
    logic [MD_COEFFS-1:0][MD_TABLE_W-1:0] sig;
    logic [MD_COEFFS-1:0][MD_TABLE_W-1:0] zero;
    logic [MD_COEFFS-1:0][MD_TABLE_W-1:0] mag;  // [min(|level|, 16) - 1]
  } mrc_md_rate_set_t;

  typedef mrc_md_rate_set_t [MD_NUM_BANKS-1:0][MD_NUM_SETS-1:0] mrc_md_tables_t;

  // PORT TO REGISTERS
  // A first beat's stream lookup. The registers answer in the same cycle and
  // apply the stream's commit and frame update at its edge when apply is set.
  typedef struct packed {
    logic valid;
    logic [MD_STREAM_W-1:0] stream;
    logic [MD_FRAME_W-1:0] frame;
    logic header_ok;  // QP, level and count are legal
  } mrc_md_lookup_req_t;

  typedef struct packed {
    logic enabled;
    logic bound;  // the stream is bound to the asking port
    mrc_md_cfg_t cfg;  // the configuration the block uses
  } mrc_md_lookup_rsp_t;

  // LANES
  typedef struct packed {
    logic valid;
    mrc_md_block4_t residual;
    logic [MD_QP_W-1:0] qp;
    logic [MD_ROUND_W-1:0] rounding;
    logic skip;
    logic chroma;  // rate table set
    logic bank;
  } mrc_md_lane_in_t;

  typedef struct packed {
    logic valid;
    logic [MD_SSE_W-1:0] sse;
    logic [MD_BLOCK_RATE_W-1:0] rate;
    logic cbf;
    logic [MD_ZEROS4_W-1:0] zeros;
  } mrc_md_lane_out_t;

  // PORT TO COST UNIT, ONE SLOT A CYCLE BESIDE THE LANE INPUTS
  typedef struct packed {
    logic beat_valid;  // the lanes carry a beat of the open block
    logic block_first;  // first beat of a block, with the block fields below
    logic [MD_CAND_W-1:0] cand;
    logic [MD_BEAT_INDEX_W-1:0] beat;
    mrc_md_kind_e kind;
    logic [MD_SIDE_W-1:0] side;
    logic [MD_QP_W-1:0] qp;
    logic [MD_QP_W-1:0] qpc_cb;
    logic [MD_QP_W-1:0] qpc_cr;
    logic [MD_LAMBDA_F_W-1:0] lambda_factor;
    logic close;  // the block ends after this slot's beat, if any
  } mrc_md_slot_t;

  // FUNCTIONS
  // Chroma QP of the 4:2:0 mapping.
  function automatic logic [MD_QP_W-1:0] md_chroma_qp(input logic [MD_QP_W-1:0] qp,
                                                      input logic signed [MD_QP_OFFSET_W-1:0] offset);
    logic signed [7:0] index;
    logic [MD_QP_W-1:0] mapped;
    index = $signed({2'b00, qp}) + 8'(offset);
    if (index < 0) begin
      index = '0;
    end else if (index > 57) begin
      index = 8'sd57;
    end
    if (index < 30) begin
      mapped = MD_QP_W'(index);
    end else if (index > 43) begin
      mapped = MD_QP_W'(index - 6);
    end else begin
      case (index)
        8'sd30:  mapped = 6'd29;
        8'sd31:  mapped = 6'd30;
        8'sd32:  mapped = 6'd31;
        8'sd33:  mapped = 6'd32;
        8'sd34:  mapped = 6'd33;
        8'sd35:  mapped = 6'd33;
        8'sd36:  mapped = 6'd34;
        8'sd37:  mapped = 6'd34;
        8'sd38:  mapped = 6'd35;
        8'sd39:  mapped = 6'd35;
        8'sd40:  mapped = 6'd36;
        8'sd41:  mapped = 6'd36;
        8'sd42:  mapped = 6'd37;
        default: mapped = 6'd37;
      endcase
    end
    return mapped;
  endfunction

endpackage
