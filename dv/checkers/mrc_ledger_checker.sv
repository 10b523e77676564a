// Entry ownership and stream balance checks bound into mrc_ledger.
module mrc_ledger_checker
  import mrc_pkg::*;
#(
    parameter int unsigned NUM_PORTS = DEF_NUM_PORTS,
    parameter int unsigned NUM_STREAMS = DEF_NUM_STREAMS,
    parameter int unsigned DEPTH = LEDGER_DEPTH,
    parameter int unsigned LIFE_GROUPS = ENTRY_AGE_GROUPS
) (
    input logic clk,
    input logic rst_n,

    // Feedback handshake
    input logic    [NUM_PORTS-1:0] mrc_ec_fb_ready,
    input logic    [NUM_PORTS-1:0] ec_mrc_fb_valid,
    input mrc_fb_t [NUM_PORTS-1:0] ec_mrc_fb,

    // Entry life
    input logic       [NUM_PORTS-1:0]                  arb_ledger_take,
    input mrc_take_t  [NUM_PORTS-1:0]                  arb_ledger_take_entry,
    input logic       [NUM_PORTS-1:0]                  arb_ledger_age_valid,
    input logic       [NUM_PORTS-1:0][AGE_GROUP_W-1:0] arb_ledger_age_group,
    input logic       [NUM_PORTS-1:0]                  ledger_arb_free_valid,
    input mrc_tag_t   [NUM_PORTS-1:0]                  ledger_arb_free_tag,
    input logic       [NUM_PORTS-1:0]                  match_hit_s2,
    input mrc_fb_t    [NUM_PORTS-1:0]                  match_fb_s2,
    input logic       [NUM_PORTS-1:0]                  match_stale_s2,
    input logic       [NUM_PORTS-1:0]                  count_s2,
    input logic                       blk_ledger_wb_valid,
    input mrc_wb_t                    blk_ledger_wb,
    input logic                       arb_blk_issue_valid,
    input mrc_issue_t                 arb_blk_issue,
    input logic                       served_wb_slot,

    // Counted feedback by stream and slot
    input logic [NUM_STREAMS-1:0][1:0] fb_slot_hit_s3,

    // Stream state
    input logic        [NUM_STREAMS-1:0][  GEN_W-1:0]              regs_stream_gen,
    input logic        [NUM_STREAMS-1:0]                           stream_setup,
    input logic        [NUM_STREAMS-1:0]                           stream_flush,
    input logic        [NUM_STREAMS-1:0]                           stream_wb,
    input logic        [NUM_STREAMS-1:0]                           fe_apply,
    input logic        [NUM_STREAMS-1:0]                           stream_current,
    input mrc_sample_t [NUM_STREAMS-1:0]                           stream_sample,
    input logic        [NUM_STREAMS-1:0][FBITS_W-1:0]              stream_alloc_total,
    input logic        [NUM_STREAMS-1:0][        1:0][FRAME_W-1:0] slot_frame,
    input logic        [NUM_STREAMS-1:0][        1:0]              slot_timed_out,
    input logic        [NUM_STREAMS-1:0][        1:0][FBITS_W-1:0] slot_committed,
    input logic        [NUM_STREAMS-1:0][        1:0][FBITS_W-1:0] slot_alloc,
    input logic        [NUM_STREAMS-1:0][        1:0][BLOCK_W-1:0] slot_outstanding,
    input logic        [NUM_STREAMS-1:0][        1:0][FBITS_W-1:0] slot_out_alloc
);

  logic armed;

  mrc_checker_arm u_arm (
      .clk    (clk),
      .rst_n  (rst_n),
      .armed  (armed)
  );

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // SHADOW ENTRY STATE
  logic [NUM_PORTS-1:0][DEPTH-1:0] shadow_live_q;
  logic [NUM_PORTS-1:0][DEPTH-1:0] shadow_owed_q;  // taken, writeback still to come
  logic [NUM_PORTS-1:0][DEPTH-1:0][AGE_GROUP_W-1:0] shadow_age_q;
  logic [NUM_PORTS-1:0][DEPTH-1:0][STREAM_W-1:0] shadow_stream_q;
  logic [NUM_PORTS-1:0][AGE_GROUP_W-1:0] current_group_q;  // last age group begun
  logic [NUM_PORTS-1:0][AGE_GROUP_W-1:0] dying_group;
  logic [NUM_PORTS-1:0][COUNT_W-1:0] shadow_free;
  logic [NUM_PORTS-1:0] free_tag_in_range;
  logic [NUM_PORTS-1:0] free_tag_busy;
  logic [NUM_PORTS-1:0] retire_in_range;
  logic [NUM_PORTS-1:0] retire_live;
  logic [NUM_PORTS-1:0] retire_owed;
  logic [NUM_PORTS-1:0] wb_here;
  logic wb_in_range;
  logic wb_owed;

  assign wb_in_range = 32'(blk_ledger_wb.tag.index) < DEPTH;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_fields;
  assign unused_fields = ^{blk_ledger_wb.frame, blk_ledger_wb.block,
                           blk_ledger_wb.alloc, blk_ledger_wb.tag.reuse, arb_ledger_take_entry,
                           arb_blk_issue};
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    wb_owed = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      wb_here[port] = blk_ledger_wb_valid && blk_ledger_wb.port == PORT_W'(port);
      if (wb_here[port] && wb_in_range) begin
        wb_owed = shadow_owed_q[port][blk_ledger_wb.tag.index];
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port

    always_comb begin
      shadow_free[port] = '0;
      for (int entry = 0; entry < DEPTH; entry++) begin
        shadow_free[port] += COUNT_W'(!shadow_live_q[port][entry] && !shadow_owed_q[port][entry]);
      end
    end

    assign free_tag_in_range[port] = 32'(ledger_arb_free_tag[port].index) < DEPTH;
    assign free_tag_busy[port] = free_tag_in_range[port] &&
        (shadow_live_q[port][ledger_arb_free_tag[port].index] ||
         shadow_owed_q[port][ledger_arb_free_tag[port].index]);
    assign retire_in_range[port] = 32'(match_fb_s2[port].tag.index) < DEPTH;
    assign retire_live[port] = retire_in_range[port] &&
        shadow_live_q[port][match_fb_s2[port].tag.index];
    assign retire_owed[port] = retire_in_range[port] &&
        shadow_owed_q[port][match_fb_s2[port].tag.index];
    assign dying_group[port] = arb_ledger_age_group[port] - AGE_GROUP_W'(LIFE_GROUPS);

    // Deaths come first, so that a take in the cycle of a death is kept.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_live_q[port]   <= '0;
        shadow_owed_q[port]   <= '0;
        current_group_q[port] <= '0;
      end else begin
        if (arb_ledger_age_valid[port]) begin
          current_group_q[port] <= arb_ledger_age_group[port];
          for (int entry = 0; entry < DEPTH; entry++) begin
            if (shadow_age_q[port][entry] == dying_group[port]) begin
              shadow_live_q[port][entry] <= 1'b0;
            end
          end
        end
        if (match_hit_s2[port] && retire_in_range[port]) begin
          shadow_live_q[port][match_fb_s2[port].tag.index] <= 1'b0;
        end
        if (wb_here[port] && wb_in_range) begin
          shadow_owed_q[port][blk_ledger_wb.tag.index] <= 1'b0;
        end
        if (arb_ledger_take[port] && free_tag_in_range[port]) begin
          shadow_live_q[port][ledger_arb_free_tag[port].index] <= 1'b1;
          shadow_owed_q[port][ledger_arb_free_tag[port].index] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (arb_ledger_take[port] && free_tag_in_range[port]) begin
        shadow_age_q[port][ledger_arb_free_tag[port].index] <= arb_ledger_take_entry[port].group;
        shadow_stream_q[port][ledger_arb_free_tag[port].index] <=
            arb_ledger_take_entry[port].stream;
      end
    end

    // TAKE
    a_take_offered :
    assert property (@(posedge clk) disable iff (!armed)
        arb_ledger_take[port] |-> ledger_arb_free_valid[port])
    else $error("mrc_ledger_checker: port %0d took an entry that was not offered", port);

    a_take_free_entry :
    assert property (@(posedge clk) disable iff (!armed)
        arb_ledger_take[port] |-> free_tag_in_range[port] && !free_tag_busy[port])
    else
      $error(
          "mrc_ledger_checker: port %0d took entry %0d, live or owed a writeback",
          port,
          ledger_arb_free_tag[port].index
      );

    // OFFER
    a_offer_free_entry :
    assert property (@(posedge clk) disable iff (!armed)
        ledger_arb_free_valid[port] |-> free_tag_in_range[port] && !free_tag_busy[port])
    else
      $error(
          "mrc_ledger_checker: port %0d offers entry %0d, live or owed a writeback",
          port,
          ledger_arb_free_tag[port].index
      );

    // A free entry must be offered once two cycles have passed without a take.
    a_offer_when_free :
    assert property (@(posedge clk) disable iff (!armed)
        shadow_free[port] != '0 && !arb_ledger_take[port] ##1 !arb_ledger_take[port]
        |=> ledger_arb_free_valid[port])
    else $error("mrc_ledger_checker: port %0d has free entries but offers none", port);

    a_offer_empty_pool :
    assert property (@(posedge clk) disable iff (!armed)
        shadow_free[port] == '0 |-> !ledger_arb_free_valid[port])
    else $error("mrc_ledger_checker: port %0d offers an entry from a full pool", port);

    // With a_offer_when_free and takes at least ISSUE_INTERVAL apart, this
    // means no request ever waits for an entry.
    a_pool_never_dry :
    assert property (@(posedge clk) disable iff (!armed) shadow_free[port] != '0)
    else $error("mrc_ledger_checker: port %0d has no free entry", port);

    // AGE
    logic too_old;

    always_comb begin
      too_old = 1'b0;
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (shadow_live_q[port][entry] &&
            32'(AGE_GROUP_W'(current_group_q[port] - shadow_age_q[port][entry])) >= LIFE_GROUPS) begin
          too_old = 1'b1;
        end
      end
    end

    a_entry_within_life :
    assert property (@(posedge clk) disable iff (!armed) !too_old)
    else
      $error(
          "mrc_ledger_checker: port %0d holds a live entry %0d or more age groups old",
          port,
          LIFE_GROUPS
      );

    // RETIRE
    a_retire_live_entry :
    assert property (@(posedge clk) disable iff (!armed)
        match_hit_s2[port] |-> retire_live[port] && !retire_owed[port])
    else
      $error(
          "mrc_ledger_checker: port %0d retired entry %0d that was not live and written",
          port,
          match_fb_s2[port].tag.index
      );

  end

  // WRITEBACK
  a_writeback_owed_entry :
  assert property (@(posedge clk) disable iff (!armed)
      blk_ledger_wb_valid |-> wb_in_range && wb_owed)
  else
    $error(
        "mrc_ledger_checker: writeback to entry %0d of port %0d, which owes none",
        blk_ledger_wb.tag.index,
        blk_ledger_wb.port
    );

  // The total at issue covers a writeback of the issued stream only up to the
  // cycle before the issue.
  a_issue_after_writeback :
  assert property (@(posedge clk) disable iff (!armed)
      arb_blk_issue_valid && blk_ledger_wb_valid && !blk_ledger_wb.kill
      |-> blk_ledger_wb.stream != arb_blk_issue.req.stream)
  else
    $error(
        "mrc_ledger_checker: stream %0d issued in the cycle of its own writeback",
        arb_blk_issue.req.stream
    );

  // FEEDBACK READY
  a_ready_outside_reset :
  assert property (@(posedge clk) rst_n |-> &mrc_ec_fb_ready)
  else $error("mrc_ledger_checker: feedback ready low outside reset");

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> mrc_ec_fb_ready == '0)
  else $error("mrc_ledger_checker: feedback ready high in reset");

  // STREAM BALANCE
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream

    logic current;
    logic closing;
    logic [FBITS_W-1:0] inflight;
    logic [FBITS_W-1:0] outstanding_alloc;
    logic [FBITS_W-1:0] current_fed_alloc;
    logic closing_touched;
    logic closing_pending;
    logic wb_timed_out;
    logic balance_kept;
    logic balance_armed_q;  // no allocation lost since the stream's setup

    assign current = stream_current[stream];
    assign closing = !current;
    assign inflight = stream_alloc_total[stream] - stream_sample[stream].fb_alloc_total;
    assign outstanding_alloc = (slot_timed_out[stream][0] ? '0 : slot_out_alloc[stream][0]) +
        (slot_timed_out[stream][1] ? '0 : slot_out_alloc[stream][1]);
    assign current_fed_alloc = slot_alloc[stream][current] - slot_out_alloc[stream][current];

    // A slot reopened while it still owes allocation, or written in the
    // cycle it reopens or after its timeout, drops allocation from the
    // balance. This needs a frame end closer than FB_TIMEOUT or a frame end
    // sent before its responses, which the interface rules out.
    assign closing_touched = (stream_wb[stream] && served_wb_slot == closing) ||
        fb_slot_hit_s3[stream][closing];

    assign closing_pending = slot_out_alloc[stream][closing] != '0 &&
        !slot_timed_out[stream][closing];
    assign wb_timed_out = stream_wb[stream] && slot_timed_out[stream][served_wb_slot];
    assign balance_kept = !(fe_apply[stream] && (closing_pending || closing_touched)) &&
        !wb_timed_out;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        balance_armed_q <= 1'b1;
      end else if (stream_setup[stream]) begin
        balance_armed_q <= 1'b1;
      end else if (!balance_kept) begin
        balance_armed_q <= 1'b0;
      end
    end

    logic [NUM_PORTS-1:0] count_ports;

    always_comb begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        count_ports[port] = count_s2[port] && match_fb_s2[port].stream == STREAM_W'(stream);
      end
    end

    a_one_port_per_stream :
    assert property (@(posedge clk) disable iff (!armed) $onehot0(count_ports))
    else
      $error(
          "mrc_ledger_checker: stream %0d counts feedback of ports %b together", stream, count_ports
      );

    a_inflight_balance :
    assert property (@(posedge clk) disable iff (!armed)
        balance_armed_q |-> inflight == outstanding_alloc)
    else
      $error(
          "mrc_ledger_checker: stream %0d in-flight %0d, outstanding allocation %0d",
          stream,
          inflight,
          outstanding_alloc
      );

    a_correction_balance :
    assert property (@(posedge clk) disable iff (!armed)
        slot_committed[stream][current] - stream_sample[stream].correction == current_fed_alloc)
    else
      $error(
          "mrc_ledger_checker: stream %0d committed %0d minus D %0d is not fed-back allocation %0d",
          stream,
          slot_committed[stream][current],
          stream_sample[stream].correction,
          current_fed_alloc
      );

    for (genvar slot = 0; slot < 2; slot++) begin : g_slot
      a_idle_slot_owes_nothing :
      assert property (@(posedge clk) disable iff (!armed)
          slot_outstanding[stream][slot] == '0 |-> slot_out_alloc[stream][slot] == '0)
      else
        $error(
            "mrc_ledger_checker: stream %0d slot %0d has no blocks but owes %0d",
            stream,
            slot,
            slot_out_alloc[stream][slot]
        );
    end

  end


  // REFERENCE ENTRIES
  // A second shadow that retires entries by its own match rule rather than
  // the pool's: a feedback retires an entry, two cycles after acceptance,
  // when its tag names a live entry written back before the acceptance
  // cycle, with the same reuse count, and its stream, frame and block are the
  // entry's. An entry also dies, whatever its state, in the cycle after its
  // port accepts the first request of the age group LIFE_GROUPS after its
  // own, which is the match stage of feedback accepted with that request.
  localparam int unsigned ENTRY_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned STREAM_INDEX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [FRAME_W-1:0] frame;
    logic [BLOCK_W-1:0] block;
    logic [ALLOC_W-1:0] alloc;
    logic served;
  } reference_t;

  logic [NUM_PORTS-1:0] fb_valid_q1;
  logic [NUM_PORTS-1:0] fb_valid_q2;
  mrc_fb_t [NUM_PORTS-1:0] fb_q1;
  mrc_fb_t [NUM_PORTS-1:0] fb_q2;
  logic [NUM_PORTS-1:0] fb_written;  // entry written back before the acceptance cycle
  logic [NUM_PORTS-1:0] fb_written_q1;
  logic [NUM_PORTS-1:0] fb_written_q2;
  logic [NUM_PORTS-1:0][DEPTH-1:0] reference_live_q;
  logic [NUM_PORTS-1:0][DEPTH-1:0] reference_filled_q;
  logic [NUM_PORTS-1:0][DEPTH-1:0][TAG_REUSE_W-1:0] reference_reuse_q;
  reference_t reference_q[NUM_PORTS][DEPTH];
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

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_reference
    logic retire_in_range;
    logic offer_in_range;
    logic [ENTRY_W-1:0] offer_entry;
    logic [DEPTH-1:0] design_live;
    reference_t retire_fields;

    assign fb_written[port] = 32'(ec_mrc_fb[port].tag.index) < DEPTH &&
        reference_filled_q[port][ENTRY_W'(ec_mrc_fb[port].tag.index)];
    assign retire_in_range = 32'(fb_q2[port].tag.index) < DEPTH;
    assign retire_entry[port] = ENTRY_W'(fb_q2[port].tag.index);
    assign retire_fields = reference_q[port][retire_entry[port]];
    assign retire_expected[port] = fb_valid_q2[port] && retire_in_range &&
        reference_live_q[port][retire_entry[port]] && fb_written_q2[port] &&
        reference_filled_q[port][retire_entry[port]] &&
        reference_reuse_q[port][retire_entry[port]] == fb_q2[port].tag.reuse &&
        retire_fields.stream == fb_q2[port].stream && retire_fields.frame == fb_q2[port].frame &&
        retire_fields.block == fb_q2[port].block;
    assign offer_in_range = 32'(ledger_arb_free_tag[port].index) < DEPTH;
    assign offer_entry = ENTRY_W'(ledger_arb_free_tag[port].index);
    assign design_live = mrc_ledger.g_port[port].u_pool.entry_live_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reference_live_q[port]   <= '0;
        reference_filled_q[port] <= '0;
        reference_reuse_q[port]  <= '0;
      end else begin
        if (arb_ledger_age_valid[port]) begin
          for (int entry = 0; entry < DEPTH; entry++) begin
            if (shadow_age_q[port][entry] == dying_group[port]) begin
              reference_live_q[port][entry] <= 1'b0;
            end
          end
        end
        if (retire_expected[port]) begin
          reference_live_q[port][retire_entry[port]] <= 1'b0;
        end
        if (wb_here[port] && wb_in_range) begin
          reference_filled_q[port][blk_ledger_wb.tag.index] <= 1'b1;
        end
        if (arb_ledger_take[port] && offer_in_range) begin
          reference_live_q[port][offer_entry]   <= 1'b1;
          reference_filled_q[port][offer_entry] <= 1'b0;
          reference_reuse_q[port][offer_entry]  <= ledger_arb_free_tag[port].reuse;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (wb_here[port] && wb_in_range) begin
        reference_q[port][blk_ledger_wb.tag.index] <= '{
            stream: blk_ledger_wb.stream,
            frame: blk_ledger_wb.frame,
            block: blk_ledger_wb.block,
            alloc: blk_ledger_wb.alloc,
            served: !blk_ledger_wb.kill
        };
      end
    end

    a_reuse_advances :
    assert property (@(posedge clk) disable iff (!armed)
        ledger_arb_free_valid[port] && offer_in_range
        |-> ledger_arb_free_tag[port].reuse == reference_reuse_q[port][offer_entry] + 1'b1)
    else
      $error(
          "mrc_ledger_checker: port %0d offers entry %0d without advancing its reuse count",
          port,
          offer_entry
      );

    a_live_kept :
    assert property (@(posedge clk) disable iff (!armed) design_live == reference_live_q[port])
    else $error("mrc_ledger_checker: port %0d live entries differ from the reference", port);

    // The pool's flags, and the row it reads for a feedback whose entry
    // state matches, agree with the shadows. The formal harness proves the
    // same of its own shadow.
    a_flags_kept :
    assert property (@(posedge clk) disable iff (!armed)
        mrc_ledger.g_port[port].u_pool.entry_owed_q == shadow_owed_q[port] &&
        mrc_ledger.g_port[port].u_pool.entry_reuse_q == reference_reuse_q[port])
    else $error("mrc_ledger_checker: port %0d owed or reuse flags differ from the reference", port);

    localparam int unsigned GROUPS = (DEPTH + 31) / 32;

    logic pick_ok;

    always_comb begin
      pick_ok = 1'b1;
      for (int group = 0; group < GROUPS; group++) begin
        if (mrc_ledger.g_port[port].u_pool.group_any_q[group]) begin
          if (group * 32 + 32'(mrc_ledger.g_port[port].u_pool.group_offset_q[group]) >= DEPTH) begin
            pick_ok = 1'b0;
          end else if (!mrc_ledger.g_port[port].u_pool.take_q && (reference_live_q[port][
              ENTRY_W'(group * 32 + 32'(mrc_ledger.g_port[port].u_pool.group_offset_q[group]))] ||
              shadow_owed_q[port][
              ENTRY_W'(group * 32 + 32'(mrc_ledger.g_port[port].u_pool.group_offset_q[group]))])) begin
            pick_ok = 1'b0;
          end
        end
      end
    end

    // An entry picked one cycle ago is still neither live nor owed unless it
    // was taken, because only a take sets either flag.
    a_offer_pick_free :
    assert property (@(posedge clk) disable iff (!armed) pick_ok)
    else $error("mrc_ledger_checker: port %0d picked a live or owed entry for its offer", port);

    a_written_late :
    assert property (@(posedge clk) disable iff (!armed)
        fb_valid_q2[port] && retire_in_range && reference_live_q[port][retire_entry[port]] &&
        reference_filled_q[port][retire_entry[port]]
        |-> mrc_ledger.g_port[port].u_pool.written_late_q2 == !fb_written_q2[port])
    else $error("mrc_ledger_checker: port %0d written-late flag of entry %0d is wrong", port,
                retire_entry[port]);

    a_read_matches_entry :
    assert property (@(posedge clk) disable iff (!armed)
        mrc_ledger.g_port[port].u_pool.fb_valid_q2 && mrc_ledger.g_port[port].u_pool.state_hit_s2
        |-> mrc_ledger.g_port[port].u_pool.entry_s2 == {retire_fields.stream,
            retire_fields.frame, retire_fields.block, retire_fields.alloc})
    else $error("mrc_ledger_checker: port %0d pool row %0d differs from its writeback", port,
                retire_entry[port]);

    a_retire_exact :
    assert property (@(posedge clk) disable iff (!armed)
        match_hit_s2[port] == retire_expected[port])
    else
      $error(
          "mrc_ledger_checker: port %0d retire of entry %0d is %0b, expected %0b",
          port,
          retire_entry[port],
          match_hit_s2[port],
          retire_expected[port]
      );
  end

  // REFERENCE IN-FLIGHT TOTALS
  // Each stream's total follows the reference entries: a served writeback
  // adds its allocation, and the reference retire, the stream's setup and the
  // timeout of the entry's frame remove it. The design counts writebacks and
  // feedback one cycle later, so it is compared with the total of the cycle
  // before, and the check pauses for two cycles after a timeout, whose
  // release the design applies at once. A dead entry's allocation stays in
  // the total until its frame times out. It is moved at the death to a sum
  // per stream and slot, because the entry can be taken again before that.
  logic [NUM_PORTS-1:0][DEPTH-1:0] included_q;
  logic [NUM_STREAMS-1:0][1:0][FBITS_W-1:0] dead_q;
  logic [NUM_STREAMS-1:0][FBITS_W-1:0] expected_q;
  logic [NUM_STREAMS-1:0][FBITS_W-1:0] expected_before_q;
  logic [NUM_STREAMS-1:0][1:0] timed_out_q;
  logic [NUM_STREAMS-1:0][1:0] timeout_rise;
  logic [NUM_STREAMS-1:0] timeout_rise_q;
  logic [NUM_STREAMS-1:0][GEN_W-1:0] gen_q;
  logic [NUM_STREAMS-1:0] reference_on_q;
  logic [NUM_STREAMS-1:0] reference_ready_q;
  logic sweep;

  // An entry leaves the total when its stream is set up again or its
  // frame's slot times out.
  function automatic logic entry_leaves(input reference_t entry);
    logic [STREAM_INDEX_W-1:0] stream;
    stream = STREAM_INDEX_W'(entry.stream);
    return 32'(entry.stream) < NUM_STREAMS && (stream_setup[stream] ||
        (timeout_rise[stream][entry.frame[0]] && slot_frame[stream][entry.frame[0]] == entry.frame));
  endfunction

  assign timeout_rise = slot_timed_out & ~timed_out_q;
  assign sweep = (timeout_rise != '0) || (stream_setup != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      included_q <= '0;
      expected_q <= '0;
      dead_q     <= '0;
    end else begin
      automatic logic [  NUM_PORTS-1:0][  DEPTH-1:0] included = included_q;
      automatic logic [NUM_STREAMS-1:0][FBITS_W-1:0] expected = expected_q;
      automatic logic [NUM_STREAMS-1:0][1:0][FBITS_W-1:0] dead = dead_q;

      for (int port = 0; port < NUM_PORTS; port++) begin
        if (retire_expected[port] && included[port][retire_entry[port]]) begin
          included[port][retire_entry[port]] = 1'b0;
          expected[STREAM_INDEX_W'(reference_q[port][retire_entry[port]].stream)] -=
              FBITS_W'(reference_q[port][retire_entry[port]].alloc);
        end
      end

      if (sweep) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          for (int entry = 0; entry < DEPTH; entry++) begin
            if (included[port][entry] && entry_leaves(reference_q[port][entry])) begin
              included[port][entry] = 1'b0;
              expected[STREAM_INDEX_W'(reference_q[port][entry].stream)] -=
                  FBITS_W'(reference_q[port][entry].alloc);
            end
          end
        end
      end

      if (blk_ledger_wb_valid && wb_in_range && !blk_ledger_wb.kill &&
          32'(blk_ledger_wb.stream) < NUM_STREAMS) begin
        automatic logic [PORT_W-1:0] port = blk_ledger_wb.port;
        automatic logic [ENTRY_W-1:0] entry = ENTRY_W'(blk_ledger_wb.tag.index);

        expected[STREAM_INDEX_W'(blk_ledger_wb.stream)] += FBITS_W'(blk_ledger_wb.alloc);
        if (reference_live_q[port][entry] &&
            !(arb_ledger_age_valid[port] && shadow_age_q[port][entry] == dying_group[port])) begin
          included[port][entry] = 1'b1;
        end else begin
          dead[STREAM_INDEX_W'(blk_ledger_wb.stream)][blk_ledger_wb.frame[0]] +=
              FBITS_W'(blk_ledger_wb.alloc);
        end
      end

      for (int port = 0; port < NUM_PORTS; port++) begin
        if (arb_ledger_age_valid[port]) begin
          for (int entry = 0; entry < DEPTH; entry++) begin
            if (included[port][entry] && shadow_age_q[port][entry] == dying_group[port]) begin
              automatic reference_t owner = reference_q[port][entry];
              included[port][entry] = 1'b0;
              dead[STREAM_INDEX_W'(owner.stream)][owner.frame[0]] += FBITS_W'(owner.alloc);
            end
          end
        end
      end

      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        for (int slot = 0; slot < 2; slot++) begin
          if (timeout_rise[stream][slot]) begin
            expected[stream] -= dead[stream][slot];
            dead[stream][slot] = '0;
          end
        end
        if (stream_setup[stream]) begin
          expected[stream] = '0;
          dead[stream] = '0;
        end
      end

      included_q <= included;
      expected_q <= expected;
      dead_q     <= dead;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_before_q <= '0;
      timed_out_q       <= '0;
      timeout_rise_q    <= '0;
      gen_q             <= '0;
      reference_on_q    <= '0;
      reference_ready_q <= '0;
    end else begin
      expected_before_q <= expected_q;
      timed_out_q       <= slot_timed_out;
      gen_q             <= regs_stream_gen;
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        timeout_rise_q[stream] <= timeout_rise[stream] != '0;
        if (stream_setup[stream]) begin
          reference_on_q[stream] <= 1'b1;
        end else if (regs_stream_gen[stream] != gen_q[stream]) begin
          reference_on_q[stream] <= 1'b0;
        end
      end
      reference_ready_q <= reference_on_q & ~stream_setup;
    end
  end

  // REFERENCE STALE FLAGS
  // Staleness as of the current cycle, kept apart from the pool's flags. An
  // issued request is stale when its stream's generation has moved since
  // acceptance, which it can do at most once before the issue. A flush marks
  // every entry of its stream in its own cycle, and a gated writeback marks
  // its entry. A feedback takes the flag of its acceptance cycle to the match.
  logic [NUM_STREAMS-1:0] flush_now;
  logic [NUM_STREAMS-1:0] flushed_q;  // flushed and not set up again
  logic [NUM_STREAMS-1:0] flushed_seen_q;  // the same, once the pools show it
  logic issue_known;
  logic issue_stale;

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_flush_now
    assign flush_now[stream] = regs_stream_gen[stream] != gen_q[stream];
  end

  assign issue_known = 32'(arb_blk_issue.req.stream) < NUM_STREAMS;
  assign issue_stale = !issue_known ||
      arb_blk_issue.gen != regs_stream_gen[STREAM_INDEX_W'(arb_blk_issue.req.stream)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushed_q      <= '0;
      flushed_seen_q <= '0;
    end else begin
      flushed_q      <= (flushed_q | flush_now) & ~stream_setup;
      flushed_seen_q <= flushed_q & ~stream_setup;
    end
  end

  a_one_flush_per_cycle :
  assert property (@(posedge clk) disable iff (!armed) $onehot0(flush_now))
  else $error("mrc_ledger_checker: streams %b flush in one cycle", flush_now);

  // A flush reaches the stream's frame timers three cycles after its
  // generation advances, and only then.
  logic [NUM_STREAMS-1:0][2:0] flush_steps_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_steps_q <= '0;
    end else begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        flush_steps_q[stream] <= {flush_steps_q[stream][1:0], flush_now[stream]};
      end
    end
  end

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_flush_timer
    a_owed_flush :
    assert property (@(posedge clk) disable iff (!armed)
        stream_flush[stream] == flush_steps_q[stream][2])
    else $error("mrc_ledger_checker: stream %0d flush at the timers out of step", stream);
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_stale
    logic [DEPTH-1:0] reference_stale_q;
    logic [DEPTH-1:0] design_stale;
    logic fb_in_range;
    logic [ENTRY_W-1:0] fb_entry;
    logic [STREAM_W-1:0] fb_entry_stream;
    logic fb_stale;
    logic fb_stale_q1;
    logic fb_stale_q2;
    logic flushed_fresh;

    assign design_stale = mrc_ledger.g_port[port].u_pool.entry_stale_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reference_stale_q <= '0;
      end else begin
        for (int entry = 0; entry < DEPTH; entry++) begin
          if (32'(shadow_stream_q[port][entry]) < NUM_STREAMS &&
              flush_now[STREAM_INDEX_W'(shadow_stream_q[port][entry])]) begin
            reference_stale_q[entry] <= 1'b1;
          end
        end
        if (wb_here[port] && wb_in_range && blk_ledger_wb.kill) begin
          reference_stale_q[blk_ledger_wb.tag.index] <= 1'b1;
        end
        if (arb_blk_issue_valid && arb_blk_issue.port == PORT_W'(port) &&
            32'(arb_blk_issue.tag.index) < DEPTH) begin
          reference_stale_q[arb_blk_issue.tag.index] <= issue_stale;
        end
      end
    end

    assign fb_in_range = 32'(ec_mrc_fb[port].tag.index) < DEPTH;
    assign fb_entry = ENTRY_W'(ec_mrc_fb[port].tag.index);
    assign fb_entry_stream = shadow_stream_q[port][fb_entry];
    assign fb_stale = fb_in_range && (reference_stale_q[fb_entry] ||
        (32'(fb_entry_stream) < NUM_STREAMS && flush_now[STREAM_INDEX_W'(fb_entry_stream)]));

    always_ff @(posedge clk) begin
      fb_stale_q1 <= fb_stale;
      fb_stale_q2 <= fb_stale_q1;
    end

    a_stale_never_counts :
    assert property (@(posedge clk) disable iff (!armed) count_s2[port] |-> !fb_stale_q2)
    else
      $error(
          "mrc_ledger_checker: port %0d counted feedback of stale entry %0d",
          port,
          match_fb_s2[port].tag.index
      );

    a_stale_exact :
    assert property (@(posedge clk) disable iff (!armed)
        match_hit_s2[port] |-> match_stale_s2[port] == fb_stale_q2)
    else
      $error(
          "mrc_ledger_checker: port %0d entry %0d matched with stale %0b, expected %0b",
          port,
          match_fb_s2[port].tag.index,
          match_stale_s2[port],
          fb_stale_q2
      );

    // Every written entry of a flushed stream is stale from the cycle the
    // pools take the flush until the stream is set up again.
    always_comb begin
      flushed_fresh = 1'b0;
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (shadow_live_q[port][entry] && !shadow_owed_q[port][entry] && !design_stale[entry] &&
            32'(shadow_stream_q[port][entry]) < NUM_STREAMS &&
            flushed_seen_q[STREAM_INDEX_W'(shadow_stream_q[port][entry])]) begin
          flushed_fresh = 1'b1;
        end
      end
    end

    a_flushed_stream_stale :
    assert property (@(posedge clk) disable iff (!armed) !flushed_fresh)
    else $error("mrc_ledger_checker: port %0d holds a fresh entry of a flushed stream", port);
  end

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_reference_balance
    logic [FBITS_W-1:0] design_inflight;
    logic check;

    assign design_inflight = stream_alloc_total[stream] - stream_sample[stream].fb_alloc_total;
    assign check = reference_ready_q[stream] && g_stream[stream].balance_armed_q &&
        timeout_rise[stream] == '0 && !timeout_rise_q[stream];

    a_inflight_reference :
    assert property (@(posedge clk) disable iff (!armed)
        check |-> design_inflight == expected_before_q[stream])
    else
      $error(
          "mrc_ledger_checker: stream %0d in-flight %0d, reference %0d",
          stream,
          design_inflight,
          expected_before_q[stream]
      );
  end

endmodule

bind mrc_ledger mrc_ledger_checker #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_STREAMS(NUM_STREAMS),
    .DEPTH      (LEDGER_DEPTH),
    .LIFE_GROUPS(ENTRY_AGE_GROUPS)
) u_mrc_ledger_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .mrc_ec_fb_ready      (mrc_ec_fb_ready),
    .ec_mrc_fb_valid      (ec_mrc_fb_valid),
    .ec_mrc_fb            (ec_mrc_fb),
    .arb_ledger_take      (arb_ledger_take),
    .arb_ledger_take_entry(arb_ledger_take_entry),
    .arb_ledger_age_valid (arb_ledger_age_valid),
    .arb_ledger_age_group (arb_ledger_age_group),
    .ledger_arb_free_valid(ledger_arb_free_valid),
    .ledger_arb_free_tag  (ledger_arb_free_tag),
    .match_hit_s2         (match_hit_s2),
    .match_fb_s2          (match_fb_s2),
    .match_stale_s2       (match_stale_s2),
    .count_s2             (count_s2),
    .blk_ledger_wb_valid  (blk_ledger_wb_valid),
    .blk_ledger_wb        (blk_ledger_wb),
    .arb_blk_issue_valid  (arb_blk_issue_valid),
    .arb_blk_issue        (arb_blk_issue),
    .served_wb_slot       (served_wb_q.slot),
    .fb_slot_hit_s3       (fb_slot_hit_s3),
    .regs_stream_gen      (regs_stream_gen),
    .stream_setup         (stream_setup),
    .stream_flush         (stream_flush),
    .stream_wb            (stream_wb),
    .fe_apply             (fe_apply),
    .stream_current       (stream_current),
    .stream_sample        (stream_sample),
    .stream_alloc_total   (stream_alloc_total),
    .slot_frame           (slot_frame),
    .slot_timed_out       (slot_timed_out),
    .slot_committed       (slot_committed),
    .slot_alloc           (slot_alloc),
    .slot_outstanding     (slot_outstanding),
    .slot_out_alloc       (slot_out_alloc)
);

// Slot and timer state of one stream of the ledger.
module mrc_ledger_stream_checker
  import mrc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                            setup_valid,
    input logic                            flush,
    input logic                            fe_valid,
    input logic [        1:0]              fb_slot_hit,
    input logic [ALLOC_W-1:0]              fb_alloc,
    input logic                            wb_valid,
    input logic                            current_q,
    input logic                            timer_armed_q,
    input logic [        1:0]              timer_pending_q,
    input logic [FBITS_W-1:0]              alloc_total,
    input logic [FBITS_W-1:0]              released,
    input logic [        1:0]              slot_valid,
    input logic [        1:0]              slot_expired,
    input logic [        1:0]              slot_done,
    input logic [        1:0]              slot_timed_out,
    input logic [        1:0][BLOCK_W-1:0] slot_outstanding,
    input logic [        1:0][FBITS_W-1:0] slot_out_alloc
);

  logic armed;

  mrc_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  // OPEN WINDOW
  // From the cycle after a setup until the flush reaches the timers. A flush
  // clears the timers and leaves an expired slot without its timeout.
  logic open_q;
  logic setup_q;
  logic closing;

  assign closing = !current_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q  <= 1'b0;
      setup_q <= 1'b0;
    end else begin
      setup_q <= setup_valid;
      if (setup_valid) begin
        open_q <= 1'b1;
      end else if (flush) begin
        open_q <= 1'b0;
      end
    end
  end

  a_owed_setup :
  assert property (@(posedge clk) disable iff (!armed)
      setup_q |-> (alloc_total == '0 && released == '0 && slot_valid == 2'b01 && !current_q &&
                   slot_expired == '0 && slot_timed_out == '0 && slot_outstanding == '0 &&
                   slot_out_alloc == '0 && !timer_armed_q && timer_pending_q == '0 &&
                   fb_slot_hit == '0 && fb_alloc == '0 && !wb_valid && !fe_valid))
  else $error("mrc_ledger_stream_checker: state left over from before the setup");

  a_owed_current :
  assert property (@(posedge clk) disable iff (!armed)
      open_q |-> (slot_valid[current_q] && !slot_expired[current_q] && !slot_timed_out[current_q]))
  else $error("mrc_ledger_stream_checker: current slot %0d not open", current_q);

  a_owed_timer :
  assert property (@(posedge clk) disable iff (!armed)
      open_q |-> ((slot_timed_out & ~slot_expired) == '0 && timer_pending_q != 2'b11 &&
                  (!timer_armed_q || (timer_pending_q == '0 && !slot_expired[closing] &&
                                      !slot_timed_out[closing])) &&
                  (timer_pending_q == '0 || (slot_expired[closing] && !slot_timed_out[closing]))))
  else
    $error(
        "mrc_ledger_stream_checker: timer armed %0b pending %b with expired %b timed out %b",
        timer_armed_q,
        timer_pending_q,
        slot_expired,
        slot_timed_out
    );

  a_owed_expired :
  assert property (@(posedge clk) disable iff (!armed)
      (open_q && slot_expired[closing] && !slot_timed_out[closing] &&
       slot_outstanding[closing] != '0) |-> timer_pending_q != '0)
  else $error("mrc_ledger_stream_checker: expired slot with blocks outstanding and no timeout");

  a_owed_count :
  assert property (@(posedge clk) disable iff (!armed)
      open_q |-> ((fb_slot_hit != '0 || fb_alloc == '0) && fb_slot_hit != 2'b11 &&
                  (fb_slot_hit & slot_timed_out) == '0 &&
                  !((fe_valid || timer_pending_q[1]) && fb_slot_hit[closing])))
  else $error("mrc_ledger_stream_checker: feedback counted on slots %b", fb_slot_hit);

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    a_owed_reopen :
    assert property (@(posedge clk) disable iff (!armed)
        (open_q && (!slot_valid[slot] ||
                    (fe_valid && slot[0] == closing))) |->
        (slot_valid[slot] ? (slot_done[slot] && (slot_timed_out[slot] || slot_out_alloc[slot] == '0)) :
                            (slot_outstanding[slot] == '0 && slot_out_alloc[slot] == '0 &&
                             !slot_timed_out[slot])))
    else
      $error(
          "mrc_ledger_stream_checker: slot %0d reopened or unopened with %0d blocks and %0d owed",
          slot,
          slot_outstanding[slot],
          slot_out_alloc[slot]
      );
  end

endmodule

bind mrc_ledger_stream mrc_ledger_stream_checker u_mrc_ledger_stream_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .setup_valid     (setup_valid),
    .flush           (flush),
    .fe_valid        (fe_valid),
    .fb_slot_hit     (fb_slot_hit),
    .fb_alloc        (fb_alloc),
    .wb_valid        (wb_valid),
    .current_q       (current_q),
    .timer_armed_q   (timer_armed_q),
    .timer_pending_q (timer_pending_q),
    .alloc_total     (alloc_total_q),
    .released        (released_q),
    .slot_valid      (slot_valid),
    .slot_expired    (slot_expired),
    .slot_done       (slot_done),
    .slot_timed_out  (slot_timed_out),
    .slot_outstanding(slot_outstanding),
    .slot_out_alloc  (slot_out_alloc)
);
