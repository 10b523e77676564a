// Formal harness of mrc_arb with the block pipeline replaced by a fixed delay.
module mrc_arb_formal
  import mrc_pkg::*;
#(
    parameter int unsigned NUM_PORTS      = 2,
    parameter int unsigned NUM_STREAMS    = 4,
    parameter int unsigned FLIGHT_LATENCY = BLK_LATENCY  // issue to response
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

    // Result fields of the block pipeline
    input logic        [QP_W-1:0] blk_qp,
    input mrc_status_e            blk_status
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
    logic valid;
    logic [PORT_W-1:0] port;
    mrc_tag_t tag;
    echo_t echo;
  } flight_t;

  // RESET
  // The first cycle is in reset, every later one out of it.
  logic reset_done_q = 1'b0;
  logic rst_n;
  logic armed_q;

  always_ff @(posedge clk) begin
    reset_done_q <= 1'b1;
  end

  assign rst_n = reset_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else begin
      armed_q <= 1'b1;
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
  // Only the fields that the arbiter routes and echoes travel down the delay
  // line, and the QP and status are free at the output. The arbiter holds no
  // count of the pipeline stages, so a shorter latency is also a valid
  // environment and reaches full queues in fewer steps.
  flight_t [FLIGHT_LATENCY-1:0] flight_q;
  flight_t flight_in;

  assign flight_in = '{
          valid: arb_blk_issue_valid,
          port: arb_blk_issue.port,
          tag: arb_blk_issue.tag,
          echo: '{
              stream: arb_blk_issue.req.stream,
              frame: arb_blk_issue.req.frame,
              block: arb_blk_issue.req.block
          }
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      flight_q <= {flight_q[FLIGHT_LATENCY-2:0], flight_in};
    end
  end

  // The issue register is read in its own cycle, so the last stage of the
  // delay line is the response cycle, FLIGHT_LATENCY cycles after the issue.
  assign blk_arb_rsp_valid = flight_q[FLIGHT_LATENCY-1].valid;
  assign blk_arb_rsp.port = flight_q[FLIGHT_LATENCY-1].port;
  assign blk_arb_rsp.rsp.qp = blk_qp;
  assign blk_arb_rsp.rsp.status = blk_status;
  assign blk_arb_rsp.rsp.tag = flight_q[FLIGHT_LATENCY-1].tag;
  assign blk_arb_rsp.rsp.stream = flight_q[FLIGHT_LATENCY-1].echo.stream;
  assign blk_arb_rsp.rsp.frame = flight_q[FLIGHT_LATENCY-1].echo.frame;
  assign blk_arb_rsp.rsp.block = flight_q[FLIGHT_LATENCY-1].echo.block;
  assign blk_arb_done_valid = flight_q[FLIGHT_LATENCY-1].valid;
  assign blk_arb_done_stream = flight_q[FLIGHT_LATENCY-1].echo.stream;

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

    // ORDER AND EXACTLY ONCE
    a_answer_has_request :
    assert property (@(posedge clk) !armed_q || !rsp_fire[port] || outstanding != '0);

    a_answer_in_order :
    assert property (@(posedge clk) !armed_q || !watch_answer ||
        (watch_held_q && rsp_echo == watch_echo_q));

    a_answer_tag :
    assert property (@(posedge clk) !armed_q || !watch_answer ||
        (watch_tagged_q && mrc_pipe_rsp[port].tag == watch_tag_q));

    a_take_has_request :
    assert property (@(posedge clk) !armed_q || !watch_take || watch_held_q);

    a_outstanding_bound :
    assert property (@(posedge clk) !armed_q || outstanding <= COUNT_W'(OUTSTANDING_MAX));

    // PROGRESS
    a_issue_wait :
    assert property (@(posedge clk) !armed_q || issue_wait_q <= TIMER_W'(ISSUE_WAIT_MAX));

    a_pending_shown :
    assert property (@(posedge clk) !armed_q || pending == '0 || mrc_pipe_rsp_valid[port]);

    a_pending_bound :
    assert property (@(posedge clk) !armed_q || pending <= COUNT_W'(RSP_FIFO_DEPTH));

    a_response_leaves :
    assert property (@(posedge clk) !armed_q || !watch_arrived_q || !watch_ready_q ||
        watch_timer_q < TIMER_W'(RSP_FIFO_DEPTH));

  end

endmodule
