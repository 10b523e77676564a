// Ledger: tag pools, feedback matching, frame slots, buffers and timeouts.
module mrc_ledger
  import mrc_pkg::*;
#(
    parameter int unsigned NUM_PORTS = DEF_NUM_PORTS,
    parameter int unsigned NUM_STREAMS = DEF_NUM_STREAMS,
    // verilator lint_off VARHIDDEN
    // The pool depth and entry life take the package values unless a build
    // overrides them.
    parameter int unsigned LEDGER_DEPTH = mrc_pkg::LEDGER_DEPTH,
    parameter int unsigned ENTRY_AGE_GROUPS = mrc_pkg::ENTRY_AGE_GROUPS
    // verilator lint_on VARHIDDEN
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The feedback ready outputs are the reset itself, and the bound checker
    // samples them.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Feedback
    input  logic    [NUM_PORTS-1:0] ec_mrc_fb_valid,
    output logic    [NUM_PORTS-1:0] mrc_ec_fb_ready,
    input  mrc_fb_t [NUM_PORTS-1:0] ec_mrc_fb,

    // Configuration, time and stream control
    input mrc_gcfg_t                                regs_gcfg,
    input logic      [     TIME_W-1:0]              regs_timestamp,
    input logic      [NUM_STREAMS-1:0][  GEN_W-1:0] regs_stream_gen,
    input logic      [NUM_STREAMS-1:0][FRAME_W-1:0] regs_stream_frame,
    input logic                                     regs_fe_valid,
    input logic      [NUM_STREAMS-1:0]              regs_fe_mask,

    // Samples and entries for the arbiter
    input  logic        [NUM_PORTS-1:0]               arb_ledger_sample_valid,
    input  logic        [NUM_PORTS-1:0][STREAM_W-1:0] arb_ledger_sample_stream,
    output mrc_sample_t [NUM_PORTS-1:0]               ledger_arb_sample,
    output logic        [NUM_PORTS-1:0]               ledger_arb_free_valid,
    output mrc_tag_t    [NUM_PORTS-1:0]               ledger_arb_free_tag,
    input  logic        [NUM_PORTS-1:0]               arb_ledger_take,
    input  mrc_take_t   [NUM_PORTS-1:0]               arb_ledger_take_entry,
    input  logic        [NUM_PORTS-1:0]               arb_ledger_age_valid,
    input  logic        [NUM_PORTS-1:0][AGE_GROUP_W-1:0] arb_ledger_age_group,

    // Block pipeline
    input  logic                     arb_blk_issue_valid,
    input  mrc_issue_t               arb_blk_issue,
    output logic       [FBITS_W-1:0] ledger_blk_alloc_total,
    input  logic                     blk_ledger_wb_valid,
    input  mrc_wb_t                  blk_ledger_wb,

    // Stream setup
    input logic               alloc_ledger_cfg_valid,
    input mrc_ledger_cfg_t    alloc_ledger_cfg,
    input logic               alloc_ledger_update_valid,
    input mrc_ledger_update_t alloc_ledger_update,

    // Frame status for the fit
    input  logic                            fit_ledger_query_valid,
    input  logic             [STREAM_W-1:0] fit_ledger_query_stream,
    input  logic             [ FRAME_W-1:0] fit_ledger_query_frame,
    output mrc_slot_status_t                ledger_fit_slot,

    // Debug window and errors
    input  logic            [STREAM_W-1:0] regs_ledger_dbg_stream,
    output mrc_ledger_dbg_t                ledger_regs_dbg,
    output mrc_err_vec_t                   ledger_regs_err
);

  localparam int unsigned INDEX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam int unsigned DELTA_W = BITS_W + 1;
  localparam int unsigned FLUSH_DELAY = 3;  // flush to the timer, see FLUSH

  if (NUM_STREAMS > MAX_STREAMS || NUM_PORTS > MAX_PORTS) begin : g_size_check
    $error("mrc_ledger: NUM_STREAMS or NUM_PORTS beyond the package limits");
  end

  // FRAME END AND TIMEOUT SETTINGS
  logic fe_valid_q;
  logic [NUM_STREAMS-1:0] fe_mask_q;
  logic [NUM_STREAMS-1:0] fe_apply;
  logic [CYCLES_W-1:0] fb_timeout_q1;
  logic [CYCLES_W-1:0] fb_timeout_q2;  // value of the frame end's acceptance cycle
  logic [CYCLES_W-1:0] fe_deadline;
  logic fe_expire_now;
  logic fe_expire_next;

  // FLUSH
  logic [NUM_STREAMS-1:0][GEN_W-1:0] gen_q;  // generation of the cycle before
  logic [NUM_STREAMS-1:0] flush_now;
  logic flush_valid;
  logic [STREAM_W-1:0] flush_stream;
  logic [FLUSH_DELAY:1] flush_valid_q;
  logic [FLUSH_DELAY:1][STREAM_W-1:0] flush_stream_q;
  logic [NUM_STREAMS-1:0] stream_flush;

  // FEEDBACK PIPELINE
  logic [NUM_PORTS-1:0] match_valid_s2;
  logic [NUM_PORTS-1:0] match_hit_s2;
  mrc_fb_t [NUM_PORTS-1:0] match_fb_s2;
  logic [NUM_PORTS-1:0] match_stale_s2;
  logic [NUM_PORTS-1:0][ALLOC_W-1:0] match_alloc_s2;
  logic [NUM_PORTS-1:0] count_s2;
  logic [NUM_PORTS-1:0] unknown_s2;
  logic [NUM_PORTS-1:0][DELTA_W-1:0] delta_s2;  // bits minus allocation

  // COUNTED FEEDBACK BY STREAM, ZERO WITHOUT A COUNT
  logic [NUM_STREAMS-1:0][1:0] fb_slot_hit_s3;
  logic [NUM_STREAMS-1:0][BITS_W-1:0] fb_bits_s3;
  logic [NUM_STREAMS-1:0][ALLOC_W-1:0] fb_alloc_s3;
  logic [NUM_STREAMS-1:0][DELTA_W-1:0] fb_delta_s3;

  // SERVED WRITEBACK
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [STREAM_W-1:0] stream;
    logic slot;
    logic [ALLOC_W-1:0] alloc;
  } served_wb_t;

  logic served_wb_valid_q;
  served_wb_t served_wb_q;

  // PER-STREAM STATE
  logic [NUM_STREAMS-1:0] stream_setup;
  logic [NUM_STREAMS-1:0] stream_update;
  logic [NUM_STREAMS-1:0] stream_wb;
  mrc_sample_t [NUM_STREAMS-1:0] stream_sample;
  logic [NUM_STREAMS-1:0][FBITS_W-1:0] stream_alloc_total;
  logic [NUM_STREAMS-1:0] stream_current;
  logic [NUM_STREAMS-1:0][PORT_W-1:0] stream_owner;
  logic [NUM_STREAMS-1:0][1:0] slot_valid;
  logic [NUM_STREAMS-1:0][1:0][FRAME_W-1:0] slot_frame;
  logic [NUM_STREAMS-1:0][1:0] slot_expired;
  logic [NUM_STREAMS-1:0][1:0] slot_done;
  logic [NUM_STREAMS-1:0][1:0] slot_timed_out;
  logic [NUM_STREAMS-1:0][1:0][FBITS_W-1:0] slot_committed;
  logic [NUM_STREAMS-1:0][1:0][FBITS_W-1:0] slot_alloc;
  logic [NUM_STREAMS-1:0][1:0][BLOCK_W-1:0] slot_outstanding;
  logic [NUM_STREAMS-1:0][1:0][FBITS_W-1:0] slot_out_alloc;
  logic [NUM_STREAMS-1:0] stream_overflow;
  logic [NUM_STREAMS-1:0] stream_underflow;
  logic [NUM_STREAMS-1:0] stream_timeout;

  // READ PORTS
  logic [NUM_PORTS-1:0] sample_valid_q1;
  logic [NUM_PORTS-1:0] sample_valid_q2;
  logic [NUM_PORTS-1:0][STREAM_W-1:0] sample_stream_q1;
  logic [NUM_PORTS-1:0][STREAM_W-1:0] sample_stream_q2;
  mrc_err_vec_t err_next;

  // Ready is the synchronized reset itself, so feedback is taken from the
  // first cycle after release.
  assign mrc_ec_fb_ready = {NUM_PORTS{rst_n}};

  // FRAME END REGISTER
  // A frame end reaches the slots in the second cycle after acceptance, one
  // cycle ahead of feedback accepted with it, which puts the drain first.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_q    <= 1'b0;
      fb_timeout_q1 <= '0;
      fb_timeout_q2 <= '0;
    end else begin
      fe_valid_q    <= regs_fe_valid;
      fb_timeout_q1 <= regs_gcfg.fb_timeout;
      fb_timeout_q2 <= fb_timeout_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (regs_fe_valid) begin
      fe_mask_q <= regs_fe_mask;
    end
  end

  assign fe_apply = fe_valid_q ? fe_mask_q : '0;
  assign fe_deadline = regs_timestamp[CYCLES_W-1:0] + fb_timeout_q2 - CYCLES_W'(1);
  assign fe_expire_now = fb_timeout_q2 == '0;
  assign fe_expire_next = fb_timeout_q2 == CYCLES_W'(1);

  // FLUSH
  // A flush takes effect in the cycle its stream's generation advances, and
  // one APB write flushes one stream, so at most one stream flushes in a
  // cycle. The pools take it one cycle later, so the stale flags show it from
  // the match stage of feedback accepted in the flush's own cycle. The frame
  // timers take it FLUSH_DELAY cycles later, in the cycle where a timeout of
  // the flush's own cycle fires, so the flush wins over that timeout and over
  // no earlier one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_q <= '0;
    end else begin
      gen_q <= regs_stream_gen;
    end
  end

  always_comb begin
    flush_stream = '0;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      flush_now[stream] = gen_q[stream] != regs_stream_gen[stream];
      if (flush_now[stream]) begin
        flush_stream |= STREAM_W'(stream);
      end
    end
  end

  assign flush_valid = flush_now != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_valid_q  <= '0;
      flush_stream_q <= '0;
    end else begin
      flush_valid_q  <= {flush_valid_q[FLUSH_DELAY-1:1], flush_valid};
      flush_stream_q <= {flush_stream_q[FLUSH_DELAY-1:1], flush_stream};
    end
  end

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_flush
    assign stream_flush[stream] = flush_valid_q[FLUSH_DELAY] &&
        flush_stream_q[FLUSH_DELAY] == STREAM_W'(stream);
  end

  // POOLS AND FEEDBACK MATCH
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port

    logic [STREAM_W-1:0] stream_s2;
    logic [INDEX_W-1:0] index_s2;
    logic in_range_s2;
    logic slot_select_s2;
    logic slot_holds_s2;
    logic slot_expired_s2;
    logic owner_s2;

    mrc_ledger_pool #(
        .DEPTH      (LEDGER_DEPTH),
        .LIFE_GROUPS(ENTRY_AGE_GROUPS)
    ) u_pool (
        .clk           (clk),
        .rst_n         (rst_n),
        .free_valid    (ledger_arb_free_valid[port]),
        .free_tag      (ledger_arb_free_tag[port]),
        .take          (arb_ledger_take[port]),
        .take_entry    (arb_ledger_take_entry[port]),
        .age_valid     (arb_ledger_age_valid[port]),
        .age_group     (arb_ledger_age_group[port]),
        .flush_valid   (flush_valid_q[1]),
        .flush_stream  (flush_stream_q[1]),
        .wb_valid      (blk_ledger_wb_valid && blk_ledger_wb.port == PORT_W'(port)),
        .wb            (blk_ledger_wb),
        .fb_valid      (ec_mrc_fb_valid[port]),
        .fb            (ec_mrc_fb[port]),
        .match_valid_s2(match_valid_s2[port]),
        .match_hit_s2  (match_hit_s2[port]),
        .match_fb_s2   (match_fb_s2[port]),
        .match_stale_s2(match_stale_s2[port]),
        .match_alloc_s2(match_alloc_s2[port])
    );

    // Slot state here already holds every frame end before the acceptance
    // cycle. A frame end of the acceptance cycle itself is in fe_apply now and
    // is folded in: it reopens the other slot and, with a zero timeout,
    // expires the slot it closes.
    assign stream_s2 = match_fb_s2[port].stream;
    assign index_s2 = INDEX_W'(stream_s2);
    assign in_range_s2 = 32'(stream_s2) < NUM_STREAMS;
    assign slot_select_s2 = match_fb_s2[port].frame[0];
    assign slot_holds_s2 = slot_valid[index_s2][slot_select_s2] &&
        slot_frame[index_s2][slot_select_s2] == match_fb_s2[port].frame &&
        !(fe_apply[index_s2] && stream_current[index_s2] != slot_select_s2);
    assign slot_expired_s2 = slot_expired[index_s2][slot_select_s2] ||
        (fe_apply[index_s2] && stream_current[index_s2] == slot_select_s2 && fe_expire_now);

    // Only the port of the stream's served writebacks counts, so a stream
    // never takes two feedbacks in one cycle.
    assign owner_s2 = stream_owner[index_s2] == PORT_W'(port);

    assign count_s2[port] = match_hit_s2[port] && in_range_s2 && !match_stale_s2[port] &&
        slot_holds_s2 && !slot_expired_s2 && owner_s2;
    assign unknown_s2[port] = match_valid_s2[port] && !match_hit_s2[port] && in_range_s2;

    // The difference for the correction is taken here, which leaves the
    // per-stream update with a two-operand sum.
    assign delta_s2[port] = DELTA_W'(match_fb_s2[port].bits) - DELTA_W'(match_alloc_s2[port]);

  end

  // COUNT REGISTER
  // Each stream registers its own copy of the counted feedback, zero when
  // nothing counts. The count then reaches the stream adders as plain flop
  // outputs, instead of as a select fanned out to every bit of every sum.
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_count

    logic [1:0] slot_hit;
    logic [BITS_W-1:0] bits;
    logic [ALLOC_W-1:0] alloc;
    logic [DELTA_W-1:0] delta;

    // The owner rule leaves at most one port counting for a stream.
    always_comb begin
      slot_hit = '0;
      bits     = '0;
      alloc    = '0;
      delta    = '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (count_s2[port] && match_fb_s2[port].stream == STREAM_W'(stream)) begin
          slot_hit[match_fb_s2[port].frame[0]] = 1'b1;
          bits |= match_fb_s2[port].bits;
          alloc |= match_alloc_s2[port];
          delta |= delta_s2[port];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fb_slot_hit_s3[stream] <= '0;
        fb_bits_s3[stream]     <= '0;
        fb_alloc_s3[stream]    <= '0;
        fb_delta_s3[stream]    <= '0;
      end else begin
        fb_slot_hit_s3[stream] <= slot_hit;
        fb_bits_s3[stream]     <= bits;
        fb_alloc_s3[stream]    <= alloc;
        fb_delta_s3[stream]    <= delta;
      end
    end

  end

  // SERVED WRITEBACK REGISTER
  // The counters take a served writeback one cycle late to keep the block
  // pipeline's output off the per-stream adders. The issue path below adds
  // the registered writeback back in, so the total at issue still covers
  // every writeback up to the issue cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      served_wb_valid_q <= 1'b0;
    end else begin
      served_wb_valid_q <= blk_ledger_wb_valid && !blk_ledger_wb.kill;
    end
  end

  always_ff @(posedge clk) begin
    if (blk_ledger_wb_valid && !blk_ledger_wb.kill) begin
      served_wb_q.port   <= blk_ledger_wb.port;
      served_wb_q.stream <= blk_ledger_wb.stream;
      served_wb_q.slot   <= blk_ledger_wb.frame[0];
      served_wb_q.alloc  <= blk_ledger_wb.alloc;
    end
  end

  // STREAMS
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream

    assign stream_update[stream] = alloc_ledger_update_valid &&
        alloc_ledger_update.stream == STREAM_W'(stream);
    assign stream_setup[stream] = alloc_ledger_cfg_valid &&
        alloc_ledger_cfg.stream == STREAM_W'(stream);
    assign stream_wb[stream] = served_wb_valid_q && served_wb_q.stream == STREAM_W'(stream);

    mrc_ledger_stream u_stream (
        .clk             (clk),
        .rst_n           (rst_n),
        .setup_valid     (stream_setup[stream]),
        .setup_cfg       (alloc_ledger_cfg),
        .update_valid    (stream_update[stream]),
        .update_cfg      (alloc_ledger_update),
        .flush           (stream_flush[stream]),
        .fe_valid        (fe_apply[stream]),
        .fe_next_frame   (regs_stream_frame[stream]),
        .fe_deadline     (fe_deadline),
        .fe_expire_now   (fe_expire_now),
        .fe_expire_next  (fe_expire_next),
        .timestamp_low   (regs_timestamp[CYCLES_W-1:0]),
        .fb_slot_hit     (fb_slot_hit_s3[stream]),
        .fb_bits         (fb_bits_s3[stream]),
        .fb_alloc        (fb_alloc_s3[stream]),
        .fb_delta        (fb_delta_s3[stream]),
        .wb_valid        (stream_wb[stream]),
        .wb_slot         (served_wb_q.slot),
        .wb_alloc        (served_wb_q.alloc),
        .wb_port         (served_wb_q.port),
        .sample          (stream_sample[stream]),
        .alloc_total     (stream_alloc_total[stream]),
        .current_slot    (stream_current[stream]),
        .owner_port      (stream_owner[stream]),
        .slot_valid      (slot_valid[stream]),
        .slot_frame      (slot_frame[stream]),
        .slot_expired    (slot_expired[stream]),
        .slot_done       (slot_done[stream]),
        .slot_timed_out  (slot_timed_out[stream]),
        .slot_committed  (slot_committed[stream]),
        .slot_alloc      (slot_alloc[stream]),
        .slot_outstanding(slot_outstanding[stream]),
        .slot_out_alloc  (slot_out_alloc[stream]),
        .overflow        (stream_overflow[stream]),
        .underflow       (stream_underflow[stream]),
        .timeout         (stream_timeout[stream])
    );

  end

  // SAMPLES
  // The counters are read two cycles after the request, when they hold the
  // frame ends up to the acceptance cycle and the feedback before it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_valid_q1 <= '0;
      sample_valid_q2 <= '0;
    end else begin
      sample_valid_q1 <= arb_ledger_sample_valid;
      sample_valid_q2 <= sample_valid_q1;
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_sample

    logic [INDEX_W-1:0] sample_index;

    assign sample_index = INDEX_W'(sample_stream_q2[port]);

    always_ff @(posedge clk) begin
      if (arb_ledger_sample_valid[port]) begin
        sample_stream_q1[port] <= arb_ledger_sample_stream[port];
      end
      if (sample_valid_q1[port]) begin
        sample_stream_q2[port] <= sample_stream_q1[port];
      end
    end

    always_ff @(posedge clk) begin
      if (sample_valid_q2[port]) begin
        ledger_arb_sample[port] <= (32'(sample_stream_q2[port]) < NUM_STREAMS) ?
            stream_sample[sample_index] : '0;
      end
    end

  end

  // ALLOCATION TOTAL AT ISSUE
  // A stream's writeback comes with its done pulse in cycle d and is in the
  // counters from d + 2. mrc_arb grants the stream's next request in d + 1 at
  // the earliest and issues it a cycle later, so the total needs no bypass.
  logic [STREAM_W-1:0] issue_stream;
  logic [INDEX_W-1:0] issue_index;
  logic issue_in_range;

  assign issue_stream = arb_blk_issue.req.stream;
  assign issue_index = INDEX_W'(issue_stream);
  assign issue_in_range = 32'(issue_stream) < NUM_STREAMS;

  always_ff @(posedge clk) begin
    if (arb_blk_issue_valid) begin
      ledger_blk_alloc_total <= issue_in_range ? stream_alloc_total[issue_index] : '0;
    end
  end

  // FRAME STATUS
  logic [INDEX_W-1:0] query_index;
  logic query_in_range;
  logic query_slot;
  logic query_holds;
  logic query_timed_out;

  assign query_index = INDEX_W'(fit_ledger_query_stream);
  assign query_in_range = 32'(fit_ledger_query_stream) < NUM_STREAMS;
  assign query_slot = fit_ledger_query_frame[0];
  assign query_holds = query_in_range && slot_valid[query_index][query_slot] &&
      slot_frame[query_index][query_slot] == fit_ledger_query_frame;
  assign query_timed_out = query_holds && slot_timed_out[query_index][query_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ledger_fit_slot <= '0;
    end else if (fit_ledger_query_valid) begin
      ledger_fit_slot.closed <= query_holds && slot_done[query_index][query_slot];
      ledger_fit_slot.frame <= slot_frame[query_index][query_slot];
      ledger_fit_slot.bits <= slot_committed[query_index][query_slot] +
          (query_timed_out ? slot_out_alloc[query_index][query_slot] : '0);
    end
  end

  // DEBUG WINDOW
  // The in-flight difference is taken after the register. The stream select
  // comes from a flop in mrc_regs, and a 64-way select followed by a 32-bit
  // subtract does not fit one cycle, while the reader only selects a field.
  logic [INDEX_W-1:0] debug_index;
  logic debug_slot;
  mrc_ledger_dbg_t debug_q;  // inflight holds the allocation total
  logic [FBITS_W-1:0] debug_released_q;

  assign debug_index = INDEX_W'(regs_ledger_dbg_stream);
  assign debug_slot  = stream_current[debug_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      debug_q          <= '0;
      debug_released_q <= '0;
    end else if (32'(regs_ledger_dbg_stream) < NUM_STREAMS) begin
      debug_q.fullness    <= stream_sample[debug_index].fullness;
      debug_q.alloc       <= slot_alloc[debug_index][debug_slot];
      debug_q.committed   <= slot_committed[debug_index][debug_slot];
      debug_q.outstanding <= slot_outstanding[debug_index][debug_slot];
      debug_q.inflight    <= stream_alloc_total[debug_index];
      debug_released_q    <= stream_sample[debug_index].fb_alloc_total;
    end else begin
      debug_q          <= '0;
      debug_released_q <= '0;
    end
  end

  always_comb begin
    ledger_regs_dbg = debug_q;
    ledger_regs_dbg.inflight = debug_q.inflight - debug_released_q;
  end

  // ERROR EVENTS
  always_comb begin
    err_next = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (unknown_s2[port]) begin
        err_next[ERR_UNKNOWN_FB][match_fb_s2[port].stream] = 1'b1;
      end
    end
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      err_next[ERR_BUF_OVERFLOW][stream]  = stream_overflow[stream];
      err_next[ERR_BUF_UNDERFLOW][stream] = stream_underflow[stream];
      err_next[ERR_FB_TIMEOUT][stream]    = stream_timeout[stream];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ledger_regs_err <= '0;
    end else begin
      ledger_regs_err <= err_next;
    end
  end

  // UNUSED INPUT FIELDS
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{regs_gcfg, regs_timestamp, arb_blk_issue};
  // verilator lint_on UNUSEDSIGNAL

endmodule
