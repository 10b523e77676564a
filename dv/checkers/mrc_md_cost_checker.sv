// Slot, lane and result timing checks bound into every mrc_md_cost.
module mrc_md_cost_checker
  import mrc_md_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The block fields of the slot are not checked here.
    input mrc_md_slot_t                              port_cost_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input mrc_md_lane_out_t [MD_BLOCKS_PER_BEAT-1:0] lane_cost_out,
    input logic                                      cost_port_result_valid,
    input mrc_md_result_t                            cost_port_result
);

  localparam int unsigned RESULT_DELAY = MD_LANE_LATENCY + MD_COST_LATENCY;
  localparam int unsigned LAST_BEAT = MD_BEATS_PER_CAND - 1;

  logic armed;

  mrc_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  logic [MD_LANE_LATENCY:1] beat_valid_history_q;
  logic [RESULT_DELAY:1] close_history_q;
  logic in_block_q;  // a block is open after the slots so far
  logic [MD_BEAT_INDEX_W-1:0] next_beat_q;
  logic [MD_CAND_W-1:0] next_cand_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_history_q <= '0;
      close_history_q <= '0;
    end else begin
      beat_valid_history_q <= {
        beat_valid_history_q[MD_LANE_LATENCY-1:1], port_cost_slot.beat_valid
      };
      close_history_q <= {close_history_q[RESULT_DELAY-1:1], port_cost_slot.close};
    end
  end

  // Expected beat and candidate of the next lane beat of the open block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_block_q  <= 1'b0;
      next_beat_q <= '0;
      next_cand_q <= '0;
    end else begin
      if (port_cost_slot.close) begin
        in_block_q <= 1'b0;
      end else if (port_cost_slot.block_first) begin
        in_block_q <= 1'b1;
      end
      if (port_cost_slot.beat_valid) begin
        if (port_cost_slot.beat == MD_BEAT_INDEX_W'(LAST_BEAT)) begin
          next_beat_q <= '0;
          next_cand_q <= port_cost_slot.cand + 1'b1;
        end else begin
          next_beat_q <= port_cost_slot.beat + 1'b1;
          next_cand_q <= port_cost_slot.cand;
        end
      end
    end
  end

  // SLOT FIELDS
  a_beat_in_range :
  assert property (@(posedge clk) disable iff (!armed)
      port_cost_slot.beat_valid |-> port_cost_slot.beat <= MD_BEAT_INDEX_W'(LAST_BEAT))
  else $error("mrc_md_cost_checker: beat %0d past the candidate", port_cost_slot.beat);

  // The candidate field cannot pass the largest count when it is exactly three bits wide.
  if (MD_MAX_CANDIDATES < 2 ** MD_CAND_W) begin : g_cand_range
    a_cand_in_range :
    assert property (@(posedge clk) disable iff (!armed)
        port_cost_slot.beat_valid |-> 32'(port_cost_slot.cand) < MD_MAX_CANDIDATES)
    else $error("mrc_md_cost_checker: candidate %0d past the largest count", port_cost_slot.cand);
  end

  a_first_slot_starts :
  assert property (@(posedge clk) disable iff (!armed)
      port_cost_slot.beat_valid && port_cost_slot.block_first |->
      port_cost_slot.beat == '0 && port_cost_slot.cand == '0)
  else $error("mrc_md_cost_checker: first slot of a block is not beat 0 of candidate 0");

  // The cost unit takes a candidate as complete at beat 11 and relies on the beats before it.
  a_beats_in_order :
  assert property (@(posedge clk) disable iff (!armed)
      port_cost_slot.beat_valid && !port_cost_slot.block_first |->
      in_block_q && port_cost_slot.beat == next_beat_q && port_cost_slot.cand == next_cand_q)
  else
    $error(
        "mrc_md_cost_checker: beat %0d of candidate %0d out of order",
        port_cost_slot.beat,
        port_cost_slot.cand
    );

  // LANE ALIGNMENT
  for (genvar lane = 0; lane < MD_BLOCKS_PER_BEAT; lane++) begin : g_lane
    a_lane_valid_follows_slot :
    assert property (@(posedge clk) disable iff (!armed)
        lane_cost_out[lane].valid == beat_valid_history_q[MD_LANE_LATENCY])
    else $error("mrc_md_cost_checker: lane %0d valid apart from its slot", lane);
  end

  // RESULT TIMING
  a_result_after_close :
  assert property (@(posedge clk) disable iff (!armed)
      port_cost_slot.close |-> ##RESULT_DELAY cost_port_result_valid)
  else $error("mrc_md_cost_checker: no result RESULT_DELAY cycles after a close");

  a_result_has_close :
  assert property (@(posedge clk) disable iff (!armed)
      cost_port_result_valid |-> close_history_q[RESULT_DELAY])
  else $error("mrc_md_cost_checker: result without a close RESULT_DELAY cycles before");

  a_result_known :
  assert property (@(posedge clk) disable iff (!armed) cost_port_result_valid |-> !$isunknown(
      cost_port_result
  ))
  else $error("mrc_md_cost_checker: unknown bits in a result");

  a_valid_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(cost_port_result_valid))
  else $error("mrc_md_cost_checker: unknown result valid");

endmodule

bind mrc_md_cost mrc_md_cost_checker u_mrc_md_cost_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .port_cost_slot        (port_cost_slot),
    .lane_cost_out         (lane_cost_out),
    .cost_port_result_valid(cost_port_result_valid),
    .cost_port_result      (cost_port_result)
);
