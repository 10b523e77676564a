// Frame-end job queue, frame statistics, history and the model fit of each job.
module mrc_fit
  import mrc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = DEF_NUM_STREAMS
) (
    input logic clk,
    input logic rst_n,

    // Context memory
    input  logic         [       1:0] ctx_phase,
    output logic                      fit_ctx_req_valid,
    output mrc_ctx_req_t              fit_ctx_req,
    input  logic         [WORD_W-1:0] ctx_fit_rdata,

    // Stream control
    input  logic [ NUM_LEVELS-1:0][$bits(mrc_model_t)-1:0] regs_def_model,
    input  logic [             3:0]                         regs_fit_spread,
    input  logic [             3:0]                         regs_xi2_share,
    input  logic [NUM_STREAMS-1:0][             GEN_W-1:0] regs_stream_gen,
    input  logic [NUM_STREAMS-1:0][             GEN_W-1:0] regs_stream_gen_prev,
    input  logic [NUM_STREAMS-1:0][           FRAME_W-1:0] regs_stream_frame,
    input  logic                                           regs_fe_valid,
    input  logic [NUM_STREAMS-1:0]                         regs_fe_mask,
    input  logic [NUM_STREAMS-1:0]                         regs_fe_commit_mask,
    input  logic                                           regs_fit_start_valid,
    input  logic [   STREAM_W-1:0]                         regs_fit_start_stream,
    output logic [NUM_STREAMS-1:0]                         fit_regs_job_busy,

    // Frame completion
    output logic                            fit_ledger_query_valid,
    output logic             [STREAM_W-1:0] fit_ledger_query_stream,
    output logic             [ FRAME_W-1:0] fit_ledger_query_frame,
    input  mrc_slot_status_t                ledger_fit_slot,

    // Job hand-off
    output logic                    fit_alloc_job_valid,
    output mrc_job_t                fit_alloc_job,
    input  logic                    alloc_fit_job_ready,
    output logic                    fit_alloc_result_valid,
    output mrc_job_result_t         fit_alloc_result,
    input  logic                    alloc_fit_result_ready,
    input  logic                    alloc_fit_job_done_valid,
    input  logic     [STREAM_W-1:0] alloc_fit_job_done_stream
);

  localparam int unsigned PICK_W = $clog2(NUM_STREAMS);

  localparam int unsigned BITS_AVG_W = 24;

  localparam int unsigned JOB_FIFO_DEPTH = 4;
  localparam int unsigned JOB_COUNT_W = $clog2(JOB_FIFO_DEPTH + 1);

  // FIT TERM WIDTHS
  localparam int unsigned FIT_S_W = BITS_AVG_W;
  localparam int unsigned FIT_A_W = 27;
  localparam int unsigned FIT_B_W = 23;

  localparam logic [4:0] HIST_FULL = 5'(HISTORY_DEPTH);
  localparam logic [3:0] OLDER_MAX = 4'(HISTORY_DEPTH - 1);
  localparam logic [LEVEL_W-1:0] LAST_LEVEL = LEVEL_W'(NUM_LEVELS - 1);

  typedef enum logic [3:0] {
    FIT_IDLE,
    FIT_CHECK,
    FIT_POLL,
    FIT_READ_RECORD,
    FIT_READ_SUM,
    FIT_READ_LEVEL,
    FIT_WAIT_LEVEL,
    FIT_HISTORY,
    FIT_FILL,
    FIT_INIT_LEVELS,
    FIT_QUEUE
  } fit_state_e;

  typedef enum logic [1:0] {
    STAGE_IDLE,
    STAGE_FIT,
    STAGE_HOLD
  } engine_stage_e;

  typedef enum logic [1:0] {
    BACK_IDLE,
    BACK_WRITE_LEVEL,
    BACK_HANDOFF
  } back_state_e;

  typedef enum logic [1:0] {
    READ_RECORD,
    READ_SUM,
    READ_LEVEL,
    READ_HIST
  } read_kind_e;

  // The slot's frame is read by the bound checker only, and no record read
  // fills the whole context word.
  logic unused_inputs;
  assign unused_inputs = ^{ledger_fit_slot.frame, ctx_fit_rdata[WORD_W-1:$bits(mrc_fparam_t)]};

  logic [NUM_STREAMS-1:0] push_mask;
  logic pick_valid;
  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker only.
  logic [PICK_W-1:0] pick_stream;
  logic [7:0] queue_fill;
  logic engine_busy;
  logic engine_fitted;
  // verilator lint_on UNUSEDSIGNAL
  mrc_job_t pick_job;
  logic pick_take;

  // Front end: ledger poll, reads, averages, history and buffer fill
  fit_state_e state_q;
  mrc_job_t job_q;
  logic job_stale;
  logic job_drop;
  logic slot_next;
  logic hist_next;
  logic front_slot;
  logic front_hist_slot;
  logic query_sent_q;
  logic signed [FBITS_W-1:0] frame_bits_q;
  logic [LEVEL_W-1:0] level_q;
  logic [LEVEL_W-1:0] init_level_q;
  logic [1:0] read_valid_q;
  read_kind_e read_kind_q[2];
  logic [3:0] read_entry_q[2];
  read_kind_e request_kind_q;
  logic [3:0] request_entry_q;
  logic read_arrival;
  logic sum_usable_q;
  mrc_level_t level_word_q;
  logic [3:0] older_q;  // older history entries in the fit, 0 to 15
  logic [3:0] hist_index_q;
  logic hist_reads_done;
  logic [4:0] filled_q;
  logic front_half_q;
  logic hist_read;
  logic hist_write;
  logic new_fed_q;  // new entry is in the terms pipe
  logic new_feed;
  logic fit_job;
  logic engine_enter;
  logic back_enter;
  logic front_leave;

  // verilator lint_off UNUSEDSIGNAL
  // Each context word is read for a few of its fields only.
  mrc_fparam_t record_word;
  mrc_fsum_t sum_word;
  // verilator lint_on UNUSEDSIGNAL
  mrc_level_t level_read;
  mrc_level_t level_init;
  mrc_level_t level_update;
  mrc_hist_t hist_entry;
  mrc_hist_t hist_read_entry;
  logic sum_usable;
  logic [CTX_ADDR_W-1:0] hist_base;
  logic [3:0] hist_slot;

  logic divide_start;
  logic average_busy;
  logic [C_W-1:0] cavg;

  // Terms and engine
  logic terms_valid;
  logic [4:0] terms_addr;
  mrc_hist_t terms_entry;
  logic fill_valid;
  logic [4:0] fill_addr;
  logic [FIT_S_W-1:0] fill_bits;
  logic [FIT_A_W-1:0] fill_a;
  logic [FIT_B_W-1:0] fill_b;
  logic [MAD_W-1:0] fill_mad;
  logic [VOD_W-1:0] fill_vod;
  logic engine_start;
  logic engine_done;
  mrc_model_t engine_model;
  logic [4:0] engine_fits;
  logic [MAD_W-1:0] engine_mad_pred;
  logic [VOD_W-1:0] engine_vod_pred;
  logic engine_offset_valid;
  logic signed [XOFF_W-1:0] engine_offset;

  // Engine stage: the job of the fit, and its result until the back stage is free
  engine_stage_e engine_stage_q;
  logic [LEVEL_W-1:0] engine_level_q;
  mrc_level_t engine_word_q;
  mrc_job_result_t engine_result_q;
  mrc_job_result_t engine_result;
  mrc_level_t engine_result_word;
  logic engine_leave;

  // Back stage: level write and result
  back_state_e back_state_q;
  mrc_job_result_t back_result_q;
  logic [LEVEL_W-1:0] back_level_q;
  mrc_level_t back_word_q;
  logic back_write;

  logic fit_ctx_req_valid_q;
  mrc_ctx_req_t fit_ctx_req_q;
  logic front_request;
  logic hist_request;
  logic request_load;
  logic fit_ledger_query_valid_q;
  mrc_job_t job_push_data;
  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker only.
  logic job_push_ready;
  logic [JOB_COUNT_W-1:0] job_count;
  // verilator lint_on UNUSEDSIGNAL
  logic fit_alloc_result_valid_q;
  mrc_job_result_t fit_alloc_result_q;
  logic handoff_load;
  logic [NUM_STREAMS-1:0] busy_q;

  // JOB QUEUE
  mrc_fit_queue #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_queue (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_stream_gen_prev (regs_stream_gen_prev),
      .regs_stream_frame    (regs_stream_frame),
      .regs_fe_valid        (regs_fe_valid),
      .regs_fe_mask         (regs_fe_mask),
      .regs_fe_commit_mask  (regs_fe_commit_mask),
      .regs_fit_start_valid (regs_fit_start_valid),
      .regs_fit_start_stream(regs_fit_start_stream),
      .push_mask            (push_mask),
      .pick_valid           (pick_valid),
      .pick_stream          (pick_stream),
      .pick_job             (pick_job),
      .pick_take            (pick_take),
      .queue_fill           (queue_fill)
  );

  assign pick_take = pick_valid && (state_q == FIT_IDLE);

  // JOB SEQUENCE
  // The fit phase comes next when slot_next is high, and the history bank is
  // open to the fit in the two block phases after it as well. The level write
  // of the back stage takes the fit phase when the front end also wants it.
  assign slot_next = (ctx_phase == PHASE_ALLOC);
  assign hist_next = (ctx_phase != PHASE_BLK_WRITE);
  assign back_write = (back_state_q == BACK_WRITE_LEVEL);
  assign front_slot = slot_next && !back_write;
  assign front_hist_slot = hist_next && !(slot_next && back_write);
  assign job_stale = (job_q.gen != regs_stream_gen[PICK_W'(job_q.stream)]);
  assign job_drop = (state_q == FIT_CHECK || state_q == FIT_POLL) && job_stale;

  assign record_word = mrc_fparam_t'(ctx_fit_rdata[$bits(mrc_fparam_t)-1:0]);
  assign sum_word = mrc_fsum_t'(ctx_fit_rdata[$bits(mrc_fsum_t)-1:0]);
  assign hist_read_entry = mrc_hist_t'(ctx_fit_rdata[$bits(mrc_hist_t)-1:0]);
  assign level_read = mrc_level_t'(ctx_fit_rdata[$bits(mrc_level_t)-1:0]);
  assign sum_usable = sum_word.valid && (sum_word.frame == job_q.frame) && (sum_word.count != '0);

  assign hist_reads_done = (hist_index_q == older_q);
  assign hist_read = front_hist_slot && (state_q == FIT_HISTORY) && !hist_reads_done;
  assign hist_write = front_hist_slot && (state_q == FIT_HISTORY) && hist_reads_done &&
                      !average_busy;

  // A job with no fit goes straight to the back stage, but only behind an
  // empty engine stage, so that jobs reach mrc_alloc in queue order.
  assign fit_job = sum_usable_q && (job_q.kind == JOB_FRAME);
  assign engine_enter = (state_q == FIT_QUEUE) && fit_job && (engine_stage_q == STAGE_IDLE);
  assign back_enter = (state_q == FIT_QUEUE) && !fit_job && (engine_stage_q == STAGE_IDLE) &&
                      (back_state_q == BACK_IDLE);
  assign front_leave = engine_enter || back_enter;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FIT_IDLE;
    end else begin
      case (state_q)
        FIT_IDLE: begin
          if (pick_take) begin
            state_q <= FIT_CHECK;
          end
        end
        FIT_CHECK: begin
          if (job_stale) begin
            state_q <= FIT_IDLE;
          end else if (job_q.kind == JOB_START) begin
            state_q <= FIT_INIT_LEVELS;
          end else begin
            state_q <= FIT_POLL;
          end
        end
        FIT_POLL: begin
          if (job_stale) begin
            state_q <= FIT_IDLE;
          end else if (query_sent_q && ledger_fit_slot.closed) begin
            state_q <= FIT_READ_RECORD;
          end
        end
        FIT_READ_RECORD: begin
          if (front_slot) begin
            state_q <= FIT_READ_SUM;
          end
        end
        FIT_READ_SUM: begin
          if (front_slot) begin
            state_q <= FIT_READ_LEVEL;
          end
        end
        FIT_READ_LEVEL: begin
          if (front_slot) begin
            state_q <= FIT_WAIT_LEVEL;
          end
        end
        FIT_WAIT_LEVEL: begin
          if (read_arrival && read_kind_q[1] == READ_LEVEL) begin
            state_q <= sum_usable_q ? FIT_HISTORY : FIT_QUEUE;
          end
        end
        FIT_HISTORY: begin
          if (hist_write) begin
            state_q <= FIT_FILL;
          end
        end
        FIT_FILL: begin
          if (filled_q == 5'(older_q) + 5'd1) begin
            state_q <= FIT_QUEUE;
          end
        end
        FIT_INIT_LEVELS: begin
          if (front_slot && init_level_q == LAST_LEVEL) begin
            state_q <= FIT_QUEUE;
          end
        end
        FIT_QUEUE: begin
          if (front_leave) begin
            state_q <= FIT_IDLE;
          end
        end
        default: begin
          state_q <= FIT_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (pick_take) begin
      job_q <= pick_job;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == FIT_POLL && query_sent_q && ledger_fit_slot.closed) begin
      frame_bits_q <= ledger_fit_slot.bits;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == FIT_CHECK) begin
      init_level_q <= '0;
    end else if (state_q == FIT_INIT_LEVELS && front_slot) begin
      init_level_q <= init_level_q + 1'b1;
    end
  end

  // READ RETURNS
  // Every read is tagged when it goes out, and its word is taken when the tag
  // comes out of the two-cycle pipe, whatever the state is by then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= '0;
    end else begin
      read_valid_q <= {read_valid_q[0], fit_ctx_req_valid_q && !fit_ctx_req_q.write};
    end
  end

  always_ff @(posedge clk) begin
    if (fit_ctx_req_valid_q) begin
      read_kind_q[0]  <= request_kind_q;
      read_entry_q[0] <= request_entry_q;
    end
    if (read_valid_q[0]) begin
      read_kind_q[1]  <= read_kind_q[0];
      read_entry_q[1] <= read_entry_q[0];
    end
  end

  assign read_arrival = read_valid_q[1];

  // The level is the one the frame's record was prepared for. Positions count
  // from the last structure change, so the frame index alone does not give it.
  always_ff @(posedge clk) begin
    if (read_arrival && read_kind_q[1] == READ_RECORD) begin
      level_q <= record_word.level;
    end
  end

  always_ff @(posedge clk) begin
    if (read_arrival && read_kind_q[1] == READ_SUM) begin
      sum_usable_q <= sum_usable;
    end
  end

  always_ff @(posedge clk) begin
    if (read_arrival && read_kind_q[1] == READ_LEVEL) begin
      level_word_q <= level_read;
      older_q      <= (level_read.hist_count >= HIST_FULL) ? OLDER_MAX : 4'(level_read.hist_count);
    end
  end

  // LEDGER POLL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_ledger_query_valid_q <= 1'b0;
      query_sent_q             <= 1'b0;
    end else begin
      fit_ledger_query_valid_q <= (state_q == FIT_CHECK && !job_stale && job_q.kind == JOB_FRAME) ||
                                  (state_q == FIT_POLL && !job_stale && !(query_sent_q && ledger_fit_slot.closed));
      query_sent_q <= fit_ledger_query_valid_q;
    end
  end

  assign fit_ledger_query_valid = fit_ledger_query_valid_q;
  assign fit_ledger_query_stream = job_q.stream;
  assign fit_ledger_query_frame = job_q.frame;

  // AVERAGES
  // The divisions start when the frame sum word arrives.
  assign divide_start = read_arrival && (read_kind_q[1] == READ_SUM) && sum_usable;

  mrc_fit_average u_average (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_valid(divide_start),
      .start_sums (sum_word),
      .start_bits (frame_bits_q),
      .busy       (average_busy),
      .hist_entry (hist_entry),
      .cavg       (cavg)
  );

  always_comb begin
    level_update = level_word_q;
    level_update.cavg = cavg;
    level_update.cavg_valid = 1'b1;
    level_update.hist_next = level_word_q.hist_next + 1'b1;
    level_update.hist_count = (level_word_q.hist_count >= HIST_FULL) ? HIST_FULL :
                              level_word_q.hist_count + 1'b1;
    level_update.qp_last = hist_entry.qp_avg;
  end

  always_comb begin
    level_init = '0;
    if (init_level_q <= LAST_LEVEL) begin
      level_init.model = mrc_model_t'(regs_def_model[init_level_q]);
    end
  end

  // HISTORY READS
  // The fit reads the older entries oldest first, then writes the new one, over
  // the oldest slot when the ring is full.
  assign hist_base = (CTX_ADDR_W'(job_q.stream) << 6) + (CTX_ADDR_W'(job_q.stream) << 4) +
                     (CTX_ADDR_W'(level_q) << 4);
  assign hist_slot = level_word_q.hist_next - older_q + hist_index_q;

  always_ff @(posedge clk) begin
    if (state_q == FIT_WAIT_LEVEL) begin
      hist_index_q <= '0;
    end else if (hist_read) begin
      hist_index_q <= hist_index_q + 1'b1;
    end
  end

  // FIT TERMS
  // Older entries arrive in up to three cycles of four, and the new entry takes
  // the first cycle without an arrival once the averages are done.
  assign new_feed = (state_q == FIT_HISTORY || state_q == FIT_FILL) && !average_busy &&
                    !new_fed_q && !read_arrival;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_fed_q <= 1'b0;
    end else if (state_q == FIT_CHECK) begin
      new_fed_q <= 1'b0;
    end else if (new_feed) begin
      new_fed_q <= 1'b1;
    end
  end

  always_comb begin
    terms_valid = 1'b0;
    terms_addr  = {front_half_q, 4'd0};
    terms_entry = hist_read_entry;
    if (read_arrival && read_kind_q[1] == READ_HIST) begin
      terms_valid = 1'b1;
      terms_addr  = {front_half_q, read_entry_q[1]};
    end else if (new_feed) begin
      terms_valid = 1'b1;
      terms_addr  = {front_half_q, older_q};
      terms_entry = hist_entry;
    end
  end

  mrc_fit_terms #(
      .FIT_S_W(FIT_S_W),
      .FIT_A_W(FIT_A_W),
      .FIT_B_W(FIT_B_W)
  ) u_terms (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (terms_valid),
      .in_addr  (terms_addr),
      .in_entry (terms_entry),
      .out_valid(fill_valid),
      .out_addr (fill_addr),
      .out_bits (fill_bits),
      .out_a    (fill_a),
      .out_b    (fill_b),
      .out_mad  (fill_mad),
      .out_vod  (fill_vod)
  );

  always_ff @(posedge clk) begin
    if (state_q == FIT_CHECK) begin
      filled_q <= '0;
    end else if (fill_valid) begin
      filled_q <= filled_q + 1'b1;
    end
  end

  // The halves alternate per fitted job, so the front end always fills the
  // half that the engine stage's job does not read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_half_q <= 1'b0;
    end else if (engine_enter) begin
      front_half_q <= !front_half_q;
    end
  end

  // MODEL FIT
  assign engine_start = engine_enter;

  mrc_fit_engine #(
      .FIT_S_W(FIT_S_W),
      .FIT_A_W(FIT_A_W),
      .FIT_B_W(FIT_B_W)
  ) u_engine (
      .clk              (clk),
      .rst_n            (rst_n),
      .fill_valid       (fill_valid),
      .fill_addr        (fill_addr),
      .fill_bits        (fill_bits),
      .fill_a           (fill_a),
      .fill_b           (fill_b),
      .fill_mad         (fill_mad),
      .fill_vod         (fill_vod),
      .start_valid      (engine_start),
      .start_half       (front_half_q),
      .start_count      (5'(older_q) + 5'd1),
      .start_model      (level_word_q.model),
      .start_fits       (level_word_q.fits),
      .fit_spread       (regs_fit_spread),
      .xi2_share        (regs_xi2_share),
      .busy             (engine_busy),
      .done_valid       (engine_done),
      .done_fitted      (engine_fitted),
      .done_model       (engine_model),
      .done_fits        (engine_fits),
      .done_mad_pred    (engine_mad_pred),
      .done_vod_pred    (engine_vod_pred),
      .done_offset_valid(engine_offset_valid),
      .done_offset      (engine_offset)
  );

  // ENGINE STAGE
  // The engine clears its result flags once idle, so a result that cannot
  // move on at once is kept in the stage's own registers.
  assign engine_leave = ((engine_stage_q == STAGE_FIT && engine_done) ||
                         engine_stage_q == STAGE_HOLD) && (back_state_q == BACK_IDLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_stage_q <= STAGE_IDLE;
    end else begin
      case (engine_stage_q)
        STAGE_IDLE: begin
          if (engine_enter) begin
            engine_stage_q <= STAGE_FIT;
          end
        end
        STAGE_FIT: begin
          if (engine_leave) begin
            engine_stage_q <= STAGE_IDLE;
          end else if (engine_done) begin
            engine_stage_q <= STAGE_HOLD;
          end
        end
        STAGE_HOLD: begin
          if (engine_leave) begin
            engine_stage_q <= STAGE_IDLE;
          end
        end
        default: begin
          engine_stage_q <= STAGE_IDLE;
        end
      endcase
    end
  end

  always_comb begin
    engine_result      = engine_result_q;
    engine_result_word = engine_word_q;
    if (engine_done) begin
      engine_result_word.model    = engine_model;
      engine_result_word.fits     = engine_fits;
      engine_result_word.mad_pred = engine_mad_pred;
      engine_result_word.vod_pred = engine_vod_pred;
      engine_result.xoff_valid    = engine_offset_valid;
      engine_result.xoff          = engine_offset;
    end
  end

  always_ff @(posedge clk) begin
    if (engine_enter) begin
      engine_result_q        <= '0;
      engine_result_q.stream <= job_q.stream;
      engine_result_q.frame  <= job_q.frame;
      engine_level_q         <= level_q;
      engine_word_q          <= level_update;
    end else if (engine_done) begin
      engine_result_q <= engine_result;
      engine_word_q   <= engine_result_word;
    end
  end

  // BACK STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_state_q <= BACK_IDLE;
    end else begin
      case (back_state_q)
        BACK_IDLE: begin
          if (engine_leave) begin
            back_state_q <= BACK_WRITE_LEVEL;
          end else if (back_enter) begin
            back_state_q <= BACK_HANDOFF;
          end
        end
        BACK_WRITE_LEVEL: begin
          if (slot_next) begin
            back_state_q <= BACK_HANDOFF;
          end
        end
        BACK_HANDOFF: begin
          if (handoff_load) begin
            back_state_q <= BACK_IDLE;
          end
        end
        default: begin
          back_state_q <= BACK_IDLE;
        end
      endcase
    end
  end

  // A job with no fit writes no level word and hands over no offset.
  always_ff @(posedge clk) begin
    if (engine_leave) begin
      back_result_q <= engine_result;
      back_level_q  <= engine_level_q;
      back_word_q   <= engine_result_word;
    end else if (back_enter) begin
      back_result_q        <= '0;
      back_result_q.stream <= job_q.stream;
      back_result_q.frame  <= job_q.frame;
    end
  end

  // CTX REQUESTS
  // Each request is loaded in the cycle before its phase. History accesses go
  // out in the fit and both block phases, every other access in the fit phase.
  always_comb begin
    case (state_q)
      FIT_READ_RECORD, FIT_READ_SUM, FIT_READ_LEVEL, FIT_INIT_LEVELS: front_request = 1'b1;
      default: front_request = 1'b0;
    endcase
  end

  assign hist_request = (state_q == FIT_HISTORY) && (!hist_reads_done || !average_busy);
  assign request_load = (slot_next && (back_write || front_request)) ||
                        (front_hist_slot && hist_request);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_ctx_req_valid_q <= 1'b0;
    end else begin
      fit_ctx_req_valid_q <= request_load;
    end
  end

  always_ff @(posedge clk) begin
    if (hist_next) begin
      fit_ctx_req_q.write <= 1'b0;
      fit_ctx_req_q.wdata <= '0;
      request_kind_q      <= READ_RECORD;
      request_entry_q     <= hist_index_q;
      if (slot_next && back_write) begin
        fit_ctx_req_q.write <= 1'b1;
        fit_ctx_req_q.bank  <= BANK_LEVEL;
        fit_ctx_req_q.addr  <= CTX_ADDR_W'({back_result_q.stream, back_level_q});
        fit_ctx_req_q.wdata <= WORD_W'(back_word_q);
      end else begin
        case (state_q)
          FIT_READ_RECORD: begin
            fit_ctx_req_q.bank <= BANK_FPARAM;
            fit_ctx_req_q.addr <= CTX_ADDR_W'({job_q.stream, job_q.frame[0]});
          end
          FIT_READ_SUM: begin
            request_kind_q     <= READ_SUM;
            fit_ctx_req_q.bank <= BANK_FSUM;
            fit_ctx_req_q.addr <= CTX_ADDR_W'({job_q.stream, job_q.frame[0]});
          end
          FIT_READ_LEVEL: begin
            request_kind_q     <= READ_LEVEL;
            fit_ctx_req_q.bank <= BANK_LEVEL;
            fit_ctx_req_q.addr <= CTX_ADDR_W'({job_q.stream, level_q});
          end
          FIT_HISTORY: begin
            fit_ctx_req_q.bank <= BANK_HIST;
            if (!hist_reads_done) begin
              request_kind_q     <= READ_HIST;
              fit_ctx_req_q.addr <= hist_base + CTX_ADDR_W'(hist_slot);
            end else begin
              fit_ctx_req_q.write <= 1'b1;
              fit_ctx_req_q.addr  <= hist_base + CTX_ADDR_W'(level_word_q.hist_next);
              fit_ctx_req_q.wdata <= WORD_W'(hist_entry);
            end
          end
          FIT_INIT_LEVELS: begin
            fit_ctx_req_q.write <= 1'b1;
            fit_ctx_req_q.bank  <= BANK_LEVEL;
            fit_ctx_req_q.addr  <= CTX_ADDR_W'({job_q.stream, init_level_q});
            fit_ctx_req_q.wdata <= WORD_W'(level_init);
          end
          default: begin
            fit_ctx_req_q.bank <= BANK_STREAM;
            fit_ctx_req_q.addr <= '0;
          end
        endcase
      end
    end
  end

  assign fit_ctx_req_valid = fit_ctx_req_valid_q;
  assign fit_ctx_req = fit_ctx_req_q;

  // HAND-OFF
  // The descriptor is queued in the cycle its job leaves the front end. At most
  // three jobs are then past the front end with no result taken (engine stage,
  // back stage and result register), so the push always finds room.
  always_comb begin
    job_push_data      = job_q;
    job_push_data.bits = (job_q.kind == JOB_FRAME) ? frame_bits_q : '0;
  end

  mrc_fifo #(
      .WIDTH($bits(mrc_job_t)),
      .DEPTH(JOB_FIFO_DEPTH)
  ) u_job_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(front_leave),
      .push_ready(job_push_ready),
      .push_data (job_push_data),
      .pop_valid (fit_alloc_job_valid),
      .pop_ready (alloc_fit_job_ready),
      .pop_data  (fit_alloc_job),
      .count     (job_count)
  );

  // The back stage loads the result after its level write, or at once for a
  // job with no fit, and the register holds it until mrc_alloc takes it.
  assign handoff_load = (back_state_q == BACK_HANDOFF) &&
                        (!fit_alloc_result_valid_q || alloc_fit_result_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_alloc_result_valid_q <= 1'b0;
    end else if (handoff_load) begin
      fit_alloc_result_valid_q <= 1'b1;
    end else if (alloc_fit_result_ready) begin
      fit_alloc_result_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (handoff_load) begin
      fit_alloc_result_q <= back_result_q;
    end
  end

  assign fit_alloc_result_valid = fit_alloc_result_valid_q;
  assign fit_alloc_result       = fit_alloc_result_q;

  // BUSY FLAGS
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_busy
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy_q[s] <= 1'b0;
      end else if (push_mask[s]) begin
        busy_q[s] <= 1'b1;
      end else if ((job_drop && 32'(job_q.stream) == s) ||
                   (alloc_fit_job_done_valid && 32'(alloc_fit_job_done_stream) == s)) begin
        busy_q[s] <= 1'b0;
      end
    end
  end

  assign fit_regs_job_busy = busy_q;

endmodule
