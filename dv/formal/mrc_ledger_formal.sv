// Formal harness of mrc_ledger with the arbiter, block pipeline and stream control as assumptions.
module mrc_ledger_formal
  import mrc_pkg::*;
#(
    parameter int unsigned NUM_PORTS         = 2,
    parameter int unsigned NUM_STREAMS       = 4,
    parameter int unsigned LEDGER_DEPTH      = 4,
    parameter int unsigned AGE_GROUP_LSB     = 1,            // groups of two requests
    parameter int unsigned LIFE_GROUPS       = 2,
    parameter int unsigned WAIT_LIMIT        = 2,            // accepted requests not yet taken
    parameter int unsigned FRAME_REQUESTS    = 138240,       // served requests per frame
    parameter bit          CHECK_ENTRIES     = 1'b1,         // pool and shadow assertions
    parameter bit          CHECK_SLOTS       = 1'b0,         // slot counts, age and stale flags
    parameter bit          CHECK_OWED        = 1'b0,         // in-flight total against the slot counts
    parameter bit          ONE_ALLOC         = 1'b0,         // one served take carries an allocation
    parameter bit          CHECK_INVARIANTS  = 1'b1          // invariants for induction
) (
    input logic clk,

    // Feedback, free in every cycle
    input logic    [NUM_PORTS-1:0] ec_mrc_fb_valid,
    input mrc_fb_t [NUM_PORTS-1:0] ec_mrc_fb,

    // Sample requests, frame queries and debug reads, free in every cycle
    input logic [NUM_PORTS-1:0]               arb_ledger_sample_valid,
    input logic [NUM_PORTS-1:0][STREAM_W-1:0] arb_ledger_sample_stream,
    input logic                               fit_ledger_query_valid,
    input logic [ STREAM_W-1:0]               fit_ledger_query_stream,
    input logic [  FRAME_W-1:0]               fit_ledger_query_frame,
    input logic [ STREAM_W-1:0]               regs_ledger_dbg_stream,

    // Choices of the environment
    input logic            [  NUM_PORTS-1:0] accept_valid,
    input logic                              take_valid,
    input logic            [     PORT_W-1:0] take_port,
    input logic            [   STREAM_W-1:0] take_stream,
    input logic                              take_served,
    input logic            [      GEN_W-1:0] take_gen,
    input logic            [    FRAME_W-1:0] take_frame,
    input logic            [    BLOCK_W-1:0] take_block,
    input logic            [    ALLOC_W-1:0] take_alloc,
    input logic                              setup_valid,
    input mrc_ledger_cfg_t                   setup_cfg,
    input logic            [     PORT_W-1:0] setup_port,
    input logic            [NUM_STREAMS-1:0] flush,
    input logic                              wb_valid,
    input logic            [     PORT_W-1:0] wb_port,
    input logic [$clog2(LEDGER_DEPTH)-1:0]   wb_entry,
    input logic                              fe_valid,
    input logic            [NUM_STREAMS-1:0] fe_mask
);

  // SIZES
  // The tasks run two ports, four streams and a pool of two or four entries
  // per port, against 384 entries, age groups of 32 requests, a life of ten
  // groups and 64 streams in the product. The pool's free pick, age compare and death decode are the same
  // logic at every depth, and a property of the watched stream or of one
  // entry names no depth, so a deeper pool only adds entries that behave
  // alike. Ages of two requests (AGE_GROUP_LSB) and a life of two groups let
  // entries die within a few cycles. WAIT_LIMIT keeps a take's group at most
  // one behind the last one begun, as the request FIFO does at full size.
  // Every data width is the package's, since the ledger takes them from
  // there. ONE_ALLOC (see ALLOCATION TOKEN) narrows the allocations instead.
  localparam int unsigned INDEX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam int unsigned ENTRY_W = $clog2(LEDGER_DEPTH);
  localparam int unsigned HOLD_W = $clog2(ISSUE_INTERVAL);
  localparam int unsigned SETTLE_CYCLES = 3;  // writeback to the earliest frame end after its response
  localparam int unsigned NUMBER_W = AGE_GROUP_LSB + AGE_GROUP_W;  // request number, modulo
  localparam int unsigned MEMBER_W = BLOCK_W + 2;

  typedef struct packed {
    logic [TAG_REUSE_W-1:0] reuse;
    logic [STREAM_W-1:0] stream;
    logic served;
    logic [GEN_W-1:0] gen;
    logic [FRAME_W-1:0] frame;
    logic [BLOCK_W-1:0] block;
    logic [ALLOC_W-1:0] alloc;
    logic [AGE_GROUP_W-1:0] group;
    logic stale;
  } record_t;

  typedef struct packed {
    logic valid;
    logic [PORT_W-1:0] port;
    logic [ENTRY_W-1:0] entry;
  } flight_t;

  // RESET AND TIME
  // The first cycle is in reset, every later one out of it. The assertions
  // hold in reset as well, so they are checked from the first cycle.
  logic reset_done_q = 1'b0;
  logic rst_n;
  logic [TIME_W-1:0] timestamp_q;
  logic [CYCLES_W-1:0] fb_timeout_q;  // free constants
  logic [CYCLES_W-1:0] guard_q;

  always_ff @(posedge clk) begin
    reset_done_q <= 1'b1;
    fb_timeout_q <= fb_timeout_q;
    guard_q      <= guard_q;
  end

  assign rst_n = reset_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timestamp_q <= '0;
    end else begin
      timestamp_q <= timestamp_q + 1'b1;
    end
  end

  // DESIGN
  mrc_gcfg_t regs_gcfg;
  logic [NUM_PORTS-1:0] mrc_ec_fb_ready;
  mrc_sample_t [NUM_PORTS-1:0] ledger_arb_sample;
  logic [NUM_PORTS-1:0] ledger_arb_free_valid;
  mrc_tag_t [NUM_PORTS-1:0] ledger_arb_free_tag;
  logic [NUM_PORTS-1:0] arb_ledger_take;
  mrc_take_t [NUM_PORTS-1:0] arb_ledger_take_entry;
  logic arb_blk_issue_valid;
  mrc_issue_t arb_blk_issue;
  logic [FBITS_W-1:0] ledger_blk_alloc_total;
  logic blk_ledger_wb_valid;
  mrc_wb_t blk_ledger_wb;
  logic alloc_ledger_cfg_valid;
  mrc_ledger_cfg_t alloc_ledger_cfg;
  mrc_slot_status_t ledger_fit_slot;
  mrc_ledger_dbg_t ledger_regs_dbg;
  mrc_err_vec_t ledger_regs_err;
  logic [NUM_STREAMS-1:0][GEN_W-1:0] stream_gen_q;
  logic [NUM_STREAMS-1:0][FRAME_W-1:0] stream_frame_q;

  always_comb begin
    regs_gcfg = '0;
    regs_gcfg.fb_timeout = fb_timeout_q;
  end

  logic [NUM_PORTS-1:0] age_valid;
  logic [NUM_PORTS-1:0][AGE_GROUP_W-1:0] age_group;

  mrc_ledger #(
      .NUM_PORTS       (NUM_PORTS),
      .NUM_STREAMS     (NUM_STREAMS),
      .LEDGER_DEPTH    (LEDGER_DEPTH),
      .ENTRY_AGE_GROUPS(LIFE_GROUPS)
  ) u_ledger (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ec_mrc_fb_valid         (ec_mrc_fb_valid),
      .mrc_ec_fb_ready         (mrc_ec_fb_ready),
      .ec_mrc_fb               (ec_mrc_fb),
      .regs_gcfg               (regs_gcfg),
      .regs_timestamp          (timestamp_q),
      .regs_stream_gen         (stream_gen_q),
      .regs_stream_frame       (stream_frame_q),
      .regs_fe_valid           (fe_valid),
      .regs_fe_mask            (fe_mask),
      .arb_ledger_sample_valid (arb_ledger_sample_valid),
      .arb_ledger_sample_stream(arb_ledger_sample_stream),
      .ledger_arb_sample       (ledger_arb_sample),
      .ledger_arb_free_valid   (ledger_arb_free_valid),
      .ledger_arb_free_tag     (ledger_arb_free_tag),
      .arb_ledger_take         (arb_ledger_take),
      .arb_ledger_take_entry   (arb_ledger_take_entry),
      .arb_ledger_age_valid    (age_valid),
      .arb_ledger_age_group    (age_group),
      .arb_blk_issue_valid     (arb_blk_issue_valid),
      .arb_blk_issue           (arb_blk_issue),
      .ledger_blk_alloc_total  (ledger_blk_alloc_total),
      .blk_ledger_wb_valid     (blk_ledger_wb_valid),
      .blk_ledger_wb           (blk_ledger_wb),
      .alloc_ledger_cfg_valid  (alloc_ledger_cfg_valid),
      .alloc_ledger_cfg        (alloc_ledger_cfg),
      .fit_ledger_query_valid  (fit_ledger_query_valid),
      .fit_ledger_query_stream (fit_ledger_query_stream),
      .fit_ledger_query_frame  (fit_ledger_query_frame),
      .ledger_fit_slot         (ledger_fit_slot),
      .regs_ledger_dbg_stream  (regs_ledger_dbg_stream),
      .ledger_regs_dbg         (ledger_regs_dbg),
      .ledger_regs_err         (ledger_regs_err)
  );

  // STREAM CONTROL
  // A stream is set up while idle, serves requests on its bound port while
  // active and leaves with a flush that advances its generation.
  logic [NUM_STREAMS-1:0] active_q;
  logic [NUM_STREAMS-1:0][PORT_W-1:0] bound_port_q;
  logic [NUM_STREAMS-1:0] in_blk_q;
  logic [NUM_STREAMS-1:0][1:0] settle_q;
  logic [NUM_STREAMS-1:0] fe_seen_q;
  logic [NUM_STREAMS-1:0][CYCLES_W-1:0] fe_age_q;
  logic [NUM_STREAMS-1:0][CYCLES_W-1:0] flush_age_q;  // saturating
  logic [NUM_STREAMS-1:0] stream_setup;
  logic [NUM_STREAMS-1:0] stream_fe;
  logic [NUM_STREAMS-1:0] stream_take;
  logic [NUM_STREAMS-1:0] stream_wb;
  logic [INDEX_W-1:0] take_index;
  logic take_known;

  assign take_known = 32'(take_stream) < NUM_STREAMS;
  assign take_index = INDEX_W'(take_stream);
  assign alloc_ledger_cfg_valid = setup_valid;
  assign alloc_ledger_cfg = setup_cfg;

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream_ctl
    assign stream_setup[stream] = setup_valid && setup_cfg.stream == STREAM_W'(stream);
    assign stream_fe[stream] = fe_valid && fe_mask[stream];
    assign stream_take[stream] = take_valid && take_stream == STREAM_W'(stream);
    assign stream_wb[stream] = blk_ledger_wb_valid && blk_ledger_wb.stream == STREAM_W'(stream);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_q[stream]       <= 1'b0;
        stream_gen_q[stream]   <= '0;
        stream_frame_q[stream] <= '0;
        bound_port_q[stream]   <= '0;
        fe_seen_q[stream]      <= 1'b0;
        fe_age_q[stream]       <= '0;
        flush_age_q[stream]    <= '1;
      end else begin
        if (stream_setup[stream]) begin
          active_q[stream]       <= 1'b1;
          stream_frame_q[stream] <= '0;
          bound_port_q[stream]   <= setup_port;
          fe_seen_q[stream]      <= 1'b0;
        end else if (flush[stream] && active_q[stream]) begin
          active_q[stream]     <= 1'b0;
          stream_gen_q[stream] <= stream_gen_q[stream] + 1'b1;
        end
        if (stream_fe[stream]) begin
          stream_frame_q[stream] <= stream_frame_q[stream] + 1'b1;
          fe_seen_q[stream]      <= 1'b1;
          fe_age_q[stream]       <= CYCLES_W'(1);
        end else if (fe_age_q[stream] != '1) begin
          fe_age_q[stream] <= fe_age_q[stream] + 1'b1;
        end
        if (flush[stream] && active_q[stream] && !stream_setup[stream]) begin
          flush_age_q[stream] <= CYCLES_W'(1);
        end else if (flush_age_q[stream] != '1) begin
          flush_age_q[stream] <= flush_age_q[stream] + 1'b1;
        end
      end
    end

    // A stream has one request in the block pipeline at most, and its frame
    // end waits until the response of its last request has left.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_blk_q[stream] <= 1'b0;
        settle_q[stream] <= '0;
      end else begin
        if (stream_take[stream]) begin
          in_blk_q[stream] <= 1'b1;
        end else if (stream_wb[stream]) begin
          in_blk_q[stream] <= 1'b0;
        end
        if (stream_wb[stream]) begin
          settle_q[stream] <= 2'(SETTLE_CYCLES);
        end else if (settle_q[stream] != '0) begin
          settle_q[stream] <= settle_q[stream] - 1'b1;
        end
      end
    end

    // ENVIRONMENT RULES
    // Frame ends at least GUARD_CYCLES apart with FB_TIMEOUT below it, and
    // never with a request of the stream still unanswered.
    a_env_fe :
    assume property (@(posedge clk) !stream_fe[stream] || (active_q[stream] &&
        !in_blk_q[stream] && settle_q[stream] == '0 && !stream_take[stream] &&
        (!fe_seen_q[stream] || fe_age_q[stream] >= guard_q)));

    // The frame end reopens the slot of the frame before the one it closes.
    // That frame must be done (complete or timed out) first, because the full
    // design takes a frame end only after the previous frame's job, and that
    // job waits for the ledger to report its frame closed.
    logic reopen_slot;

    assign reopen_slot = !u_ledger.stream_current[stream];

    a_env_fe_reopen :
    assume property (@(posedge clk) !stream_fe[stream] ||
        !u_ledger.slot_valid[stream][reopen_slot] || u_ledger.slot_done[stream][reopen_slot]);

    a_env_setup :
    assume property (@(posedge clk) !stream_setup[stream] || (!active_q[stream] &&
        !in_blk_q[stream] && !stream_take[stream] && !flush[stream] &&
        flush_age_q[stream] >= guard_q));

    a_env_take :
    assume property (@(posedge clk) !stream_take[stream] || !in_blk_q[stream]);
  end

  // The start work after a flush takes a few cycles even at the smallest
  // guard, which keeps a setup clear of feedback accepted before the flush.
  a_env_guard :
  assume property (@(posedge clk) guard_q > fb_timeout_q && guard_q >= CYCLES_W'(4));

  a_env_setup_port :
  assume property (@(posedge clk) !setup_valid || 32'(setup_port) < NUM_PORTS);

  // One APB write flushes one stream, and the pools take one flush a cycle.
  a_env_one_flush :
  assume property (@(posedge clk) ((flush & active_q) & ((flush & active_q) - 1'b1)) == '0);

  // TAKES AND WRITEBACKS
  // The arbiter takes the offered entry of one port at a time, at most once
  // every ISSUE_INTERVAL cycles, and issues it in the next cycle. The block
  // pipeline writes back any issued entry at least one cycle after its
  // issue, at most one per cycle and in any order. The fixed latency of the
  // real pipeline is one such schedule.
  logic [HOLD_W-1:0] hold_q;
  flight_t issue_q;
  logic [NUM_PORTS-1:0][LEDGER_DEPTH-1:0] pending_q;  // issued or about to be, not written back
  record_t record_table_q[NUM_PORTS][LEDGER_DEPTH];
  record_t take_record;
  record_t issue_record;
  record_t wb_record;
  logic [ENTRY_W-1:0] take_entry;

  // AGE GROUPS
  // Each port numbers the requests it accepts, gated ones included, and
  // starts an age group at every 2^AGE_GROUP_LSB of them. Takes follow the
  // order of acceptance, at most WAIT_LIMIT behind it, as the request FIFO
  // of the arbiter keeps them.
  logic [NUM_PORTS-1:0][NUMBER_W-1:0] accepted_q;
  logic [NUM_PORTS-1:0][NUMBER_W-1:0] taken_q;
  logic [NUM_PORTS-1:0][AGE_GROUP_W-1:0] current_group_q;  // last group begun

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_age
    assign age_valid[port] = accept_valid[port] &&
        (accepted_q[port] & NUMBER_W'((1 << AGE_GROUP_LSB) - 1)) == '0;
    assign age_group[port] = AGE_GROUP_W'(accepted_q[port] >> AGE_GROUP_LSB);

    a_env_accept :
    assume property (@(posedge clk) !accept_valid[port] ||
        32'(NUMBER_W'(accepted_q[port] - taken_q[port])) < WAIT_LIMIT);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        accepted_q[port]      <= '0;
        taken_q[port]         <= '0;
        current_group_q[port] <= '1;
      end else begin
        if (accept_valid[port]) begin
          accepted_q[port] <= accepted_q[port] + 1'b1;
        end
        if (age_valid[port]) begin
          current_group_q[port] <= age_group[port];
        end
        if (take_valid && take_port == PORT_W'(port)) begin
          taken_q[port] <= taken_q[port] + 1'b1;
        end
      end
    end
  end

  // A take is stale when its generation is not the stream's, which the
  // arbiter compares at the take. Served takes carry the stream's own.
  logic [GEN_W-1:0] take_record_gen;

  assign take_entry = ENTRY_W'(ledger_arb_free_tag[take_port].index);
  assign take_record_gen = take_served ? stream_gen_q[take_index] : take_gen;
  assign take_record = '{
          reuse: ledger_arb_free_tag[take_port].reuse,
          stream: take_stream,
          served: take_served,
          gen: take_record_gen,
          frame: take_served ? stream_frame_q[take_index] : take_frame,
          block: take_block,
          alloc: take_served ? take_alloc : '0,
          group: AGE_GROUP_W'(taken_q[take_port] >> AGE_GROUP_LSB),
          stale: take_record_gen != stream_gen_q[take_index]
      };

  a_env_take_port :
  assume property (@(posedge clk) !take_valid || (32'(take_port) < NUM_PORTS &&
      ledger_arb_free_valid[take_port] && hold_q == '0 &&
      taken_q[take_port] != accepted_q[take_port]));

  a_env_take_served :
  assume property (@(posedge clk) !take_valid || !take_served || (take_known &&
      active_q[take_index] && bound_port_q[take_index] == take_port &&
      !stream_fe[take_index]));

  a_env_wb :
  assume property (@(posedge clk) !wb_valid || (32'(wb_port) < NUM_PORTS &&
      pending_q[wb_port][wb_entry] &&
      !(issue_q.valid && issue_q.port == wb_port && issue_q.entry == wb_entry)));

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_take
    assign arb_ledger_take[port] = take_valid && take_port == PORT_W'(port);
    assign arb_ledger_take_entry[port] = '{
        stream: take_stream,
        group: take_record.group,
        stale: take_record.stale
    };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q    <= '0;
      issue_q   <= '0;
      pending_q <= '0;
    end else begin
      hold_q  <= take_valid ? HOLD_W'(ISSUE_INTERVAL - 1) : hold_q - HOLD_W'(hold_q != '0);
      issue_q <= '{valid: take_valid, port: take_port, entry: take_entry};
      if (wb_valid) begin
        pending_q[wb_port][wb_entry] <= 1'b0;
      end
      if (take_valid) begin
        pending_q[take_port][take_entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_valid) begin
      record_table_q[take_port][take_entry] <= take_record;
    end
  end

  assign issue_record = record_table_q[issue_q.port][issue_q.entry];
  assign arb_blk_issue_valid = issue_q.valid;

  always_comb begin
    arb_blk_issue = '0;
    arb_blk_issue.port = issue_q.port;
    arb_blk_issue.tag = '{reuse: issue_record.reuse, index: TAG_INDEX_W'(issue_q.entry)};
    arb_blk_issue.req.stream = issue_record.stream;
    arb_blk_issue.req.frame = issue_record.frame;
    arb_blk_issue.req.block = issue_record.block;
    arb_blk_issue.gen = issue_record.gen;
    arb_blk_issue.gate = issue_record.served ? STATUS_OK : STATUS_INACTIVE;
  end

  assign wb_record = record_table_q[wb_port][wb_entry];
  assign blk_ledger_wb_valid = wb_valid;

  always_comb begin
    blk_ledger_wb = '{
        port: wb_port,
        tag: '{reuse: wb_record.reuse, index: TAG_INDEX_W'(wb_entry)},
        stream: wb_record.stream,
        frame: wb_record.frame,
        block: wb_record.block,
        alloc: wb_record.alloc,
        kill: !wb_record.served
    };
  end

  // SHADOW ENTRIES
  // Every entry is followed from take to retire. A feedback retires an entry
  // two cycles after acceptance when its tag names a live entry, written back
  // before the acceptance cycle, with the same reuse count, and its stream,
  // frame and block are the entry's.
  logic [NUM_PORTS-1:0] fb_valid_q1;
  logic [NUM_PORTS-1:0] fb_valid_q2;
  mrc_fb_t [NUM_PORTS-1:0] fb_q1;
  mrc_fb_t [NUM_PORTS-1:0] fb_q2;
  logic [NUM_PORTS-1:0] fb_written;  // written bit of the acceptance cycle
  logic [NUM_PORTS-1:0] fb_written_q1;
  logic [NUM_PORTS-1:0] fb_written_q2;
  logic [NUM_PORTS-1:0][LEDGER_DEPTH-1:0] shadow_live_q;
  logic [NUM_PORTS-1:0][LEDGER_DEPTH-1:0] shadow_filled_q;
  logic [NUM_PORTS-1:0][LEDGER_DEPTH-1:0][TAG_REUSE_W-1:0] shadow_reuse_q;
  logic [NUM_PORTS-1:0] retire_expected;
  logic [NUM_PORTS-1:0][ENTRY_W-1:0] retire_entry;
  logic [NUM_PORTS-1:0][LEDGER_DEPTH-1:0] shadow_stale_q;
  logic [NUM_PORTS-1:0][LEDGER_DEPTH-1:0][1:0] shadow_fe_count_q;  // frame ends since the take, saturating
  logic [NUM_PORTS-1:0][LEDGER_DEPTH-1:0] shadow_live_next;
  logic [NUM_PORTS-1:0][LEDGER_DEPTH-1:0] shadow_flushed_q;  // stream flushed since the take
  logic [NUM_STREAMS-1:0] flush_q1;  // flush of an active stream one and two cycles ago
  logic [NUM_STREAMS-1:0] flush_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q1 <= '0;
      flush_q2 <= '0;
    end else begin
      flush_q1 <= flush & active_q;
      flush_q2 <= flush_q1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_valid_q1 <= '0;
      fb_valid_q2 <= '0;
    end else begin
      fb_valid_q1 <= ec_mrc_fb_valid;
      fb_valid_q2 <= fb_valid_q1;
    end
  end

  always_ff @(posedge clk) begin
    fb_q1         <= ec_mrc_fb;
    fb_q2         <= fb_q1;
    fb_written_q1 <= fb_written;
    fb_written_q2 <= fb_written_q1;
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_shadow
    record_t retire_record;
    logic retire_in_range;

    assign fb_written[port] = 32'(ec_mrc_fb[port].tag.index) < LEDGER_DEPTH &&
        shadow_filled_q[port][ENTRY_W'(ec_mrc_fb[port].tag.index)];
    assign retire_entry[port] = ENTRY_W'(fb_q2[port].tag.index);
    assign retire_in_range = 32'(fb_q2[port].tag.index) < LEDGER_DEPTH;
    assign retire_record = record_table_q[port][retire_entry[port]];
    assign retire_expected[port] = fb_valid_q2[port] && retire_in_range &&
        shadow_live_q[port][retire_entry[port]] && fb_written_q2[port] &&
        shadow_filled_q[port][retire_entry[port]] &&
        shadow_reuse_q[port][retire_entry[port]] == fb_q2[port].tag.reuse &&
        retire_record.stream == fb_q2[port].stream && retire_record.frame == fb_q2[port].frame &&
        retire_record.block == fb_q2[port].block;

    for (genvar entry = 0; entry < LEDGER_DEPTH; entry++) begin : g_entry
      logic entry_take;
      logic entry_fill;
      logic entry_retire;
      logic entry_die;
      logic entry_flush;
      logic entry_fe;
      record_t entry_record;

      assign entry_record = record_table_q[port][entry];
      assign entry_take = arb_ledger_take[port] && take_entry == ENTRY_W'(entry);
      assign entry_fill = wb_valid && wb_port == PORT_W'(port) && wb_entry == ENTRY_W'(entry);
      assign entry_retire = retire_expected[port] && retire_entry[port] == ENTRY_W'(entry);
      assign entry_die = age_valid[port] &&
          entry_record.group == age_group[port] - AGE_GROUP_W'(LIFE_GROUPS);
      assign entry_flush = 32'(entry_record.stream) < NUM_STREAMS &&
          flush_q2[INDEX_W'(entry_record.stream)];
      assign entry_fe = 32'(entry_record.stream) < NUM_STREAMS &&
          stream_fe[INDEX_W'(entry_record.stream)];
      assign shadow_live_next[port][entry] = entry_take ||
          (shadow_live_q[port][entry] && !entry_retire && !entry_die);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shadow_live_q[port][entry]   <= 1'b0;
          shadow_filled_q[port][entry] <= 1'b0;
          shadow_reuse_q[port][entry]  <= '0;
        end else if (entry_take) begin
          shadow_live_q[port][entry]   <= 1'b1;
          shadow_filled_q[port][entry] <= 1'b0;
          shadow_reuse_q[port][entry]  <= ledger_arb_free_tag[port].reuse;
        end else begin
          if (entry_retire || entry_die) begin
            shadow_live_q[port][entry] <= 1'b0;
          end
          if (entry_fill) begin
            shadow_filled_q[port][entry] <= 1'b1;
          end
        end
      end

      // An entry turns stale when the pools take its stream's flush, two
      // cycles after the flush, or with a gated writeback.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shadow_stale_q[port][entry]    <= 1'b0;
          shadow_flushed_q[port][entry]  <= 1'b0;
          shadow_fe_count_q[port][entry] <= '0;
        end else if (entry_take) begin
          shadow_stale_q[port][entry]    <= take_record.stale;
          shadow_flushed_q[port][entry]  <= take_record.stale;
          shadow_fe_count_q[port][entry] <= '0;
        end else begin
          if (32'(entry_record.stream) < NUM_STREAMS && flush_q1[INDEX_W'(entry_record.stream)]) begin
            shadow_flushed_q[port][entry] <= 1'b1;
          end
          if (entry_flush || (entry_fill && !entry_record.served)) begin
            shadow_stale_q[port][entry] <= 1'b1;
          end
          if (entry_fe && shadow_fe_count_q[port][entry] != 2'd3) begin
            shadow_fe_count_q[port][entry] <= shadow_fe_count_q[port][entry] + 1'b1;
          end
        end
      end
    end

    // ENTRY PROPERTIES
    logic [LEDGER_DEPTH-1:0] design_live;
    logic [LEDGER_DEPTH-1:0] shadow_free;
    logic [ENTRY_W-1:0] offer_entry;
    logic offer_in_range;
    logic free_any_q1;
    logic free_any_q2;
    logic take_q1;

    assign design_live = u_ledger.g_port[port].u_pool.entry_live_q;
    assign shadow_free = ~shadow_live_q[port] & ~pending_q[port];
    assign offer_entry = ENTRY_W'(ledger_arb_free_tag[port].index);
    assign offer_in_range = 32'(ledger_arb_free_tag[port].index) < LEDGER_DEPTH;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        free_any_q1 <= 1'b0;
        free_any_q2 <= 1'b0;
        take_q1     <= 1'b0;
      end else begin
        free_any_q1 <= shadow_free != '0 && !arb_ledger_take[port];
        free_any_q2 <= free_any_q1 && !arb_ledger_take[port];
        take_q1     <= arb_ledger_take[port];
      end
    end

    if (CHECK_ENTRIES) begin : g_check
      a_offer_free :
      assert property (@(posedge clk) !ledger_arb_free_valid[port] ||
        (offer_in_range && shadow_free[offer_entry]));

      a_reuse_advances :
      assert property (@(posedge clk) !ledger_arb_free_valid[port] ||
        ledger_arb_free_tag[port].reuse == shadow_reuse_q[port][offer_entry] + 1'b1);

      a_live_kept :
      assert property (@(posedge clk) design_live == shadow_live_q[port]);

      a_retire_exact :
      assert property (@(posedge clk)
        u_ledger.g_port[port].u_pool.match_hit_s2 == retire_expected[port]);

      a_offer_progress :
      assert property (@(posedge clk) !free_any_q2 || take_q1 ||
        ledger_arb_free_valid[port]);
    end

    // POOL INVARIANTS
    // The pool's flags, feedback stages and RAM rows agree with the shadow.
    // These make the entry properties provable by induction.
    logic [LEDGER_DEPTH-1:0] ram_ok;
    logic [LEDGER_DEPTH-1:0] held_ok;
    logic fb_stages_ok;

    for (genvar entry = 0; entry < LEDGER_DEPTH; entry++) begin : g_ram
      record_t record;

      assign record = record_table_q[port][entry];
      // A live or owed entry keeps the age group, stream and stale flag of
      // its take, the stale flag turned on since as the shadow says.
      assign held_ok[entry] = !(shadow_live_q[port][entry] || pending_q[port][entry]) ||
          (u_ledger.g_port[port].u_pool.entry_age_q[entry] == record.group &&
           u_ledger.g_port[port].u_pool.entry_stream_q[entry] == record.stream &&
           u_ledger.g_port[port].u_pool.entry_stale_q[entry] == shadow_stale_q[port][entry]);
      assign ram_ok[entry] = !shadow_filled_q[port][entry] ||
          u_ledger.g_port[port].u_pool.u_pool_ram.g_row[0].g_column[0].u_macro.row_q[entry] ==
          {record.stream, record.frame, record.block, record.alloc};
    end

    // A feedback in its first stage sees a written entry as written before
    // acceptance unless the writeback came in the acceptance cycle. In its
    // second stage the pool has read the entry's row unless it was written
    // late.
    logic [ENTRY_W-1:0] stage1_entry;
    logic stage1_in_range;
    logic stage1_ok;
    logic stage2_ok;
    record_t stage2_record;

    assign stage1_entry = ENTRY_W'(fb_q1[port].tag.index);
    assign stage1_in_range = 32'(fb_q1[port].tag.index) < LEDGER_DEPTH;
    assign stage1_ok = !fb_valid_q1[port] || !stage1_in_range ||
        (shadow_filled_q[port][stage1_entry] ? fb_written_q1[port] ==
         !(u_ledger.g_port[port].u_pool.wb_valid_q &&
           u_ledger.g_port[port].u_pool.wb_index_q == fb_q1[port].tag.index) :
         (!fb_written_q1[port] || (issue_q.valid && issue_q.port == PORT_W'(port) &&
                                   issue_q.entry == stage1_entry)));

    assign stage2_record = record_table_q[port][retire_entry[port]];
    assign stage2_ok = !fb_valid_q2[port] || (u_ledger.g_port[port].u_pool.fb_in_range_q2 ==
        retire_in_range && (u_ledger.g_port[port].u_pool.written_late_q2 ||
        !(u_ledger.g_port[port].u_pool.wb_valid_q &&
          u_ledger.g_port[port].u_pool.wb_index_q == fb_q2[port].tag.index)) &&
        (!retire_in_range || !shadow_live_q[port][retire_entry[port]] ||
        !shadow_filled_q[port][retire_entry[port]] ||
        (u_ledger.g_port[port].u_pool.written_late_q2 == !fb_written_q2[port] &&
         (!fb_written_q2[port] || u_ledger.g_port[port].u_pool.entry_s2 == {stage2_record.stream,
          stage2_record.frame, stage2_record.block, stage2_record.alloc}))));

    assign fb_stages_ok =
        u_ledger.g_port[port].u_pool.fb_valid_q1 == fb_valid_q1[port] &&
        u_ledger.g_port[port].u_pool.fb_valid_q2 == fb_valid_q2[port] &&
        (!fb_valid_q1[port] || u_ledger.g_port[port].u_pool.fb_q1 == fb_q1[port]) &&
        (!fb_valid_q2[port] || u_ledger.g_port[port].u_pool.fb_q2 == fb_q2[port]) &&
        (!u_ledger.g_port[port].u_pool.wb_valid_q ||
         32'(u_ledger.g_port[port].u_pool.wb_index_q) < LEDGER_DEPTH) && stage1_ok && stage2_ok;

    if (CHECK_ENTRIES && CHECK_INVARIANTS) begin : g_invariant
      a_pool_flags :
      assert property (@(posedge clk)
        (u_ledger.g_port[port].u_pool.entry_owed_q == pending_q[port] &&
         u_ledger.g_port[port].u_pool.entry_reuse_q == shadow_reuse_q[port] && &held_ok));

      a_pool_ram :
      assert property (@(posedge clk) &ram_ok);

      a_pool_pick :
      assert property (@(posedge clk)
        take_q1 == u_ledger.g_port[port].u_pool.take_q &&
        (!free_any_q1 || (!take_q1 && shadow_free != '0 &&
                          u_ledger.g_port[port].u_pool.group_any_q[0])) &&
        (!u_ledger.g_port[port].u_pool.group_any_q[0] ||
         (32'(u_ledger.g_port[port].u_pool.group_offset_q[0]) < LEDGER_DEPTH &&
          (take_q1 || shadow_free[ENTRY_W'(u_ledger.g_port[port].u_pool.group_offset_q[0])]))) &&
        // an entry whose writeback has just landed is neither picked nor offered yet
        (!u_ledger.g_port[port].u_pool.wb_valid_q ||
         (!(u_ledger.g_port[port].u_pool.group_any_q[0] &&
            32'(u_ledger.g_port[port].u_pool.group_offset_q[0]) ==
            32'(u_ledger.g_port[port].u_pool.wb_index_q)) &&
          !(ledger_arb_free_valid[port] &&
            ledger_arb_free_tag[port].index == u_ledger.g_port[port].u_pool.wb_index_q))));

      a_pool_feedback :
      assert property (@(posedge clk) fb_stages_ok);
    end
  end

  // An entry waits for its writeback exactly while it is live and not yet
  // written, which ties the pool's owed flags to the shadow, and
  // the issue register holds one of them. A stream of the build has one
  // such entry exactly while it is marked as in the block pipeline.
  logic pending_ok;
  logic [NUM_STREAMS-1:0][3:0] stream_pending;

  always_comb begin
    pending_ok = !issue_q.valid || (32'(issue_q.port) < NUM_PORTS &&
        pending_q[issue_q.port][issue_q.entry]);
    stream_pending = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int entry = 0; entry < LEDGER_DEPTH; entry++) begin
        if ((pending_q[port][entry] && shadow_filled_q[port][entry]) ||
            (shadow_live_q[port][entry] && !shadow_filled_q[port][entry] &&
             !pending_q[port][entry])) begin
          pending_ok = 1'b0;
        end
        if (pending_q[port][entry] && 32'(record_table_q[port][entry].stream) < NUM_STREAMS) begin
          stream_pending[INDEX_W'(record_table_q[port][entry].stream)] += 4'd1;
        end
      end
    end
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      if (stream_pending[stream] != 4'(in_blk_q[stream])) begin
        pending_ok = 1'b0;
      end
    end
  end

  // The ledger sees a flush in the cycle after the stream's generation
  // advances, and its pools one cycle later.
  logic flush_seen_ok;

  always_comb begin
    flush_seen_ok = (flush_q1 & (flush_q1 - 1'b1)) == '0 && (flush_q2 & (flush_q2 - 1'b1)) == '0 &&
        u_ledger.flush_valid_q[1] == (flush_q2 != '0) &&
        (flush_q2 == '0 || (32'(u_ledger.flush_stream_q[1]) < NUM_STREAMS &&
                            flush_q2[INDEX_W'(u_ledger.flush_stream_q[1])]));
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      if (u_ledger.gen_q[stream] != stream_gen_q[stream] - GEN_W'(flush_q1[stream]) ||
          flush_age_q[stream] == '0 || flush_q1[stream] != (flush_age_q[stream] == CYCLES_W'(1)) ||
          flush_q2[stream] != (flush_age_q[stream] == CYCLES_W'(2)) ||
          (active_q[stream] && flush_age_q[stream] < CYCLES_W'(4))) begin
        flush_seen_ok = 1'b0;
      end
    end
  end

  if (CHECK_ENTRIES && CHECK_INVARIANTS) begin : g_pending_check
    a_pending_entries :
    assert property (@(posedge clk) pending_ok);

    a_flush_seen :
    assert property (@(posedge clk) flush_seen_ok);
  end

  // GENERATIONS
  // A flush takes effect in the cycle its stream's generation advances.
  // Feedback accepted in that cycle or later never counts for an entry taken
  // before it, and an entry of a flushed stream is stale from the cycle after
  // the pools take the flush.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_generation
    logic [ENTRY_W-1:0] fb_entry;
    logic fb_flushed;  // the named entry's stream was flushed by the acceptance cycle
    logic fb_flushed_q1;
    logic fb_flushed_q2;
    logic [ENTRY_W-1:0] entry_q1;
    logic [ENTRY_W-1:0] entry_q2;
    logic [LEDGER_DEPTH-1:0] fresh_flushed;
    logic flushed_ok;

    assign fb_entry = ENTRY_W'(ec_mrc_fb[port].tag.index);
    assign fb_flushed = shadow_flushed_q[port][fb_entry] ||
        (32'(record_table_q[port][fb_entry].stream) < NUM_STREAMS &&
         flush_q1[INDEX_W'(record_table_q[port][fb_entry].stream)]);
    assign entry_q1 = ENTRY_W'(fb_q1[port].tag.index);
    assign entry_q2 = ENTRY_W'(fb_q2[port].tag.index);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fb_flushed_q1 <= 1'b0;
        fb_flushed_q2 <= 1'b0;
      end else begin
        fb_flushed_q1 <= fb_flushed;
        fb_flushed_q2 <= fb_flushed_q1;
      end
    end

    always_comb begin
      flushed_ok = 1'b1;
      for (int entry = 0; entry < LEDGER_DEPTH; entry++) begin
        automatic record_t record = record_table_q[port][entry];
        automatic logic pool_flush = 32'(record.stream) < NUM_STREAMS &&
            flush_q2[INDEX_W'(record.stream)];
        fresh_flushed[entry] = (shadow_live_q[port][entry] || pending_q[port][entry]) &&
            shadow_flushed_q[port][entry] && !pool_flush &&
            !u_ledger.g_port[port].u_pool.entry_stale_q[entry];
        if ((shadow_live_q[port][entry] || pending_q[port][entry]) && shadow_flushed_q[port][entry] &&
            !shadow_stale_q[port][entry] && !pool_flush) begin
          flushed_ok = 1'b0;
        end
      end
      // feedback on its way names a written entry of its take
      if (fb_valid_q1[port] && fb_flushed_q1 && fb_written_q1[port] &&
          32'(fb_q1[port].tag.index) < LEDGER_DEPTH && shadow_live_q[port][entry_q1] &&
          shadow_filled_q[port][entry_q1] && !shadow_stale_q[port][entry_q1] &&
          !(32'(record_table_q[port][entry_q1].stream) < NUM_STREAMS &&
            flush_q2[INDEX_W'(record_table_q[port][entry_q1].stream)])) begin
        flushed_ok = 1'b0;
      end
      if (fb_valid_q2[port] && fb_flushed_q2 && fb_written_q2[port] &&
          32'(fb_q2[port].tag.index) < LEDGER_DEPTH && shadow_live_q[port][entry_q2] &&
          shadow_filled_q[port][entry_q2] && !shadow_stale_q[port][entry_q2]) begin
        flushed_ok = 1'b0;
      end
    end

    if (CHECK_ENTRIES) begin : g_check
      a_flushed_stream_stale :
      assert property (@(posedge clk) fresh_flushed == '0);

      a_counted_generation :
      assert property (@(posedge clk) !u_ledger.count_s2[port] || !fb_flushed_q2);
    end

    if (CHECK_ENTRIES && CHECK_INVARIANTS) begin : g_invariant
      a_flushed_shadow :
      assert property (@(posedge clk) flushed_ok);
    end
  end

  // WATCHED STREAM
  // One stream is checked, picked by a free constant, so the slot counts and
  // the balance shown for it hold for every stream.
  logic [INDEX_W-1:0] watch_stream_q;  // no reset and never written
  logic [FBITS_W-1:0] design_inflight;
  logic [NUM_STREAMS-1:0][1:0] timer_pending;
  logic [NUM_STREAMS-1:0] timer_armed;
  logic [NUM_STREAMS-1:0] setup_q;
  logic watch_current;
  logic watch_closing;
  logic pending_current;
  logic [NUM_PORTS-1:0] pool_wb_valid;
  logic [NUM_PORTS-1:0][ENTRY_W-1:0] pool_wb_entry;

  always_ff @(posedge clk) begin
    watch_stream_q <= watch_stream_q;
  end

  a_env_watch_stream :
  assume property (@(posedge clk) 32'(watch_stream_q) < NUM_STREAMS);

  assign design_inflight = u_ledger.stream_alloc_total[watch_stream_q] -
      u_ledger.stream_sample[watch_stream_q].fb_alloc_total;
  assign watch_current = u_ledger.stream_current[watch_stream_q];
  assign watch_closing = !watch_current;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_pool_wb
    assign pool_wb_valid[port] = u_ledger.g_port[port].u_pool.wb_valid_q;
    assign pool_wb_entry[port] = ENTRY_W'(u_ledger.g_port[port].u_pool.wb_index_q);
  end

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_timer
    assign timer_pending[stream] = u_ledger.g_stream[stream].u_stream.timer_pending_q;
    assign timer_armed[stream] = u_ledger.g_stream[stream].u_stream.timer_armed_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_q <= '0;
    end else begin
      setup_q <= stream_setup;
    end
  end

  // A served request waiting for its writeback belongs to its stream's
  // current frame and bound port, and to its generation while the stream is
  // active.
  always_comb begin
    pending_current = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int entry = 0; entry < LEDGER_DEPTH; entry++) begin
        automatic record_t record = record_table_q[port][entry];
        automatic logic [INDEX_W-1:0] index = INDEX_W'(record.stream);
        if (pending_q[port][entry] && record.served && (32'(record.stream) >= NUM_STREAMS ||
            !in_blk_q[index] || PORT_W'(port) != bound_port_q[index] ||
            record.frame != stream_frame_q[index] ||
            (active_q[index] && record.gen != stream_gen_q[index]))) begin
          pending_current = 1'b0;
        end
      end
    end
  end

  // SLOT COUNTS
  // Every served writeback adds its block and allocation to the slot of its
  // frame, and every counted feedback takes away the allocation of a
  // counted writeback of the same slot. A member is an entry of the watched
  // stream whose writeback the slot holds and whose feedback can still count.
  // A member that dies or retires without counting leaves its block in the
  // slot as lost, until the slot is cleared. So a slot that has not timed
  // out owes exactly its members and its lost blocks, and owes no
  // allocation when it owes no block.
  logic [NUM_PORTS-1:0][LEDGER_DEPTH-1:0] member_q;
  logic [1:0][MEMBER_W-1:0] lost_blocks_q;
  logic [1:0][FBITS_W-1:0] lost_alloc_q;
  logic [1:0][MEMBER_W-1:0] frame_takes_q;  // served takes of the watched stream by slot
  logic setup_seen_q;
  logic [1:0] slot_clear;
  logic [NUM_PORTS-1:0][LEDGER_DEPTH-1:0] member_join;
  logic [NUM_PORTS-1:0][LEDGER_DEPTH-1:0] member_counted;
  logic [NUM_PORTS-1:0][LEDGER_DEPTH-1:0] member_any;
  logic [NUM_PORTS-1:0][LEDGER_DEPTH-1:0] entry_mine;
  logic [NUM_PORTS-1:0][LEDGER_DEPTH-1:0] entry_recent;  // frame is one of the slots' or being replaced
  logic [NUM_PORTS-1:0][LEDGER_DEPTH-1:0] entry_landing;  // served writeback in the ledger's register
  logic [1:0][MEMBER_W-1:0] lost_blocks_next;
  logic [1:0][FBITS_W-1:0] lost_alloc_next;
  logic [1:0][MEMBER_W-1:0] member_blocks;
  logic [1:0][FBITS_W-1:0] member_alloc;
  logic [1:0][MEMBER_W-1:0] on_way_blocks;
  logic [1:0] counted_hit;
  logic watch_fe_apply;
  logic watch_reopen;  // slot a frame end of the watched stream reopens now

  assign watch_fe_apply = u_ledger.fe_apply[watch_stream_q];
  assign watch_reopen = !u_ledger.stream_current[watch_stream_q];
  assign counted_hit = u_ledger.fb_slot_hit_s3[watch_stream_q];

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot_clear
    assign slot_clear[slot] = stream_setup[watch_stream_q] ||
        (watch_fe_apply && watch_reopen == slot[0]);
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_member
    for (genvar entry = 0; entry < LEDGER_DEPTH; entry++) begin : g_entry
      record_t record;

      assign record = record_table_q[port][entry];
      assign entry_mine[port][entry] = record.served && record.stream == STREAM_W'(watch_stream_q);
      assign entry_recent[port][entry] = shadow_fe_count_q[port][entry] < 2'd2 ||
          (shadow_fe_count_q[port][entry] == 2'd2 && watch_fe_apply &&
           watch_reopen == record.frame[0]);
      assign entry_landing[port][entry] = pool_wb_valid[port] &&
          pool_wb_entry[port] == ENTRY_W'(entry) && record.served;
      assign member_join[port][entry] = u_ledger.served_wb_valid_q &&
          u_ledger.served_wb_q.stream == STREAM_W'(watch_stream_q) &&
          u_ledger.served_wb_q.port == PORT_W'(port) && pool_wb_entry[port] == ENTRY_W'(entry);
      assign member_counted[port][entry] = u_ledger.count_s2[port] &&
          u_ledger.match_fb_s2[port].stream == STREAM_W'(watch_stream_q) &&
          u_ledger.g_port[port].u_pool.index_s2 == TAG_INDEX_W'(entry);
      assign member_any[port][entry] = member_q[port][entry] || member_join[port][entry];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          member_q[port][entry] <= 1'b0;
        end else begin
          member_q[port][entry] <= member_any[port][entry] && !slot_clear[record.frame[0]] &&
              !member_counted[port][entry] && shadow_live_next[port][entry];
        end
      end
    end
  end

  always_comb begin
    member_blocks = '0;
    member_alloc  = '0;
    on_way_blocks = '0;
    for (int slot = 0; slot < 2; slot++) begin
      lost_blocks_next[slot] = lost_blocks_q[slot];
      lost_alloc_next[slot]  = lost_alloc_q[slot];
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int entry = 0; entry < LEDGER_DEPTH; entry++) begin
        automatic record_t record = record_table_q[port][entry];
        if (member_q[port][entry]) begin
          member_blocks[record.frame[0]] += MEMBER_W'(1);
          member_alloc[record.frame[0]] += FBITS_W'(record.alloc);
        end
        if (pending_q[port][entry] && entry_mine[port][entry]) begin
          on_way_blocks[record.frame[0]] += MEMBER_W'(1);
        end
        if (member_any[port][entry] && !member_counted[port][entry] &&
            !shadow_live_next[port][entry]) begin
          lost_blocks_next[record.frame[0]] += MEMBER_W'(1);
          lost_alloc_next[record.frame[0]] += FBITS_W'(record.alloc);
        end
      end
    end
    if (u_ledger.served_wb_valid_q && u_ledger.served_wb_q.stream == STREAM_W'(watch_stream_q)) begin
      on_way_blocks[u_ledger.served_wb_q.slot] += MEMBER_W'(1);
    end
  end

  // A frame has at most FRAME_REQUESTS served requests, which keeps a slot's
  // block count from wrapping.
  a_env_frame_requests :
  assume property (@(posedge clk) !(stream_take[watch_stream_q] && take_served) ||
      32'(frame_takes_q[stream_frame_q[watch_stream_q][0]]) < FRAME_REQUESTS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_blocks_q <= '0;
      lost_alloc_q  <= '0;
      frame_takes_q <= '0;
      setup_seen_q  <= 1'b0;
    end else begin
      for (int slot = 0; slot < 2; slot++) begin
        lost_blocks_q[slot] <= slot_clear[slot] ? '0 : lost_blocks_next[slot];
        lost_alloc_q[slot]  <= slot_clear[slot] ? '0 : lost_alloc_next[slot];
      end
      if (stream_setup[watch_stream_q]) begin
        frame_takes_q <= '0;
        setup_seen_q  <= 1'b1;
      end else begin
        if (stream_fe[watch_stream_q]) begin
          frame_takes_q[!stream_frame_q[watch_stream_q][0]] <= '0;
        end
        if (stream_take[watch_stream_q] && take_served) begin
          frame_takes_q[stream_frame_q[watch_stream_q][0]] <=
              frame_takes_q[stream_frame_q[watch_stream_q][0]] + 1'b1;
        end
      end
    end
  end

  // Feedback of a block comes before the second frame end of its stream
  // after the take. The interface specification gives every feedback within
  // 12,288 cycles of its response, and frame ends are further apart than
  // that, so this only leaves out feedback beyond the specified lag. Without
  // it a lost feedback could come back after 2^FRAME_W frame ends and count
  // for the new frame of the same number.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_lag
    logic [ENTRY_W-1:0] entry;
    logic in_range;

    assign entry = ENTRY_W'(ec_mrc_fb[port].tag.index);
    assign in_range = 32'(ec_mrc_fb[port].tag.index) < LEDGER_DEPTH;

    if (CHECK_SLOTS) begin : g_assume
      a_env_feedback_lag :
      assume property (@(posedge clk) !(ec_mrc_fb_valid[port] && in_range &&
          shadow_live_q[port][entry] && shadow_reuse_q[port][entry] == ec_mrc_fb[port].tag.reuse) ||
          shadow_fe_count_q[port][entry] < 2'd2);
    end
  end

  // SLOT INVARIANTS
  logic members_ok;
  logic entries_fresh_ok;
  logic feedback_lag_ok;
  logic slot_totals_ok;
  logic slot_alloc_ok;
  logic watch_slots_ok;
  logic landing_ok;

  always_comb begin
    members_ok = 1'b1;
    entries_fresh_ok = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int entry = 0; entry < LEDGER_DEPTH; entry++) begin
        automatic record_t record = record_table_q[port][entry];
        automatic logic held = shadow_live_q[port][entry] || pending_q[port][entry];
        // a member is a written, live entry of the watched stream in its slot
        if (member_q[port][entry] && (!shadow_live_q[port][entry] ||
            !shadow_filled_q[port][entry] || !entry_mine[port][entry] ||
            entry_landing[port][entry] || !entry_recent[port][entry] ||
            stream_frame_q[watch_stream_q] - record.frame != FRAME_W'(shadow_fe_count_q[port][entry]) ||
            !u_ledger.slot_valid[watch_stream_q][record.frame[0]] ||
            u_ledger.slot_frame[watch_stream_q][record.frame[0]] != record.frame)) begin
          members_ok = 1'b0;
        end
        // and every such entry that can still count is a member
        if (shadow_live_q[port][entry] && shadow_filled_q[port][entry] &&
            !shadow_stale_q[port][entry] && entry_mine[port][entry] &&
            !entry_landing[port][entry] && entry_recent[port][entry] && !member_q[port][entry]) begin
          members_ok = 1'b0;
        end
        // a written gated entry is stale
        if (held && shadow_filled_q[port][entry] && !record.served &&
            !shadow_stale_q[port][entry]) begin
          entries_fresh_ok = 1'b0;
        end
        // an entry of the watched stream that is not stale belongs to the
        // stream's present activation, and its frame is behind the stream's
        // by its count of frame ends
        if (held && entry_mine[port][entry] && !shadow_stale_q[port][entry] &&
            (!setup_seen_q ||
             !(active_q[watch_stream_q] && record.gen == stream_gen_q[watch_stream_q]) &&
              !(flush_age_q[watch_stream_q] != '0 && flush_age_q[watch_stream_q] <= CYCLES_W'(2)) ||
             (shadow_fe_count_q[port][entry] != 2'd3 &&
              stream_frame_q[watch_stream_q] - record.frame !=
              FRAME_W'(shadow_fe_count_q[port][entry])) ||
             (shadow_fe_count_q[port][entry] != '0 && !fe_seen_q[watch_stream_q]))) begin
          entries_fresh_ok = 1'b0;
        end
        if (held && entry_mine[port][entry] && (!setup_seen_q ||
            (pending_q[port][entry] && shadow_fe_count_q[port][entry] != '0))) begin
          entries_fresh_ok = 1'b0;
        end
      end
    end
  end

  // Feedback on its way to the match names an entry that is still recent
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_lag_stage
    logic [ENTRY_W-1:0] entry_q1;
    logic [ENTRY_W-1:0] entry_q2;
    logic named_q1;
    logic named_q2;
    logic stage_ok;

    assign entry_q1 = ENTRY_W'(fb_q1[port].tag.index);
    assign entry_q2 = ENTRY_W'(fb_q2[port].tag.index);
    assign named_q1 = fb_valid_q1[port] && 32'(fb_q1[port].tag.index) < LEDGER_DEPTH &&
        shadow_live_q[port][entry_q1] && shadow_reuse_q[port][entry_q1] == fb_q1[port].tag.reuse &&
        entry_mine[port][entry_q1] && !shadow_stale_q[port][entry_q1];
    assign named_q2 = fb_valid_q2[port] && 32'(fb_q2[port].tag.index) < LEDGER_DEPTH &&
        shadow_live_q[port][entry_q2] && shadow_reuse_q[port][entry_q2] == fb_q2[port].tag.reuse &&
        entry_mine[port][entry_q2] && !shadow_stale_q[port][entry_q2];
    assign stage_ok =
        (!named_q1 || shadow_fe_count_q[port][entry_q1] < 2'd2 ||
         (shadow_fe_count_q[port][entry_q1] == 2'd2 && fe_age_q[watch_stream_q] == CYCLES_W'(1))) &&
        (!named_q2 || shadow_fe_count_q[port][entry_q2] < 2'd2 ||
         (shadow_fe_count_q[port][entry_q2] == 2'd2 && fe_age_q[watch_stream_q] != '0 &&
          fe_age_q[watch_stream_q] <= CYCLES_W'(2)));

    if (CHECK_SLOTS && CHECK_INVARIANTS) begin : g_check
      a_feedback_recent :
      assert property (@(posedge clk) stage_ok);
    end
  end

  // The watched stream's current slot holds its frame, and a frame end in
  // the ledger's register was taken in the cycle before. A served writeback
  // in the ledger's register is the one of the cycle before, of a request of
  // the stream's present frame.
  always_comb begin
    watch_slots_ok = watch_fe_apply == (fe_seen_q[watch_stream_q] &&
        fe_age_q[watch_stream_q] == CYCLES_W'(1)) &&
        (!active_q[watch_stream_q] || setup_seen_q) &&
        (!fe_seen_q[watch_stream_q] || fe_age_q[watch_stream_q] != '0) &&
        (!watch_fe_apply || (!in_blk_q[watch_stream_q] && settle_q[watch_stream_q] == '0)) &&
        (!setup_seen_q ||
         (u_ledger.slot_valid[watch_stream_q][!watch_reopen] &&
          (watch_fe_apply ?
           (!watch_reopen != stream_frame_q[watch_stream_q][0] &&
            u_ledger.slot_frame[watch_stream_q][!watch_reopen] == stream_frame_q[watch_stream_q] - 1'b1) :
           (!watch_reopen == stream_frame_q[watch_stream_q][0] &&
            u_ledger.slot_frame[watch_stream_q][!watch_reopen] == stream_frame_q[watch_stream_q])) &&
          // the other slot holds the frame before, or none before the first frame end
          (watch_fe_apply ?
           (!u_ledger.slot_valid[watch_stream_q][watch_reopen] ||
            u_ledger.slot_frame[watch_stream_q][watch_reopen] == stream_frame_q[watch_stream_q] - 2'd2) :
           (fe_seen_q[watch_stream_q] ?
            (u_ledger.slot_valid[watch_stream_q][watch_reopen] &&
             u_ledger.slot_frame[watch_stream_q][watch_reopen] == stream_frame_q[watch_stream_q] - 1'b1) :
            (!u_ledger.slot_valid[watch_stream_q][watch_reopen] &&
             stream_frame_q[watch_stream_q] == '0)))));
    landing_ok = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (pool_wb_valid[port] && (!shadow_filled_q[port][pool_wb_entry[port]] ||
          (record_table_q[port][pool_wb_entry[port]].served !=
           (u_ledger.served_wb_valid_q && u_ledger.served_wb_q.port == PORT_W'(port))))) begin
        landing_ok = 1'b0;
      end
    end
    if (u_ledger.served_wb_valid_q) begin
      automatic logic [PORT_W-1:0] port = u_ledger.served_wb_q.port;
      automatic record_t record = record_table_q[port][pool_wb_entry[port]];
      if (32'(port) >= NUM_PORTS || !pool_wb_valid[port] || !record.served ||
          record.stream != u_ledger.served_wb_q.stream || record.alloc != u_ledger.served_wb_q.alloc ||
          record.frame[0] != u_ledger.served_wb_q.slot) begin
        landing_ok = 1'b0;
      end
      if (record.stream == STREAM_W'(watch_stream_q) &&
          (settle_q[watch_stream_q] != 2'(SETTLE_CYCLES) ||
           record.frame != stream_frame_q[watch_stream_q] || !setup_seen_q ||
           shadow_fe_count_q[port][pool_wb_entry[port]] != '0 || watch_fe_apply)) begin
        landing_ok = 1'b0;
      end
    end
  end

  // The slot totals against the members, lost blocks and the counted
  // feedback in the ledger's register
  always_comb begin
    slot_totals_ok = counted_hit != 2'b11;
    slot_alloc_ok = 1'b1;
    for (int slot = 0; slot < 2; slot++) begin
      automatic logic [MEMBER_W-1:0] owed_blocks = member_blocks[slot] + lost_blocks_q[slot] +
          MEMBER_W'(counted_hit[slot]);
      if (!u_ledger.slot_timed_out[watch_stream_q][slot] &&
          u_ledger.slot_outstanding[watch_stream_q][slot] != BLOCK_W'(owed_blocks)) begin
        slot_totals_ok = 1'b0;
      end
      if (!u_ledger.slot_timed_out[watch_stream_q][slot] &&
          u_ledger.slot_out_alloc[watch_stream_q][slot] != member_alloc[slot] + lost_alloc_q[slot] +
          (counted_hit[slot] ? FBITS_W'(u_ledger.fb_alloc_s3[watch_stream_q]) : '0)) begin
        slot_alloc_ok = 1'b0;
      end
      if (!(watch_fe_apply && watch_reopen == slot[0]) &&
          32'(member_blocks[slot]) + 32'(lost_blocks_q[slot]) + 32'(counted_hit[slot]) +
          32'(on_way_blocks[slot]) > 32'(frame_takes_q[slot])) begin
        slot_totals_ok = 1'b0;
      end
      if (32'(frame_takes_q[slot]) > FRAME_REQUESTS) begin
        slot_totals_ok = 1'b0;
      end
      if (lost_blocks_q[slot] == '0 && lost_alloc_q[slot] != '0) begin
        slot_alloc_ok = 1'b0;
      end
    end
  end

  // IN-FLIGHT TOTAL AGAINST THE SLOT COUNTS
  // While the watched stream is active, its in-flight total is what its
  // slots that have not timed out owe, and so, by the slot counts, the
  // allocations of its members and lost blocks and of the feedback counted
  // in the ledger's register. This is the balance with entry death.
  logic owed_window;
  logic [FBITS_W-1:0] owed_by_slots;
  logic [FBITS_W-1:0] owed_by_members;
  logic owed_setup_ok;
  logic owed_current_ok;
  logic owed_timer_ok;
  logic owed_expired_ok;
  logic owed_count_ok;
  logic owed_reopen_ok;
  logic owed_flush_ok;

  assign owed_window = active_q[watch_stream_q] && !setup_q[watch_stream_q];

  always_comb begin
    owed_by_slots   = '0;
    owed_by_members = '0;
    for (int slot = 0; slot < 2; slot++) begin
      if (!u_ledger.slot_timed_out[watch_stream_q][slot]) begin
        owed_by_slots += u_ledger.slot_out_alloc[watch_stream_q][slot];
        owed_by_members += member_alloc[slot] + lost_alloc_q[slot] +
            (counted_hit[slot] ? FBITS_W'(u_ledger.fb_alloc_s3[watch_stream_q]) : '0);
      end
    end
  end

  // The ledger's slot state of the watched stream. In the cycle after a
  // setup no frame end, count or served writeback is on its way. The
  // current slot is open. A slot times out only after it expires, and a
  // pending timeout belongs to the expired closing slot. Counted feedback
  // hits one slot that has not timed out and that no frame end or timeout
  // takes now. A frame end reopens only a slot that is done and, unless it
  // timed out, owes nothing, and a slot not yet opened owes nothing. An
  // active stream's last flush has passed the ledger's flush stages.
  always_comb begin
    owed_setup_ok = 1'b1;
    owed_current_ok = 1'b1;
    owed_timer_ok = 1'b1;
    owed_expired_ok = 1'b1;
    owed_count_ok = 1'b1;
    owed_reopen_ok = 1'b1;
    owed_flush_ok = (!active_q[watch_stream_q] || flush_age_q[watch_stream_q] > CYCLES_W'(4));
    for (int stage = 2; stage <= 3; stage++) begin
      if (u_ledger.flush_valid_q[stage] && u_ledger.flush_stream_q[stage] == STREAM_W'(watch_stream_q) &&
          flush_age_q[watch_stream_q] != CYCLES_W'(stage + 1)) begin
        owed_flush_ok = 1'b0;
      end
    end
    if (setup_q[watch_stream_q] && (watch_fe_apply || counted_hit != '0 ||
        u_ledger.fb_alloc_s3[watch_stream_q] != '0 || timer_armed[watch_stream_q] ||
        timer_pending[watch_stream_q] != '0 || u_ledger.stream_alloc_total[watch_stream_q] != '0 ||
        u_ledger.stream_sample[watch_stream_q].fb_alloc_total != '0 ||
        u_ledger.slot_valid[watch_stream_q] != 2'b01 || watch_current ||
        u_ledger.slot_timed_out[watch_stream_q] != '0 ||
        u_ledger.slot_expired[watch_stream_q] != '0 ||
        u_ledger.slot_outstanding[watch_stream_q] != '0 ||
        u_ledger.slot_out_alloc[watch_stream_q] != '0 ||
        (u_ledger.served_wb_valid_q && u_ledger.served_wb_q.stream == STREAM_W'(watch_stream_q)))) begin
      owed_setup_ok = 1'b0;
    end
    if (owed_window && (u_ledger.slot_expired[watch_stream_q][watch_current] ||
        u_ledger.slot_timed_out[watch_stream_q][watch_current] ||
        !u_ledger.slot_valid[watch_stream_q][watch_current])) begin
      owed_current_ok = 1'b0;
    end
    if (owed_window &&
        ((u_ledger.slot_timed_out[watch_stream_q] & ~u_ledger.slot_expired[watch_stream_q]) != '0 ||
         timer_pending[watch_stream_q] == 2'b11 ||
         (timer_armed[watch_stream_q] && (timer_pending[watch_stream_q] != '0 ||
          u_ledger.slot_expired[watch_stream_q][watch_closing] ||
          u_ledger.slot_timed_out[watch_stream_q][watch_closing])) ||
         (timer_pending[watch_stream_q] != '0 &&
          (!u_ledger.slot_expired[watch_stream_q][watch_closing] ||
           u_ledger.slot_timed_out[watch_stream_q][watch_closing])))) begin
      owed_timer_ok = 1'b0;
    end
    if (owed_window && u_ledger.slot_expired[watch_stream_q][watch_closing] &&
        !u_ledger.slot_timed_out[watch_stream_q][watch_closing] &&
        u_ledger.slot_outstanding[watch_stream_q][watch_closing] != '0 &&
        timer_pending[watch_stream_q] == '0) begin
      owed_expired_ok = 1'b0;
    end
    if (owed_window && ((counted_hit == '0 && u_ledger.fb_alloc_s3[watch_stream_q] != '0) ||
        counted_hit == 2'b11 || (counted_hit & u_ledger.slot_timed_out[watch_stream_q]) != '0 ||
        ((watch_fe_apply || timer_pending[watch_stream_q][1]) && counted_hit[watch_closing]))) begin
      owed_count_ok = 1'b0;
    end
    if (owed_window && watch_fe_apply && u_ledger.slot_valid[watch_stream_q][watch_closing] &&
        (!u_ledger.slot_done[watch_stream_q][watch_closing] ||
         (!u_ledger.slot_timed_out[watch_stream_q][watch_closing] &&
          u_ledger.slot_out_alloc[watch_stream_q][watch_closing] != '0))) begin
      owed_reopen_ok = 1'b0;
    end
    for (int slot = 0; slot < 2; slot++) begin
      if (owed_window && !u_ledger.slot_valid[watch_stream_q][slot] &&
          (u_ledger.slot_outstanding[watch_stream_q][slot] != '0 ||
           u_ledger.slot_out_alloc[watch_stream_q][slot] != '0 ||
           u_ledger.slot_timed_out[watch_stream_q][slot])) begin
        owed_reopen_ok = 1'b0;
      end
    end
  end

  if (CHECK_OWED && CHECK_INVARIANTS) begin : g_owed_invariant
    a_owed_setup :
    assert property (@(posedge clk) owed_setup_ok);

    a_owed_current :
    assert property (@(posedge clk) owed_current_ok);

    a_owed_timer :
    assert property (@(posedge clk) owed_timer_ok);

    a_owed_expired :
    assert property (@(posedge clk) owed_expired_ok);

    a_owed_count :
    assert property (@(posedge clk) owed_count_ok);

    a_owed_reopen :
    assert property (@(posedge clk) owed_reopen_ok);

    a_owed_flush :
    assert property (@(posedge clk) owed_flush_ok);
  end

  if (CHECK_OWED && CHECK_INVARIANTS) begin : g_owed_total
    a_owed_slots :
    assert property (@(posedge clk) !owed_window || design_inflight == owed_by_slots);
  end

  if (CHECK_OWED) begin : g_owed_check
    a_inflight_owed :
    assert property (@(posedge clk) !owed_window || design_inflight == owed_by_members);
  end

  // ALLOCATION TOKEN
  // With ONE_ALLOC, at most one served take of a trace carries a nonzero
  // allocation. No control path of the ledger or of this harness reads an
  // allocation: it is only stored, copied, added and subtracted (the count
  // register ORs the allocations of ports that count, and at most one port
  // counts for a stream). Every allocation total is then a sum over the
  // takes of a trace, each with a coefficient fixed by the control, and the
  // allocation properties are equalities of such sums, or say that a sum is
  // zero. A property that holds whenever one take carries an allocation of
  // any value, and when none does from any start of the record table and
  // pool rows, holds for every mix of allocations. The token invariants keep
  // the allocation in one place, which spares the solver the sums. They hold
  // only under ONE_ALLOC, so no task without it may assume them.
  logic alloc_take;
  logic alloc_spent_q;
  logic [PORT_W-1:0] alloc_port_q;
  logic [ENTRY_W-1:0] alloc_entry_q;
  logic [ALLOC_W-1:0] alloc_value_q;
  logic token_ok;

  assign alloc_take = take_valid && take_served && take_alloc != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_spent_q <= 1'b0;
      alloc_port_q  <= '0;
      alloc_entry_q <= '0;
      alloc_value_q <= '0;
    end else if (alloc_take) begin
      alloc_spent_q <= 1'b1;
      alloc_port_q  <= take_port;
      alloc_entry_q <= take_entry;
      alloc_value_q <= take_alloc;
    end
  end

  if (ONE_ALLOC) begin : g_one_alloc
    a_env_one_alloc :
    assume property (@(posedge clk) !alloc_take || !alloc_spent_q);
  end

  always_comb begin
    automatic record_t token_record = record_table_q[alloc_port_q][alloc_entry_q];
    automatic logic token_held = token_record.alloc != '0 && (shadow_live_q[alloc_port_q][alloc_entry_q] ||
        pending_q[alloc_port_q][alloc_entry_q] ||
        (pool_wb_valid[alloc_port_q] && pool_wb_entry[alloc_port_q] == alloc_entry_q));
    token_ok = (alloc_spent_q || alloc_value_q == '0) && 32'(alloc_port_q) < NUM_PORTS;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int entry = 0; entry < LEDGER_DEPTH; entry++) begin
        if ((shadow_live_q[port][entry] || pending_q[port][entry] ||
             (pool_wb_valid[port] && pool_wb_entry[port] == ENTRY_W'(entry))) &&
            record_table_q[port][entry].alloc != '0 &&
            (PORT_W'(port) != alloc_port_q || ENTRY_W'(entry) != alloc_entry_q ||
             record_table_q[port][entry].alloc != alloc_value_q)) begin
          token_ok = 1'b0;
        end
      end
    end
    for (int slot = 0; slot < 2; slot++) begin
      if (lost_alloc_q[slot] != '0 &&
          (lost_alloc_q[slot] != FBITS_W'(alloc_value_q) || token_held)) begin
        token_ok = 1'b0;
      end
    end
    if (lost_alloc_q[0] != '0 && lost_alloc_q[1] != '0) begin
      token_ok = 1'b0;
    end
    if (u_ledger.fb_alloc_s3[watch_stream_q] != '0 &&
        (u_ledger.fb_alloc_s3[watch_stream_q] != alloc_value_q || token_held ||
         lost_alloc_q != '0)) begin
      token_ok = 1'b0;
    end
  end

  // The stream's totals and slots hold the allocation at most once.
  logic token_total_ok;

  always_comb begin
    automatic record_t token_record = record_table_q[alloc_port_q][alloc_entry_q];
    automatic logic token_on_way = token_record.alloc != '0 &&
        (pending_q[alloc_port_q][alloc_entry_q] ||
         (pool_wb_valid[alloc_port_q] && pool_wb_entry[alloc_port_q] == alloc_entry_q));
    automatic logic [FBITS_W-1:0] value = FBITS_W'(alloc_value_q);
    automatic logic [FBITS_W-1:0] total = u_ledger.stream_alloc_total[watch_stream_q];
    automatic logic [FBITS_W-1:0] released = u_ledger.stream_sample[watch_stream_q].fb_alloc_total;
    token_total_ok = (total == '0 || (total == value && !token_on_way)) &&
        (released == '0 || (released == value && total == value));
    for (int slot = 0; slot < 2; slot++) begin
      if (u_ledger.slot_out_alloc[watch_stream_q][slot] != '0 &&
          (u_ledger.slot_out_alloc[watch_stream_q][slot] != value || token_on_way)) begin
        token_total_ok = 1'b0;
      end
    end
    if (u_ledger.slot_out_alloc[watch_stream_q][0] != '0 &&
        u_ledger.slot_out_alloc[watch_stream_q][1] != '0) begin
      token_total_ok = 1'b0;
    end
  end

  if (ONE_ALLOC && CHECK_OWED && CHECK_INVARIANTS) begin : g_alloc_total
    a_alloc_total :
    assert property (@(posedge clk) !owed_window || token_total_ok);
  end

  if (ONE_ALLOC && CHECK_INVARIANTS) begin : g_alloc_token
    a_alloc_token :
    assert property (@(posedge clk) token_ok);
  end

  // AGE
  // The group of every live entry has begun no more than LIFE_GROUPS - 1
  // groups ago.
  logic age_ok;

  always_comb begin
    age_ok = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (32'(NUMBER_W'(accepted_q[port] - taken_q[port])) > WAIT_LIMIT ||
          current_group_q[port] != AGE_GROUP_W'((accepted_q[port] - 1'b1) >> AGE_GROUP_LSB)) begin
        age_ok = 1'b0;
      end
      for (int entry = 0; entry < LEDGER_DEPTH; entry++) begin
        if (shadow_live_q[port][entry] && 32'(AGE_GROUP_W'(current_group_q[port] -
            record_table_q[port][entry].group)) >= LIFE_GROUPS) begin
          age_ok = 1'b0;
        end
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_life
    logic within_life;

    always_comb begin
      within_life = 1'b1;
      for (int entry = 0; entry < LEDGER_DEPTH; entry++) begin
        if (u_ledger.g_port[port].u_pool.entry_live_q[entry] &&
            32'(AGE_GROUP_W'(current_group_q[port] -
                u_ledger.g_port[port].u_pool.entry_age_q[entry])) >= LIFE_GROUPS) begin
          within_life = 1'b0;
        end
      end
    end

    if (CHECK_ENTRIES) begin : g_check
      a_entry_within_life :
      assert property (@(posedge clk) within_life);
    end
  end

  if (CHECK_ENTRIES && CHECK_INVARIANTS) begin : g_age_invariant
    a_age_groups :
    assert property (@(posedge clk) age_ok);
  end

  if (CHECK_SLOTS) begin : g_slot_check
    a_slot_owes_blocks :
    assert property (@(posedge clk) slot_totals_ok);
  end

  if (CHECK_SLOTS) begin : g_slot_alloc
    a_slot_owes_alloc :
    assert property (@(posedge clk) slot_alloc_ok);
  end

  if (CHECK_SLOTS && CHECK_INVARIANTS) begin : g_member_invariant
    a_members :
    assert property (@(posedge clk) members_ok);
  end

  if (CHECK_SLOTS && CHECK_INVARIANTS) begin : g_slot_invariant
    a_entries_fresh :
    assert property (@(posedge clk) entries_fresh_ok);

    a_watch_slots :
    assert property (@(posedge clk) watch_slots_ok);

    a_landing :
    assert property (@(posedge clk) landing_ok);

    a_pending_frame :
    assert property (@(posedge clk) pending_current);
  end

endmodule
