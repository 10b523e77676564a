// Formal harness of mrc_ledger with the arbiter, block pipeline and stream control as assumptions.
module mrc_ledger_formal
  import mrc_pkg::*;
#(
    parameter int unsigned NUM_PORTS         = 2,
    parameter int unsigned NUM_STREAMS       = 4,
    parameter int unsigned LEDGER_DEPTH      = 4,
    parameter int unsigned WRITEBACK_LATENCY = BLK_LATENCY,  // issue to writeback
    parameter bit          CHECK_ENTRIES     = 1'b1,         // pool and shadow assertions
    parameter bit          CHECK_BALANCE     = 1'b1          // a_inflight_balance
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
    input logic                              fe_valid,
    input logic            [NUM_STREAMS-1:0] fe_mask
);

  localparam int unsigned INDEX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam int unsigned ENTRY_W = $clog2(LEDGER_DEPTH);
  localparam int unsigned HOLD_W = $clog2(ISSUE_INTERVAL);
  localparam int unsigned LINE_DEPTH = WRITEBACK_LATENCY + 1;  // take to writeback
  localparam int unsigned SETTLE_CYCLES = 3;  // writeback to the earliest frame end after its response

  typedef struct packed {
    logic [TAG_REUSE_W-1:0] reuse;
    logic [STREAM_W-1:0] stream;
    logic served;
    logic [GEN_W-1:0] gen;
    logic [FRAME_W-1:0] frame;
    logic [BLOCK_W-1:0] block;
    logic [ALLOC_W-1:0] alloc;
  } record_t;

  typedef struct packed {
    logic valid;
    logic [PORT_W-1:0] port;
    logic [ENTRY_W-1:0] entry;
  } flight_t;

  // RESET AND TIME
  logic reset_done_q = 1'b0;
  logic rst_n;
  logic armed_q;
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
      armed_q     <= 1'b0;
      timestamp_q <= '0;
    end else begin
      armed_q     <= 1'b1;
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

  mrc_ledger #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_STREAMS (NUM_STREAMS),
      .LEDGER_DEPTH(LEDGER_DEPTH)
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
      .arb_ledger_age_valid    ('0),
      .arb_ledger_age_group    ('0),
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
  // every ISSUE_INTERVAL cycles, and the block pipeline writes the entry back
  // WRITEBACK_LATENCY cycles after the issue that follows the take. The pool
  // and counters do not depend on that latency, so a short one reaches
  // retire and reuse in fewer steps.
  logic [HOLD_W-1:0] hold_q;
  flight_t [LINE_DEPTH-1:0] line_q;
  record_t record_table_q[NUM_PORTS][LEDGER_DEPTH];
  record_t take_record;
  record_t issue_record;
  record_t wb_record;
  logic [ENTRY_W-1:0] take_entry;
  flight_t wb_flight;

  assign take_entry = ENTRY_W'(ledger_arb_free_tag[take_port].index);
  assign take_record = '{
          reuse: ledger_arb_free_tag[take_port].reuse,
          stream: take_stream,
          served: take_served,
          gen: take_served ? stream_gen_q[take_index] : take_gen,
          frame: take_served ? stream_frame_q[take_index] : take_frame,
          block: take_block,
          alloc: take_served ? take_alloc : '0
      };

  a_env_take_port :
  assume property (@(posedge clk) !take_valid || (32'(take_port) < NUM_PORTS &&
      ledger_arb_free_valid[take_port] && hold_q == '0));

  a_env_take_served :
  assume property (@(posedge clk) !take_valid || !take_served || (take_known &&
      active_q[take_index] && bound_port_q[take_index] == take_port &&
      !stream_fe[take_index]));

  // No age group begins, so entries never die here. A served take comes from
  // an active stream and so is never stale at the take.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_take
    assign arb_ledger_take[port] = take_valid && take_port == PORT_W'(port);
    assign arb_ledger_take_entry[port] = '{stream: take_stream, group: '0, stale: 1'b0};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
      line_q <= '0;
    end else begin
      hold_q <= take_valid ? HOLD_W'(ISSUE_INTERVAL - 1) : hold_q - HOLD_W'(hold_q != '0);
      line_q <= {
        line_q[LINE_DEPTH-2:0], flight_t'{valid: take_valid, port: take_port, entry: take_entry}
      };
    end
  end

  always_ff @(posedge clk) begin
    if (take_valid) begin
      record_table_q[take_port][take_entry] <= take_record;
    end
  end

  assign issue_record = record_table_q[line_q[0].port][line_q[0].entry];
  assign arb_blk_issue_valid = line_q[0].valid;

  always_comb begin
    arb_blk_issue = '0;
    arb_blk_issue.port = line_q[0].port;
    arb_blk_issue.tag = '{reuse: issue_record.reuse, index: TAG_INDEX_W'(line_q[0].entry)};
    arb_blk_issue.req.stream = issue_record.stream;
    arb_blk_issue.req.frame = issue_record.frame;
    arb_blk_issue.req.block = issue_record.block;
    arb_blk_issue.gen = issue_record.gen;
    arb_blk_issue.gate = issue_record.served ? STATUS_OK : STATUS_INACTIVE;
  end

  assign wb_flight = line_q[LINE_DEPTH-1];
  assign wb_record = record_table_q[wb_flight.port][wb_flight.entry];
  assign blk_ledger_wb_valid = wb_flight.valid;

  always_comb begin
    blk_ledger_wb = '{
        port: wb_flight.port,
        tag: '{reuse: wb_record.reuse, index: TAG_INDEX_W'(wb_flight.entry)},
        stream: wb_record.stream,
        gen: wb_record.gen,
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
  logic [NUM_PORTS-1:0][LEDGER_DEPTH-1:0] shadow_current_q;  // written back since its stream's setup
  logic [NUM_PORTS-1:0][LEDGER_DEPTH-1:0] shadow_expired_q;  // its frame timed out while it was out
  logic [NUM_PORTS-1:0][LEDGER_DEPTH-1:0] slot_timed_out;  // its frame's slot shows the timeout now
  logic [NUM_PORTS-1:0] retire_expected;
  logic [NUM_PORTS-1:0][ENTRY_W-1:0] retire_entry;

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
      logic entry_setup;
      record_t entry_record;

      assign entry_record = record_table_q[port][entry];
      assign entry_take = arb_ledger_take[port] && take_entry == ENTRY_W'(entry);
      assign entry_fill = blk_ledger_wb_valid && wb_flight.port == PORT_W'(port) &&
          wb_flight.entry == ENTRY_W'(entry);
      assign entry_retire = retire_expected[port] && retire_entry[port] == ENTRY_W'(entry);
      assign entry_setup = setup_valid && setup_cfg.stream == entry_record.stream;
      assign slot_timed_out[port][entry] = 32'(entry_record.stream) < NUM_STREAMS &&
          u_ledger.slot_valid[INDEX_W'(entry_record.stream)][entry_record.frame[0]] &&
          u_ledger.slot_frame[INDEX_W'(entry_record.stream)][entry_record.frame[0]] ==
          entry_record.frame &&
          u_ledger.slot_timed_out[INDEX_W'(entry_record.stream)][entry_record.frame[0]];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shadow_live_q[port][entry]    <= 1'b0;
          shadow_filled_q[port][entry]  <= 1'b0;
          shadow_reuse_q[port][entry]   <= '0;
          shadow_current_q[port][entry] <= 1'b0;
          shadow_expired_q[port][entry] <= 1'b0;
        end else if (entry_take) begin
          shadow_live_q[port][entry]    <= 1'b1;
          shadow_filled_q[port][entry]  <= 1'b0;
          shadow_reuse_q[port][entry]   <= ledger_arb_free_tag[port].reuse;
          shadow_current_q[port][entry] <= 1'b0;
          shadow_expired_q[port][entry] <= 1'b0;
        end else begin
          if (entry_retire) begin
            shadow_live_q[port][entry] <= 1'b0;
          end
          if (entry_fill) begin
            shadow_filled_q[port][entry]  <= 1'b1;
            shadow_current_q[port][entry] <= 1'b1;
          end else if (entry_setup) begin
            shadow_current_q[port][entry] <= 1'b0;
          end
          if (slot_timed_out[port][entry] && shadow_filled_q[port][entry]) begin
            shadow_expired_q[port][entry] <= 1'b1;
          end
        end
      end
    end

    // ENTRY PROPERTIES
    logic [LEDGER_DEPTH-1:0] design_live;
    logic [ENTRY_W-1:0] offer_entry;
    logic offer_in_range;
    logic free_any_q1;
    logic free_any_q2;
    logic take_q1;

    assign design_live = u_ledger.g_port[port].u_pool.entry_live_q;
    assign offer_entry = ENTRY_W'(ledger_arb_free_tag[port].index);
    assign offer_in_range = 32'(ledger_arb_free_tag[port].index) < LEDGER_DEPTH;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        free_any_q1 <= 1'b0;
        free_any_q2 <= 1'b0;
        take_q1     <= 1'b0;
      end else begin
        free_any_q1 <= !(&shadow_live_q[port]) && !arb_ledger_take[port];
        free_any_q2 <= free_any_q1 && !arb_ledger_take[port];
        take_q1     <= arb_ledger_take[port];
      end
    end

    if (CHECK_ENTRIES) begin : g_check
      a_offer_free :
      assert property (@(posedge clk) !armed_q || !ledger_arb_free_valid[port] ||
        (offer_in_range && !shadow_live_q[port][offer_entry]));

      a_reuse_advances :
      assert property (@(posedge clk) !armed_q || !ledger_arb_free_valid[port] ||
        ledger_arb_free_tag[port].reuse == shadow_reuse_q[port][offer_entry] + 1'b1);

      a_live_kept :
      assert property (@(posedge clk) !armed_q || design_live == shadow_live_q[port]);

      a_retire_exact :
      assert property (@(posedge clk) !armed_q ||
        u_ledger.g_port[port].u_pool.match_hit_s2 == retire_expected[port]);

      a_offer_progress :
      assert property (@(posedge clk) !armed_q || !free_any_q2 || take_q1 ||
        ledger_arb_free_valid[port]);
    end
  end

  // STREAM BALANCE
  // While a stream keeps the generation of its setup, its in-flight total
  // must be the allocation of its written, unanswered entries outside
  // timed-out frames. The design takes writebacks and counted feedback one
  // cycle after the shadow does, so the shadow flags are delayed to match.
  logic [NUM_PORTS-1:0][LEDGER_DEPTH-1:0] balance_live_q;
  logic [NUM_PORTS-1:0][LEDGER_DEPTH-1:0] balance_filled_q;
  logic [NUM_PORTS-1:0][LEDGER_DEPTH-1:0] balance_current_q;
  logic [NUM_STREAMS-1:0] balance_on_q;
  logic [NUM_STREAMS-1:0] balance_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      balance_live_q    <= '0;
      balance_filled_q  <= '0;
      balance_current_q <= '0;
      balance_on_q      <= '0;
      balance_ready_q   <= '0;
    end else begin
      balance_live_q    <= shadow_live_q;
      balance_filled_q  <= shadow_filled_q;
      balance_current_q <= shadow_current_q;
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        if (stream_setup[stream]) begin
          balance_on_q[stream] <= 1'b1;
        end else if (flush[stream] && active_q[stream]) begin
          balance_on_q[stream] <= 1'b0;
        end
      end
      balance_ready_q <= balance_on_q & ~stream_setup;
    end
  end

  // One stream is checked, picked by a free constant, so the balance shown
  // for it holds for every stream.
  logic [INDEX_W-1:0] watch_stream_q;  // no reset and never written
  logic [FBITS_W-1:0] expected_inflight;
  logic [FBITS_W-1:0] design_inflight;

  always_ff @(posedge clk) begin
    watch_stream_q <= watch_stream_q;
  end

  a_env_watch_stream :
  assume property (@(posedge clk) 32'(watch_stream_q) < NUM_STREAMS);

  always_comb begin
    expected_inflight = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int entry = 0; entry < LEDGER_DEPTH; entry++) begin
        if (balance_live_q[port][entry] && balance_filled_q[port][entry] &&
            balance_current_q[port][entry] && !shadow_expired_q[port][entry] &&
            !slot_timed_out[port][entry] && record_table_q[port][entry].served &&
            record_table_q[port][entry].stream == STREAM_W'(watch_stream_q)) begin
          expected_inflight += FBITS_W'(record_table_q[port][entry].alloc);
        end
      end
    end
  end

  assign design_inflight = u_ledger.stream_alloc_total[watch_stream_q] -
      u_ledger.stream_sample[watch_stream_q].fb_alloc_total;

  if (CHECK_BALANCE) begin : g_check
    a_inflight_balance :
    assert property (@(posedge clk) !armed_q || !balance_ready_q[watch_stream_q] ||
        design_inflight == expected_inflight);
  end

endmodule
