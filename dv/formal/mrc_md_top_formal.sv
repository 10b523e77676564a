// Formal harness of mrc_md_top with the lanes and cost units reduced to their timing.
module mrc_md_top_formal
  import mrc_md_pkg::*;
#(
    parameter int unsigned NUM_PORTS        = 2,
    parameter int unsigned NUM_STREAMS      = 4,
    parameter bit          CHECK_INVARIANTS = 1'b1
) (
    input logic clk,

    // APB, free in every cycle
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [15:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [ 3:0] apb_pstrb,
    input logic [ 2:0] apb_pprot,

    // Beats and decision ready, free but for the block number of a first beat
    input logic         [NUM_PORTS-1:0] pipe_md_beat_valid,
    input mrc_md_beat_t [NUM_PORTS-1:0] pipe_md_beat,
    input logic         [NUM_PORTS-1:0] pipe_md_dec_ready
);

  localparam int unsigned COUNT_W = 5;  // block sequence numbers, far above the eight credits
  localparam int unsigned TIMER_W = 5;
  localparam int unsigned CREDIT_W = $clog2(MD_DEC_DEPTH + 1);
  localparam int unsigned HOLD_STAGES = MD_BANK_HOLD - 1;
  localparam int unsigned COST_DELAY = MD_LANE_LATENCY + MD_COST_LATENCY;
  localparam int unsigned FLIGHT = COST_DELAY + 1;  // the slot register, then the cost unit
  localparam int unsigned DEC_QUEUE_DEPTH = MD_DEC_DEPTH - 1;
  localparam int unsigned PENDING_INDEX_W = $clog2(MD_DEC_DEPTH);
  localparam int unsigned DEC_INDEX_W = $clog2(DEC_QUEUE_DEPTH);
  localparam int unsigned DECISION_LIMIT = 24;  // cycles from closing beat to decision
  localparam int unsigned DRAIN_CYCLES = MD_BANK_HOLD + 1;  // claim low from c + 17
  localparam int unsigned ARRIVAL = COST_DELAY + 2;  // result of a close accepted in cycle c

  // RESET
  // The first cycle is in reset. The engine's synchronizer releases its own
  // reset two cycles later, and the harness state follows that reset.
  logic reset_done_q = 1'b0;
  logic rst_n;
  logic engine_rst_n;

  always_ff @(posedge clk) begin
    reset_done_q <= 1'b1;
  end

  assign rst_n = reset_done_q;
  assign engine_rst_n = u_md.rst_sync_n;

  // DESIGN
  logic         [NUM_PORTS-1:0] md_pipe_beat_ready;
  logic         [NUM_PORTS-1:0] md_pipe_dec_valid;
  mrc_md_dec_t  [NUM_PORTS-1:0] md_pipe_dec;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic md_host_irq;

  mrc_md_top #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_md (
      .clk               (clk),
      .rst_n             (rst_n),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_paddr         (apb_paddr),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_pprot         (apb_pprot),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .pipe_md_beat_valid(pipe_md_beat_valid),
      .md_pipe_beat_ready(md_pipe_beat_ready),
      .pipe_md_beat      (pipe_md_beat),
      .md_pipe_dec_valid (md_pipe_dec_valid),
      .pipe_md_dec_ready (pipe_md_dec_ready),
      .md_pipe_dec       (md_pipe_dec),
      .md_host_irq       (md_host_irq)
  );

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port

    // PIN EVENTS
    logic beat_accept;
    logic first_accept;
    logic dec_take;
    logic open_pin_q;  // a block is open after every accepted beat

    assign beat_accept = pipe_md_beat_valid[port] && md_pipe_beat_ready[port];
    assign first_accept = beat_accept && pipe_md_beat[port].first;
    assign dec_take = md_pipe_dec_valid[port] && pipe_md_dec_ready[port];

    always_ff @(posedge clk or negedge engine_rst_n) begin
      if (!engine_rst_n) begin
        open_pin_q <= 1'b0;
      end else if (beat_accept && (pipe_md_beat[port].first || open_pin_q)) begin
        open_pin_q <= !pipe_md_beat[port].last;
      end
    end

    // BLOCK SEQUENCE
    // The k-th first beat of the port carries k in the low bits of its block
    // field, so the decisions must show 0, 1, 2 and so on. No control path of
    // the port reads the block field.
    logic [COUNT_W-1:0] accepted_q;  // first beats accepted
    logic [COUNT_W-1:0] pushed_q;  // blocks closed into the pending FIFO
    logic [COUNT_W-1:0] arrived_q;  // cost results
    logic [COUNT_W-1:0] taken_q;  // decisions taken
    logic close_push;
    logic result_valid;

    assign close_push = u_md.g_port[port].u_port.close_s1;
    assign result_valid = u_md.g_port[port].cost_port_result_valid;

    always_ff @(posedge clk or negedge engine_rst_n) begin
      if (!engine_rst_n) begin
        accepted_q <= '0;
        pushed_q   <= '0;
        arrived_q  <= '0;
        taken_q    <= '0;
      end else begin
        accepted_q <= accepted_q + COUNT_W'(first_accept);
        pushed_q   <= pushed_q + COUNT_W'(close_push);
        arrived_q  <= arrived_q + COUNT_W'(result_valid);
        taken_q    <= taken_q + COUNT_W'(dec_take);
      end
    end

    assume property (@(posedge clk) !(pipe_md_beat_valid[port] && pipe_md_beat[port].first) ||
        pipe_md_beat[port].header.block[COUNT_W-1:0] == accepted_q);

    // PORT STATE
    logic [CREDIT_W-1:0] credits;
    logic credit_take;
    logic beat_blocked;
    logic beat_valid;
    mrc_md_beat_t beat;
    logic first_s1;
    logic early_s1;
    logic open;
    logic held;
    logic open_after;
    logic [COUNT_W-1:0] open_block;
    logic pending_push_ready;
    logic pending_valid;
    logic [CREDIT_W-1:0] pending_count;
    logic dec_queue_push;
    logic dec_queue_push_ready;
    logic dec_valid;
    logic [CREDIT_W-1:0] dec_count;
    logic [FLIGHT-1:0] flight;  // close slots waiting for their result, youngest first

    assign credits = u_md.g_port[port].u_port.credits_q;
    assign credit_take = u_md.g_port[port].u_port.credit_take;
    assign beat_blocked = u_md.g_port[port].u_port.beat_blocked_q;
    assign beat_valid = u_md.g_port[port].u_port.beat_valid_q;
    assign beat = u_md.g_port[port].u_port.beat_q;
    assign first_s1 = u_md.g_port[port].u_port.first_s1;
    assign early_s1 = u_md.g_port[port].u_port.early_s1;
    assign open = u_md.g_port[port].u_port.open_q;
    assign held = u_md.g_port[port].u_port.held_q;
    assign open_after = u_md.g_port[port].u_port.open_after_s1;
    assign open_block = u_md.g_port[port].u_port.block_number_q[COUNT_W-1:0];
    assign pending_push_ready = u_md.g_port[port].u_port.pending_push_ready;
    assign pending_valid = u_md.g_port[port].u_port.pending_valid;
    assign pending_count = u_md.g_port[port].u_port.pending_count;
    assign dec_queue_push = u_md.g_port[port].u_port.dec_queue_push;
    assign dec_queue_push_ready = u_md.g_port[port].u_port.dec_queue_push_ready;
    assign dec_valid = u_md.g_port[port].u_port.dec_valid_q;
    assign dec_count = CREDIT_W'(u_md.g_port[port].u_port.u_dec_fifo.count_q);
    assign flight = {u_md.g_port[port].u_cost.close_q, u_md.g_port[port].u_port.slot_close_q};

    // CREDITS AND QUEUES
    a_credits_in_range :
    assert property (@(posedge clk) credits <= CREDIT_W'(MD_DEC_DEPTH));

    a_credit_taken_when_free :
    assert property (@(posedge clk) !credit_take || credits != '0);

    a_pending_push_room :
    assert property (@(posedge clk) !close_push || pending_push_ready);

    a_result_has_pending :
    assert property (@(posedge clk) !result_valid || pending_valid);

    a_dec_push_room :
    assert property (@(posedge clk) !dec_queue_push || dec_queue_push_ready);

    // ORDER AND EXACTLY ONCE
    a_dec_has_block :
    assert property (@(posedge clk) !md_pipe_dec_valid[port] || accepted_q != taken_q);

    a_dec_in_order :
    assert property (@(posedge clk) !md_pipe_dec_valid[port] ||
        md_pipe_dec[port].block[COUNT_W-1:0] == taken_q);

    // BANK CLAIMS
    // The quiet count is the number of cycles since the last accepted first
    // or closing beat, while no block is open.
    logic [TIMER_W-1:0] quiet_q;

    always_ff @(posedge clk or negedge engine_rst_n) begin
      if (!engine_rst_n) begin
        quiet_q <= TIMER_W'(DRAIN_CYCLES);
      end else if (open_pin_q || first_accept) begin
        quiet_q <= TIMER_W'(1);
      end else begin
        quiet_q <= quiet_q + TIMER_W'(quiet_q != '1);
      end
    end

    for (genvar bank = 0; bank < MD_NUM_BANKS; bank++) begin : g_bank
      logic [MD_CLAIM_W-1:0] claim_count;
      logic [1:0] release_due;
      logic claim;

      assign claim_count = u_md.g_port[port].u_port.claim_count_q[bank];
      assign release_due = u_md.g_port[port].u_port.release_q[HOLD_STAGES-1][bank];
      assign claim = u_md.port_regs_claim[port][bank];

      a_claim_no_underflow :
      assert property (@(posedge clk) MD_CLAIM_W'(release_due) <= claim_count);

      a_claim_drains :
      assert property (@(posedge clk) quiet_q < TIMER_W'(DRAIN_CYCLES) ||
          (claim_count == '0 && !claim));
    end

    // DECISION LATENCY
    // One block is watched, picked by a free constant sequence number, from
    // the acceptance of its closing beat (cycle c) to its decision. The timer
    // reads k in cycle c + k. A block closed by an early first beat that is
    // also a last beat (a held close) is closed in stage 1 a cycle later.
    logic [COUNT_W-1:0] watch_q;  // no reset and never written, so a free constant
    logic watch_close;
    logic watch_held_close;
    logic watch_shown;
    logic waiting_q;
    logic held_q;
    logic ready_q;  // decision ready high in every cycle from c on
    logic [TIMER_W-1:0] timer_q;

    always_ff @(posedge clk) begin
      watch_q <= watch_q;
    end

    assign watch_held_close = first_accept && pipe_md_beat[port].last && open_pin_q &&
        accepted_q == watch_q;
    assign watch_close = (beat_accept && open_pin_q &&
        (pipe_md_beat[port].first || pipe_md_beat[port].last) &&
        accepted_q - 1'b1 == watch_q) ||
        (first_accept && pipe_md_beat[port].last && accepted_q == watch_q);
    assign watch_shown = md_pipe_dec_valid[port] &&
        md_pipe_dec[port].block[COUNT_W-1:0] == watch_q;

    always_ff @(posedge clk or negedge engine_rst_n) begin
      if (!engine_rst_n) begin
        waiting_q <= 1'b0;
        held_q    <= 1'b0;
        ready_q   <= 1'b0;
        timer_q   <= '0;
      end else if (watch_close) begin
        waiting_q <= 1'b1;
        held_q    <= watch_held_close;
        ready_q   <= pipe_md_dec_ready[port];
        timer_q   <= TIMER_W'(1);
      end else if (waiting_q) begin
        waiting_q <= !watch_shown;
        ready_q   <= ready_q && pipe_md_dec_ready[port];
        timer_q   <= timer_q + TIMER_W'(timer_q != '1);
      end
    end

    a_decision_in_time :
    assert property (@(posedge clk) !waiting_q || !ready_q ||
        timer_q <= TIMER_W'(DECISION_LIMIT));

    // REACH
    // The cover task shows that the states behind the assertions are reached.
    if (port == 0) begin : g_cover
      c_held_close_decided :
      cover property (@(posedge clk) waiting_q && ready_q && held_q && watch_shown);

      c_decision_at_arrival :
      cover property (@(posedge clk) waiting_q && ready_q && watch_shown &&
          timer_q == TIMER_W'(ARRIVAL + 1));

      c_no_credit :
      cover property (@(posedge clk) credits == '0);

      c_claim_tail :
      cover property (@(posedge clk) quiet_q == TIMER_W'(MD_BANK_HOLD) &&
          u_md.port_regs_claim[port] != '0);

      c_decision_queued :
      cover property (@(posedge clk) dec_count >= CREDIT_W'(2));
    end

    // INVARIANTS
    // Every block of the port from the oldest decision not taken to the newest
    // first beat is placed by the counters: the output register, the decision
    // FIFO, the pending FIFO (one close slot in flight for each), then the
    // blocks not yet closed in stage 1.
    logic [COUNT_W-1:0] outstanding;
    logic [COUNT_W-1:0] decided;
    logic [COUNT_W-1:0] pending;
    logic [COUNT_W-1:0] unpushed;
    logic [COUNT_W-1:0] stage_blocks;
    logic [FLIGHT-1:0][COUNT_W-1:0] older;  // closes in flight older than each position
    logic [COUNT_W-1:0] flight_count;
    logic [MD_DEC_DEPTH-1:0] pending_slot_ok;
    logic [DEC_QUEUE_DEPTH-1:0] dec_slot_ok;
    logic [PENDING_INDEX_W-1:0] pending_read;
    logic [PENDING_INDEX_W-1:0] pending_write;
    logic [DEC_INDEX_W-1:0] dec_read;
    logic [DEC_INDEX_W-1:0] dec_write;

    assign outstanding = accepted_q - taken_q;
    assign decided = arrived_q - taken_q;
    assign pending = pushed_q - arrived_q;
    assign unpushed = accepted_q - pushed_q;
    assign stage_blocks = COUNT_W'(open) + COUNT_W'(first_s1) + COUNT_W'(held && beat.last);
    assign pending_read = u_md.g_port[port].u_port.u_pending_fifo.read_index_q;
    assign pending_write = u_md.g_port[port].u_port.u_pending_fifo.write_index_q;
    assign dec_read = u_md.g_port[port].u_port.u_dec_fifo.read_index_q;
    assign dec_write = u_md.g_port[port].u_port.u_dec_fifo.write_index_q;

    always_comb begin
      older[FLIGHT-1] = '0;
      for (int position = FLIGHT - 2; position >= 0; position--) begin
        older[position] = older[position+1] + COUNT_W'(flight[position+1]);
      end
    end

    assign flight_count = older[0] + COUNT_W'(flight[0]);

    for (genvar slot = 0; slot < MD_DEC_DEPTH; slot++) begin : g_pending_slot
      logic [PENDING_INDEX_W-1:0] offset;
      logic [MD_BLOCK_W-1:0] block;

      assign offset = PENDING_INDEX_W'(slot) - pending_read;
      assign block = u_md.g_port[port].u_port.u_pending_fifo.entry_q[slot][MD_STATUS_W+:MD_BLOCK_W];
      assign pending_slot_ok[slot] = COUNT_W'(offset) >= COUNT_W'(pending_count) ||
          block[COUNT_W-1:0] == arrived_q + COUNT_W'(offset);
    end

    for (genvar slot = 0; slot < DEC_QUEUE_DEPTH; slot++) begin : g_dec_slot
      logic [DEC_INDEX_W-1:0] offset;
      mrc_md_dec_t entry;

      assign offset = (DEC_INDEX_W'(slot) >= dec_read) ? DEC_INDEX_W'(slot) - dec_read :
          DEC_INDEX_W'(slot + DEC_QUEUE_DEPTH) - dec_read;
      assign entry = u_md.g_port[port].u_port.u_dec_fifo.entry_q[slot];
      assign dec_slot_ok[slot] = COUNT_W'(offset) >= COUNT_W'(dec_count) ||
          entry.block[COUNT_W-1:0] == taken_q + 1'b1 + COUNT_W'(offset);
    end

    // Position of the watched close, counted from the slot register.
    logic [COUNT_W-1:0] watch_ahead;  // decisions not taken before the watched one
    logic [TIMER_W-1:0] stage_cycles;  // cycles from acceptance to the close slot
    logic watch_in_flight;
    logic [TIMER_W-1:0] watch_position;
    logic [FLIGHT-1:0] watch_place_ok;

    assign watch_ahead = watch_q - taken_q;
    assign stage_cycles = TIMER_W'(2) + TIMER_W'(held_q);
    assign watch_in_flight = timer_q >= stage_cycles &&
        32'(timer_q) < 32'(stage_cycles) + FLIGHT;
    assign watch_position = timer_q - stage_cycles;

    for (genvar position = 0; position < FLIGHT; position++) begin : g_watch_place
      assign watch_place_ok[position] = watch_position != TIMER_W'(position) ||
          (flight[position] && older[position] == watch_q - arrived_q);
    end

    if (CHECK_INVARIANTS) begin : g_invariant
      a_pending_pointers :
      assert property (@(posedge clk) pending_count <= CREDIT_W'(MD_DEC_DEPTH) &&
          pending_write == pending_read + PENDING_INDEX_W'(pending_count));

      a_dec_pointers :
      assert property (@(posedge clk) dec_count <= CREDIT_W'(DEC_QUEUE_DEPTH) &&
          dec_read < DEC_INDEX_W'(DEC_QUEUE_DEPTH) &&
          dec_write < DEC_INDEX_W'(DEC_QUEUE_DEPTH) &&
          32'(dec_write) == (32'(dec_read) + 32'(dec_count)) % DEC_QUEUE_DEPTH);

      a_block_count :
      assert property (@(posedge clk) outstanding <= COUNT_W'(MD_DEC_DEPTH) &&
          COUNT_W'(credits) == COUNT_W'(MD_DEC_DEPTH) - outstanding &&
          outstanding == decided + pending + unpushed);

      a_decided_count :
      assert property (@(posedge clk) decided == COUNT_W'(dec_valid) + COUNT_W'(dec_count) &&
          (dec_count == '0 || dec_valid));

      a_pending_count :
      assert property (@(posedge clk) pending == COUNT_W'(pending_count) &&
          pending == flight_count);

      a_stage_count :
      assert property (@(posedge clk) unpushed == stage_blocks);

      a_stage_state :
      assert property (@(posedge clk) open_pin_q == open_after &&
          (beat_blocked || credits != '0) && (!early_s1 || beat_blocked) &&
          (!held || (!beat_valid && beat.first && open == !beat.last)));

      a_stage_blocks :
      assert property (@(posedge clk) (!open || open_block == pushed_q) &&
          (!held || open_block == accepted_q - 1'b1) &&
          (!first_s1 || beat.header.block[COUNT_W-1:0] == accepted_q - 1'b1));

      a_queue_blocks :
      assert property (@(posedge clk) &pending_slot_ok && &dec_slot_ok &&
          (!dec_valid || u_md.g_port[port].u_port.dec_q.block[COUNT_W-1:0] == taken_q));

      // Claims
      // Two blocks release in one cycle only through an early first beat that
      // is also a last beat, and the cycles on either side release nothing,
      // so the stages never sum past the count's width.
      logic [HOLD_STAGES-1:0][2:0] release_total;
      logic [HOLD_STAGES-2:0] release_spaced;

      for (genvar stage = 0; stage < HOLD_STAGES; stage++) begin : g_release_total
        assign release_total[stage] = 3'(u_md.g_port[port].u_port.release_q[stage][0]) +
            3'(u_md.g_port[port].u_port.release_q[stage][1]);
      end

      for (genvar stage = 0; stage < HOLD_STAGES - 1; stage++) begin : g_release_spaced
        assign release_spaced[stage] = 4'(release_total[stage]) + 4'(release_total[stage+1]) <= 4'd2;
      end

      a_release_spacing :
      assert property (@(posedge clk) &release_spaced &&
          (release_total[0] == '0 || held || !open) && (release_total[0] < 3'd2 || held));

      for (genvar bank = 0; bank < MD_NUM_BANKS; bank++) begin : g_claim
        logic [MD_CLAIM_W-1:0] release_sum;
        logic [HOLD_STAGES-1:0] release_late_ok;  // nothing released after the quiet began

        always_comb begin
          release_sum = MD_CLAIM_W'(open && u_md.g_port[port].u_port.block_passed &&
              u_md.g_port[port].u_port.block_bank_q == 1'(bank));
          for (int stage = 0; stage < HOLD_STAGES; stage++) begin
            release_sum += MD_CLAIM_W'(u_md.g_port[port].u_port.release_q[stage][bank]);
          end
        end

        for (genvar stage = 0; stage < HOLD_STAGES; stage++) begin : g_stage
          assign release_late_ok[stage] = 32'(quiet_q) < stage + 3 ||
              u_md.g_port[port].u_port.release_q[stage][bank] == '0;
        end

        a_claim_count :
        assert property (@(posedge clk)
            u_md.g_port[port].u_port.claim_count_q[bank] == release_sum &&
            u_md.g_port[port].u_port.claim_q[bank] == (release_sum != '0));

        a_claim_quiet :
        assert property (@(posedge clk) &release_late_ok);
      end

      a_quiet_stage :
      assert property (@(posedge clk) (quiet_q < TIMER_W'(2) ||
          (!open_pin_q && !open && !first_s1)) && (quiet_q < TIMER_W'(3) || !held));

      // Watched block
      a_watch_range :
      assert property (@(posedge clk) !waiting_q ||
          (timer_q != '0 && watch_ahead < outstanding));

      a_watch_stage :
      assert property (@(posedge clk) !waiting_q ||
          ((timer_q != TIMER_W'(1) || held_q || (watch_q == pushed_q && close_push)) &&
           (timer_q != TIMER_W'(1) || !held_q ||
            (watch_q == pushed_q + 1'b1 && early_s1 && beat.last)) &&
           (timer_q != TIMER_W'(2) || !held_q ||
            (watch_q == pushed_q && held && beat.last))));

      a_watch_place :
      assert property (@(posedge clk) !waiting_q || !watch_in_flight || &watch_place_ok);

      a_watch_arrived :
      assert property (@(posedge clk) !waiting_q ||
          32'(timer_q) < 32'(stage_cycles) + FLIGHT || watch_ahead < decided);

      a_watch_timer :
      assert property (@(posedge clk) !waiting_q || !ready_q ||
          32'(watch_ahead) + 32'(timer_q) <= ARRIVAL + 1 + 32'(held_q));
    end
  end

endmodule
