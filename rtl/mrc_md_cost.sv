// Rate-distortion cost of every candidate of a block and the best of each closed block.
module mrc_md_cost
  import mrc_md_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slot of a beat, and its lane results MD_LANE_LATENCY cycles later
    input mrc_md_slot_t                              port_cost_slot,
    input mrc_md_lane_out_t [MD_BLOCKS_PER_BEAT-1:0] lane_cost_out,

    // One result per closed block
    output logic           cost_port_result_valid,
    output mrc_md_result_t cost_port_result
);

  localparam int unsigned LANES = MD_BLOCKS_PER_BEAT;
  localparam int unsigned LAST_BEAT = MD_BEATS_PER_CAND - 1;
  localparam int unsigned CHROMA_BEATS = MD_LUMA_BEATS + MD_CB_BEATS;  // beats before Cr
  localparam int unsigned BEST_STAGE = 8;

  // Candidate sums
  localparam int unsigned LUMA_SUM_W = MD_SSE_W + 4;  // 16 blocks
  localparam int unsigned CHROMA_SUM_W = MD_SSE_W + 2;  // 4 blocks
  localparam int unsigned BEAT_SSE_W = MD_SSE_W + 1;
  localparam int unsigned BEAT_RATE_W = MD_BLOCK_RATE_W + 1;
  localparam int unsigned BEAT_ZEROS_W = MD_ZEROS4_W + 1;

  // Powers of two in thirds: (value * M[m] * 2^shift + 2^17) >> 18
  localparam int unsigned ROUND_SHIFT = 18;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned CHROMA_SHIFT_W = 4;
  localparam int unsigned INDEX_OFFSET = 12;  // x + 12 is never negative
  localparam int unsigned LAMBDA_SHIFT_MAX = 17;  // QP 51
  localparam int unsigned CHROMA_SHIFT_MAX = 9;  // QP - QPc of 16
  localparam int unsigned LAMBDA_PRODUCT_W = MD_LAMBDA_F_W + MD_MANT_W;
  localparam int unsigned LAMBDA_SCALED_W = LAMBDA_PRODUCT_W + LAMBDA_SHIFT_MAX;

  // Chroma weights, the sum taken in three chunks
  localparam int unsigned CHUNKS = 3;
  localparam int unsigned CHUNK_W = (CHROMA_SUM_W + CHUNKS - 1) / CHUNKS;
  localparam int unsigned CHUNK_PRODUCT_W = CHUNK_W + MD_MANT_W;
  localparam int unsigned CHROMA_PRODUCT_W = CHROMA_SUM_W + MD_MANT_W;
  localparam int unsigned CHROMA_SCALED_W = CHROMA_PRODUCT_W + CHROMA_SHIFT_MAX;
  localparam int unsigned WEIGHT_W = CHROMA_SCALED_W - ROUND_SHIFT;

  // Rate term, lambda times R in two halves of R
  localparam int unsigned RATE_HALF_W = MD_RATE_W / 2;
  localparam int unsigned HALF_PRODUCT_W = MD_LAMBDA_W + RATE_HALF_W;
  localparam int unsigned RATE_PRODUCT_W = MD_LAMBDA_W + MD_RATE_W;
  localparam int unsigned RATE_ROUND_SHIFT = 12;

  typedef struct packed {
    logic beat_valid;
    logic block_first;
    logic close;
  } slot_ctrl_t;

  typedef struct packed {
    logic [MD_CAND_W-1:0] cand;
    logic [MD_BEAT_INDEX_W-1:0] beat;
    logic skip;
    logic [MD_SIDE_W-1:0] side;
    logic [MD_QP_W-1:0] qp;
    logic [MD_QP_W-1:0] qpc_cb;
    logic [MD_QP_W-1:0] qpc_cr;
    logic [MD_LAMBDA_F_W-1:0] lambda_factor;
  } slot_data_t;

  typedef struct packed {
    logic [MD_MANT_W-1:0] mantissa;
    logic [CHROMA_SHIFT_W-1:0] shift;
  } chroma_weight_t;

  if (MD_COST_LATENCY != BEST_STAGE || LANES != 2) begin : g_param_check
    $error("mrc_md_cost: the stages are laid out for a latency of 8 and two lanes");
  end

  // floor(n / 3) as (n * 43) >> 7, exact for every n below 96
  function automatic logic [SHIFT_W-1:0] third(input logic [6:0] n);
    logic [13:0] scaled;
    scaled = 14'(n) * 14'd43;
    return SHIFT_W'(scaled >> 7);
  endfunction

  function automatic logic [MD_MANT_W-1:0] mantissa(input logic [6:0] n,
                                                    input logic [SHIFT_W-1:0] shift);
    logic [6:0] remainder;
    remainder = n - 7'(shift) * 7'd3;
    case (remainder)
      7'd0: mantissa = MD_MANTISSA[0];
      7'd1: mantissa = MD_MANTISSA[1];
      default: mantissa = MD_MANTISSA[2];
    endcase
  endfunction

  // SLOT DELAY
  slot_ctrl_t slot_ctrl;
  slot_data_t slot_data;
  slot_ctrl_t [MD_LANE_LATENCY:1] delay_ctrl_q;
  slot_data_t [MD_LANE_LATENCY:1] delay_data_q;

  assign slot_ctrl.beat_valid = port_cost_slot.beat_valid;
  assign slot_ctrl.block_first = port_cost_slot.block_first;
  assign slot_ctrl.close = port_cost_slot.close;

  assign slot_data.cand = port_cost_slot.cand;
  assign slot_data.beat = port_cost_slot.beat;
  assign slot_data.skip = port_cost_slot.kind == MD_KIND_SKIP;
  assign slot_data.side = port_cost_slot.side;
  assign slot_data.qp = port_cost_slot.qp;
  assign slot_data.qpc_cb = port_cost_slot.qpc_cb;
  assign slot_data.qpc_cr = port_cost_slot.qpc_cr;
  assign slot_data.lambda_factor = port_cost_slot.lambda_factor;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_ctrl_q <= '0;
    end else begin
      delay_ctrl_q <= {delay_ctrl_q[MD_LANE_LATENCY-1:1], slot_ctrl};
    end
  end

  always_ff @(posedge clk) begin
    if (|slot_ctrl) begin
      delay_data_q[1] <= slot_data;
    end
    for (int unsigned stage = 2; stage <= MD_LANE_LATENCY; stage++) begin
      if (|delay_ctrl_q[stage-1]) begin
        delay_data_q[stage] <= delay_data_q[stage-1];
      end
    end
  end

  // STAGE CONTROL
  // Stage n holds a beat n cycles after its lane results.
  slot_ctrl_t ctrl_s1;
  logic [BEST_STAGE-1:2] cand_done_q;  // the candidate's last beat
  logic [BEST_STAGE-1:2] block_first_q;
  logic [BEST_STAGE:2] close_q;
  logic [2:1] block_param_valid_q;
  logic cand_done_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_s1 <= '0;
      cand_done_q <= '0;
      block_first_q <= '0;
      close_q <= '0;
      block_param_valid_q <= '0;
    end else begin
      ctrl_s1 <= delay_ctrl_q[MD_LANE_LATENCY];
      cand_done_q <= {cand_done_q[BEST_STAGE-2:2], cand_done_s1};
      block_first_q <= {block_first_q[BEST_STAGE-2:2], ctrl_s1.block_first};
      close_q <= {close_q[BEST_STAGE-1:2], ctrl_s1.close};
      block_param_valid_q <= {block_param_valid_q[1], ctrl_s1.block_first};
    end
  end

  // STAGE 1: LANE RESULTS BESIDE THEIR SLOT
  slot_data_t data_s1;
  mrc_md_lane_out_t [LANES-1:0] lane_s1;

  always_ff @(posedge clk) begin
    if (|delay_ctrl_q[MD_LANE_LATENCY]) begin
      data_s1 <= delay_data_q[MD_LANE_LATENCY];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_cost_out[lane].valid) begin
        lane_s1[lane] <= lane_cost_out[lane];
      end
    end
  end

  // STAGE 2: CANDIDATE SUMS
  logic first_beat_s1;
  logic luma_beat_s1;
  logic cb_beat_s1;
  logic cr_beat_s1;
  logic [BEAT_SSE_W-1:0] beat_sse_s1;
  logic [BEAT_RATE_W-1:0] beat_rate_s1;
  logic [BEAT_ZEROS_W-1:0] beat_zeros_s1;
  logic [LUMA_SUM_W-1:0] luma_sum_s2;
  logic [CHROMA_SUM_W-1:0] cb_sum_s2;
  logic [CHROMA_SUM_W-1:0] cr_sum_s2;
  logic [MD_RATE_W-1:0] rate_sum_s2;  // side bits and block rates
  logic [MD_ZEROS_W-1:0] zeros_s2;
  logic [MD_CBF_W-1:0] cbf_s2;
  logic [MD_CAND_W-1:0] cand_s2;

  assign first_beat_s1 = data_s1.beat == '0;
  assign luma_beat_s1 = ctrl_s1.beat_valid && data_s1.beat < MD_BEAT_INDEX_W'(MD_LUMA_BEATS);
  assign cb_beat_s1 = ctrl_s1.beat_valid && !luma_beat_s1 &&
      data_s1.beat < MD_BEAT_INDEX_W'(CHROMA_BEATS);
  assign cr_beat_s1 = ctrl_s1.beat_valid && data_s1.beat >= MD_BEAT_INDEX_W'(CHROMA_BEATS);
  assign cand_done_s1 = ctrl_s1.beat_valid && data_s1.beat == MD_BEAT_INDEX_W'(LAST_BEAT);

  // A skip candidate's R is its side bits alone.
  always_comb begin
    beat_sse_s1   = '0;
    beat_rate_s1  = '0;
    beat_zeros_s1 = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      beat_sse_s1   = beat_sse_s1 + BEAT_SSE_W'(lane_s1[lane].sse);
      beat_rate_s1  = beat_rate_s1 + (data_s1.skip ? '0 : BEAT_RATE_W'(lane_s1[lane].rate));
      beat_zeros_s1 = beat_zeros_s1 + BEAT_ZEROS_W'(lane_s1[lane].zeros);
    end
  end

  always_ff @(posedge clk) begin
    if (luma_beat_s1) begin
      luma_sum_s2 <= (first_beat_s1 ? '0 : luma_sum_s2) + LUMA_SUM_W'(beat_sse_s1);
    end
    if (cb_beat_s1) begin
      cb_sum_s2 <= (data_s1.beat == MD_BEAT_INDEX_W'(MD_LUMA_BEATS) ? '0 : cb_sum_s2) +
          CHROMA_SUM_W'(beat_sse_s1);
    end
    if (cr_beat_s1) begin
      cr_sum_s2 <= (data_s1.beat == MD_BEAT_INDEX_W'(CHROMA_BEATS) ? '0 : cr_sum_s2) +
          CHROMA_SUM_W'(beat_sse_s1);
    end
    if (ctrl_s1.beat_valid) begin
      rate_sum_s2 <= (first_beat_s1 ? MD_RATE_W'(data_s1.side) : rate_sum_s2) +
          MD_RATE_W'(beat_rate_s1);
      zeros_s2 <= (first_beat_s1 ? '0 : zeros_s2) + MD_ZEROS_W'(beat_zeros_s1);
      cand_s2 <= data_s1.cand;
    end
    for (int block = 0; block < MD_BLOCKS_PER_CAND; block++) begin
      if (ctrl_s1.beat_valid && 32'(data_s1.beat) == block / LANES) begin
        cbf_s2[block] <= lane_s1[block%LANES].cbf;
      end
    end
  end

  // BLOCK PARAMETERS
  // They are decoded from the block's first slot in stage 1, and lambda is ready three cycles
  // later, well before the block's first candidate reaches stage 2. The last candidate of the
  // previous block reads them in stage 2 no later than that first slot's cycle in stage 1.
  logic [6:0] lambda_index_s1;  // x + 12 of lambda, the QP itself
  logic [6:0] cb_index_s1;  // x + 12 of the Cb weight
  logic [6:0] cr_index_s1;
  logic [SHIFT_W-1:0] lambda_shift_s1;
  logic [SHIFT_W-1:0] cb_shift_s1;
  logic [SHIFT_W-1:0] cr_shift_s1;
  logic [MD_LAMBDA_F_W-1:0] block_factor_q;
  logic [MD_MANT_W-1:0] block_lambda_mantissa_q;
  logic [SHIFT_W-1:0] block_lambda_shift_q;
  chroma_weight_t block_cb_q;
  chroma_weight_t block_cr_q;
  logic [LAMBDA_PRODUCT_W-1:0] block_lambda_product_q;
  logic [LAMBDA_SCALED_W-1:0] lambda_scaled;
  logic [MD_LAMBDA_W-1:0] block_lambda_q;

  assign lambda_index_s1 = 7'(data_s1.qp);
  assign cb_index_s1 = 7'(data_s1.qp) + 7'(INDEX_OFFSET) - 7'(data_s1.qpc_cb);
  assign cr_index_s1 = 7'(data_s1.qp) + 7'(INDEX_OFFSET) - 7'(data_s1.qpc_cr);
  assign lambda_shift_s1 = third(lambda_index_s1);
  assign cb_shift_s1 = third(cb_index_s1);
  assign cr_shift_s1 = third(cr_index_s1);

  always_ff @(posedge clk) begin
    if (ctrl_s1.block_first) begin
      block_factor_q <= data_s1.lambda_factor;
      block_lambda_mantissa_q <= mantissa(lambda_index_s1, lambda_shift_s1);
      block_lambda_shift_q <= lambda_shift_s1;
      block_cb_q.mantissa <= mantissa(cb_index_s1, cb_shift_s1);
      block_cb_q.shift <= CHROMA_SHIFT_W'(cb_shift_s1);
      block_cr_q.mantissa <= mantissa(cr_index_s1, cr_shift_s1);
      block_cr_q.shift <= CHROMA_SHIFT_W'(cr_shift_s1);
    end
    if (block_param_valid_q[1]) begin
      block_lambda_product_q <= LAMBDA_PRODUCT_W'(block_factor_q) *
          LAMBDA_PRODUCT_W'(block_lambda_mantissa_q);
    end
    if (block_param_valid_q[2]) begin
      block_lambda_q <= MD_LAMBDA_W'(lambda_scaled >> ROUND_SHIFT);
    end
  end

  assign lambda_scaled = (LAMBDA_SCALED_W'(block_lambda_product_q) << block_lambda_shift_q) +
      LAMBDA_SCALED_W'(2 ** (ROUND_SHIFT - 1));

  // STAGE 3: PARTIAL PRODUCTS
  // The candidate's other fields are also taken here and read in place by later stages.
  // Candidates complete at least twelve cycles apart, so they hold until stage 8.
  logic [CHUNKS*CHUNK_W-1:0] cb_chunks_s2;
  logic [CHUNKS*CHUNK_W-1:0] cr_chunks_s2;
  logic [CHUNKS-1:0][CHUNK_PRODUCT_W-1:0] cb_part_s3;
  logic [CHUNKS-1:0][CHUNK_PRODUCT_W-1:0] cr_part_s3;
  logic [1:0][HALF_PRODUCT_W-1:0] rate_part_s3;
  logic [CHROMA_SHIFT_W-1:0] cb_shift_s3;
  logic [CHROMA_SHIFT_W-1:0] cr_shift_s3;
  logic [LUMA_SUM_W-1:0] luma_s3;
  logic [MD_RATE_W-1:0] rate_s3;
  logic [MD_ZEROS_W-1:0] zeros_s3;
  logic [MD_CBF_W-1:0] cbf_s3;
  logic [MD_CAND_W-1:0] cand_s3;

  assign cb_chunks_s2 = (CHUNKS * CHUNK_W)'(cb_sum_s2);
  assign cr_chunks_s2 = (CHUNKS * CHUNK_W)'(cr_sum_s2);

  always_ff @(posedge clk) begin
    if (cand_done_q[2]) begin
      for (int chunk = 0; chunk < CHUNKS; chunk++) begin
        cb_part_s3[chunk] <= CHUNK_PRODUCT_W'(cb_chunks_s2[chunk*CHUNK_W+:CHUNK_W]) *
            CHUNK_PRODUCT_W'(block_cb_q.mantissa);
        cr_part_s3[chunk] <= CHUNK_PRODUCT_W'(cr_chunks_s2[chunk*CHUNK_W+:CHUNK_W]) *
            CHUNK_PRODUCT_W'(block_cr_q.mantissa);
      end
      rate_part_s3[0] <= HALF_PRODUCT_W'(block_lambda_q) *
          HALF_PRODUCT_W'(rate_sum_s2[RATE_HALF_W-1:0]);
      rate_part_s3[1] <= HALF_PRODUCT_W'(block_lambda_q) *
          HALF_PRODUCT_W'(rate_sum_s2[MD_RATE_W-1:RATE_HALF_W]);
      cb_shift_s3 <= block_cb_q.shift;
      cr_shift_s3 <= block_cr_q.shift;
      luma_s3 <= luma_sum_s2;
      rate_s3 <= rate_sum_s2;
      zeros_s3 <= zeros_s2;
      cbf_s3 <= cbf_s2;
      cand_s3 <= cand_s2;
    end
  end

  // STAGE 4: PRODUCTS
  logic [CHROMA_PRODUCT_W-1:0] cb_product_s4;
  logic [CHROMA_PRODUCT_W-1:0] cr_product_s4;
  logic [  RATE_PRODUCT_W-1:0] rate_product_s4;  // rounded

  always_ff @(posedge clk) begin
    if (cand_done_q[3]) begin
      cb_product_s4 <= CHROMA_PRODUCT_W'(cb_part_s3[0]) +
          (CHROMA_PRODUCT_W'(cb_part_s3[1]) << CHUNK_W) +
          (CHROMA_PRODUCT_W'(cb_part_s3[2]) << (2 * CHUNK_W));
      cr_product_s4 <= CHROMA_PRODUCT_W'(cr_part_s3[0]) +
          (CHROMA_PRODUCT_W'(cr_part_s3[1]) << CHUNK_W) +
          (CHROMA_PRODUCT_W'(cr_part_s3[2]) << (2 * CHUNK_W));
      rate_product_s4 <= RATE_PRODUCT_W'(rate_part_s3[0]) +
          (RATE_PRODUCT_W'(rate_part_s3[1]) << RATE_HALF_W) +
          RATE_PRODUCT_W'(2 ** (RATE_ROUND_SHIFT - 1));
    end
  end

  // STAGE 5: CHROMA WEIGHTS
  logic [CHROMA_SCALED_W-1:0] cb_scaled_s4;
  logic [CHROMA_SCALED_W-1:0] cr_scaled_s4;
  logic [WEIGHT_W-1:0] cb_weighted_s5;
  logic [WEIGHT_W-1:0] cr_weighted_s5;
  logic [MD_COST_W-1:0] luma_rate_s5;  // luma distortion and rate term

  assign cb_scaled_s4 = (CHROMA_SCALED_W'(cb_product_s4) << cb_shift_s3) +
      CHROMA_SCALED_W'(2 ** (ROUND_SHIFT - 1));
  assign cr_scaled_s4 = (CHROMA_SCALED_W'(cr_product_s4) << cr_shift_s3) +
      CHROMA_SCALED_W'(2 ** (ROUND_SHIFT - 1));

  always_ff @(posedge clk) begin
    if (cand_done_q[4]) begin
      cb_weighted_s5 <= WEIGHT_W'(cb_scaled_s4 >> ROUND_SHIFT);
      cr_weighted_s5 <= WEIGHT_W'(cr_scaled_s4 >> ROUND_SHIFT);
      luma_rate_s5   <= MD_COST_W'(luma_s3) + MD_COST_W'(rate_product_s4 >> RATE_ROUND_SHIFT);
    end
  end

  // STAGE 6: CHROMA DISTORTION
  logic [MD_DIST_W-1:0] chroma_s6;

  always_ff @(posedge clk) begin
    if (cand_done_q[5]) begin
      chroma_s6 <= MD_DIST_W'(cb_weighted_s5) + MD_DIST_W'(cr_weighted_s5);
    end
  end

  // STAGE 7: DISTORTION AND COST
  logic [MD_DIST_W-1:0] distortion_s7;
  logic [MD_COST_W-1:0] cost_s7;

  always_ff @(posedge clk) begin
    if (cand_done_q[6]) begin
      distortion_s7 <= MD_DIST_W'(luma_s3) + chroma_s6;
      cost_s7 <= luma_rate_s5 + MD_COST_W'(chroma_s6);
    end
  end

  // STAGE 8: BEST CANDIDATE
  // The result register is also the running best. A close with no complete candidate loads
  // zeros, so that the result never carries a previous block's winner.
  logic have_best_q;
  logic cand_wins_s7;
  logic empty_close_s7;
  mrc_md_result_t result_s8;

  assign cand_wins_s7   = cand_done_q[7] && (!have_best_q || cost_s7 < result_s8.cost);
  assign empty_close_s7 = close_q[7] && !have_best_q && !cand_done_q[7];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_best_q <= 1'b0;
    end else begin
      have_best_q <= !close_q[7] && !block_first_q[7] && (have_best_q || cand_done_q[7]);
    end
  end

  always_ff @(posedge clk) begin
    if (cand_wins_s7) begin
      result_s8.best <= cand_s3;
      result_s8.cost <= cost_s7;
      result_s8.distortion <= distortion_s7;
      result_s8.rate <= rate_s3;
      result_s8.cbf <= cbf_s3;
      result_s8.zeros <= zeros_s3;
    end else if (empty_close_s7) begin
      result_s8 <= '0;
    end
  end

  assign cost_port_result_valid = close_q[BEST_STAGE];
  assign cost_port_result = result_s8;

endmodule
