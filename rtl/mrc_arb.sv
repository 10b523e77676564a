// Request arbiter between the pipeline ports and the block QP pipeline.
module mrc_arb
  import mrc_pkg::*;
#(
    parameter int unsigned NUM_PORTS   = DEF_NUM_PORTS,
    parameter int unsigned NUM_STREAMS = DEF_NUM_STREAMS,
    // verilator lint_off VARHIDDEN
    // The age group size takes the package value unless a build overrides it.
    parameter int unsigned AGE_GROUP_LSB = mrc_pkg::AGE_GROUP_LSB
    // verilator lint_on VARHIDDEN
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The ready outputs carry the reset term, and the bound checker flops them.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Pipeline requests and responses
    input  logic     [NUM_PORTS-1:0] pipe_mrc_req_valid,
    output logic     [NUM_PORTS-1:0] mrc_pipe_req_ready,
    input  mrc_req_t [NUM_PORTS-1:0] pipe_mrc_req,
    output logic     [NUM_PORTS-1:0] mrc_pipe_rsp_valid,
    input  logic     [NUM_PORTS-1:0] pipe_mrc_rsp_ready,
    output mrc_rsp_t [NUM_PORTS-1:0] mrc_pipe_rsp,

    // Stream control
    input mrc_stream_state_e [NUM_STREAMS-1:0]              regs_stream_state,
    input logic              [NUM_STREAMS-1:0][  GEN_W-1:0] regs_stream_gen,
    input logic              [NUM_STREAMS-1:0][  GEN_W-1:0] regs_stream_gen_prev,
    input logic              [NUM_STREAMS-1:0][ PORT_W-1:0] regs_stream_port,
    input logic              [NUM_STREAMS-1:0][FRAME_W-1:0] regs_stream_frame,
    input logic                                             regs_fe_valid,
    input logic              [NUM_STREAMS-1:0]              regs_fe_mask,

    // Ledger samples and tags
    output logic        [NUM_PORTS-1:0]               arb_ledger_sample_valid,
    output logic        [NUM_PORTS-1:0][STREAM_W-1:0] arb_ledger_sample_stream,
    input  mrc_sample_t [NUM_PORTS-1:0]               ledger_arb_sample,
    input  logic        [NUM_PORTS-1:0]               ledger_arb_free_valid,
    input  mrc_tag_t    [NUM_PORTS-1:0]               ledger_arb_free_tag,
    output logic        [NUM_PORTS-1:0]               arb_ledger_take,
    output mrc_take_t   [NUM_PORTS-1:0]               arb_ledger_take_entry,
    output logic        [NUM_PORTS-1:0]               arb_ledger_age_valid,
    output logic        [NUM_PORTS-1:0][AGE_GROUP_W-1:0] arb_ledger_age_group,

    // Block pipeline
    output logic                        arb_blk_issue_valid,
    output mrc_issue_t                  arb_blk_issue,
    input  logic                        blk_arb_rsp_valid,
    input  mrc_blk_rsp_t                blk_arb_rsp,
    input  logic                        blk_arb_done_valid,
    input  logic         [STREAM_W-1:0] blk_arb_done_stream,

    // Stream status
    output logic         [NUM_STREAMS-1:0] arb_regs_busy,
    output mrc_err_vec_t                   arb_regs_err
);

  // SIZES
  localparam int unsigned INDEX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam int unsigned HELD_W = $clog2(REQ_FIFO_DEPTH + 1);
  localparam int unsigned QUEUED_W = $clog2(REQ_FIFO_DEPTH + 1);
  localparam int unsigned CREDIT_W = $clog2(RSP_FIFO_DEPTH + 1);
  localparam int unsigned HOLD_W = (ISSUE_INTERVAL > 2) ? $clog2(ISSUE_INTERVAL) : 1;
  localparam int unsigned RSP_QUEUE_DEPTH = RSP_FIFO_DEPTH - 1;  // the output register holds one
  localparam int unsigned NUMBER_W = AGE_GROUP_LSB + AGE_GROUP_W;  // request number, modulo
  localparam bit SPARSE_STREAMS = NUM_STREAMS < (1 << STREAM_W);

  localparam logic [HELD_W-1:0] HELD_FULL = HELD_W'(REQ_FIFO_DEPTH);
  localparam logic [CREDIT_W-1:0] CREDIT_FULL = CREDIT_W'(RSP_FIFO_DEPTH);
  localparam logic [HOLD_W-1:0] HOLD_START = HOLD_W'(ISSUE_INTERVAL - 1);
  localparam logic [PORT_W-1:0] LAST_PORT = PORT_W'(NUM_PORTS - 1);
  localparam logic [NUMBER_W-1:0] GROUP_OFFSET_MASK = NUMBER_W'((1 << AGE_GROUP_LSB) - 1);

  typedef struct packed {
    mrc_req_t req;
    mrc_status_e gate;
    logic [GEN_W-1:0] gen;
    logic [AGE_GROUP_W-1:0] group;
  } arb_entry_t;

  if (NUM_PORTS < 1 || NUM_PORTS > MAX_PORTS) begin : g_ports_check
    $error("mrc_arb: NUM_PORTS must be 1 to %0d", MAX_PORTS);
  end

  if (NUM_STREAMS > MAX_STREAMS || (NUM_STREAMS & (NUM_STREAMS - 1)) != 0) begin : g_streams_check
    $error("mrc_arb: NUM_STREAMS must be a power of two up to %0d", MAX_STREAMS);
  end

  if (RSP_FIFO_DEPTH < 3) begin : g_rsp_depth_check
    $error("mrc_arb: RSP_FIFO_DEPTH must be at least 3");
  end

  // ACCEPTANCE-CYCLE STREAM STATE
  // The generation of the acceptance cycle is regs_stream_gen_prev, a register
  // of the stream control.
  mrc_stream_state_e [NUM_STREAMS-1:0] state_accept_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_accept_q <= {NUM_STREAMS{STREAM_DISABLED}};
    end else begin
      state_accept_q <= regs_stream_state;
    end
  end

  // INPUT REGISTER
  logic [NUM_PORTS-1:0] req_accept;
  logic [NUM_PORTS-1:0] full_q;
  logic [NUM_PORTS-1:0] in_valid_q;
  mrc_req_t [NUM_PORTS-1:0] in_req_q;
  logic [NUM_PORTS-1:0][NUMBER_W-1:0] number_q;  // requests accepted since reset
  logic [NUM_PORTS-1:0][AGE_GROUP_W-1:0] in_group_q;
  logic [NUM_PORTS-1:0] in_group_first_q;  // first request of its age group

  // The reset term of the ready output is left out here because every flop
  // this feeds is held in reset while rst_n is low.
  assign req_accept = pipe_mrc_req_valid & ~full_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= '0;
    end else begin
      in_valid_q <= req_accept;
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (req_accept[port]) begin
        in_req_q[port] <= pipe_mrc_req[port];
      end
    end
  end

  // ACCEPTANCE NUMBER AND AGE GROUP
  // Gated requests are numbered too. The first request of a group ends the
  // life of the entries ENTRY_AGE_GROUPS groups older, which the ledger is
  // told from the input register, one cycle after the acceptance.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      number_q         <= '0;
      in_group_q       <= '0;
      in_group_first_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (req_accept[port]) begin
          number_q[port]         <= number_q[port] + 1'b1;
          in_group_q[port]       <= AGE_GROUP_W'(number_q[port] >> AGE_GROUP_LSB);
          in_group_first_q[port] <= (number_q[port] & GROUP_OFFSET_MASK) == '0;
        end
      end
    end
  end

  assign arb_ledger_age_valid = in_valid_q & in_group_first_q;
  assign arb_ledger_age_group = in_group_q;

  // GATING
  logic [NUM_PORTS-1:0][INDEX_W-1:0] in_index;
  logic [NUM_PORTS-1:0] in_known;
  logic [NUM_PORTS-1:0] in_served;
  mrc_status_e [NUM_PORTS-1:0] in_gate;
  arb_entry_t [NUM_PORTS-1:0] in_entry;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_gate
    logic frame_end;
    logic [FRAME_W-1:0] frame_expected;

    assign in_index[port] = in_req_q[port].stream[INDEX_W-1:0];

    if (SPARSE_STREAMS) begin : g_sparse
      assign in_known[port] = in_req_q[port].stream < STREAM_W'(NUM_STREAMS);
    end else begin : g_dense
      assign in_known[port] = 1'b1;
    end

    assign frame_end = regs_fe_valid && regs_fe_mask[in_index[port]];
    assign frame_expected = regs_stream_frame[in_index[port]] + FRAME_W'(frame_end);

    // The port binding is read in the decision cycle. It only changes when a
    // stream becomes STARTING, which cannot follow an ACTIVE cycle directly.
    always_comb begin
      if (!in_known[port]) begin
        in_gate[port] = STATUS_STREAM;
      end else if (state_accept_q[in_index[port]] != STREAM_ACTIVE) begin
        in_gate[port] = STATUS_INACTIVE;
      end else if (regs_stream_port[in_index[port]] != PORT_W'(port)) begin
        in_gate[port] = STATUS_PORT;
      end else if (in_req_q[port].frame != frame_expected) begin
        in_gate[port] = STATUS_FRAME;
      end else begin
        in_gate[port] = STATUS_OK;
      end
    end

    assign in_served[port] = in_valid_q[port] && (in_gate[port] == STATUS_OK);

    assign in_entry[port].req = in_req_q[port];
    assign in_entry[port].gate = in_gate[port];
    assign in_entry[port].gen = regs_stream_gen_prev[in_index[port]];
    assign in_entry[port].group = in_group_q[port];
  end

  // GATING ERRORS
  logic [NUM_STREAMS-1:0] err_not_active_q;
  logic [NUM_STREAMS-1:0] err_wrong_port_q;
  logic [NUM_STREAMS-1:0] err_bad_frame_q;
  logic [NUM_STREAMS-1:0] err_not_active;
  logic [NUM_STREAMS-1:0] err_wrong_port;
  logic [NUM_STREAMS-1:0] err_bad_frame;

  always_comb begin
    err_not_active = '0;
    err_wrong_port = '0;
    err_bad_frame  = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (in_valid_q[port]) begin
        case (in_gate[port])
          STATUS_INACTIVE: err_not_active[in_index[port]] = 1'b1;
          STATUS_PORT:     err_wrong_port[in_index[port]] = 1'b1;
          STATUS_FRAME:    err_bad_frame[in_index[port]] = 1'b1;
          default:         ;
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_not_active_q <= '0;
      err_wrong_port_q <= '0;
      err_bad_frame_q  <= '0;
    end else begin
      err_not_active_q <= err_not_active;
      err_wrong_port_q <= err_wrong_port;
      err_bad_frame_q  <= err_bad_frame;
    end
  end

  always_comb begin
    arb_regs_err = '0;
    arb_regs_err[ERR_NOT_ACTIVE][NUM_STREAMS-1:0] = err_not_active_q;
    arb_regs_err[ERR_WRONG_PORT][NUM_STREAMS-1:0] = err_wrong_port_q;
    arb_regs_err[ERR_BAD_FRAME][NUM_STREAMS-1:0] = err_bad_frame_q;
  end

  // LEDGER SAMPLE REQUEST
  // Streams beyond the build have no ledger state, so their requests are not
  // sampled and carry a zero sample instead.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_sample_request
    assign arb_ledger_sample_valid[port]  = in_valid_q[port] && in_known[port];
    assign arb_ledger_sample_stream[port] = in_req_q[port].stream;
  end

  // REQUEST QUEUES
  logic [NUM_PORTS-1:0] grant;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0] req_push_ready;  // always high by the held count, read by the checker
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0] head_valid;
  arb_entry_t [NUM_PORTS-1:0] head_entry;
  logic [NUM_PORTS-1:0][HELD_W-1:0] held_q;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_req_queue
    logic [HELD_W-1:0] held_next;

    // held_q counts the input register as well, so the FIFO always has room
    // for it and its own count is not needed.
    /* verilator lint_off PINCONNECTEMPTY */
    mrc_fifo #(
        .WIDTH($bits(arb_entry_t)),
        .DEPTH(REQ_FIFO_DEPTH)
    ) u_req_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(in_valid_q[port]),
        .push_ready(req_push_ready[port]),
        .push_data (in_entry[port]),
        .pop_valid (head_valid[port]),
        .pop_ready (grant[port]),
        .pop_data  (head_entry[port]),
        .count     ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign held_next = held_q[port] + HELD_W'(req_accept[port]) - HELD_W'(grant[port]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[port] <= '0;
        full_q[port] <= 1'b0;
      end else if (req_accept[port] != grant[port]) begin
        held_q[port] <= held_next;
        full_q[port] <= (held_next == HELD_FULL);
      end
    end
  end

  // Ready is qualified with the synchronized reset so that it is low in reset
  // and already high in the first cycle after release, which no flop can do.
  assign mrc_pipe_req_ready = ~full_q & {NUM_PORTS{rst_n}};

  // SAMPLE ARRIVAL
  logic [NUM_PORTS-1:0] sample_arrive;
  logic [NUM_PORTS-1:0] sample_push;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0] sample_push_ready;  // always high, read by the checker
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0] sample_queued;
  logic [NUM_PORTS-1:0] head_sample_valid;
  mrc_sample_t [NUM_PORTS-1:0] sample_arrive_data;
  mrc_sample_t [NUM_PORTS-1:0] sample_queue_data;
  mrc_sample_t [NUM_PORTS-1:0] head_sample;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_sample
    logic [SAMPLE_LATENCY-1:0] wait_q;
    logic [SAMPLE_LATENCY-1:0] asked_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q  <= '0;
        asked_q <= '0;
      end else begin
        wait_q  <= {wait_q[SAMPLE_LATENCY-2:0], in_valid_q[port]};
        asked_q <= {asked_q[SAMPLE_LATENCY-2:0], arb_ledger_sample_valid[port]};
      end
    end

    assign sample_arrive[port] = wait_q[SAMPLE_LATENCY-1];
    assign sample_arrive_data[port] = asked_q[SAMPLE_LATENCY-1] ? ledger_arb_sample[port] : '0;

    // A sample that arrives for an empty sample queue belongs to the head
    // request and is passed straight to the issue register.
    assign head_sample_valid[port] = sample_queued[port] || sample_arrive[port];
    assign head_sample[port] = sample_queued[port] ? sample_queue_data[port] :
        sample_arrive_data[port];
    assign sample_push[port] = sample_arrive[port] && !(grant[port] && !sample_queued[port]);

    /* verilator lint_off PINCONNECTEMPTY */
    mrc_fifo #(
        .WIDTH($bits(mrc_sample_t)),
        .DEPTH(REQ_FIFO_DEPTH)
    ) u_sample_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(sample_push[port]),
        .push_ready(sample_push_ready[port]),
        .push_data (sample_arrive_data[port]),
        .pop_valid (sample_queued[port]),
        .pop_ready (grant[port] && sample_queued[port]),
        .pop_data  (sample_queue_data[port]),
        .count     ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // RESPONSE QUEUES
  logic [NUM_PORTS-1:0] rsp_arrive;
  logic [NUM_PORTS-1:0] rsp_pop;
  logic [NUM_PORTS-1:0] rsp_queue_push;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0] rsp_queue_push_ready;  // always high by the credits, read by the checker
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0] rsp_valid_q;
  mrc_rsp_t [NUM_PORTS-1:0] rsp_q;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_rsp_queue
    logic out_free;
    logic queue_valid;
    logic load_queue;
    logic load_direct;
    mrc_rsp_t queue_data;

    assign rsp_arrive[port] = blk_arb_rsp_valid && (blk_arb_rsp.port == PORT_W'(port));
    assign rsp_pop[port] = rsp_valid_q[port] && pipe_mrc_rsp_ready[port];
    assign out_free = !rsp_valid_q[port] || rsp_pop[port];
    assign load_queue = out_free && queue_valid;
    assign load_direct = out_free && !queue_valid && rsp_arrive[port];
    assign rsp_queue_push[port] = rsp_arrive[port] && !load_direct;

    /* verilator lint_off PINCONNECTEMPTY */
    mrc_fifo #(
        .WIDTH($bits(mrc_rsp_t)),
        .DEPTH(RSP_QUEUE_DEPTH)
    ) u_rsp_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(rsp_queue_push[port]),
        .push_ready(rsp_queue_push_ready[port]),
        .push_data (blk_arb_rsp.rsp),
        .pop_valid (queue_valid),
        .pop_ready (load_queue),
        .pop_data  (queue_data),
        .count     ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rsp_valid_q[port] <= 1'b0;
      end else if (out_free) begin
        rsp_valid_q[port] <= queue_valid || rsp_arrive[port];
      end
    end

    always_ff @(posedge clk) begin
      if (load_queue || load_direct) begin
        rsp_q[port] <= load_queue ? queue_data : blk_arb_rsp.rsp;
      end
    end
  end

  assign mrc_pipe_rsp_valid = rsp_valid_q;
  assign mrc_pipe_rsp = rsp_q;

  // RESPONSE CREDITS
  logic [NUM_PORTS-1:0][CREDIT_W-1:0] credit_q;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_credit
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_q[port] <= CREDIT_FULL;
      end else if (grant[port] != rsp_pop[port]) begin
        credit_q[port] <= grant[port] ? credit_q[port] - 1'b1 : credit_q[port] + 1'b1;
      end
    end
  end

  // STREAM SCOREBOARD
  logic [NUM_STREAMS-1:0] blk_busy_q;  // a request of the stream is in mrc_blk
  logic [NUM_STREAMS-1:0] blk_served_q;  // and it was not gated

  // ISSUE ARBITRATION
  logic [NUM_PORTS-1:0] issuable;
  logic [NUM_PORTS-1:0] candidate;
  logic [NUM_PORTS-1:0] candidate_upper;
  logic [NUM_PORTS-1:0] candidate_pick;
  logic grant_any;
  logic [PORT_W-1:0] grant_port;
  logic [PORT_W-1:0] rr_next_q;
  logic [HOLD_W-1:0] hold_q;
  // verilator lint_off UNUSEDSIGNAL
  arb_entry_t grant_entry;  // its age group goes to the ledger from each port's head
  // verilator lint_on UNUSEDSIGNAL
  logic [INDEX_W-1:0] grant_index;
  logic grant_known;
  logic grant_served;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_issuable
    logic head_known;
    logic [INDEX_W-1:0] head_index;

    assign head_known = head_entry[port].gate != STATUS_STREAM;
    assign head_index = head_entry[port].req.stream[INDEX_W-1:0];

    assign issuable[port] = head_valid[port] && head_sample_valid[port] &&
        (credit_q[port] != '0) && ledger_arb_free_valid[port] &&
        !(head_known && blk_busy_q[head_index]);

    // An entry taken after a flush of its request's stream took effect is
    // stale from the take. The generation compare is exact here, because an
    // ungated request keeps its stream busy and so in FLUSHING until this take,
    // and a gated one is made stale by its writeback anyway.
    assign arb_ledger_take_entry[port].stream = head_entry[port].req.stream;
    assign arb_ledger_take_entry[port].group = head_entry[port].group;
    assign arb_ledger_take_entry[port].stale = head_entry[port].gen != regs_stream_gen[head_index];
  end

  assign candidate = (hold_q == '0) ? issuable : '0;
  assign candidate_upper = candidate & ({NUM_PORTS{1'b1}} << rr_next_q);
  assign candidate_pick = (candidate_upper != '0) ? candidate_upper : candidate;
  assign grant = candidate_pick & (~candidate_pick + 1'b1);
  assign grant_any = candidate != '0;
  assign arb_ledger_take = grant;

  always_comb begin
    grant_port = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (grant[port]) begin
        grant_port = PORT_W'(port);
      end
    end
  end

  assign grant_entry  = head_entry[grant_port];
  assign grant_index  = grant_entry.req.stream[INDEX_W-1:0];
  assign grant_known  = grant_entry.gate != STATUS_STREAM;
  assign grant_served = grant_entry.gate == STATUS_OK;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_next_q <= '0;
    end else if (grant_any) begin
      rr_next_q <= (grant_port == LAST_PORT) ? '0 : grant_port + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
    end else if (grant_any) begin
      hold_q <= HOLD_START;
    end else if (hold_q != '0) begin
      hold_q <= hold_q - 1'b1;
    end
  end

  // ISSUE REGISTER
  logic issue_valid_q;
  mrc_issue_t issue_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
    end else begin
      issue_valid_q <= grant_any;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_any) begin
      issue_q.port   <= grant_port;
      issue_q.tag    <= ledger_arb_free_tag[grant_port];
      issue_q.req    <= grant_entry.req;
      issue_q.gen    <= grant_entry.gen;
      issue_q.gate   <= grant_entry.gate;
      issue_q.sample <= head_sample[grant_port];
    end
  end

  assign arb_blk_issue_valid = issue_valid_q;
  assign arb_blk_issue = issue_q;

  // STREAM OCCUPANCY
  logic done_known;
  logic [INDEX_W-1:0] done_index;
  logic [NUM_STREAMS-1:0][QUEUED_W-1:0] queued_q;  // ungated requests in the request queues
  logic [NUM_STREAMS-1:0] queued_add;

  if (SPARSE_STREAMS) begin : g_done_sparse
    assign done_known = blk_arb_done_stream < STREAM_W'(NUM_STREAMS);
  end else begin : g_done_dense
    assign done_known = 1'b1;
  end

  assign done_index = blk_arb_done_stream[INDEX_W-1:0];

  // Only the bound port can hold an ungated request of a stream, so at most
  // one port adds to a stream in a cycle.
  always_comb begin
    queued_add = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (in_served[port]) begin
        queued_add[in_index[port]] = 1'b1;
      end
    end
  end

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream
    logic issue_hit;
    logic done_hit;
    logic queued_take;

    assign issue_hit = grant_any && grant_known && (grant_index == INDEX_W'(stream));
    assign done_hit = blk_arb_done_valid && done_known && (done_index == INDEX_W'(stream));
    assign queued_take = issue_hit && grant_served;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        blk_busy_q[stream]   <= 1'b0;
        blk_served_q[stream] <= 1'b0;
      end else if (issue_hit) begin
        blk_busy_q[stream]   <= 1'b1;
        blk_served_q[stream] <= grant_served;
      end else if (done_hit) begin
        blk_busy_q[stream]   <= 1'b0;
        blk_served_q[stream] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queued_q[stream] <= '0;
      end else if (queued_add[stream] != queued_take) begin
        queued_q[stream] <= queued_add[stream] ? queued_q[stream] + 1'b1 : queued_q[stream] - 1'b1;
      end
    end

    assign arb_regs_busy[stream] = queued_add[stream] || (queued_q[stream] != '0) ||
        blk_served_q[stream];
  end

endmodule
