// Timing, phase and sharing checks bound into mrc_blk.
module mrc_blk_checker
  import mrc_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         arb_blk_issue_valid,
    input mrc_issue_t                   arb_blk_issue,
    input logic         [          1:0] ctx_phase,
    input logic                         blk_ctx_rd_valid,
    input logic         [          6:0] blk_ctx_rd_addr,
    input logic                         blk_ctx_wr_valid,
    input logic                         blk_arb_rsp_valid,
    input logic                         blk_ledger_wb_valid,
    input logic                         blk_arb_done_valid,
    input mrc_blk_rsp_t                 blk_arb_rsp,
    input logic         [ STREAM_W-1:0] blk_arb_done_stream,
    input mrc_err_vec_t                 blk_regs_err,
    input logic         [BLK_LATENCY:1] stage_valid_q,
    input logic                         sqrt_vod_valid,
    input logic                         sqrt_mad_valid,
    input logic                         div_in_valid,
    input logic                         div_out_valid,
    input logic         [   MANT_W-1:0] div_in_dividend,
    input logic         [   MANT_W-1:0] div_in_divisor,
    input logic                         num_zero_s9,
    input logic                         kill_s7,
    input logic                         kill_s9,
    input logic         [    CAP_W-1:0] block_cap_s7,
    input logic                         cap_scale_valid,
    input logic                         share_scale_valid,
    input logic                         wr_ready_s19,
    input logic                         wr_pending_q
);

  logic armed_q;

  mrc_checker_arm u_arm (
      .clk    (clk),
      .rst_n  (rst_n),
      .armed_q(armed_q)
  );

  logic [6:0] issue_addr;

  assign issue_addr = {arb_blk_issue.req.stream, arb_blk_issue.req.frame[0]};

  // ISSUE AND RESULT TIMING
  a_issue_interval :
  assert property (@(posedge clk) disable iff (!armed_q)
      arb_blk_issue_valid |=> !arb_blk_issue_valid [* (ISSUE_INTERVAL - 1)])
  else $error("mrc_blk_checker: issues closer than ISSUE_INTERVAL");

  a_result_latency :
  assert property (@(posedge clk) disable iff (!armed_q)
      arb_blk_issue_valid |-> ##BLK_LATENCY blk_arb_rsp_valid)
  else $error("mrc_blk_checker: no response BLK_LATENCY cycles after issue");

  a_result_has_issue :
  assert property (@(posedge clk) disable iff (!armed_q) blk_arb_rsp_valid |-> $past(
      arb_blk_issue_valid, BLK_LATENCY
  ))
  else $error("mrc_blk_checker: response without an issue BLK_LATENCY cycles before");

  a_result_together :
  assert property (@(posedge clk) disable iff (!armed_q)
      blk_arb_rsp_valid == blk_ledger_wb_valid && blk_arb_rsp_valid == blk_arb_done_valid)
  else $error("mrc_blk_checker: response, writeback and done apart");

  a_done_stream :
  assert property (@(posedge clk) disable iff (!armed_q)
      blk_arb_done_valid |-> blk_arb_done_stream == blk_arb_rsp.rsp.stream)
  else $error("mrc_blk_checker: done names another stream than the response");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!armed_q) !$isunknown(
      {blk_arb_rsp_valid, blk_ctx_rd_valid, blk_ctx_wr_valid, blk_regs_err}
  ))
  else $error("mrc_blk_checker: unknown control output");

  // CONTEXT PHASES
  a_phase_counts :
  assert property (@(posedge clk) disable iff (!armed_q) 1'b1 |=> ctx_phase == $past(
      ctx_phase
  ) + 2'd1)
  else $error("mrc_blk_checker: ctx_phase does not count");

  a_read_phase :
  assert property (@(posedge clk) disable iff (!armed_q)
      blk_ctx_rd_valid |-> ctx_phase == PHASE_BLK_READ)
  else $error("mrc_blk_checker: context read outside its phase");

  a_write_phase :
  assert property (@(posedge clk) disable iff (!armed_q)
      blk_ctx_wr_valid |-> ctx_phase == PHASE_BLK_WRITE)
  else $error("mrc_blk_checker: context write outside its phase");

  // The read goes out in the one read phase among the issue cycle and the three after it.
  a_read_at_issue :
  assert property (@(posedge clk) disable iff (!armed_q)
      arb_blk_issue_valid && ctx_phase == 2'd0 |-> blk_ctx_rd_valid && blk_ctx_rd_addr == issue_addr)
  else $error("mrc_blk_checker: read missing in the issue cycle");

  a_read_after_one :
  assert property (@(posedge clk) disable iff (!armed_q)
      arb_blk_issue_valid && ctx_phase == 2'd3 |=>
      blk_ctx_rd_valid && blk_ctx_rd_addr == $past(
      issue_addr
  ))
  else $error("mrc_blk_checker: read missing one cycle after issue");

  a_read_after_two :
  assert property (@(posedge clk) disable iff (!armed_q)
      arb_blk_issue_valid && ctx_phase == 2'd2 |-> ##2
      blk_ctx_rd_valid && blk_ctx_rd_addr == $past(
      issue_addr, 2
  ))
  else $error("mrc_blk_checker: read missing two cycles after issue");

  a_read_after_three :
  assert property (@(posedge clk) disable iff (!armed_q)
      arb_blk_issue_valid && ctx_phase == 2'd1 |-> ##3
      blk_ctx_rd_valid && blk_ctx_rd_addr == $past(
      issue_addr, 3
  ))
  else $error("mrc_blk_checker: read missing three cycles after issue");

  a_read_has_issue :
  assert property (@(posedge clk) disable iff (!armed_q)
      blk_ctx_rd_valid |-> arb_blk_issue_valid || $past(
      arb_blk_issue_valid
  ) || $past(
      arb_blk_issue_valid, 2
  ) || $past(
      arb_blk_issue_valid, 3
  ))
  else $error("mrc_blk_checker: context read without a request");

  // The sum word is written by the last stage at the latest.
  a_write_deadline :
  assert property (@(posedge clk) disable iff (!armed_q)
      wr_ready_s19 |-> ##3 (blk_ctx_wr_valid || !wr_pending_q))
  else $error("mrc_blk_checker: sum word not written by the response cycle");

  a_write_has_request :
  assert property (@(posedge clk) disable iff (!armed_q)
      blk_ctx_wr_valid |-> wr_ready_s19 || wr_pending_q)
  else $error("mrc_blk_checker: sum write without a served request");

  // SHARED AND ALIGNED UNITS
  a_divider_not_shared_in_one_cycle :
  assert property (@(posedge clk) disable iff (!armed_q) !(stage_valid_q[7] && stage_valid_q[9]))
  else $error("mrc_blk_checker: cap and share ratios meet at the divider");

  a_divider_operands_normalized :
  assert property (@(posedge clk) disable iff (!armed_q)
      (stage_valid_q[9] && !kill_s9 && !num_zero_s9) ||
      (stage_valid_q[7] && !kill_s7 && block_cap_s7 != '0) |->
      div_in_dividend[MANT_W-1] && div_in_divisor[MANT_W-1])
  else $error("mrc_blk_checker: divider operand not normalized");

  a_sqrt_vod_aligned :
  assert property (@(posedge clk) disable iff (!armed_q) sqrt_vod_valid == stage_valid_q[4])
  else $error("mrc_blk_checker: VOD square root out of its stage");

  a_sqrt_mad_aligned :
  assert property (@(posedge clk) disable iff (!armed_q) sqrt_mad_valid == stage_valid_q[3])
  else $error("mrc_blk_checker: MAD square root out of its stage");

  a_divider_aligned :
  assert property (@(posedge clk) disable iff (!armed_q)
      div_in_valid == (stage_valid_q[7] || stage_valid_q[9]) &&
      div_out_valid == (stage_valid_q[11] || stage_valid_q[13]))
  else $error("mrc_blk_checker: divider out of its stages");

  a_scale_aligned :
  assert property (@(posedge clk) disable iff (!armed_q)
      cap_scale_valid == stage_valid_q[13] && share_scale_valid == stage_valid_q[15])
  else $error("mrc_blk_checker: target scaling out of its stages");

  a_errors_in_stage :
  assert property (@(posedge clk) disable iff (!armed_q) blk_regs_err != '0 |-> stage_valid_q[6])
  else $error("mrc_blk_checker: error pulse outside stage 6");

endmodule

bind mrc_blk mrc_blk_checker u_mrc_blk_checker (
    .clk(clk),
    .rst_n(rst_n),
    .arb_blk_issue_valid(arb_blk_issue_valid),
    .arb_blk_issue(arb_blk_issue),
    .ctx_phase(ctx_phase),
    .blk_ctx_rd_valid(blk_ctx_rd_valid),
    .blk_ctx_rd_addr(blk_ctx_rd_addr),
    .blk_ctx_wr_valid(blk_ctx_wr_valid),
    .blk_arb_rsp_valid(blk_arb_rsp_valid),
    .blk_ledger_wb_valid(blk_ledger_wb_valid),
    .blk_arb_done_valid(blk_arb_done_valid),
    .blk_arb_rsp(blk_arb_rsp),
    .blk_arb_done_stream(blk_arb_done_stream),
    .blk_regs_err(blk_regs_err),
    .stage_valid_q(stage_valid_q),
    .sqrt_vod_valid(u_stats.sqrt_vod_valid),
    .sqrt_mad_valid(u_stats.sqrt_mad_valid),
    .div_in_valid(u_ratio.div_in_valid),
    .div_out_valid(u_ratio.div_out_valid),
    .div_in_dividend(u_ratio.div_in_dividend),
    .div_in_divisor(u_ratio.div_in_divisor),
    .num_zero_s9(u_ratio.num_zero_s9),
    .kill_s7(u_stats.record_table_q[stage_slot_q[7][mrc_blk_pkg::SHORT_SLOT_W-1:0]].kill),
    .kill_s9(record_s9.kill),
    .block_cap_s7(u_ratio.block_cap_s7),
    .cap_scale_valid(u_target.cap_scale_valid),
    .share_scale_valid(u_target.share_scale_valid),
    .wr_ready_s19(u_writeback.wr_ready_s19),
    .wr_pending_q(u_writeback.wr_pending_q)
);
