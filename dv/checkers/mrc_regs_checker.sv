// Protocol and stream-state checks bound into mrc_regs.
module mrc_regs_checker
  import mrc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = DEF_NUM_STREAMS
) (
    input logic clk,
    input logic rst_n,

    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [15:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic        apb_pready,
    input logic        apb_pslverr,

    input logic mrc_pipe_fe_ready,
    input logic mrc_host_irq,

    input mrc_stream_state_e [NUM_STREAMS-1:0]              regs_stream_state,
    input logic              [NUM_STREAMS-1:0][  GEN_W-1:0] regs_stream_gen,
    input logic              [NUM_STREAMS-1:0][  GEN_W-1:0] regs_stream_gen_prev,
    input logic              [NUM_STREAMS-1:0][FRAME_W-1:0] regs_stream_frame,
    input logic                                             regs_fe_valid,
    input logic              [NUM_STREAMS-1:0]              regs_fe_mask,
    input logic              [NUM_STREAMS-1:0]              regs_fe_commit_mask,
    input logic              [NUM_STREAMS-1:0]              commit_pending,
    input logic              [NUM_STREAMS-1:0]              commit_carried,
    input logic                                             alloc_regs_commit_done_valid,
    input logic              [   STREAM_W-1:0]              alloc_regs_commit_done_stream,
    input logic                                             regs_fit_start_valid,
    input logic              [   STREAM_W-1:0]              regs_fit_start_stream,

    input logic alloc_regs_shadow_valid,
    input logic [STREAM_W-1:0] alloc_regs_shadow_stream,
    input logic regs_alloc_shadow_ready,
    input logic regs_alloc_shadow_rvalid,

    input logic                       regs_ctx_dbg_valid,
    input mrc_bank_e                  regs_ctx_dbg_bank,
    input logic      [CTX_ADDR_W-1:0] regs_ctx_dbg_addr,
    input logic                       ctx_regs_dbg_ready
);

  logic armed;

  mrc_checker_arm u_arm (
      .clk    (clk),
      .rst_n  (rst_n),
      .armed  (armed)
  );

  // REFERENCE HISTORY
  mrc_stream_state_e [NUM_STREAMS-1:0] state_prev_q;
  logic [NUM_STREAMS-1:0][GEN_W-1:0] gen_prev_q;
  logic [NUM_STREAMS-1:0] fe_mask_prev_q;
  logic history_valid_q;
  logic alloc_fire_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_prev_q <= '0;
      gen_prev_q <= '0;
      fe_mask_prev_q <= '0;
      history_valid_q <= 1'b0;
      alloc_fire_prev_q <= 1'b0;
    end else begin
      state_prev_q <= regs_stream_state;
      gen_prev_q <= regs_stream_gen;
      fe_mask_prev_q <= regs_fe_mask;
      history_valid_q <= 1'b1;
      alloc_fire_prev_q <= alloc_regs_shadow_valid && regs_alloc_shadow_ready;
    end
  end

  // APB COMPLETION
  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!armed) apb_pready |-> apb_psel && apb_penable)
  else $error("mrc_regs_checker: PREADY outside an access phase");

  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!armed) apb_pslverr |-> apb_pready)
  else $error("mrc_regs_checker: PSLVERR without PREADY");

  // Every access completes within four access cycles (five with its setup), also one whose
  // access phase was held through a reset.
  localparam int unsigned ACCESS_CYCLES_MAX = 4;

  logic [2:0] access_waits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_waits_q <= '0;
    end else if (apb_psel && apb_penable && !apb_pready) begin
      access_waits_q <= access_waits_q + 1'b1;
    end else begin
      access_waits_q <= '0;
    end
  end

  a_access_completes :
  assert property (@(posedge clk) disable iff (!armed)
                   apb_psel && apb_penable |-> 32'(access_waits_q) < ACCESS_CYCLES_MAX)
  else $error("mrc_regs_checker: APB access not complete after %0d access cycles",
              ACCESS_CYCLES_MAX);

  // The first edge after power-up still samples power-up values, because a
  // reset that starts low gives the asynchronous clears no edge to act on.
  logic edge_seen = 1'b0;

  always_ff @(posedge clk) begin
    edge_seen <= 1'b1;
  end

  a_quiet_in_reset :
  assert property (@(posedge clk) edge_seen && !rst_n |-> !apb_pready && !mrc_host_irq && !regs_fe_valid &&
                   !regs_fit_start_valid && !regs_alloc_shadow_ready && !regs_ctx_dbg_valid)
  else $error("mrc_regs_checker: output active in reset");

  // APB MASTER
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!armed)
                   apb_psel && !apb_penable |=> apb_psel && apb_penable)
  else $error("mrc_regs_checker: setup phase not followed by an access phase");

  a_access_stable :
  assert property (@(posedge clk) disable iff (!armed)
                   apb_psel && apb_penable && !apb_pready |=>
                   apb_psel && apb_penable && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ))
  else $error("mrc_regs_checker: APB access changed before PREADY");

  // FRAME END
  a_fe_ready_outside_reset :
  assert property (@(posedge clk) disable iff (!armed) mrc_pipe_fe_ready)
  else $error("mrc_regs_checker: frame-end ready low outside reset");

  a_fe_valid_matches_mask :
  assert property (@(posedge clk) disable iff (!armed) regs_fe_valid == (regs_fe_mask != '0))
  else $error("mrc_regs_checker: taken frame-end valid disagrees with its mask");

  // COMMIT
  a_commit_with_frame_end :
  assert property (@(posedge clk) disable iff (!armed)
      (regs_fe_commit_mask & ~regs_fe_mask) == '0)
  else $error("mrc_regs_checker: commit carried without a taken frame end");

  // The mask is registered, so it is checked against the commit state of the
  // frame end's own cycle.
  logic [NUM_STREAMS-1:0] carry_allowed_q;

  always_ff @(posedge clk) begin
    carry_allowed_q <= commit_pending & ~commit_carried;
  end

  a_commit_carried_once :
  assert property (@(posedge clk) disable iff (!armed)
      (regs_fe_commit_mask & ~carry_allowed_q) == '0)
  else $error("mrc_regs_checker: commit carried twice or without a pending commit");

  a_commit_done_carried :
  assert property (@(posedge clk) disable iff (!armed)
      alloc_regs_commit_done_valid |-> commit_pending[alloc_regs_commit_done_stream] &&
                                       commit_carried[alloc_regs_commit_done_stream])
  else
    $error(
        "mrc_regs_checker: commit done for stream %0d, which carries no commit",
        alloc_regs_commit_done_stream
    );

  // START JOBS
  a_start_names_starting_stream :
  assert property (@(posedge clk) disable iff (!armed) regs_fit_start_valid |->
                   32'(regs_fit_start_stream) < NUM_STREAMS &&
                   regs_stream_state[regs_fit_start_stream] == STREAM_STARTING)
  else
    $error(
        "mrc_regs_checker: start job for stream %0d, which is not STARTING", regs_fit_start_stream
    );

  // SHADOW READ PORT
  a_shadow_rvalid :
  assert property (@(posedge clk) disable iff (!armed)
                   history_valid_q |-> regs_alloc_shadow_rvalid == alloc_fire_prev_q)
  else $error("mrc_regs_checker: shadow read data valid out of turn");

  a_shadow_request_held :
  assert property (@(posedge clk) disable iff (!armed)
                   alloc_regs_shadow_valid && !regs_alloc_shadow_ready |=>
                   alloc_regs_shadow_valid && $stable(
      alloc_regs_shadow_stream
  ))
  else $error("mrc_regs_checker: shadow read request dropped before ready");

  // CONTEXT DEBUG PORT
  a_ctx_request_held :
  assert property (@(posedge clk) disable iff (!armed)
                   regs_ctx_dbg_valid && !ctx_regs_dbg_ready |=>
                   regs_ctx_dbg_valid && $stable(
      regs_ctx_dbg_bank
  ) && $stable(
      regs_ctx_dbg_addr
  ))
  else $error("mrc_regs_checker: context debug request changed before ready");

  // STREAM STATE
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream

    logic entered_flushing;
    logic entered_active;

    assign entered_flushing = history_valid_q && (regs_stream_state[s] == STREAM_FLUSHING) &&
        (state_prev_q[s] != STREAM_FLUSHING);
    assign entered_active = history_valid_q && (regs_stream_state[s] == STREAM_ACTIVE) &&
        (state_prev_q[s] != STREAM_ACTIVE);

    a_edge_from_disabled :
    assert property (@(posedge clk) disable iff (!armed)
                     regs_stream_state[s] == STREAM_DISABLED |=>
                     regs_stream_state[s] inside {STREAM_DISABLED, STREAM_STARTING})
    else $error("mrc_regs_checker: stream %0d left DISABLED for %s", s, regs_stream_state[s].name);

    a_edge_from_starting :
    assert property (@(posedge clk) disable iff (!armed)
                     regs_stream_state[s] == STREAM_STARTING |=>
                     regs_stream_state[s] inside {STREAM_STARTING, STREAM_ACTIVE, STREAM_FLUSHING})
    else $error("mrc_regs_checker: stream %0d left STARTING for %s", s, regs_stream_state[s].name);

    a_edge_from_active :
    assert property (@(posedge clk) disable iff (!armed)
                     regs_stream_state[s] == STREAM_ACTIVE |=>
                     regs_stream_state[s] inside {STREAM_ACTIVE, STREAM_FLUSHING})
    else $error("mrc_regs_checker: stream %0d left ACTIVE for %s", s, regs_stream_state[s].name);

    a_edge_from_flushing :
    assert property (@(posedge clk) disable iff (!armed)
                     regs_stream_state[s] == STREAM_FLUSHING |=>
                     regs_stream_state[s] inside {STREAM_FLUSHING, STREAM_DISABLED, STREAM_STARTING})
    else $error("mrc_regs_checker: stream %0d left FLUSHING for %s", s, regs_stream_state[s].name);

    a_gen_advances_on_flush :
    assert property (@(posedge clk) disable iff (!armed)
                     entered_flushing |-> regs_stream_gen[s] == gen_prev_q[s] + GEN_W'(1))
    else $error("mrc_regs_checker: stream %0d entered FLUSHING without a new generation", s);

    a_gen_steady_otherwise :
    assert property (@(posedge clk) disable iff (!armed)
                     history_valid_q && !entered_flushing |-> regs_stream_gen[s] == gen_prev_q[s])
    else $error("mrc_regs_checker: stream %0d changed generation outside a flush", s);

    a_gen_prev_one_cycle :
    assert property (@(posedge clk) disable iff (!armed) regs_stream_gen_prev[s] == gen_prev_q[s])
    else
      $error(
          "mrc_regs_checker: stream %0d shows %0d as the generation of the cycle before, expected %0d",
          s,
          $sampled(regs_stream_gen_prev[s]),
          $sampled(gen_prev_q[s])
      );

    a_frame_zero_on_active :
    assert property (@(posedge clk) disable iff (!armed)
                     entered_active |-> regs_stream_frame[s] == '0)
    else $error("mrc_regs_checker: stream %0d became ACTIVE at frame %0d", s, regs_stream_frame[s]);

    a_frame_end_of_active_stream :
    assert property (@(posedge clk) disable iff (!armed)
                     history_valid_q && regs_fe_mask[s] |-> state_prev_q[s] == STREAM_ACTIVE)
    else $error("mrc_regs_checker: frame end taken for stream %0d, which was not ACTIVE", s);

    a_frame_end_spacing :
    assert property (@(posedge clk) disable iff (!armed)
                     history_valid_q && regs_fe_mask[s] |-> !fe_mask_prev_q[s])
    else $error("mrc_regs_checker: stream %0d took frame ends in consecutive cycles", s);

  end

endmodule

bind mrc_regs mrc_regs_checker #(
    .NUM_STREAMS(NUM_STREAMS)
) u_mrc_regs_checker (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .apb_psel                     (apb_psel),
    .apb_penable                  (apb_penable),
    .apb_pwrite                   (apb_pwrite),
    .apb_paddr                    (apb_paddr),
    .apb_pwdata                   (apb_pwdata),
    .apb_pready                   (apb_pready),
    .apb_pslverr                  (apb_pslverr),
    .mrc_pipe_fe_ready            (mrc_pipe_fe_ready),
    .mrc_host_irq                 (mrc_host_irq),
    .regs_stream_state            (regs_stream_state),
    .regs_stream_gen              (regs_stream_gen),
    .regs_stream_gen_prev         (regs_stream_gen_prev),
    .regs_stream_frame            (regs_stream_frame),
    .regs_fe_valid                (regs_fe_valid),
    .regs_fe_mask                 (regs_fe_mask),
    .regs_fe_commit_mask          (regs_fe_commit_mask),
    .commit_pending               (u_stream_ctl.commit_q),
    .commit_carried               (u_stream_ctl.carried_q),
    .alloc_regs_commit_done_valid (alloc_regs_commit_done_valid),
    .alloc_regs_commit_done_stream(alloc_regs_commit_done_stream),
    .regs_fit_start_valid         (regs_fit_start_valid),
    .regs_fit_start_stream        (regs_fit_start_stream),
    .alloc_regs_shadow_valid      (alloc_regs_shadow_valid),
    .alloc_regs_shadow_stream     (alloc_regs_shadow_stream),
    .regs_alloc_shadow_ready      (regs_alloc_shadow_ready),
    .regs_alloc_shadow_rvalid     (regs_alloc_shadow_rvalid),
    .regs_ctx_dbg_valid           (regs_ctx_dbg_valid),
    .regs_ctx_dbg_bank            (regs_ctx_dbg_bank),
    .regs_ctx_dbg_addr            (regs_ctx_dbg_addr),
    .ctx_regs_dbg_ready           (ctx_regs_dbg_ready)
);
