// Frame slots, buffer level and allocation totals of one stream.
module mrc_ledger_stream
  import mrc_pkg::*;
#(
    localparam int unsigned DELTA_W = BITS_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Stream setup
    input logic            setup_valid,
    input mrc_ledger_cfg_t setup_cfg,
    input logic            flush,        // the stream's generation advances

    // Committed rate and buffer size
    input logic               update_valid,
    input mrc_ledger_update_t update_cfg,

    // Frame end
    input logic                fe_valid,
    input logic [ FRAME_W-1:0] fe_next_frame,
    input logic [CYCLES_W-1:0] fe_deadline,
    input logic                fe_expire_now,   // timeout of 0 cycles
    input logic                fe_expire_next,  // timeout of 1 cycle
    input logic [CYCLES_W-1:0] timestamp_low,

    // Counted feedback, zero when none counts
    input logic        [        1:0] fb_slot_hit,
    input logic        [ BITS_W-1:0] fb_bits,
    input logic        [ALLOC_W-1:0] fb_alloc,
    input logic signed [DELTA_W-1:0] fb_delta,     // bits minus allocation

    // Served writeback
    input logic               wb_valid,
    input logic               wb_slot,
    input logic [ALLOC_W-1:0] wb_alloc,
    input logic [ PORT_W-1:0] wb_port,

    // Stream state
    output mrc_sample_t               sample,
    output logic        [FBITS_W-1:0] alloc_total,
    output logic                      current_slot,
    output logic        [ PORT_W-1:0] owner_port,

    // Slot state
    output logic [1:0]              slot_valid,
    output logic [1:0][FRAME_W-1:0] slot_frame,
    output logic [1:0]              slot_expired,
    output logic [1:0]              slot_done,
    output logic [1:0]              slot_timed_out,
    output logic [1:0][FBITS_W-1:0] slot_committed,
    output logic [1:0][FBITS_W-1:0] slot_alloc,
    output logic [1:0][BLOCK_W-1:0] slot_outstanding,
    output logic [1:0][FBITS_W-1:0] slot_out_alloc,

    // Error events of this cycle
    output logic overflow,
    output logic underflow,
    output logic timeout
);

  localparam int unsigned BUFFER_W = FBITS_W + 2;  // buffer arithmetic without wrap
  localparam logic signed [BUFFER_W-1:0] FULLNESS_MAX = BUFFER_W'((64'd1 << (FBITS_W - 1)) - 1);

  typedef struct packed {
    logic valid;
    logic [FRAME_W-1:0] frame;
    logic closed;  // frame end taken
    logic expired;  // feedback no longer counts
    logic timed_out;  // expired with blocks outstanding
    logic [FBITS_W-1:0] committed;
    logic [FBITS_W-1:0] correction;  // committed minus fed-back allocation
    logic [FBITS_W-1:0] alloc;
    logic [BLOCK_W-1:0] outstanding;
    logic [FBITS_W-1:0] out_alloc;
  } slot_t;

  slot_t [1:0] slot_q;
  slot_t [1:0] slot_d;
  logic signed [FBITS_W-1:0] fullness_q;
  logic signed [FBITS_W-1:0] fullness_d;
  logic [FBITS_W-1:0] alloc_total_q;
  logic [FBITS_W-1:0] released_q;
  logic [FBITS_W-1:0] bits_per_frame_q;
  logic [FBITS_W-1:0] buf_size_q;
  logic update_pending_q;
  logic [FBITS_W-1:0] update_bits_per_frame_q;
  logic [FBITS_W-1:0] update_buf_size_q;
  logic current_q;
  logic [PORT_W-1:0] owner_q;
  logic [CYCLES_W-1:0] deadline_q;
  logic timer_armed_q;
  logic [1:0] timer_pending_q;  // deadline seen one and two cycles ago

  logic fb_any;
  logic [1:0] slot_wb_hit;
  logic closing_slot;
  logic timer_hit;
  logic timeout_fire;
  logic [FBITS_W-1:0] timeout_alloc;
  logic signed [BUFFER_W-1:0] level_sum;
  logic signed [FBITS_W-1:0] level_fed;
  logic signed [BUFFER_W-1:0] level_drained;

  assign fb_any = |fb_slot_hit;

  // TIMEOUT
  // The deadline is the cycle after the timeout cycle. The slot stops
  // counting from the next cycle and the estimate lands two cycles later,
  // which lines both up with feedback accepted in the timeout cycle.
  assign closing_slot = !current_q;
  assign timer_hit = timer_armed_q && timestamp_low == deadline_q;
  assign timeout_fire = timer_pending_q[1] && !flush && slot_q[closing_slot].outstanding != '0;
  assign timeout_alloc = timeout_fire ? slot_q[closing_slot].out_alloc : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deadline_q      <= '0;
      timer_armed_q   <= 1'b0;
      timer_pending_q <= '0;
    end else if (setup_valid || flush) begin
      timer_armed_q   <= 1'b0;
      timer_pending_q <= '0;
    end else if (fe_valid) begin
      deadline_q      <= fe_deadline;
      timer_armed_q   <= !fe_expire_now && !fe_expire_next;
      timer_pending_q <= {fe_expire_now, fe_expire_next};
    end else begin
      timer_armed_q   <= timer_armed_q && !timer_hit;
      timer_pending_q <= {timer_pending_q[0], timer_hit};
    end
  end

  // SLOT UPDATE
  assign slot_wb_hit = wb_valid ? (wb_slot ? 2'b10 : 2'b01) : 2'b00;

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      slot_d[slot] = slot_q[slot];

      if (fb_slot_hit[slot]) begin
        slot_d[slot].committed  = slot_q[slot].committed + FBITS_W'(fb_bits);
        slot_d[slot].correction = slot_q[slot].correction + FBITS_W'(fb_delta);
      end
      if (fb_slot_hit[slot] || slot_wb_hit[slot]) begin
        slot_d[slot].outstanding = slot_q[slot].outstanding + BLOCK_W'(slot_wb_hit[slot]) -
            BLOCK_W'(fb_slot_hit[slot]);
        slot_d[slot].out_alloc = slot_q[slot].out_alloc +
            (slot_wb_hit[slot] ? FBITS_W'(wb_alloc) : '0) -
            (fb_slot_hit[slot] ? FBITS_W'(fb_alloc) : '0);
      end
      if (slot_wb_hit[slot]) begin
        slot_d[slot].alloc = slot_q[slot].alloc + FBITS_W'(wb_alloc);
      end

      if (timeout_fire && closing_slot == slot[0]) begin
        slot_d[slot].timed_out = 1'b1;
      end
      if (timer_hit && closing_slot == slot[0]) begin
        slot_d[slot].expired = 1'b1;
      end

      // frame end: close the current slot, open the other for the next frame
      if (fe_valid && current_q == slot[0]) begin
        slot_d[slot].closed = 1'b1;
        if (fe_expire_now || fe_expire_next) begin
          slot_d[slot].expired = 1'b1;
        end
      end
      if (fe_valid && current_q != slot[0]) begin
        slot_d[slot] = '0;
        slot_d[slot].valid = 1'b1;
        slot_d[slot].frame = fe_next_frame;
      end

      if (setup_valid) begin
        slot_d[slot] = '0;
        slot_d[slot].valid = slot == 0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_d;
    end
  end

  // BUFFER LEVEL
  // Feedback of the cycle before a frame end lands with it, and is added
  // before the drain. The fullness is signed and saturates when feedback is
  // added, but the overflow compare takes the exact sum. The buffer size and
  // rate are unsigned.
  assign level_sum = $signed({{(BUFFER_W - FBITS_W) {fullness_q[FBITS_W-1]}}, fullness_q}) +
      $signed(BUFFER_W'(fb_bits));
  assign level_fed = (level_sum > FULLNESS_MAX) ? FBITS_W'(FULLNESS_MAX) : FBITS_W'(level_sum);
  assign level_drained = $signed({{(BUFFER_W - FBITS_W) {level_fed[FBITS_W-1]}}, level_fed}) -
      $signed(BUFFER_W'(bits_per_frame_q));

  assign overflow = fb_any && !setup_valid && level_sum > $signed(BUFFER_W'(buf_size_q));
  assign underflow = fe_valid && !setup_valid && level_drained < 0;
  assign timeout = timeout_fire && !setup_valid;

  always_comb begin
    if (setup_valid) begin
      fullness_d = setup_cfg.buf_init;
    end else if (fe_valid) begin
      fullness_d = level_drained < 0 ? '0 : FBITS_W'(level_drained);
    end else begin
      fullness_d = level_fed;
    end
  end

  // STREAM TOTALS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fullness_q    <= '0;
      alloc_total_q <= '0;
      released_q    <= '0;
    end else begin
      fullness_q <= fullness_d;
      if (setup_valid) begin
        alloc_total_q <= '0;
        released_q    <= '0;
      end else begin
        if (wb_valid) begin
          alloc_total_q <= alloc_total_q + FBITS_W'(wb_alloc);
        end
        if (fb_any || timeout_fire) begin
          released_q <= released_q + FBITS_W'(fb_alloc) + timeout_alloc;
        end
      end
    end
  end

  // COMMITTED RATE
  // An update comes from the job that prepares the first record r of a new
  // structure, which runs between the frame ends of frames r - 2 and r - 1,
  // so it is taken over at the stream's next frame end. That frame end still
  // drains the old rate, and feedback landing with it was accepted before it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_pending_q <= 1'b0;
    end else if (setup_valid) begin
      update_pending_q <= 1'b0;
    end else if (update_valid) begin
      update_pending_q <= 1'b1;
    end else if (fe_valid) begin
      update_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (update_valid) begin
      update_bits_per_frame_q <= update_cfg.bits_per_frame;
      update_buf_size_q       <= update_cfg.buf_size;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bits_per_frame_q <= '0;
      buf_size_q       <= '0;
    end else if (setup_valid) begin
      bits_per_frame_q <= setup_cfg.bits_per_frame;
      buf_size_q       <= setup_cfg.buf_size;
    end else if (fe_valid && update_pending_q) begin
      bits_per_frame_q <= update_bits_per_frame_q;
      buf_size_q       <= update_buf_size_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_q <= 1'b0;
    end else if (setup_valid || fe_valid) begin
      current_q <= !setup_valid && !current_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q <= '0;
    end else if (wb_valid) begin
      owner_q <= wb_port;
    end
  end

  // OUTPUTS
  assign sample.correction = slot_q[current_q].correction;
  assign sample.fullness = fullness_q;
  assign sample.fb_alloc_total = released_q;
  assign alloc_total = alloc_total_q;
  assign current_slot = current_q;
  assign owner_port = owner_q;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{setup_cfg.stream, update_cfg.stream};
  // verilator lint_on UNUSEDSIGNAL

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot_out
    assign slot_valid[slot] = slot_q[slot].valid;
    assign slot_frame[slot] = slot_q[slot].frame;
    assign slot_expired[slot] = slot_q[slot].expired;
    assign slot_done[slot] = slot_q[slot].closed &&
        (slot_q[slot].outstanding == '0 || slot_q[slot].timed_out);
    assign slot_timed_out[slot] = slot_q[slot].timed_out;
    assign slot_committed[slot] = slot_q[slot].committed;
    assign slot_alloc[slot] = slot_q[slot].alloc;
    assign slot_outstanding[slot] = slot_q[slot].outstanding;
    assign slot_out_alloc[slot] = slot_q[slot].out_alloc;
  end

endmodule
