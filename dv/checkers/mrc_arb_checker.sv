// Ordering, occupancy and issue checks bound into mrc_arb.
module mrc_arb_checker
  import mrc_pkg::*;
#(
    parameter int unsigned NUM_PORTS   = DEF_NUM_PORTS,
    parameter int unsigned NUM_STREAMS = DEF_NUM_STREAMS
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic         [  NUM_PORTS-1:0]               pipe_mrc_req_valid,
    input logic         [  NUM_PORTS-1:0]               mrc_pipe_req_ready,
    input mrc_req_t     [  NUM_PORTS-1:0]               pipe_mrc_req,
    input logic         [  NUM_PORTS-1:0]               mrc_pipe_rsp_valid,
    input logic         [  NUM_PORTS-1:0]               pipe_mrc_rsp_ready,
    input mrc_rsp_t     [  NUM_PORTS-1:0]               mrc_pipe_rsp,
    input logic         [  NUM_PORTS-1:0]               arb_ledger_sample_valid,
    input logic         [  NUM_PORTS-1:0][STREAM_W-1:0] arb_ledger_sample_stream,
    input logic         [  NUM_PORTS-1:0]               ledger_arb_free_valid,
    input mrc_tag_t     [  NUM_PORTS-1:0]               ledger_arb_free_tag,
    input logic         [  NUM_PORTS-1:0]               arb_ledger_take,
    input logic                                         arb_blk_issue_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields that the checks name are read.
    input mrc_issue_t                                   arb_blk_issue,
    input logic                                         blk_arb_rsp_valid,
    input mrc_blk_rsp_t                                 blk_arb_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                         blk_arb_done_valid,
    input logic         [   STREAM_W-1:0]               blk_arb_done_stream,
    input logic         [NUM_STREAMS-1:0]               arb_regs_busy,
    input mrc_err_vec_t                                 arb_regs_err,

    // Internals
    input logic [NUM_PORTS-1:0] in_valid_q,
    input logic [NUM_PORTS-1:0] req_push_ready,
    input logic [NUM_PORTS-1:0] sample_push,
    input logic [NUM_PORTS-1:0] sample_push_ready,
    input logic [NUM_PORTS-1:0] sample_arrive,
    input logic [NUM_PORTS-1:0] head_valid,
    input logic [NUM_PORTS-1:0] rsp_queue_push,
    input logic [NUM_PORTS-1:0] rsp_queue_push_ready,
    input logic [NUM_PORTS-1:0] issuable
);

  logic armed;

  mrc_checker_arm u_arm (
      .clk    (clk),
      .rst_n  (rst_n),
      .armed  (armed)
  );

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned RING_DEPTH = 32;
  localparam int unsigned RING_W = $clog2(RING_DEPTH);
  localparam int unsigned OUTSTANDING_MAX = REQ_FIFO_DEPTH + RSP_FIFO_DEPTH;
  localparam int unsigned INDEX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam int unsigned ISSUE_WAIT_MAX = ISSUE_INTERVAL * NUM_PORTS - 1;

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [FRAME_W-1:0]  frame;
    logic [BLOCK_W-1:0]  block;
  } echo_t;

  if (OUTSTANDING_MAX >= RING_DEPTH) begin : g_ring_check
    $error("mrc_arb_checker: ring too small for %0d outstanding requests", OUTSTANDING_MAX);
  end

  // PER-PORT BOOKKEEPING
  logic [NUM_PORTS-1:0] req_fire;
  logic [NUM_PORTS-1:0] rsp_fire;
  logic [NUM_PORTS-1:0][COUNT_W-1:0] accepted_q;
  logic [NUM_PORTS-1:0][COUNT_W-1:0] taken_q;
  logic [NUM_PORTS-1:0][COUNT_W-1:0] answered_q;
  logic [NUM_PORTS-1:0][COUNT_W-1:0] arrived_q;  // responses handed over by mrc_blk
  logic [NUM_PORTS-1:0][COUNT_W-1:0] pending;  // arrived, not yet delivered
  logic [NUM_PORTS-1:0][COUNT_W-1:0] oldest_age;  // cycles since the oldest pending arrived
  logic [NUM_PORTS-1:0][COUNT_W-1:0] ready_run_q;  // cycles of ready high up to the last one
  logic [NUM_PORTS-1:0] rsp_arrive;
  logic [COUNT_W-1:0] cycle_q;
  mrc_tag_t tag_ring_q[NUM_PORTS][RING_DEPTH];
  logic [COUNT_W-1:0] arrival_ring_q[NUM_PORTS][RING_DEPTH];
  logic [NUM_PORTS-1:0][COUNT_W-1:0] waiting;  // accepted, not yet taken for issue
  logic [NUM_PORTS-1:0][COUNT_W-1:0] in_service;  // taken, response not yet delivered
  echo_t ring_q[NUM_PORTS][RING_DEPTH];
  echo_t [NUM_PORTS-1:0] ring_head;
  echo_t [NUM_PORTS-1:0] rsp_echo;

  assign req_fire = pipe_mrc_req_valid & mrc_pipe_req_ready;
  assign rsp_fire = mrc_pipe_rsp_valid & pipe_mrc_rsp_ready;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_arrive
    assign rsp_arrive[port] = blk_arb_rsp_valid && blk_arb_rsp.port == PORT_W'(port);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q  <= '0;
      taken_q     <= '0;
      answered_q  <= '0;
      arrived_q   <= '0;
      ready_run_q <= '0;
      cycle_q     <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      for (int port = 0; port < NUM_PORTS; port++) begin
        accepted_q[port]  <= accepted_q[port] + COUNT_W'(req_fire[port]);
        taken_q[port]     <= taken_q[port] + COUNT_W'(arb_ledger_take[port]);
        answered_q[port]  <= answered_q[port] + COUNT_W'(rsp_fire[port]);
        arrived_q[port]   <= arrived_q[port] + COUNT_W'(rsp_arrive[port]);
        ready_run_q[port] <= pipe_mrc_rsp_ready[port] ? ready_run_q[port] + 1'b1 : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (arb_ledger_take[port]) begin
        tag_ring_q[port][taken_q[port][RING_W-1:0]] <= ledger_arb_free_tag[port];
      end
      if (rsp_arrive[port]) begin
        arrival_ring_q[port][arrived_q[port][RING_W-1:0]] <= cycle_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (req_fire[port]) begin
        ring_q[port][accepted_q[port][RING_W-1:0]] <= '{
            stream: pipe_mrc_req[port].stream,
            frame: pipe_mrc_req[port].frame,
            block: pipe_mrc_req[port].block
        };
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      waiting[port] = accepted_q[port] - taken_q[port];
      in_service[port] = taken_q[port] - answered_q[port];
      pending[port] = arrived_q[port] - answered_q[port];
      oldest_age[port] = cycle_q - arrival_ring_q[port][answered_q[port][RING_W-1:0]];
      ring_head[port] = ring_q[port][answered_q[port][RING_W-1:0]];
      rsp_echo[port] = '{
          stream: mrc_pipe_rsp[port].stream,
          frame: mrc_pipe_rsp[port].frame,
          block: mrc_pipe_rsp[port].block
      };
    end
  end

  // STREAM OCCUPANCY MODEL
  logic [NUM_STREAMS-1:0] in_blk_q;
  logic issue_known;
  logic done_known;
  logic [INDEX_W-1:0] issue_index;
  logic [INDEX_W-1:0] done_index;

  assign issue_known = {1'b0, arb_blk_issue.req.stream} < (STREAM_W + 1)'(NUM_STREAMS);
  assign done_known  = {1'b0, blk_arb_done_stream} < (STREAM_W + 1)'(NUM_STREAMS);
  assign issue_index = arb_blk_issue.req.stream[INDEX_W-1:0];
  assign done_index  = blk_arb_done_stream[INDEX_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_blk_q <= '0;
    end else begin
      if (blk_arb_done_valid && done_known) begin
        in_blk_q[done_index] <= 1'b0;
      end
      if (arb_blk_issue_valid && issue_known) begin
        in_blk_q[issue_index] <= 1'b1;
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port

    // ANSWERED ONCE, IN ORDER
    a_answer_has_request :
    assert property (@(posedge clk) disable iff (!armed)
        rsp_fire[port] |-> accepted_q[port] != answered_q[port])
    else $error("mrc_arb_checker: port %0d answered with no request outstanding", port);

    a_answer_in_order :
    assert property (@(posedge clk) disable iff (!armed)
        rsp_fire[port] |-> rsp_echo[port] == ring_head[port])
    else
      $error(
          "mrc_arb_checker: port %0d answered stream %0d frame %0d block %0d out of order",
          port,
          rsp_echo[port].stream,
          rsp_echo[port].frame,
          rsp_echo[port].block
      );

    a_answer_tag :
    assert property (@(posedge clk) disable iff (!armed)
        rsp_fire[port] |-> mrc_pipe_rsp[port].tag == tag_ring_q[port][answered_q[port][RING_W-1:0]])
    else $error("mrc_arb_checker: port %0d answered with another request's tag", port);

    a_take_has_request :
    assert property (@(posedge clk) disable iff (!armed)
        arb_ledger_take[port] |-> waiting[port] != '0)
    else $error("mrc_arb_checker: port %0d took an entry with no request waiting", port);

    a_outstanding_bound :
    assert property (@(posedge clk) disable iff (!armed)
        accepted_q[port] - answered_q[port] <= OUTSTANDING_MAX)
    else $error("mrc_arb_checker: port %0d holds too many requests", port);

    // PROGRESS
    // A head that stays issuable is granted within one hold and one turn of
    // every other port, and a response handed over by mrc_blk leaves within
    // RSP_FIFO_DEPTH cycles while ready is held high.
    a_issue_wait :
    assert property (@(posedge clk) disable iff (!armed)
        (issuable[port] && !arb_ledger_take[port]) [* ISSUE_WAIT_MAX]
        |=> !issuable[port] || arb_ledger_take[port])
    else
      $error(
          "mrc_arb_checker: port %0d issuable for %0d cycles without a grant",
          port,
          ISSUE_WAIT_MAX + 1
      );

    a_pending_shown :
    assert property (@(posedge clk) disable iff (!armed)
        pending[port] != '0 |-> mrc_pipe_rsp_valid[port])
    else $error("mrc_arb_checker: port %0d holds a response without showing it", port);

    a_pending_bound :
    assert property (@(posedge clk) disable iff (!armed) pending[port] <= RSP_FIFO_DEPTH)
    else $error("mrc_arb_checker: port %0d holds more responses than credits", port);

    a_response_leaves :
    assert property (@(posedge clk) disable iff (!armed)
        pending[port] != '0 && ready_run_q[port] + 1'b1 >= oldest_age[port]
        |-> oldest_age[port] <= RSP_FIFO_DEPTH)
    else
      $error(
          "mrc_arb_checker: port %0d response waited %0d cycles with ready high",
          port,
          oldest_age[port]
      );

    // REQUEST QUEUE
    a_ready_low_in_reset :
    assert property (@(posedge clk) !rst_n |-> !mrc_pipe_req_ready[port])
    else $error("mrc_arb_checker: port %0d ready in reset", port);

    a_waiting_bound :
    assert property (@(posedge clk) disable iff (!armed) waiting[port] <= REQ_FIFO_DEPTH)
    else $error("mrc_arb_checker: port %0d request queue overflow", port);

    a_ready_low_only_full :
    assert property (@(posedge clk) disable iff (!armed)
        !mrc_pipe_req_ready[port] |-> waiting[port] == REQ_FIFO_DEPTH)
    else $error("mrc_arb_checker: port %0d not ready with room in its queue", port);

    a_req_push_room :
    assert property (@(posedge clk) disable iff (!armed) in_valid_q[port] |-> req_push_ready[port])
    else $error("mrc_arb_checker: port %0d request dropped at the queue", port);

    a_sample_push_room :
    assert property (@(posedge clk) disable iff (!armed) sample_push[port] |-> sample_push_ready[port])
    else $error("mrc_arb_checker: port %0d sample dropped at the queue", port);

    a_sample_has_request :
    assert property (@(posedge clk) disable iff (!armed) sample_arrive[port] |-> head_valid[port])
    else $error("mrc_arb_checker: port %0d sample arrived with no request queued", port);

    a_sample_request_stream :
    assert property (@(posedge clk) disable iff (!armed)
        arb_ledger_sample_valid[port] |-> {1'b0, arb_ledger_sample_stream[port]} <
            (STREAM_W + 1)'(NUM_STREAMS))
    else $error("mrc_arb_checker: port %0d sample asked for a missing stream", port);

    a_sample_follows_accept :
    assert property (@(posedge clk) disable iff (!armed)
        arb_ledger_sample_valid[port] |-> in_valid_q[port])
    else $error("mrc_arb_checker: port %0d sample asked without a request", port);

    // CREDITS AND TAGS
    a_credit_bound :
    assert property (@(posedge clk) disable iff (!armed) in_service[port] <= RSP_FIFO_DEPTH)
    else $error("mrc_arb_checker: port %0d issued past its response credits", port);

    a_rsp_push_room :
    assert property (@(posedge clk) disable iff (!armed)
        rsp_queue_push[port] |-> rsp_queue_push_ready[port])
    else $error("mrc_arb_checker: port %0d response dropped at the queue", port);

    a_take_free_entry :
    assert property (@(posedge clk) disable iff (!armed)
        arb_ledger_take[port] |-> ledger_arb_free_valid[port])
    else $error("mrc_arb_checker: port %0d took a ledger entry that was not free", port);

    a_take_issues :
    assert property (@(posedge clk) disable iff (!armed)
        arb_ledger_take[port] |=> arb_blk_issue_valid &&
            arb_blk_issue.port == PORT_W'(port) && arb_blk_issue.tag == $past(
        ledger_arb_free_tag[port]
    ))
    else $error("mrc_arb_checker: port %0d issue does not carry the taken tag", port);

    // RESPONSE HANDSHAKE
    a_rsp_held :
    assert property (@(posedge clk) disable iff (!armed)
        mrc_pipe_rsp_valid[port] && !pipe_mrc_rsp_ready[port] |=>
            mrc_pipe_rsp_valid[port] && $stable(
        mrc_pipe_rsp[port]
    ))
    else $error("mrc_arb_checker: port %0d response dropped or changed while stalled", port);

    c_port_full :
    cover property (@(posedge clk) disable iff (!armed) !mrc_pipe_req_ready[port]);

    c_sample_bypass :
    cover property (@(posedge clk) disable iff (!armed)
        sample_arrive[port] && arb_ledger_take[port]);

    c_rsp_stall :
    cover property (@(posedge clk) disable iff (!armed)
        mrc_pipe_rsp_valid[port] && !pipe_mrc_rsp_ready[port]);
  end

  // ISSUE
  a_take_onehot :
  assert property (@(posedge clk) disable iff (!armed) $onehot0(arb_ledger_take))
  else $error("mrc_arb_checker: more than one port granted");

  a_issue_follows_take :
  assert property (@(posedge clk) disable iff (!armed) arb_blk_issue_valid |-> $past(
      arb_ledger_take != '0
  ))
  else $error("mrc_arb_checker: issue without a grant");

  a_issue_interval :
  assert property (@(posedge clk) disable iff (!armed)
      arb_blk_issue_valid |=> !arb_blk_issue_valid [* ISSUE_INTERVAL - 1])
  else $error("mrc_arb_checker: issues closer than %0d cycles", ISSUE_INTERVAL);

  a_issue_port :
  assert property (@(posedge clk) disable iff (!armed)
      arb_blk_issue_valid |-> {1'b0, arb_blk_issue.port} < (PORT_W + 1)'(NUM_PORTS))
  else $error("mrc_arb_checker: issue names port %0d", arb_blk_issue.port);

  a_issue_gate_stream :
  assert property (@(posedge clk) disable iff (!armed)
      arb_blk_issue_valid |-> issue_known == (arb_blk_issue.gate != STATUS_STREAM))
  else $error("mrc_arb_checker: STREAM status disagrees with the stream index");

  // STREAM SERIALIZATION
  a_stream_serial :
  assert property (@(posedge clk) disable iff (!armed)
      arb_blk_issue_valid && issue_known |-> !in_blk_q[issue_index])
  else $error("mrc_arb_checker: stream %0d issued while in mrc_blk", arb_blk_issue.req.stream);

  a_done_matches_issue :
  assert property (@(posedge clk) disable iff (!armed)
      blk_arb_done_valid && done_known |-> in_blk_q[done_index])
  else $error("mrc_arb_checker: done for stream %0d with nothing in mrc_blk", blk_arb_done_stream);

  // The ledger reads a stream's allocation total at issue without a bypass,
  // and a writeback of cycle d is in the total from d + 2, with the writeback
  // and done of a request valid together.
  a_issue_after_writeback :
  assert property (@(posedge clk) disable iff (!armed)
      arb_blk_issue_valid && issue_known |->
          !($past(blk_arb_done_valid && done_known) && $past(done_index) == issue_index))
  else $error("mrc_arb_checker: stream %0d issued in the cycle after its writeback",
              arb_blk_issue.req.stream);

  // The fixed latency of mrc_blk is what sizes the credits and the stream
  // scoreboard, so a violation is reported here as well.
  logic [BLK_LATENCY-1:0] issue_delay_q;
  logic [BLK_LATENCY-1:0][PORT_W-1:0] port_delay_q;
  logic [BLK_LATENCY-1:0][STREAM_W-1:0] stream_delay_q;
  logic [BLK_LATENCY-1:0] served_delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_delay_q <= '0;
    end else begin
      issue_delay_q <= {issue_delay_q[BLK_LATENCY-2:0], arb_blk_issue_valid};
    end
  end

  always_ff @(posedge clk) begin
    port_delay_q   <= {port_delay_q[BLK_LATENCY-2:0], arb_blk_issue.port};
    stream_delay_q <= {stream_delay_q[BLK_LATENCY-2:0], arb_blk_issue.req.stream};
    served_delay_q <= {served_delay_q[BLK_LATENCY-2:0], arb_blk_issue.gate == STATUS_OK};
  end

  a_blk_rsp_latency :
  assert property (@(posedge clk) disable iff (!armed)
      blk_arb_rsp_valid == issue_delay_q[BLK_LATENCY-1] &&
          (!blk_arb_rsp_valid || blk_arb_rsp.port == port_delay_q[BLK_LATENCY-1]))
  else $error("mrc_arb_checker: mrc_blk response not %0d cycles after its issue", BLK_LATENCY);

  a_blk_done_latency :
  assert property (@(posedge clk) disable iff (!armed)
      blk_arb_done_valid == issue_delay_q[BLK_LATENCY-1] &&
          (!blk_arb_done_valid || blk_arb_done_stream == stream_delay_q[BLK_LATENCY-1]))
  else $error("mrc_arb_checker: mrc_blk done not %0d cycles after its issue", BLK_LATENCY);

  a_blk_rsp_port :
  assert property (@(posedge clk) disable iff (!armed)
      blk_arb_rsp_valid |-> {1'b0, blk_arb_rsp.port} < (PORT_W + 1)'(NUM_PORTS))
  else $error("mrc_arb_checker: mrc_blk response for port %0d", blk_arb_rsp.port);

  // OCCUPANCY BY STAGE
  // Every outstanding request is counted in exactly one place, and a waiting
  // head's round-robin potential never grows. The formal harness proves the
  // same statements.
  logic [NUM_PORTS-1:0][COUNT_W-1:0] issue_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_wait_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        issue_wait_q[port] <= (issuable[port] && !arb_ledger_take[port]) ?
            issue_wait_q[port] + 1'b1 : '0;
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_stage
    logic [COUNT_W-1:0] in_pipe;
    logic [COUNT_W-1:0] req_count;
    logic [COUNT_W-1:0] rsp_count;
    logic [COUNT_W-1:0] rr_distance;
    logic [COUNT_W-1:0] wait_potential;

    always_comb begin
      in_pipe = COUNT_W'(arb_blk_issue_valid && arb_blk_issue.port == PORT_W'(port));
      for (int stage = 0; stage < BLK_LATENCY; stage++) begin
        in_pipe += COUNT_W'(issue_delay_q[stage] && port_delay_q[stage] == PORT_W'(port));
      end
    end

    assign req_count = COUNT_W'(mrc_arb.g_req_queue[port].u_req_fifo.count);
    assign rsp_count = COUNT_W'(mrc_arb.g_rsp_queue[port].u_rsp_fifo.count);
    assign rr_distance = (32'(mrc_arb.rr_next_q) <= port) ? COUNT_W'(port) -
        COUNT_W'(mrc_arb.rr_next_q) : COUNT_W'(port + NUM_PORTS) - COUNT_W'(mrc_arb.rr_next_q);
    assign wait_potential = issue_wait_q[port] + COUNT_W'(mrc_arb.hold_q) +
        COUNT_W'(ISSUE_INTERVAL) * rr_distance;

    a_waiting_count :
    assert property (@(posedge clk) disable iff (!armed)
        waiting[port] == req_count + COUNT_W'(in_valid_q[port]) &&
        COUNT_W'(mrc_arb.held_q[port]) == waiting[port] &&
        mrc_arb.full_q[port] == (waiting[port] == REQ_FIFO_DEPTH))
    else $error("mrc_arb_checker: port %0d held count differs from its queue", port);

    a_service_count :
    assert property (@(posedge clk) disable iff (!armed)
        taken_q[port] - arrived_q[port] == in_pipe &&
        COUNT_W'(mrc_arb.credit_q[port]) + in_service[port] == RSP_FIFO_DEPTH)
    else $error("mrc_arb_checker: port %0d credits differ from its requests in service", port);

    a_pending_count :
    assert property (@(posedge clk) disable iff (!armed)
        pending[port] == rsp_count + COUNT_W'(mrc_pipe_rsp_valid[port]) &&
        (rsp_count == '0 || mrc_pipe_rsp_valid[port]))
    else $error("mrc_arb_checker: port %0d pending responses differ from its queue", port);

    a_issue_potential :
    assert property (@(posedge clk) disable iff (!armed)
        32'(mrc_arb.rr_next_q) < NUM_PORTS && wait_potential < ISSUE_INTERVAL * NUM_PORTS)
    else $error("mrc_arb_checker: port %0d round-robin potential %0d", port, wait_potential);
  end

  // STATUS OUTPUTS
  logic err_foreign;

  always_comb begin
    err_foreign = 1'b0;
    for (int row = 0; row < ERR_COUNT; row++) begin
      for (int stream = 0; stream < MAX_STREAMS; stream++) begin
        if (arb_regs_err[row][stream] && (stream >= NUM_STREAMS ||
            !(row inside {ERR_NOT_ACTIVE, ERR_WRONG_PORT, ERR_BAD_FRAME}))) begin
          err_foreign = 1'b1;
        end
      end
    end
  end

  a_err_rows :
  assert property (@(posedge clk) disable iff (!armed) !err_foreign)
  else $error("mrc_arb_checker: error bit outside the gating errors or the stream range");

  // A served request keeps its stream busy from its issue through the cycle
  // of its done.
  logic busy_missing;

  always_comb begin
    busy_missing = arb_blk_issue_valid && arb_blk_issue.gate == STATUS_OK && !arb_regs_busy[issue_index];
    for (int stage = 0; stage < BLK_LATENCY; stage++) begin
      if (issue_delay_q[stage] && served_delay_q[stage] &&
          !arb_regs_busy[stream_delay_q[stage][INDEX_W-1:0]]) begin
        busy_missing = 1'b1;
      end
    end
  end

  a_busy_in_blk :
  assert property (@(posedge clk) disable iff (!armed) !busy_missing)
  else $error("mrc_arb_checker: a stream served in mrc_blk is not busy");

  c_issue_every_interval :
  cover property (@(posedge clk) disable iff (!armed)
      arb_blk_issue_valid ##ISSUE_INTERVAL arb_blk_issue_valid);

  c_gated_issue :
  cover property (@(posedge clk) disable iff (!armed)
      arb_blk_issue_valid && arb_blk_issue.gate != STATUS_OK);

  c_busy :
  cover property (@(posedge clk) disable iff (!armed) arb_regs_busy != '0);

endmodule

bind mrc_arb mrc_arb_checker #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_STREAMS(NUM_STREAMS)
) u_mrc_arb_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .pipe_mrc_req_valid      (pipe_mrc_req_valid),
    .mrc_pipe_req_ready      (mrc_pipe_req_ready),
    .pipe_mrc_req            (pipe_mrc_req),
    .mrc_pipe_rsp_valid      (mrc_pipe_rsp_valid),
    .pipe_mrc_rsp_ready      (pipe_mrc_rsp_ready),
    .mrc_pipe_rsp            (mrc_pipe_rsp),
    .arb_ledger_sample_valid (arb_ledger_sample_valid),
    .arb_ledger_sample_stream(arb_ledger_sample_stream),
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
    .arb_regs_err            (arb_regs_err),
    .in_valid_q              (in_valid_q),
    .req_push_ready          (req_push_ready),
    .sample_push             (sample_push),
    .sample_push_ready       (sample_push_ready),
    .sample_arrive           (sample_arrive),
    .head_valid              (head_valid),
    .rsp_queue_push          (rsp_queue_push),
    .rsp_queue_push_ready    (rsp_queue_push_ready),
    .issuable                (issuable)
);
