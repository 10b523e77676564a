// Per-stream state, guard timers, frame-end filter and start-job queue.
module mrc_stream_ctl
  import mrc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = DEF_NUM_STREAMS
) (
    input logic clk,
    input logic rst_n,

    // Time and guard
    input logic [CYCLES_W-1:0] regs_ctl_now,
    input logic [CYCLES_W-1:0] regs_ctl_guard_cycles,
    input logic [CYCLES_W-1:0] regs_ctl_guard_cycles_next,  // with this cycle's write

    // CTRL and CFG0 writes accepted this cycle
    input logic                regs_ctl_ctrl_write_valid,
    input logic [STREAM_W-1:0] regs_ctl_ctrl_write_stream,
    input logic                regs_ctl_ctrl_write_enable_valid,
    input logic                regs_ctl_ctrl_write_enable,
    input logic                regs_ctl_ctrl_write_flush,
    input logic                regs_ctl_ctrl_write_commit,
    input logic                regs_ctl_port_write_valid,
    input logic [STREAM_W-1:0] regs_ctl_port_write_stream,
    input logic [  PORT_W-1:0] regs_ctl_port_write_port,

    // Frame end
    input  logic                   pipe_mrc_fe_valid,
    output logic                   mrc_pipe_fe_ready,
    input  logic [NUM_STREAMS-1:0] pipe_mrc_fe_mask,

    // Unit status
    input logic [NUM_STREAMS-1:0] arb_regs_busy,
    input logic [NUM_STREAMS-1:0] fit_regs_job_busy,
    input logic                   alloc_regs_start_done_valid,
    input logic [   STREAM_W-1:0] alloc_regs_start_done_stream,
    input logic                   alloc_regs_commit_done_valid,
    input logic [   STREAM_W-1:0] alloc_regs_commit_done_stream,

    // Stream state to all units
    output mrc_stream_state_e [NUM_STREAMS-1:0]              regs_stream_state,
    output logic              [NUM_STREAMS-1:0][  GEN_W-1:0] regs_stream_gen,
    output logic              [NUM_STREAMS-1:0][  GEN_W-1:0] regs_stream_gen_prev,
    output logic              [NUM_STREAMS-1:0][ PORT_W-1:0] regs_stream_port,
    output logic              [NUM_STREAMS-1:0][FRAME_W-1:0] regs_stream_frame,
    output logic                                             regs_fe_valid,
    output logic              [NUM_STREAMS-1:0]              regs_fe_mask,
    output logic              [NUM_STREAMS-1:0]              regs_fe_commit_mask,
    output logic                                             regs_fit_start_valid,
    output logic              [   STREAM_W-1:0]              regs_fit_start_stream,

    // Back to the register file
    output logic              [NUM_STREAMS-1:0] ctl_regs_enable,
    output logic              [NUM_STREAMS-1:0] ctl_regs_commit_pending,
    output logic              [NUM_STREAMS-1:0] ctl_regs_commit_pending_next,
    output mrc_stream_state_e [NUM_STREAMS-1:0] ctl_regs_state_next,
    output logic              [NUM_STREAMS-1:0] ctl_regs_fe_ignored
);

  // GUARD LENGTH
  // A guard of zero cycles cannot be met by a state entered at the end of
  // the current cycle, so it is run as one cycle. A frame end's wait begins in
  // its own cycle and a state's wait in the cycle after the decision, so a
  // restart decided in the cycle of a GUARD_CYCLES write takes the new value.
  function automatic logic [CYCLES_W-1:0] guard_end(input logic [CYCLES_W-1:0] now,
                                                     input logic [CYCLES_W-1:0] guard);
    return now + ((guard == '0) ? CYCLES_W'(1) : guard);
  endfunction

  logic [CYCLES_W-1:0] guard_deadline;
  logic [CYCLES_W-1:0] state_guard_deadline;

  assign guard_deadline = guard_end(regs_ctl_now, regs_ctl_guard_cycles);
  assign state_guard_deadline = guard_end(regs_ctl_now, regs_ctl_guard_cycles_next);

  // FRAME-END HANDSHAKE
  // Ready is the synchronized reset itself, a flop output, so that it is high
  // from the first cycle after release. The fire term leaves the reset out,
  // because every flop it feeds is held in reset while rst_n is low.
  logic fe_fire;

  assign mrc_pipe_fe_ready = rst_n;
  assign fe_fire = pipe_mrc_fe_valid;

  // STREAM REGISTERS
  mrc_stream_state_e [NUM_STREAMS-1:0] state_q;
  mrc_stream_state_e [NUM_STREAMS-1:0] state_d;
  logic [NUM_STREAMS-1:0][GEN_W-1:0] gen_q;
  logic [NUM_STREAMS-1:0][GEN_W-1:0] gen_prev_q;  // generation of the cycle before
  logic [NUM_STREAMS-1:0][PORT_W-1:0] port_q;
  logic [NUM_STREAMS-1:0][PORT_W-1:0] port_shadow_q;  // CFG0 port field of the shadow word
  logic [NUM_STREAMS-1:0][FRAME_W-1:0] frame_q;
  logic [NUM_STREAMS-1:0][CYCLES_W-1:0] deadline_q;
  logic [NUM_STREAMS-1:0] guard_open_q;  // deadline reached since it was set
  logic [NUM_STREAMS-1:0] start_done_q;
  logic [NUM_STREAMS-1:0] enable_q;
  logic [NUM_STREAMS-1:0] commit_q;
  logic [NUM_STREAMS-1:0] commit_d;
  logic [NUM_STREAMS-1:0] carried_q;  // a frame end has taken the commit to the jobs

  logic [NUM_STREAMS-1:0] start_pending_q;
  logic start_valid_q;
  logic [STREAM_W-1:0] start_stream_q;
  logic [NUM_STREAMS-1:0] fe_taken_q;
  logic [NUM_STREAMS-1:0] fe_commit_q;
  logic fe_valid_q;

  logic [NUM_STREAMS-1:0] enter_starting;
  logic [NUM_STREAMS-1:0] enter_flushing;
  logic [NUM_STREAMS-1:0] fe_taken;
  logic [NUM_STREAMS-1:0] fe_ignored;
  logic [NUM_STREAMS-1:0] fe_commit;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream

    logic ctrl_hit;
    logic enable_write;
    logic enable_next;
    logic flush_request;
    logic guard_done;
    logic start_done;
    logic job_busy;
    logic port_hit;
    logic [PORT_W-1:0] port_shadow_next;
    logic enter_active;
    logic running_next;
    logic commit_accept;
    logic commit_done;

    // REQUEST DECODE
    assign ctrl_hit = regs_ctl_ctrl_write_valid && (regs_ctl_ctrl_write_stream == STREAM_W'(s));
    assign enable_write = ctrl_hit && regs_ctl_ctrl_write_enable_valid;
    assign enable_next = enable_write ? regs_ctl_ctrl_write_enable : enable_q[s];
    assign flush_request = ctrl_hit && (regs_ctl_ctrl_write_flush ||
                                        (enable_write && !regs_ctl_ctrl_write_enable));
    assign guard_done = guard_open_q[s] || (regs_ctl_now == deadline_q[s]);
    assign start_done = start_done_q[s] || (alloc_regs_start_done_valid &&
                                            (alloc_regs_start_done_stream == STREAM_W'(s)));

    // A job is counted from the cycle it is handed over, because the fit
    // unit raises its busy bit one cycle later.
    assign job_busy = fit_regs_job_busy[s] || fe_taken_q[s] || start_pending_q[s] ||
        (start_valid_q && (start_stream_q == STREAM_W'(s)));

    // FRAME-END FILTER
    assign fe_taken[s] = fe_fire && pipe_mrc_fe_mask[s] && (state_q[s] == STREAM_ACTIVE) &&
        guard_done && !job_busy;
    assign fe_ignored[s] = fe_fire && pipe_mrc_fe_mask[s] && !fe_taken[s];

    // STATE TRANSITIONS
    always_comb begin
      state_d[s] = state_q[s];
      enter_starting[s] = 1'b0;
      enter_flushing[s] = 1'b0;
      enter_active = 1'b0;
      case (state_q[s])
        STREAM_DISABLED: begin
          if (enable_write && regs_ctl_ctrl_write_enable) begin
            state_d[s] = STREAM_STARTING;
            enter_starting[s] = 1'b1;
          end
        end
        STREAM_STARTING: begin
          if (flush_request) begin
            state_d[s] = STREAM_FLUSHING;
            enter_flushing[s] = 1'b1;
          end else if (guard_done && start_done) begin
            state_d[s]   = STREAM_ACTIVE;
            enter_active = 1'b1;
          end
        end
        STREAM_ACTIVE: begin
          if (flush_request) begin
            state_d[s] = STREAM_FLUSHING;
            enter_flushing[s] = 1'b1;
          end
        end
        STREAM_FLUSHING: begin
          if (guard_done && !arb_regs_busy[s] && !job_busy) begin
            if (enable_next) begin
              state_d[s] = STREAM_STARTING;
              enter_starting[s] = 1'b1;
            end else begin
              state_d[s] = STREAM_DISABLED;
            end
          end
        end
        default: ;
      endcase
    end

    // PORT SHADOW COPY
    assign port_hit = regs_ctl_port_write_valid && (regs_ctl_port_write_stream == STREAM_W'(s));
    assign port_shadow_next = port_hit ? regs_ctl_port_write_port : port_shadow_q[s];

    // COMMIT
    // A commit is taken only by a stream that is running in the write's own
    // cycle, so an enable write with commit set on a stopped stream ignores it.
    // It is dropped on flush.
    assign running_next = (state_d[s] == STREAM_STARTING) || (state_d[s] == STREAM_ACTIVE);
    assign commit_accept = ctrl_hit && regs_ctl_ctrl_write_commit && !commit_q[s] &&
        ((state_q[s] == STREAM_STARTING) || (state_q[s] == STREAM_ACTIVE));
    assign commit_done = alloc_regs_commit_done_valid &&
        (alloc_regs_commit_done_stream == STREAM_W'(s));
    assign commit_d[s] = running_next && ((commit_q[s] && !commit_done) || commit_accept);
    assign fe_commit[s] = fe_taken[s] && commit_q[s] && !carried_q[s];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[s] <= STREAM_DISABLED;
        gen_q[s] <= '0;
        gen_prev_q[s] <= '0;
        port_q[s] <= '0;
        port_shadow_q[s] <= '0;
        frame_q[s] <= '0;
        deadline_q[s] <= '0;
        guard_open_q[s] <= 1'b0;
        start_done_q[s] <= 1'b0;
        enable_q[s] <= 1'b0;
        commit_q[s] <= 1'b0;
        carried_q[s] <= 1'b0;
      end else begin
        state_q[s]   <= state_d[s];
        enable_q[s]  <= enable_next;
        commit_q[s]  <= commit_d[s];
        carried_q[s] <= commit_d[s] && (carried_q[s] || fe_commit[s]);

        if (port_hit) begin
          port_shadow_q[s] <= regs_ctl_port_write_port;
        end

        gen_prev_q[s] <= gen_q[s];
        if (enter_flushing[s]) begin
          gen_q[s] <= gen_q[s] + GEN_W'(1);
        end

        if (enter_starting[s]) begin
          port_q[s] <= port_shadow_next;
        end

        if (enter_active) begin
          frame_q[s] <= '0;
        end else if (fe_taken_q[s]) begin
          frame_q[s] <= frame_q[s] + FRAME_W'(1);
        end

        if (enter_starting[s] || enter_flushing[s]) begin
          deadline_q[s]   <= state_guard_deadline;
          guard_open_q[s] <= 1'b0;
        end else if (fe_taken[s]) begin
          deadline_q[s]   <= guard_deadline;
          guard_open_q[s] <= 1'b0;
        end else if (enter_active || (regs_ctl_now == deadline_q[s])) begin
          guard_open_q[s] <= 1'b1;
        end

        if (enter_starting[s]) begin
          start_done_q[s] <= 1'b0;
        end else if ((state_q[s] == STREAM_STARTING) && start_done) begin
          start_done_q[s] <= 1'b1;
        end
      end
    end

  end

  // START-JOB QUEUE
  // Streams that enter STARTING in one cycle leave in ascending order, one a
  // cycle. A stream flushed before its turn is dropped from the queue.
  logic [NUM_STREAMS-1:0] start_candidates;
  logic [NUM_STREAMS-1:0] start_pick;
  logic [STREAM_W-1:0] start_pick_stream;

  assign start_candidates = (start_pending_q | enter_starting) & ~enter_flushing;

  always_comb begin
    start_pick = '0;
    start_pick_stream = '0;
    for (int s = NUM_STREAMS - 1; s >= 0; s--) begin
      if (start_candidates[s]) begin
        start_pick = NUM_STREAMS'(1) << s;
        start_pick_stream = STREAM_W'(s);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_pending_q <= '0;
      start_valid_q   <= 1'b0;
      start_stream_q  <= '0;
    end else begin
      start_pending_q <= start_candidates & ~start_pick;
      start_valid_q   <= |start_candidates;
      if (|start_candidates) begin
        start_stream_q <= start_pick_stream;
      end
    end
  end

  // TAKEN FRAME ENDS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_taken_q  <= '0;
      fe_commit_q <= '0;
      fe_valid_q  <= 1'b0;
    end else begin
      fe_taken_q  <= fe_taken;
      fe_commit_q <= fe_commit;
      fe_valid_q  <= |fe_taken;
    end
  end

  // OUTPUTS
  assign regs_stream_state = state_q;
  assign regs_stream_gen = gen_q;
  assign regs_stream_gen_prev = gen_prev_q;
  assign regs_stream_port = port_q;
  assign regs_stream_frame = frame_q;
  assign regs_fe_valid = fe_valid_q;
  assign regs_fe_mask = fe_taken_q;
  assign regs_fe_commit_mask = fe_commit_q;
  assign regs_fit_start_valid = start_valid_q;
  assign regs_fit_start_stream = start_stream_q;

  assign ctl_regs_enable = enable_q;
  assign ctl_regs_commit_pending = commit_q;
  assign ctl_regs_commit_pending_next = commit_d;
  assign ctl_regs_state_next = state_d;
  assign ctl_regs_fe_ignored = fe_ignored;

endmodule
