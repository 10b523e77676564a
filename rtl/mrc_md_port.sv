// Beat port of the mode-decision engine.
module mrc_md_port
  import mrc_md_pkg::*;
#(
    parameter int unsigned PORT_INDEX  = 0,
    parameter int unsigned NUM_PORTS   = MD_DEF_NUM_PORTS,
    parameter int unsigned NUM_STREAMS = MD_DEF_NUM_STREAMS
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // The beat ready output carries the reset term.
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Beats
    input  logic         pipe_md_beat_valid,
    output logic         md_pipe_beat_ready,
    input  mrc_md_beat_t pipe_md_beat,

    // Decisions
    output logic        md_pipe_dec_valid,
    input  logic        pipe_md_dec_ready,
    output mrc_md_dec_t md_pipe_dec,

    // Registers
    output mrc_md_lookup_req_t                    port_regs_lookup,
    input  mrc_md_lookup_rsp_t                    regs_port_lookup,
    output logic               [MD_NUM_BANKS-1:0] port_regs_claim,
    output logic                                  port_regs_error_valid,
    output logic               [ MD_STREAM_W-1:0] port_regs_error_stream,
    output logic                                  port_regs_drop,

    // Lanes and cost unit
    output mrc_md_lane_in_t [MD_BLOCKS_PER_BEAT-1:0] port_lane_in,
    output mrc_md_slot_t                             port_cost_slot,
    input  logic                                     cost_port_result_valid,
    input  mrc_md_result_t                           cost_port_result
);

  // SIZES
  localparam int unsigned LANES = MD_BLOCKS_PER_BEAT;
  localparam int unsigned CREDIT_W = $clog2(MD_DEC_DEPTH + 1);
  localparam int unsigned HOLD_STAGES = MD_BANK_HOLD - 1;  // release known one cycle after the beat
  localparam int unsigned RELEASE_W = 2;  // an early first and last beat ends two blocks
  localparam int unsigned DEC_QUEUE_DEPTH = MD_DEC_DEPTH - 1;  // the output register holds one
  localparam bit SPARSE_STREAMS = NUM_STREAMS < (1 << MD_STREAM_W);

  localparam logic [CREDIT_W-1:0] CREDIT_FULL = CREDIT_W'(MD_DEC_DEPTH);
  localparam logic [MD_COUNT_W-1:0] COUNT_MAX = MD_COUNT_W'(MD_MAX_CANDIDATES);
  localparam logic [MD_QP_W-1:0] QP_MAX = MD_QP_W'(MD_QP_MAX);
  localparam logic [MD_LEVEL_W-1:0] LEVEL_MAX = MD_LEVEL_W'(MD_LEVEL_MAX);
  localparam logic [MD_BEAT_INDEX_W-1:0] LAST_BEAT = MD_BEAT_INDEX_W'(MD_BEATS_PER_CAND - 1);
  localparam logic [MD_BEAT_INDEX_W-1:0] CB_BEAT = MD_BEAT_INDEX_W'(MD_LUMA_BEATS);
  localparam logic [MD_BEAT_INDEX_W-1:0] CR_BEAT = MD_BEAT_INDEX_W'(MD_LUMA_BEATS + MD_CB_BEATS);

  typedef struct packed {
    logic [MD_STREAM_W-1:0] stream;
    logic [MD_FRAME_W-1:0] frame;
    logic [MD_BLOCK_W-1:0] block;
    mrc_md_status_e status;
  } port_pending_t;  // a closed block waiting for its cost result

  if (NUM_PORTS < 1 || NUM_PORTS > MD_MAX_PORTS) begin : g_ports_check
    $error("mrc_md_port: NUM_PORTS must be 1 to %0d", MD_MAX_PORTS);
  end

  if (PORT_INDEX >= NUM_PORTS) begin : g_index_check
    $error("mrc_md_port: PORT_INDEX must be below NUM_PORTS");
  end

  if (NUM_STREAMS < 1 || NUM_STREAMS > MD_MAX_STREAMS) begin : g_streams_check
    $error("mrc_md_port: NUM_STREAMS must be 1 to %0d", MD_MAX_STREAMS);
  end

  // INPUT REGISTER
  logic beat_blocked_q;
  logic beat_accept;
  logic beat_valid_q;
  mrc_md_beat_t beat_q;

  // Ready is qualified with the synchronized reset so that it is low in reset
  // and already high in the first cycle after release.
  assign md_pipe_beat_ready = !beat_blocked_q && rst_n;
  assign beat_accept = pipe_md_beat_valid && md_pipe_beat_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= beat_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_accept) begin
      beat_q <= pipe_md_beat;
    end
  end

  // FRAMING STATE
  logic open_q;  // inside a block after every beat up to stage 1
  logic held_q;  // stage 1 delivers the early first beat of the cycle before
  mrc_md_status_e block_status_q;  // header status of the newest block
  logic [MD_CAND_W-1:0] block_last_cand_q;
  logic [MD_CAND_W-1:0] cand_q;  // position of the block's next beat
  logic [MD_BEAT_INDEX_W-1:0] beat_index_q;
  logic past_q;  // the next beat is past 12 * count
  logic kind_bad_q;  // a candidate started with the unused kind

  logic [MD_STREAM_W-1:0] block_stream_q;
  logic [MD_FRAME_W-1:0] block_frame_q;
  logic [MD_BLOCK_W-1:0] block_number_q;
  logic [MD_QP_W-1:0] block_qp_q;
  logic [MD_LAMBDA_F_W-1:0] block_lambda_q;
  logic signed [MD_QP_OFFSET_W-1:0] block_cb_offset_q;
  logic signed [MD_QP_OFFSET_W-1:0] block_cr_offset_q;
  logic block_bank_q;
  logic [MD_ROUND_W-1:0] block_intra_round_q;
  logic [MD_ROUND_W-1:0] block_inter_round_q;
  mrc_md_kind_e cand_kind_q;
  logic [MD_SIDE_W-1:0] cand_side_q;

  // STAGE 1 BEAT
  logic first_s1;  // first beat, looked up this cycle
  logic early_s1;  // first beat that closes the open block
  logic next_s1;  // later beat of the open block
  logic drop_s1;
  logic block_passed;
  logic open_after_s1;

  assign first_s1 = beat_valid_q && beat_q.first;
  assign early_s1 = first_s1 && open_q;
  assign next_s1 = beat_valid_q && !beat_q.first && open_q;
  assign drop_s1 = beat_valid_q && !beat_q.first && !open_q;
  assign block_passed = (block_status_q == MD_STATUS_OK);
  assign open_after_s1 = (first_s1 || next_s1) ? !beat_q.last : open_q;

  // HEADER CHECKS
  logic count_legal_s1;
  logic qp_legal_s1;
  logic level_legal_s1;
  logic stream_known_s1;
  logic header_passed_s1;
  mrc_md_status_e header_status_s1;
  logic [MD_LAMBDA_F_W-1:0] lambda_s1;

  assign count_legal_s1 = (beat_q.header.count != '0) && (beat_q.header.count <= COUNT_MAX);
  assign qp_legal_s1 = (beat_q.header.qp <= QP_MAX);
  assign level_legal_s1 = (beat_q.header.level <= LEVEL_MAX);

  if (SPARSE_STREAMS) begin : g_sparse
    assign stream_known_s1 = (beat_q.header.stream < MD_STREAM_W'(NUM_STREAMS));
  end else begin : g_dense
    assign stream_known_s1 = 1'b1;
  end

  assign port_regs_lookup.valid = first_s1;
  assign port_regs_lookup.stream = beat_q.header.stream;
  assign port_regs_lookup.frame = beat_q.header.frame;
  assign port_regs_lookup.header_ok = count_legal_s1 && qp_legal_s1 && level_legal_s1;

  always_comb begin
    if (!stream_known_s1 || !regs_port_lookup.enabled) begin
      header_status_s1 = MD_STATUS_DISABLED;
    end else if (!regs_port_lookup.bound) begin
      header_status_s1 = MD_STATUS_WRONG_PORT;
    end else if (!count_legal_s1) begin
      header_status_s1 = MD_STATUS_BAD_COUNT;
    end else if (!qp_legal_s1) begin
      header_status_s1 = MD_STATUS_BAD_QP;
    end else if (!level_legal_s1) begin
      header_status_s1 = MD_STATUS_BAD_LEVEL;
    end else begin
      header_status_s1 = MD_STATUS_OK;
    end
  end

  assign header_passed_s1 = (header_status_s1 == MD_STATUS_OK);

  always_comb begin
    lambda_s1 = '0;
    for (int level = 0; level < MD_NUM_LEVELS; level++) begin
      if (beat_q.header.level == MD_LEVEL_W'(level)) begin
        lambda_s1 = regs_port_lookup.cfg.lambda_factor[level];
      end
    end
  end

  // BLOCK REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_status_q    <= MD_STATUS_OK;
      block_last_cand_q <= '0;
    end else if (first_s1) begin
      block_status_q    <= header_status_s1;
      block_last_cand_q <= MD_CAND_W'(beat_q.header.count - 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    if (first_s1) begin
      block_stream_q      <= beat_q.header.stream;
      block_frame_q       <= beat_q.header.frame;
      block_number_q      <= beat_q.header.block;
      block_qp_q          <= beat_q.header.qp;
      block_lambda_q      <= lambda_s1;
      block_cb_offset_q   <= regs_port_lookup.cfg.cb_offset;
      block_cr_offset_q   <= regs_port_lookup.cfg.cr_offset;
      block_bank_q        <= regs_port_lookup.cfg.bank;
      block_intra_round_q <= regs_port_lookup.cfg.intra_round;
      block_inter_round_q <= regs_port_lookup.cfg.inter_round;
    end
  end

  // BEAT POSITION
  logic zero_position_s1;  // beat 0 of its block
  logic in_range_s1;
  logic [MD_CAND_W-1:0] beat_cand_s1;
  logic [MD_BEAT_INDEX_W-1:0] beat_index_s1;
  logic cand_start_s1;
  logic well_formed_s1;

  assign zero_position_s1 = first_s1 || held_q;
  assign in_range_s1 = next_s1 && !past_q;
  assign beat_cand_s1 = zero_position_s1 ? '0 : cand_q;
  assign beat_index_s1 = zero_position_s1 ? '0 : beat_index_q;
  assign cand_start_s1 = (beat_index_s1 == '0);
  assign well_formed_s1 = in_range_s1 && beat_q.last && !kind_bad_q &&
      (cand_q == block_last_cand_q) && (beat_index_q == LAST_BEAT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_q       <= '0;
      beat_index_q <= '0;
      past_q       <= 1'b0;
      kind_bad_q   <= 1'b0;
    end else if (first_s1) begin
      cand_q       <= '0;
      beat_index_q <= MD_BEAT_INDEX_W'(1);
      past_q       <= 1'b0;
      kind_bad_q   <= (beat_q.kind == MD_KIND_UNUSED);
    end else if (in_range_s1) begin
      if (beat_index_q == LAST_BEAT) begin
        beat_index_q <= '0;
        if (cand_q == block_last_cand_q) begin
          past_q <= 1'b1;
        end else begin
          cand_q <= cand_q + 1'b1;
        end
      end else begin
        beat_index_q <= beat_index_q + 1'b1;
      end
      if (cand_start_s1 && beat_q.kind == MD_KIND_UNUSED) begin
        kind_bad_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (first_s1 || (in_range_s1 && cand_start_s1)) begin
      cand_kind_q <= beat_q.kind;
      cand_side_q <= beat_q.side;
    end
  end

  // OPEN BLOCK AND HELD BEAT
  // An early first beat is looked up at once, so that it sees the same
  // register state as any other first beat, but its lanes and slot wait one
  // cycle behind the close of the block it ends. Ready is low in that cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      held_q <= 1'b0;
    end else begin
      open_q <= open_after_s1;
      held_q <= early_s1;
    end
  end

  // LANE FEED
  logic lane_first_s1;
  logic lane_valid_s1;
  mrc_md_kind_e beat_kind_s1;
  logic [MD_SIDE_W-1:0] beat_side_s1;
  logic [MD_QP_W-1:0] qpc_cb;
  logic [MD_QP_W-1:0] qpc_cr;
  logic [MD_QP_W-1:0] lane_qp_s1;
  logic [MD_ROUND_W-1:0] intra_round_s1;
  logic [MD_ROUND_W-1:0] inter_round_s1;
  logic bank_s1;

  assign lane_first_s1 = (first_s1 && !open_q && header_passed_s1) || (held_q && block_passed);
  assign lane_valid_s1 = lane_first_s1 || (in_range_s1 && block_passed);
  assign beat_kind_s1 = cand_start_s1 ? beat_q.kind : cand_kind_q;
  assign beat_side_s1 = cand_start_s1 ? beat_q.side : cand_side_q;

  // The chroma QPs are taken from the block registers, so the mapping sits
  // after a flop both for the lanes and for the slot of the block's first beat.
  assign qpc_cb = md_chroma_qp(block_qp_q, block_cb_offset_q);
  assign qpc_cr = md_chroma_qp(block_qp_q, block_cr_offset_q);

  assign intra_round_s1 = first_s1 ? regs_port_lookup.cfg.intra_round : block_intra_round_q;
  assign inter_round_s1 = first_s1 ? regs_port_lookup.cfg.inter_round : block_inter_round_q;
  assign bank_s1 = first_s1 ? regs_port_lookup.cfg.bank : block_bank_q;

  always_comb begin
    if (beat_index_s1 >= CR_BEAT) begin
      lane_qp_s1 = qpc_cr;
    end else if (beat_index_s1 >= CB_BEAT) begin
      lane_qp_s1 = qpc_cb;
    end else if (first_s1) begin
      lane_qp_s1 = beat_q.header.qp;
    end else begin
      lane_qp_s1 = block_qp_q;
    end
  end

  logic lane_valid_q;
  mrc_md_block4_t [LANES-1:0] lane_residual_q;
  logic [MD_QP_W-1:0] lane_qp_q;
  logic [MD_ROUND_W-1:0] lane_rounding_q;
  logic lane_skip_q;
  logic lane_chroma_q;
  logic lane_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_q <= 1'b0;
    end else begin
      lane_valid_q <= lane_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_valid_s1) begin
      lane_residual_q <= beat_q.residual;
      lane_qp_q       <= lane_qp_s1;
      lane_rounding_q <= (beat_kind_s1 == MD_KIND_INTRA) ? intra_round_s1 : inter_round_s1;
      lane_skip_q     <= (beat_kind_s1 == MD_KIND_SKIP);
      lane_chroma_q   <= (beat_index_s1 >= CB_BEAT);
      lane_bank_q     <= bank_s1;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign port_lane_in[lane].valid = lane_valid_q;
    assign port_lane_in[lane].residual = lane_residual_q[lane];
    assign port_lane_in[lane].qp = lane_qp_q;
    assign port_lane_in[lane].rounding = lane_rounding_q;
    assign port_lane_in[lane].skip = lane_skip_q;
    assign port_lane_in[lane].chroma = lane_chroma_q;
    assign port_lane_in[lane].bank = lane_bank_q;
  end

  // CLOSE
  // The block that closes with this cycle's slot is the open block (closing
  // beat or early first beat), or the stage 1 beat's own block when it is a
  // first and last beat, in its lookup cycle or its held cycle.
  logic close_open_s1;
  logic close_first_s1;
  logic close_s1;
  logic close_known_s1;
  logic close_failed_s1;
  mrc_md_status_e open_status_s1;  // status of the open block if it closes now
  mrc_md_status_e close_status_s1;
  port_pending_t close_entry_s1;

  assign close_open_s1 = early_s1 || (next_s1 && beat_q.last);
  assign close_first_s1 = first_s1 && !open_q && beat_q.last;
  assign close_s1 = close_open_s1 || close_first_s1 || (held_q && beat_q.last);

  always_comb begin
    if (!block_passed) begin
      open_status_s1 = block_status_q;
    end else if (well_formed_s1) begin
      open_status_s1 = MD_STATUS_OK;
    end else begin
      open_status_s1 = MD_STATUS_FORMAT;
    end
  end

  // A one-beat block is never well formed.
  always_comb begin
    if (!close_first_s1) begin
      close_status_s1 = open_status_s1;
    end else if (header_passed_s1) begin
      close_status_s1 = MD_STATUS_FORMAT;
    end else begin
      close_status_s1 = header_status_s1;
    end
  end

  assign close_failed_s1 = close_first_s1 || (open_status_s1 != MD_STATUS_OK);

  assign close_entry_s1.stream = close_first_s1 ? beat_q.header.stream : block_stream_q;
  assign close_entry_s1.frame = close_first_s1 ? beat_q.header.frame : block_frame_q;
  assign close_entry_s1.block = close_first_s1 ? beat_q.header.block : block_number_q;
  assign close_entry_s1.status = close_status_s1;

  if (SPARSE_STREAMS) begin : g_close_sparse
    assign close_known_s1 = (close_entry_s1.stream < MD_STREAM_W'(NUM_STREAMS));
  end else begin : g_close_dense
    assign close_known_s1 = 1'b1;
  end

  // COST SLOT
  logic slot_beat_valid_q;
  logic slot_block_first_q;
  logic slot_close_q;
  logic [MD_CAND_W-1:0] slot_cand_q;
  logic [MD_BEAT_INDEX_W-1:0] slot_beat_q;
  mrc_md_kind_e slot_kind_q;
  logic [MD_SIDE_W-1:0] slot_side_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_beat_valid_q  <= 1'b0;
      slot_block_first_q <= 1'b0;
      slot_close_q       <= 1'b0;
    end else begin
      slot_beat_valid_q  <= lane_valid_s1;
      slot_block_first_q <= lane_first_s1;
      slot_close_q       <= close_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_valid_s1) begin
      slot_cand_q <= beat_cand_s1;
      slot_beat_q <= beat_index_s1;
      slot_kind_q <= beat_kind_s1;
      slot_side_q <= beat_side_s1;
    end
  end

  // The block fields come from the block registers, which hold the block of
  // every first-beat slot in its cycle because the next lookup writes them at
  // the end of that cycle at the earliest.
  assign port_cost_slot.beat_valid = slot_beat_valid_q;
  assign port_cost_slot.block_first = slot_block_first_q;
  assign port_cost_slot.cand = slot_cand_q;
  assign port_cost_slot.beat = slot_beat_q;
  assign port_cost_slot.kind = slot_kind_q;
  assign port_cost_slot.side = slot_side_q;
  assign port_cost_slot.qp = block_qp_q;
  assign port_cost_slot.qpc_cb = qpc_cb;
  assign port_cost_slot.qpc_cr = qpc_cr;
  assign port_cost_slot.lambda_factor = block_lambda_q;
  assign port_cost_slot.close = slot_close_q;

  // ERRORS AND DROPS
  // An early first and last beat ends two blocks in one cycle, and the one
  // error port can report only one. The old block is reported in its own
  // cycle and the new one in the held cycle, even on the same stream, so that
  // a clear between the two cannot lose the second.
  assign port_regs_error_valid = close_s1 && close_known_s1 && close_failed_s1;
  assign port_regs_error_stream = close_entry_s1.stream;
  assign port_regs_drop = drop_s1;

  // BANK CLAIMS
  logic [MD_NUM_BANKS-1:0] claim_add_s1;
  logic [MD_NUM_BANKS-1:0][RELEASE_W-1:0] release_s1;
  logic [HOLD_STAGES-1:0][MD_NUM_BANKS-1:0][RELEASE_W-1:0] release_q;
  logic [MD_NUM_BANKS-1:0][MD_CLAIM_W-1:0] claim_count_q;
  logic [MD_NUM_BANKS-1:0] claim_q;

  for (genvar bank = 0; bank < MD_NUM_BANKS; bank++) begin : g_claim
    logic release_open;
    logic release_first;
    logic [MD_CLAIM_W-1:0] release_count;
    logic [MD_CLAIM_W-1:0] count_kept;

    assign claim_add_s1[bank] = first_s1 && header_passed_s1 &&
        (regs_port_lookup.cfg.bank == 1'(bank));
    assign release_open = close_open_s1 && block_passed && (block_bank_q == 1'(bank));
    assign release_first = claim_add_s1[bank] && beat_q.last;
    assign release_s1[bank] = RELEASE_W'(release_open) + RELEASE_W'(release_first);

    // The late lookup answer only selects between two prepared sums.
    assign release_count = MD_CLAIM_W'(release_q[HOLD_STAGES-1][bank]);
    assign count_kept = claim_count_q[bank] - release_count;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        claim_count_q[bank] <= '0;
        claim_q[bank]       <= 1'b0;
      end else begin
        claim_count_q[bank] <= claim_add_s1[bank] ? count_kept + 1'b1 : count_kept;
        claim_q[bank]       <= claim_add_s1[bank] || (count_kept != '0);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= '0;
    end else begin
      release_q <= {release_q[HOLD_STAGES-2:0], release_s1};
    end
  end

  assign port_regs_claim = claim_q;

  // PENDING CLOSES
  /* verilator lint_off UNUSEDSIGNAL */
  logic pending_push_ready;  // always high by the credits, read by the checker
  logic [CREDIT_W-1:0] pending_count;  // read by the checker
  logic pending_valid;  // always high at a result, read by the checker
  /* verilator lint_on UNUSEDSIGNAL */
  port_pending_t pending_head;

  mrc_fifo #(
      .WIDTH($bits(port_pending_t)),
      .DEPTH(MD_DEC_DEPTH)
  ) u_pending_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(close_s1),
      .push_ready(pending_push_ready),
      .push_data (close_entry_s1),
      .pop_valid (pending_valid),
      .pop_ready (cost_port_result_valid),
      .pop_data  (pending_head),
      .count     (pending_count)
  );

  // DECISION QUEUE
  mrc_md_dec_t dec_arrive;
  logic dec_take;
  logic dec_out_free;
  logic dec_queue_valid;
  logic dec_load_queue;
  logic dec_load_direct;
  logic dec_queue_push;
  /* verilator lint_off UNUSEDSIGNAL */
  logic dec_queue_push_ready;  // always high by the credits, read by the checker
  /* verilator lint_on UNUSEDSIGNAL */
  mrc_md_dec_t dec_queue_head;
  logic dec_valid_q;
  mrc_md_dec_t dec_q;

  assign dec_arrive.stream = pending_head.stream;
  assign dec_arrive.frame = pending_head.frame;
  assign dec_arrive.block = pending_head.block;
  assign dec_arrive.status = pending_head.status;
  assign dec_arrive.result = (pending_head.status == MD_STATUS_OK) ? cost_port_result : '0;

  assign dec_take = dec_valid_q && pipe_md_dec_ready;
  assign dec_out_free = !dec_valid_q || pipe_md_dec_ready;
  assign dec_load_queue = dec_out_free && dec_queue_valid;
  assign dec_load_direct = dec_out_free && !dec_queue_valid && cost_port_result_valid;
  assign dec_queue_push = cost_port_result_valid && !dec_load_direct;

  /* verilator lint_off PINCONNECTEMPTY */
  mrc_fifo #(
      .WIDTH($bits(mrc_md_dec_t)),
      .DEPTH(DEC_QUEUE_DEPTH)
  ) u_dec_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(dec_queue_push),
      .push_ready(dec_queue_push_ready),
      .push_data (dec_arrive),
      .pop_valid (dec_queue_valid),
      .pop_ready (dec_load_queue),
      .pop_data  (dec_queue_head),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_q <= 1'b0;
    end else if (dec_out_free) begin
      dec_valid_q <= dec_queue_valid || cost_port_result_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_load_queue || dec_load_direct) begin
      dec_q <= dec_load_queue ? dec_queue_head : dec_arrive;
    end
  end

  assign md_pipe_dec_valid = dec_valid_q;
  assign md_pipe_dec = dec_q;

  // CREDITS AND READY
  logic [CREDIT_W-1:0] credits_q;
  logic credit_take;
  logic [CREDIT_W-1:0] credits_next;
  logic early_accept;

  assign credit_take  = beat_accept && pipe_md_beat.first;
  assign credits_next = credits_q - CREDIT_W'(credit_take) + CREDIT_W'(dec_take);
  assign early_accept = credit_take && open_after_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q      <= CREDIT_FULL;
      beat_blocked_q <= 1'b0;
    end else begin
      credits_q      <= credits_next;
      beat_blocked_q <= (credits_next == '0) || early_accept;
    end
  end

endmodule
