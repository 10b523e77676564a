// Credit, framing, queue and claim checks bound into every mrc_md_port.
module mrc_md_port_checker
  import mrc_md_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = MD_DEF_NUM_STREAMS,
    localparam int unsigned CREDIT_W = $clog2(MD_DEC_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Port pins
    input logic                                        pipe_md_beat_valid,
    input logic                                        md_pipe_beat_ready,
    input mrc_md_beat_t                                pipe_md_beat,
    input logic                                        md_pipe_dec_valid,
    input logic                                        pipe_md_dec_ready,
    input mrc_md_dec_t                                 md_pipe_dec,
    input mrc_md_lookup_req_t                          port_regs_lookup,
    input mrc_md_lookup_rsp_t                          regs_port_lookup,
    input logic               [      MD_NUM_BANKS-1:0] port_regs_claim,
    input logic                                        port_regs_error_valid,
    input logic                                        port_regs_drop,
    input mrc_md_lane_in_t    [MD_BLOCKS_PER_BEAT-1:0] port_lane_in,
    input mrc_md_slot_t                                port_cost_slot,
    input logic                                        cost_port_result_valid,

    // Internal state
    input logic [CREDIT_W-1:0] credits_q,
    input logic                close_s1,
    input logic                pending_push_ready,
    input logic                pending_valid,
    input logic [CREDIT_W-1:0] pending_count,
    input logic                dec_queue_push,
    input logic                dec_queue_push_ready
);

  logic armed;

  mrc_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned CLAIM_W = 8;
  localparam int unsigned RELEASE_W = 2;
  localparam int unsigned HOLD_STAGES = MD_BANK_HOLD - 1;
  localparam int unsigned COST_DELAY = MD_LANE_LATENCY + MD_COST_LATENCY;
  localparam logic [COUNT_W-1:0] DEPTH = COUNT_W'(MD_DEC_DEPTH);

  // FRAMING SEEN AT THE PINS
  logic beat_accept;
  logic first_accept;
  logic dec_take;
  logic open_q;
  logic accept_q;
  logic accept_first_q;
  logic accept_last_q;
  logic accept_open_q;  // a block was open before the beat
  mrc_md_header_t accept_header_q;

  assign beat_accept  = pipe_md_beat_valid && md_pipe_beat_ready;
  assign first_accept = beat_accept && pipe_md_beat.first;
  assign dec_take     = md_pipe_dec_valid && pipe_md_dec_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q         <= 1'b0;
      accept_q       <= 1'b0;
      accept_first_q <= 1'b0;
      accept_last_q  <= 1'b0;
      accept_open_q  <= 1'b0;
    end else begin
      accept_q       <= beat_accept;
      accept_first_q <= first_accept;
      accept_last_q  <= beat_accept && pipe_md_beat.last;
      accept_open_q  <= open_q;
      if (beat_accept && (pipe_md_beat.first || open_q)) begin
        open_q <= !pipe_md_beat.last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_accept) begin
      accept_header_q <= pipe_md_beat.header;
    end
  end

  logic early_q;
  logic drop_q;
  logic old_close_q;
  logic own_close_q;

  assign early_q = accept_first_q && accept_open_q;
  assign drop_q = accept_q && !accept_first_q && !accept_open_q;
  assign old_close_q = accept_q && accept_open_q && (accept_first_q || accept_last_q);
  assign own_close_q = accept_first_q && accept_last_q;

  // CREDITS
  // Every accepted first beat holds a credit until its decision is taken.
  logic [COUNT_W-1:0] outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + COUNT_W'(first_accept) - COUNT_W'(dec_take);
    end
  end

  a_credits_in_range :
  assert property (@(posedge clk) disable iff (!armed) credits_q <= CREDIT_W'(MD_DEC_DEPTH))
  else $error("mrc_md_port_checker: %0d credits above the depth", $sampled(credits_q));

  a_credit_taken_when_free :
  assert property (@(posedge clk) disable iff (!armed) first_accept |-> credits_q != '0)
  else $error("mrc_md_port_checker: first beat accepted with no credit");

  a_credits_follow_blocks :
  assert property (@(posedge clk) disable iff (!armed)
      outstanding_q <= DEPTH && COUNT_W'(credits_q) == DEPTH - outstanding_q)
  else
    $error(
        "mrc_md_port_checker: %0d credits with %0d blocks waiting for a decision",
        $sampled(
            credits_q
        ),
        $sampled(
            outstanding_q
        )
    );

  a_ready_low_without_credit :
  assert property (@(posedge clk) disable iff (!armed) credits_q == '0 |-> !md_pipe_beat_ready)
  else $error("mrc_md_port_checker: ready with no credit");

  a_ready_rule :
  assert property (@(posedge clk) disable iff (!armed)
      md_pipe_beat_ready == (outstanding_q < DEPTH && !early_q))
  else
    $error(
        "mrc_md_port_checker: ready %0b against the credit and early beat rule",
        $sampled(
            md_pipe_beat_ready
        )
    );

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !md_pipe_beat_ready)
  else $error("mrc_md_port_checker: ready in reset");

  // STAGE 1 OUTPUTS
  logic lookup_header_ok;

  assign lookup_header_ok = accept_header_q.count != '0 &&
      accept_header_q.count <= MD_COUNT_W'(MD_MAX_CANDIDATES) &&
      accept_header_q.qp <= MD_QP_W'(MD_QP_MAX) && accept_header_q.level <= MD_LEVEL_W'(MD_LEVEL_MAX);

  a_lookup_after_first :
  assert property (@(posedge clk) disable iff (!armed)
      port_regs_lookup.valid == accept_first_q &&
      (!accept_first_q || (port_regs_lookup.stream == accept_header_q.stream &&
      port_regs_lookup.frame == accept_header_q.frame &&
      port_regs_lookup.header_ok == lookup_header_ok)))
  else $error("mrc_md_port_checker: lookup does not follow the accepted first beat");

  a_drop_after_stray_beat :
  assert property (@(posedge clk) disable iff (!armed) port_regs_drop == drop_q)
  else $error("mrc_md_port_checker: drop %0b for a beat outside a block", $sampled(port_regs_drop));

  a_error_with_close :
  assert property (@(posedge clk) disable iff (!armed)
      port_regs_error_valid |=> port_cost_slot.close)
  else $error("mrc_md_port_checker: error reported without a close slot");

  // CLOSE SLOTS
  // A first beat accepted in cycle f is counted from f + 2, where the earliest
  // close slot of its block appears, so at most the open block is uncounted.
  logic first_delay_q;
  logic [COUNT_W-1:0] opened_q;
  logic [COUNT_W-1:0] closed_q;
  logic [COUNT_W-1:0] unclosed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_delay_q <= 1'b0;
      opened_q      <= '0;
      closed_q      <= '0;
    end else begin
      first_delay_q <= accept_first_q;
      opened_q      <= opened_q + COUNT_W'(first_delay_q);
      closed_q      <= closed_q + COUNT_W'(port_cost_slot.close);
    end
  end

  assign unclosed = opened_q + COUNT_W'(first_delay_q) - closed_q - COUNT_W'(port_cost_slot.close);

  a_one_close_per_block :
  assert property (@(posedge clk) disable iff (!armed) unclosed <= COUNT_W'(1))
  else $error("mrc_md_port_checker: %0d blocks opened and not closed", $sampled(unclosed));

  a_close_pushed :
  assert property (@(posedge clk) disable iff (!armed) close_s1 |=> port_cost_slot.close)
  else $error("mrc_md_port_checker: pending close pushed without a close slot");

  a_lanes_with_slot :
  assert property (@(posedge clk) disable iff (!armed)
      port_lane_in[0].valid == port_cost_slot.beat_valid &&
      port_lane_in[MD_BLOCKS_PER_BEAT-1].valid == port_cost_slot.beat_valid)
  else $error("mrc_md_port_checker: lane valid differs from the slot");

  a_first_slot_has_beat :
  assert property (@(posedge clk) disable iff (!armed)
      port_cost_slot.block_first |-> port_cost_slot.beat_valid && port_cost_slot.beat == '0 &&
      port_cost_slot.cand == '0)
  else $error("mrc_md_port_checker: block_first slot without beat 0");

  a_slot_beat_range :
  assert property (@(posedge clk) disable iff (!armed)
      port_cost_slot.beat_valid |->
      port_cost_slot.beat <= MD_BEAT_INDEX_W'(MD_BEATS_PER_CAND - 1))
  else $error("mrc_md_port_checker: slot beat %0d", $sampled(port_cost_slot.beat));

  a_chroma_flag :
  assert property (@(posedge clk) disable iff (!armed)
      port_cost_slot.beat_valid |->
      port_lane_in[0].chroma == (port_cost_slot.beat >= MD_BEAT_INDEX_W'(MD_LUMA_BEATS)))
  else
    $error(
        "mrc_md_port_checker: chroma flag disagrees with beat %0d", $sampled(port_cost_slot.beat)
    );

  // PENDING CLOSES AND DECISIONS
  logic [COST_DELAY-1:0] close_delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_delay_q <= '0;
    end else begin
      close_delay_q <= {close_delay_q[COST_DELAY-2:0], port_cost_slot.close};
    end
  end

  // Closes pushed up to the cycle before, less the results taken.
  logic [COUNT_W-1:0] results_q;
  logic [COUNT_W-1:0] pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      results_q <= '0;
    end else begin
      results_q <= results_q + COUNT_W'(cost_port_result_valid);
    end
  end

  assign pending = closed_q + COUNT_W'(port_cost_slot.close) - results_q;

  a_pending_count :
  assert property (@(posedge clk) disable iff (!armed)
      COUNT_W'(pending_count) == pending && pending <= DEPTH)
  else
    $error(
        "mrc_md_port_checker: %0d pending closes held for %0d closes without a result",
        $sampled(
            pending_count
        ),
        $sampled(
            pending
        )
    );

  a_pending_push_room :
  assert property (@(posedge clk) disable iff (!armed) close_s1 |-> pending_push_ready)
  else $error("mrc_md_port_checker: pending-close queue full at a close");

  a_result_has_pending :
  assert property (@(posedge clk) disable iff (!armed) cost_port_result_valid |-> pending_valid)
  else $error("mrc_md_port_checker: cost result with no pending close");

  a_result_latency :
  assert property (@(posedge clk) disable iff (!armed)
      cost_port_result_valid == close_delay_q[COST_DELAY-1])
  else $error("mrc_md_port_checker: cost result not %0d cycles after its close slot", COST_DELAY);

  a_dec_push_room :
  assert property (@(posedge clk) disable iff (!armed) dec_queue_push |-> dec_queue_push_ready)
  else $error("mrc_md_port_checker: decision queue overflow");

  a_result_shown :
  assert property (@(posedge clk) disable iff (!armed) cost_port_result_valid |=> md_pipe_dec_valid)
  else $error("mrc_md_port_checker: decision not shown after its result");

  logic [$bits(mrc_md_dec_t)-1:0] dec_last_q;

  always_ff @(posedge clk) begin
    dec_last_q <= md_pipe_dec;
  end

  a_dec_held :
  assert property (@(posedge clk) disable iff (!armed)
      md_pipe_dec_valid && !pipe_md_dec_ready |=> md_pipe_dec_valid && md_pipe_dec === dec_last_q)
  else $error("mrc_md_port_checker: decision dropped or changed while stalled");

  a_failed_result_zero :
  assert property (@(posedge clk) disable iff (!armed)
      md_pipe_dec_valid && md_pipe_dec.status != MD_STATUS_OK |-> md_pipe_dec.result == '0)
  else $error("mrc_md_port_checker: result of a failed block is not zero");

  // The flop is unknown before the first edge in reset.
  a_dec_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !md_pipe_dec_valid)
  else $error("mrc_md_port_checker: decision valid in reset");

  // BANK CLAIMS
  // A block that passed its lookup in cycle f + 1 claims its bank from f + 2
  // until 16 cycles after its closing beat. The model follows the pins alone.
  logic stream_known;
  logic lookup_passed;
  logic block_passed_q;
  logic block_bank_q;
  logic [HOLD_STAGES-1:0][MD_NUM_BANKS-1:0][RELEASE_W-1:0] release_q;
  logic [MD_NUM_BANKS-1:0][RELEASE_W-1:0] release_now;
  logic [MD_NUM_BANKS-1:0][CLAIM_W-1:0] claims_q;
  logic [MD_NUM_BANKS-1:0] claim_add;
  logic [MD_NUM_BANKS-1:0] release_old;

  assign stream_known = {1'b0, port_regs_lookup.stream} < (MD_STREAM_W + 1)'(NUM_STREAMS);
  assign lookup_passed = port_regs_lookup.valid && stream_known && regs_port_lookup.enabled &&
      regs_port_lookup.bound && lookup_header_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_passed_q <= 1'b0;
      block_bank_q   <= 1'b0;
    end else if (port_regs_lookup.valid) begin
      block_passed_q <= lookup_passed;
      block_bank_q   <= regs_port_lookup.cfg.bank;
    end
  end

  // The per-bank terms are vectors outside the loop because a simulator was
  // seen to read a loop-local signal of the wrong iteration in a property.
  for (genvar bank = 0; bank < MD_NUM_BANKS; bank++) begin : g_bank
    logic release_own;

    assign claim_add[bank] = lookup_passed && regs_port_lookup.cfg.bank == 1'(bank);
    assign release_old[bank] = old_close_q && block_passed_q && block_bank_q == 1'(bank);
    assign release_own = own_close_q && claim_add[bank];
    assign release_now[bank] = RELEASE_W'(release_old[bank]) + RELEASE_W'(release_own);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        claims_q[bank] <= '0;
      end else begin
        claims_q[bank] <= claims_q[bank] + CLAIM_W'(claim_add[bank]) - CLAIM_W'(release_q[HOLD_STAGES-1][bank]);
      end
    end

    a_claim_model :
    assert property (@(posedge clk) disable iff (!armed)
        port_regs_claim[bank] == (claims_q[bank] != '0))
    else
      $error(
          "mrc_md_port_checker: claim of bank %0d is %0b with %0d blocks holding it",
          bank,
          $sampled(
              port_regs_claim[bank]
          ),
          $sampled(
              claims_q[bank]
          )
      );

    a_claim_starts :
    assert property (@(posedge clk) disable iff (!armed) claim_add[bank] |=> port_regs_claim[bank])
    else $error("mrc_md_port_checker: bank %0d not claimed after its lookup", bank);

    a_claim_held :
    assert property (@(posedge clk) disable iff (!armed)
        release_old[bank] |-> port_regs_claim[bank] [* MD_BANK_HOLD])
    else
      $error(
          "mrc_md_port_checker: bank %0d released within %0d cycles of a close", bank, MD_BANK_HOLD
      );

    c_claim_released :
    cover property (@(posedge clk) disable iff (!armed)
        port_regs_claim[bank] ##1 !port_regs_claim[bank]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= '0;
    end else begin
      release_q <= {release_q[HOLD_STAGES-2:0], release_now};
    end
  end

  // COVERAGE
  c_early_first :
  cover property (@(posedge clk) disable iff (!armed) early_q);

  c_early_first_last :
  cover property (@(posedge clk) disable iff (!armed) early_q && accept_last_q);

  c_no_credit :
  cover property (@(posedge clk) disable iff (!armed) credits_q == '0);

  c_dec_stall :
  cover property (@(posedge clk) disable iff (!armed) md_pipe_dec_valid && !pipe_md_dec_ready);

endmodule

bind mrc_md_port mrc_md_port_checker #(
    .NUM_STREAMS(NUM_STREAMS)
) u_mrc_md_port_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .pipe_md_beat_valid    (pipe_md_beat_valid),
    .md_pipe_beat_ready    (md_pipe_beat_ready),
    .pipe_md_beat          (pipe_md_beat),
    .md_pipe_dec_valid     (md_pipe_dec_valid),
    .pipe_md_dec_ready     (pipe_md_dec_ready),
    .md_pipe_dec           (md_pipe_dec),
    .port_regs_lookup      (port_regs_lookup),
    .regs_port_lookup      (regs_port_lookup),
    .port_regs_claim       (port_regs_claim),
    .port_regs_error_valid (port_regs_error_valid),
    .port_regs_drop        (port_regs_drop),
    .port_lane_in          (port_lane_in),
    .port_cost_slot        (port_cost_slot),
    .cost_port_result_valid(cost_port_result_valid),
    .credits_q             (credits_q),
    .close_s1              (close_s1),
    .pending_push_ready    (pending_push_ready),
    .pending_valid         (pending_valid),
    .pending_count         (pending_count),
    .dec_queue_push        (dec_queue_push),
    .dec_queue_push_ready  (dec_queue_push_ready)
);
