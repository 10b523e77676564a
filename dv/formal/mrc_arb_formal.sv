// Formal harness of mrc_arb with the block pipeline replaced by a fixed delay.
module mrc_arb_formal
  import mrc_pkg::*;
#(
    parameter int unsigned NUM_PORTS      = 2,
    parameter int unsigned NUM_STREAMS    = 4,
    parameter bit          CHECK_INVARIANTS = 1'b1
) (
    input logic clk,

    // Pipelines
    input logic     [NUM_PORTS-1:0] pipe_mrc_req_valid,
    input mrc_req_t [NUM_PORTS-1:0] pipe_mrc_req,
    input logic     [NUM_PORTS-1:0] pipe_mrc_rsp_ready,

    // Stream control, free in every cycle
    input mrc_stream_state_e [NUM_STREAMS-1:0]              regs_stream_state,
    input logic              [NUM_STREAMS-1:0][  GEN_W-1:0] regs_stream_gen,
    input logic              [NUM_STREAMS-1:0][ PORT_W-1:0] regs_stream_port,
    input logic              [NUM_STREAMS-1:0][FRAME_W-1:0] regs_stream_frame,
    input logic                                             regs_fe_valid,
    input logic              [NUM_STREAMS-1:0]              regs_fe_mask,

    // Ledger, free in every cycle
    input mrc_sample_t [NUM_PORTS-1:0] ledger_arb_sample,
    input logic        [NUM_PORTS-1:0] ledger_arb_free_valid,
    input mrc_tag_t    [NUM_PORTS-1:0] ledger_arb_free_tag,

    // Block pipeline: the response it returns, if any, and its result fields
    input logic                     blk_release,
    input logic        [PORT_W-1:0] blk_release_port,
    input logic        [  QP_W-1:0] blk_qp,
    input mrc_status_e              blk_status
);

  localparam int unsigned COUNT_W = 6;  // wraps far above the outstanding bound
  localparam int unsigned OUTSTANDING_MAX = REQ_FIFO_DEPTH + RSP_FIFO_DEPTH;
  localparam int unsigned ISSUE_WAIT_MAX = ISSUE_INTERVAL * NUM_PORTS - 1;
  localparam int unsigned TIMER_W = 5;

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [FRAME_W-1:0]  frame;
    logic [BLOCK_W-1:0]  block;
  } echo_t;

  typedef struct packed {
    mrc_tag_t tag;
    echo_t echo;
  } flight_t;

  // RESET
  // The first cycle is in reset, every later one out of it. The assertions
  // hold in reset as well, so they are checked from the first cycle.
  logic reset_done_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    reset_done_q <= 1'b1;
  end

  assign rst_n = reset_done_q;

  // GENERATION OF THE CYCLE BEFORE
  // The stream control registers the generation for the arbiter, with the
  // same reset.
  logic [NUM_STREAMS-1:0][GEN_W-1:0] regs_stream_gen_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_stream_gen_prev <= '0;
    end else begin
      regs_stream_gen_prev <= regs_stream_gen;
    end
  end

  // DESIGN
  logic [NUM_PORTS-1:0] mrc_pipe_req_ready;
  logic [NUM_PORTS-1:0] mrc_pipe_rsp_valid;
  mrc_rsp_t [NUM_PORTS-1:0] mrc_pipe_rsp;
  logic [NUM_PORTS-1:0] arb_ledger_sample_valid;
  logic [NUM_PORTS-1:0][STREAM_W-1:0] arb_ledger_sample_stream;
  logic [NUM_PORTS-1:0] arb_ledger_take;
  logic arb_blk_issue_valid;
  mrc_issue_t arb_blk_issue;
  logic blk_arb_rsp_valid;
  mrc_blk_rsp_t blk_arb_rsp;
  logic blk_arb_done_valid;
  logic [STREAM_W-1:0] blk_arb_done_stream;
  logic [NUM_STREAMS-1:0] arb_regs_busy;
  mrc_err_vec_t arb_regs_err;

  mrc_arb #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_arb (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .pipe_mrc_req_valid      (pipe_mrc_req_valid),
      .mrc_pipe_req_ready      (mrc_pipe_req_ready),
      .pipe_mrc_req            (pipe_mrc_req),
      .mrc_pipe_rsp_valid      (mrc_pipe_rsp_valid),
      .pipe_mrc_rsp_ready      (pipe_mrc_rsp_ready),
      .mrc_pipe_rsp            (mrc_pipe_rsp),
      .regs_stream_state       (regs_stream_state),
      .regs_stream_gen         (regs_stream_gen),
      .regs_stream_gen_prev    (regs_stream_gen_prev),
      .regs_stream_port        (regs_stream_port),
      .regs_stream_frame       (regs_stream_frame),
      .regs_fe_valid           (regs_fe_valid),
      .regs_fe_mask            (regs_fe_mask),
      .arb_ledger_sample_valid (arb_ledger_sample_valid),
      .arb_ledger_sample_stream(arb_ledger_sample_stream),
      .ledger_arb_sample       (ledger_arb_sample),
      .ledger_arb_free_valid   (ledger_arb_free_valid),
      .ledger_arb_free_tag     (ledger_arb_free_tag),
      .arb_ledger_take         (arb_ledger_take),
      .arb_blk_issue_valid     (arb_blk_issue_valid),
      .arb_blk_issue           (arb_blk_issue),
      .blk_arb_rsp_valid       (blk_arb_rsp_valid),
      .blk_arb_rsp             (blk_arb_rsp),
      .blk_arb_done_valid      (blk_arb_done_valid),
      .blk_arb_done_stream     (blk_arb_done_stream),
      .arb_regs_busy           (arb_regs_busy),
      .arb_regs_err            (arb_regs_err)
  );

  // BLOCK PIPELINE
  // Each port's issues wait in a queue of their own and return in order,
  // at least one cycle after the issue and at most one response per cycle,
  // whenever the environment releases them. The fixed latency of the real
  // pipeline is one such schedule. Only the fields that the arbiter routes
  // and echoes are kept, and the QP and status are free. No port has more
  // than RSP_FIFO_DEPTH requests in service, so the queues never overflow.
  localparam int unsigned PIPE_DEPTH = RSP_FIFO_DEPTH;
  localparam int unsigned PIPE_COUNT_W = $clog2(PIPE_DEPTH + 1);

  flight_t flight_in;
  flight_t [NUM_PORTS-1:0][PIPE_DEPTH-1:0] pipe_q;
  flight_t [NUM_PORTS-1:0][PIPE_DEPTH-1:0] pipe_next;
  logic [NUM_PORTS-1:0][PIPE_COUNT_W-1:0] pipe_count_q;
  logic [NUM_PORTS-1:0] pipe_push;
  logic [NUM_PORTS-1:0] pipe_pop;

  assign flight_in = '{
          tag: arb_blk_issue.tag,
          echo: '{
              stream: arb_blk_issue.req.stream,
              frame: arb_blk_issue.req.frame,
              block: arb_blk_issue.req.block
          }
      };

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_pipe
    logic [PIPE_COUNT_W-1:0] kept;

    assign pipe_push[port] = arb_blk_issue_valid && arb_blk_issue.port == PORT_W'(port);
    assign pipe_pop[port] = blk_release && blk_release_port == PORT_W'(port) &&
        pipe_count_q[port] != '0;
    assign kept = pipe_count_q[port] - PIPE_COUNT_W'(pipe_pop[port]);

    always_comb begin
      pipe_next[port] = pipe_q[port];
      if (pipe_pop[port]) begin
        for (int slot = 0; slot < PIPE_DEPTH - 1; slot++) begin
          pipe_next[port][slot] = pipe_q[port][slot+1];
        end
      end
      if (pipe_push[port]) begin
        for (int slot = 0; slot < PIPE_DEPTH; slot++) begin
          if (kept == PIPE_COUNT_W'(slot)) begin
            pipe_next[port][slot] = flight_in;
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pipe_count_q[port] <= '0;
      end else begin
        pipe_count_q[port] <= kept + PIPE_COUNT_W'(pipe_push[port]);
      end
    end

    always_ff @(posedge clk) begin
      pipe_q[port] <= pipe_next[port];
    end
  end

  assign blk_arb_rsp_valid = |pipe_pop;
  assign blk_arb_rsp.port = blk_release_port;
  assign blk_arb_rsp.rsp.qp = blk_qp;
  assign blk_arb_rsp.rsp.status = blk_status;
  assign blk_arb_rsp.rsp.tag = pipe_q[blk_release_port][0].tag;
  assign blk_arb_rsp.rsp.stream = pipe_q[blk_release_port][0].echo.stream;
  assign blk_arb_rsp.rsp.frame = pipe_q[blk_release_port][0].echo.frame;
  assign blk_arb_rsp.rsp.block = pipe_q[blk_release_port][0].echo.block;
  assign blk_arb_done_valid = |pipe_pop;
  assign blk_arb_done_stream = pipe_q[blk_release_port][0].echo.stream;

  // PORT BOOKKEEPING
  // Every port watches one request, picked by a free constant index, from
  // acceptance to response. Any request can be the watched one, so a property
  // shown for it holds for all.
  logic [NUM_PORTS-1:0] req_fire;
  logic [NUM_PORTS-1:0] rsp_fire;

  assign req_fire = pipe_mrc_req_valid & mrc_pipe_req_ready;
  assign rsp_fire = mrc_pipe_rsp_valid & pipe_mrc_rsp_ready;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port

    logic [COUNT_W-1:0] watch_index_q;  // no reset and never written, so a free constant
    logic [COUNT_W-1:0] accepted_q;
    logic [COUNT_W-1:0] taken_q;
    logic [COUNT_W-1:0] arrived_q;
    logic [COUNT_W-1:0] answered_q;
    logic [COUNT_W-1:0] outstanding;
    logic [COUNT_W-1:0] pending;
    logic watch_accept;
    logic watch_take;
    logic watch_arrive;
    logic watch_answer;
    logic watch_held_q;
    logic watch_tagged_q;
    logic watch_arrived_q;
    logic watch_ready_q;
    echo_t watch_echo_q;
    mrc_tag_t watch_tag_q;
    echo_t rsp_echo;
    logic [TIMER_W-1:0] watch_timer_q;
    logic [TIMER_W-1:0] issue_wait_q;

    always_ff @(posedge clk) begin
      watch_index_q <= watch_index_q;
    end

    assign watch_accept = req_fire[port] && accepted_q == watch_index_q;
    assign watch_take = arb_ledger_take[port] && taken_q == watch_index_q;
    assign watch_arrive = u_arb.rsp_arrive[port] && arrived_q == watch_index_q;
    assign watch_answer = rsp_fire[port] && answered_q == watch_index_q;
    assign outstanding = accepted_q - answered_q;
    assign pending = arrived_q - answered_q;
    assign rsp_echo = '{
            stream: mrc_pipe_rsp[port].stream,
            frame: mrc_pipe_rsp[port].frame,
            block: mrc_pipe_rsp[port].block
        };

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        accepted_q <= '0;
        taken_q    <= '0;
        arrived_q  <= '0;
        answered_q <= '0;
      end else begin
        accepted_q <= accepted_q + COUNT_W'(req_fire[port]);
        taken_q    <= taken_q + COUNT_W'(arb_ledger_take[port]);
        arrived_q  <= arrived_q + COUNT_W'(u_arb.rsp_arrive[port]);
        answered_q <= answered_q + COUNT_W'(rsp_fire[port]);
      end
    end

    // WATCHED REQUEST
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        watch_held_q    <= 1'b0;
        watch_tagged_q  <= 1'b0;
        watch_arrived_q <= 1'b0;
      end else begin
        if (watch_answer) begin
          watch_held_q    <= 1'b0;
          watch_tagged_q  <= 1'b0;
          watch_arrived_q <= 1'b0;
        end
        if (watch_accept) begin
          watch_held_q <= 1'b1;
        end
        if (watch_take) begin
          watch_tagged_q <= 1'b1;
        end
        if (watch_arrive) begin
          watch_arrived_q <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (watch_accept) begin
        watch_echo_q <= '{
            stream: pipe_mrc_req[port].stream,
            frame: pipe_mrc_req[port].frame,
            block: pipe_mrc_req[port].block
        };
      end
      if (watch_take) begin
        watch_tag_q <= ledger_arb_free_tag[port];
      end
    end

    // The timer counts the cycles after the arrival in which the watched
    // response has not left, and stops counting for good once ready drops.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        watch_timer_q <= '0;
        watch_ready_q <= 1'b0;
      end else if (watch_arrive) begin
        watch_timer_q <= '0;
        watch_ready_q <= 1'b1;
      end else if (watch_arrived_q && !watch_answer) begin
        watch_timer_q <= watch_timer_q + TIMER_W'(watch_timer_q != '1);
        watch_ready_q <= watch_ready_q && pipe_mrc_rsp_ready[port];
      end
    end

    // ISSUE WAIT
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        issue_wait_q <= '0;
      end else if (u_arb.issuable[port] && !arb_ledger_take[port]) begin
        issue_wait_q <= issue_wait_q + TIMER_W'(issue_wait_q != '1);
      end else begin
        issue_wait_q <= '0;
      end
    end

    // LOCATION OF EVERY OUTSTANDING REQUEST
    // A request's place follows from the counters alone: the i-th request
    // after the last one answered sits in the output register, the response
    // FIFO, the block pipeline, the issue register, the request FIFO or the
    // input register, oldest first. These invariants make the properties
    // below provable by induction, and each is checked as well.
    localparam int unsigned REQ_SLOT_W = $clog2(REQ_FIFO_DEPTH);
    localparam int unsigned RSP_QUEUE_DEPTH = RSP_FIFO_DEPTH - 1;
    localparam int unsigned RSP_SLOT_W = $clog2(RSP_QUEUE_DEPTH);
    localparam int unsigned REQ_W = $bits(mrc_req_t);
    localparam int unsigned REQ_ENTRY_W = REQ_W + $bits(mrc_status_e) + GEN_W + AGE_GROUP_W;

    logic [COUNT_W-1:0] waiting;
    logic [COUNT_W-1:0] in_service;
    logic [COUNT_W-1:0] req_count;
    logic [COUNT_W-1:0] rsp_count;
    logic [REQ_SLOT_W-1:0] req_read;
    logic [REQ_SLOT_W-1:0] req_write;
    logic [RSP_SLOT_W-1:0] rsp_read;
    logic [RSP_SLOT_W-1:0] rsp_write;
    logic issue_here;
    logic [COUNT_W-1:0] watch_ahead;
    logic [REQ_FIFO_DEPTH-1:0] req_slot_ok;
    logic [RSP_QUEUE_DEPTH-1:0] rsp_slot_ok;
    logic [PIPE_DEPTH-1:0] pipe_ok;
    logic in_reg_ok;
    logic issue_ok;
    logic out_ok;
    logic [COUNT_W-1:0] rr_distance;
    logic [7:0] wait_potential;

    assign waiting = accepted_q - taken_q;
    assign in_service = taken_q - arrived_q;
    assign req_count = COUNT_W'(u_arb.g_req_queue[port].u_req_fifo.count_q);
    assign rsp_count = COUNT_W'(u_arb.g_rsp_queue[port].u_rsp_fifo.count_q);
    assign req_read = u_arb.g_req_queue[port].u_req_fifo.read_index_q;
    assign req_write = u_arb.g_req_queue[port].u_req_fifo.write_index_q;
    assign rsp_read = u_arb.g_rsp_queue[port].u_rsp_fifo.read_index_q;
    assign rsp_write = u_arb.g_rsp_queue[port].u_rsp_fifo.write_index_q;
    assign issue_here = u_arb.issue_valid_q && u_arb.issue_q.port == PORT_W'(port);
    assign watch_ahead = watch_index_q - answered_q;

    // Request FIFO slots, the input register behind them
    for (genvar slot = 0; slot < REQ_FIFO_DEPTH; slot++) begin : g_req_slot
      logic [REQ_SLOT_W-1:0] offset;
      mrc_req_t held;
      echo_t held_echo;

      assign offset = REQ_SLOT_W'(slot) - req_read;
      assign held = u_arb.g_req_queue[port].u_req_fifo.entry_q[slot][REQ_ENTRY_W-1-:REQ_W];
      assign held_echo = '{stream: held.stream, frame: held.frame, block: held.block};
      assign req_slot_ok[slot] = COUNT_W'(offset) >= req_count ||
          taken_q + COUNT_W'(offset) != watch_index_q || held_echo == watch_echo_q;
    end

    assign in_reg_ok = !u_arb.in_valid_q[port] || taken_q + req_count != watch_index_q ||
        (u_arb.in_req_q[port].stream == watch_echo_q.stream &&
         u_arb.in_req_q[port].frame == watch_echo_q.frame &&
         u_arb.in_req_q[port].block == watch_echo_q.block);

    // Issue register, the pipeline queue ahead of it
    assign issue_ok = !issue_here || taken_q - 1'b1 != watch_index_q ||
        (u_arb.issue_q.req.stream == watch_echo_q.stream &&
         u_arb.issue_q.req.frame == watch_echo_q.frame &&
         u_arb.issue_q.req.block == watch_echo_q.block && u_arb.issue_q.tag == watch_tag_q);

    for (genvar slot = 0; slot < PIPE_DEPTH; slot++) begin : g_pipe_ok
      assign pipe_ok[slot] = PIPE_COUNT_W'(slot) >= pipe_count_q[port] ||
          arrived_q + COUNT_W'(slot) != watch_index_q ||
          (pipe_q[port][slot].echo == watch_echo_q && pipe_q[port][slot].tag == watch_tag_q);
    end

    // Output register, the response FIFO behind it
    assign out_ok = !u_arb.rsp_valid_q[port] || answered_q != watch_index_q ||
        (rsp_echo == watch_echo_q && mrc_pipe_rsp[port].tag == watch_tag_q);

    for (genvar slot = 0; slot < RSP_QUEUE_DEPTH; slot++) begin : g_rsp_slot
      logic [COUNT_W-1:0] offset;
      mrc_rsp_t held;

      assign offset = (RSP_SLOT_W'(slot) >= rsp_read) ? COUNT_W'(slot) - COUNT_W'(rsp_read) :
          COUNT_W'(slot + RSP_QUEUE_DEPTH) - COUNT_W'(rsp_read);
      assign held = u_arb.g_rsp_queue[port].u_rsp_fifo.entry_q[slot];
      assign rsp_slot_ok[slot] = offset >= rsp_count ||
          answered_q + 1'b1 + offset != watch_index_q ||
          (held.stream == watch_echo_q.stream && held.frame == watch_echo_q.frame &&
           held.block == watch_echo_q.block && held.tag == watch_tag_q);
    end

    // Round-robin potential of a waiting head: every grant to another port
    // brings the pointer closer, so the wait plus the hold plus one interval
    // per port still ahead never grows.
    assign rr_distance = (u_arb.rr_next_q <= PORT_W'(port)) ?
        COUNT_W'(PORT_W'(port) - u_arb.rr_next_q) :
        COUNT_W'(port + NUM_PORTS) - COUNT_W'(u_arb.rr_next_q);
    assign wait_potential = 8'(issue_wait_q) + 8'(u_arb.hold_q) +
        8'(ISSUE_INTERVAL) * 8'(rr_distance);

    if (CHECK_INVARIANTS) begin : g_invariant
      a_req_fifo_pointers :
      assert property (@(posedge clk) (req_count <= COUNT_W'(REQ_FIFO_DEPTH) &&
          req_write == req_read + REQ_SLOT_W'(req_count)));

      a_rsp_fifo_pointers :
      assert property (@(posedge clk) (rsp_count <= COUNT_W'(RSP_QUEUE_DEPTH) &&
          rsp_read < RSP_SLOT_W'(RSP_QUEUE_DEPTH) && rsp_write < RSP_SLOT_W'(RSP_QUEUE_DEPTH) &&
          32'(rsp_write) == (32'(rsp_read) + 32'(rsp_count)) % RSP_QUEUE_DEPTH));

      a_waiting_count :
      assert property (@(posedge clk) (waiting == req_count +
          COUNT_W'(u_arb.in_valid_q[port]) && COUNT_W'(u_arb.held_q[port]) == waiting &&
          waiting <= COUNT_W'(REQ_FIFO_DEPTH) &&
          u_arb.full_q[port] == (waiting == COUNT_W'(REQ_FIFO_DEPTH))));

      a_service_count :
      assert property (@(posedge clk)
          (in_service == COUNT_W'(issue_here) + COUNT_W'(pipe_count_q[port]) &&
           COUNT_W'(u_arb.credit_q[port]) + (taken_q - answered_q) == COUNT_W'(RSP_FIFO_DEPTH)));

      a_pending_count :
      assert property (@(posedge clk) (pending == rsp_count +
          COUNT_W'(u_arb.rsp_valid_q[port]) && (rsp_count == '0 || u_arb.rsp_valid_q[port])));

      a_watch_window :
      assert property (@(posedge clk) (watch_held_q == (watch_ahead < outstanding) &&
          watch_tagged_q == (watch_ahead < taken_q - answered_q) &&
          watch_arrived_q == (watch_ahead < pending)));

      a_watch_place :
      assert property (@(posedge clk)
          (&req_slot_ok && in_reg_ok && issue_ok && &pipe_ok && out_ok && &rsp_slot_ok));

      a_watch_timer :
      assert property (@(posedge clk) !watch_arrived_q || !watch_ready_q ||
          32'(watch_timer_q) + 32'(watch_ahead) < RSP_FIFO_DEPTH);

      a_issue_potential :
      assert property (@(posedge clk) (32'(u_arb.rr_next_q) < NUM_PORTS &&
          32'(wait_potential) < ISSUE_INTERVAL * NUM_PORTS));
    end

    // ORDER AND EXACTLY ONCE
    a_answer_has_request :
    assert property (@(posedge clk) !rsp_fire[port] || outstanding != '0);

    a_answer_in_order :
    assert property (@(posedge clk) !watch_answer ||
        (watch_held_q && rsp_echo == watch_echo_q));

    a_answer_tag :
    assert property (@(posedge clk) !watch_answer ||
        (watch_tagged_q && mrc_pipe_rsp[port].tag == watch_tag_q));

    a_take_has_request :
    assert property (@(posedge clk) !watch_take || watch_held_q);

    a_outstanding_bound :
    assert property (@(posedge clk) outstanding <= COUNT_W'(OUTSTANDING_MAX));

    // PROGRESS
    a_issue_wait :
    assert property (@(posedge clk) issue_wait_q <= TIMER_W'(ISSUE_WAIT_MAX));

    a_pending_shown :
    assert property (@(posedge clk) pending == '0 || mrc_pipe_rsp_valid[port]);

    a_pending_bound :
    assert property (@(posedge clk) pending <= COUNT_W'(RSP_FIFO_DEPTH));

    a_response_leaves :
    assert property (@(posedge clk) !watch_arrived_q || !watch_ready_q ||
        watch_timer_q < TIMER_W'(RSP_FIFO_DEPTH));

  end

endmodule
