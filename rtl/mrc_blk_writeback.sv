// Stages 18 to 22 of the block pipeline: QP, frame sum write, response and ledger writeback.
module mrc_blk_writeback
  import mrc_pkg::*;
  import mrc_blk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Stage control
    input logic [BLK_LATENCY:1] stage_valid_q,

    // Stage 18 operands and table reads
    input logic [LOG_IDX_W-1:0] x_log_s18,
    input logic x_positive_s18,
    input blk_qp_key_t qp_key_s18,
    input logic [SUMC_W-1:0] sum_c_s18,
    /* verilator lint_off UNUSEDSIGNAL */
    // Each stage reads only the fields it needs from the tables.
    input blk_meta_t meta_s18,
    input blk_record_t record_s18,
    input blk_target_t target_s18,
    input blk_meta_t meta_s21,
    input blk_record_t record_s21,
    input blk_target_t target_s21,
    /* verilator lint_on UNUSEDSIGNAL */

    // Context write
    input  logic [       1:0] ctx_phase,
    output logic              blk_ctx_wr_valid,
    output logic [       6:0] blk_ctx_wr_addr,
    output logic [WORD_W-1:0] blk_ctx_wr_data,

    // Results
    output logic                        blk_arb_rsp_valid,
    output mrc_blk_rsp_t                blk_arb_rsp,
    output logic                        blk_arb_done_valid,
    output logic         [STREAM_W-1:0] blk_arb_done_stream,
    output logic                        blk_ledger_wb_valid,
    output mrc_wb_t                     blk_ledger_wb
);

  // STAGE 18: QP AND THE NEW FRAME SUMS
  logic signed [KEY_W-1:0] x_log_wide_s18;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the QP bits of the rounded key are used.
  logic signed [KEY_W-1:0] key_s18;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [KEY_W-1:0] below_diff_s18;
  logic signed [KEY_W-1:0] above_diff_s18;
  logic [QP_W-1:0] qp_s18;
  logic [QP_W:0] sum_qp_low_s18;
  mrc_fsum_t sum_word_s18;

  assign x_log_wide_s18 = KEY_W'(x_log_s18);
  assign key_s18 = qp_key_s18.key - (x_log_wide_s18 <<< 3) - (x_log_wide_s18 <<< 2);
  assign below_diff_s18 = qp_key_s18.key_low - (x_log_wide_s18 <<< 3) - (x_log_wide_s18 <<< 2);
  assign above_diff_s18 = qp_key_s18.key_high - (x_log_wide_s18 <<< 3) - (x_log_wide_s18 <<< 2);

  always_comb begin
    if (qp_key_s18.nm_zero) begin
      qp_s18 = qp_key_s18.qp_at_min;
    end else if (!x_positive_s18) begin
      qp_s18 = qp_key_s18.qp_at_max;
    end else if (below_diff_s18[KEY_W-1]) begin
      qp_s18 = qp_key_s18.qp_low;
    end else if (!above_diff_s18[KEY_W-1]) begin
      qp_s18 = qp_key_s18.qp_high;
    end else begin
      qp_s18 = key_s18[LOG2_FRAC+:QP_W];
    end
  end

  assign sum_qp_low_s18 = {1'b0, record_s18.sum_qp[QP_W-1:0]} + {1'b0, qp_s18};

  always_comb begin
    sum_word_s18.valid = 1'b1;
    sum_word_s18.frame = meta_s18.frame;
    sum_word_s18.alloc = target_s18.alloc_sum;
    sum_word_s18.sum_c = sum_c_s18;
    sum_word_s18.sum_mad = record_s18.sum_mad;
    sum_word_s18.sum_vod = record_s18.sum_vod;
    sum_word_s18.sum_p0 = record_s18.sum_p0;
    sum_word_s18.sum_qp = {
      sum_qp_low_s18[QP_W] ? record_s18.sum_qp_high_inc : record_s18.sum_qp[QP_W+BLOCK_W-1:QP_W],
      sum_qp_low_s18[QP_W-1:0]
    };
    sum_word_s18.count = record_s18.count;
  end

  // CONTEXT WRITE
  // The sum word is ready in stage 19 and goes out in the first write phase from there, which is
  // no later than stage 22.
  logic [QP_W-1:0] qp_q[19:21];
  logic wr_pending_q;
  logic wr_ready_s19;
  logic wr_phase;

  assign wr_phase = ctx_phase == PHASE_BLK_WRITE;
  assign blk_ctx_wr_valid = (wr_ready_s19 || wr_pending_q) && wr_phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ready_s19 <= 1'b0;
      wr_pending_q <= 1'b0;
    end else begin
      wr_ready_s19 <= stage_valid_q[18] && !record_s18.kill;
      wr_pending_q <= (wr_ready_s19 || wr_pending_q) && !wr_phase;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[18]) begin
      qp_q[19] <= qp_s18;
      if (!record_s18.kill) begin
        blk_ctx_wr_addr <= {meta_s18.stream, meta_s18.frame[0]};
        blk_ctx_wr_data <= WORD_W'(sum_word_s18);
      end
    end
    if (stage_valid_q[19]) begin
      qp_q[20] <= qp_q[19];
    end
    if (stage_valid_q[20]) begin
      qp_q[21] <= qp_q[20];
    end
  end

  // STAGE 21: RESPONSE, WRITEBACK AND DONE
  always_ff @(posedge clk) begin
    if (stage_valid_q[21]) begin
      blk_arb_rsp.port <= meta_s21.port;
      blk_arb_rsp.rsp.qp <= record_s21.kill ? meta_s21.fallback_qp : qp_q[21];
      blk_arb_rsp.rsp.status <= record_s21.status;
      blk_arb_rsp.rsp.tag <= meta_s21.tag;
      blk_arb_rsp.rsp.stream <= meta_s21.stream;
      blk_arb_rsp.rsp.frame <= meta_s21.frame;
      blk_arb_rsp.rsp.block <= meta_s21.block;
      blk_ledger_wb.port <= meta_s21.port;
      blk_ledger_wb.tag <= meta_s21.tag;
      blk_ledger_wb.stream <= meta_s21.stream;
      blk_ledger_wb.frame <= meta_s21.frame;
      blk_ledger_wb.block <= meta_s21.block;
      blk_ledger_wb.alloc <= record_s21.kill ? '0 : target_s21.alloc;
      blk_ledger_wb.kill <= record_s21.kill;
      blk_arb_done_stream <= meta_s21.stream;
    end
  end

  assign blk_arb_rsp_valid   = stage_valid_q[BLK_LATENCY];
  assign blk_ledger_wb_valid = stage_valid_q[BLK_LATENCY];
  assign blk_arb_done_valid  = stage_valid_q[BLK_LATENCY];
endmodule
