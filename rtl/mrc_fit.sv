// Frame-end job queue, frame completion wait and per-level frame statistics.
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
    input  logic      [     TIME_W-1:0]              regs_timestamp,
    input  mrc_gcfg_t                                regs_gcfg,
    input  logic      [NUM_STREAMS-1:0][  GEN_W-1:0] regs_stream_gen,
    input  logic      [NUM_STREAMS-1:0][FRAME_W-1:0] regs_stream_frame,
    input  logic                                     regs_fe_valid,
    input  logic      [NUM_STREAMS-1:0]              regs_fe_mask,
    input  logic                                     regs_fit_start_valid,
    input  logic      [   STREAM_W-1:0]              regs_fit_start_stream,
    output logic      [NUM_STREAMS-1:0]              fit_regs_job_busy,

    // Frame completion
    output logic                            fit_ledger_query_valid,
    output logic             [STREAM_W-1:0] fit_ledger_query_stream,
    output logic             [ FRAME_W-1:0] fit_ledger_query_frame,
    input  mrc_slot_status_t                ledger_fit_slot,

    // Job hand-off
    output logic                    fit_alloc_job_valid,
    output mrc_job_t                fit_alloc_job,
    input  logic                    alloc_fit_job_ready,
    input  logic                    alloc_fit_job_done_valid,
    input  logic     [STREAM_W-1:0] alloc_fit_job_done_stream
);

  // The queue holds one stream mask per frame-end transfer or stream start.
  // Every entry carries at least one pending job and a stream has at most one,
  // so NUM_STREAMS entries are enough and one register-file macro is plenty.
  localparam int unsigned QUEUE_DEPTH = 128;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_FILL_W = QUEUE_PTR_W + 1;
  localparam int unsigned PICK_W = $clog2(NUM_STREAMS);

  // DIVIDER WIDTHS
  localparam int unsigned SCALED_W = 4;  // u.4 averages
  localparam int unsigned SUM_QP_W = QP_W + BLOCK_W;
  localparam int unsigned SUM_MAD_W = MAD_W + BLOCK_W;
  localparam int unsigned SUM_VOD_W = VOD_W + BLOCK_W;
  localparam int unsigned BITS_DIV_W = FBITS_W + SCALED_W;
  localparam int unsigned QP_DIV_W = SUM_QP_W + SCALED_W;
  localparam int unsigned BITS_AVG_W = 24;
  localparam int unsigned QP_AVG_W = 10;

  localparam logic [4:0] HIST_FULL = 5'(HISTORY_DEPTH);
  localparam logic [LEVEL_W-1:0] LAST_LEVEL = LEVEL_W'(NUM_LEVELS - 1);

  typedef enum logic [3:0] {
    FIT_IDLE,
    FIT_CHECK,
    FIT_POLL,
    FIT_READ_STREAM,
    FIT_READ_SUM,
    FIT_READ_LEVEL,
    FIT_DIVIDE,
    FIT_WRITE_LEVEL,
    FIT_INIT_LEVELS,
    FIT_HANDOFF
  } fit_state_e;

  // The timestamp and most global fields are kept on the ports for the model fit.
  logic unused_inputs;
  assign unused_inputs = ^{regs_timestamp, regs_gcfg.min_frame_cycles, regs_gcfg.fb_timeout,
                           regs_gcfg.mad_max, regs_gcfg.vod_max, regs_gcfg.p0_max,
                           regs_gcfg.block_cap, regs_gcfg.fallback_qp, regs_gcfg.initqp_thresh,
                           regs_gcfg.initqp_qp, ledger_fit_slot.timed_out, ledger_fit_slot.frame};

  logic [NUM_STREAMS-1:0] start_onehot;
  logic [NUM_STREAMS-1:0] push_mask;
  logic push_valid;

  mrc_job_kind_e job_kind_q[NUM_STREAMS];
  logic [FRAME_W-1:0] job_frame_q[NUM_STREAMS];
  logic [GEN_W-1:0] job_gen_q[NUM_STREAMS];

  logic [QUEUE_PTR_W-1:0] queue_write_ptr_q;
  logic [QUEUE_PTR_W-1:0] queue_read_ptr_q;
  logic [QUEUE_FILL_W-1:0] queue_fill_q;
  logic queue_read;
  logic queue_read_q;
  logic [NUM_STREAMS-1:0] queue_rdata;

  logic head_valid_q;
  logic [NUM_STREAMS-1:0] head_mask_q;
  logic [PICK_W-1:0] head_lowest;
  logic [NUM_STREAMS-1:0] head_rest;
  logic pick_valid_q;
  logic [PICK_W-1:0] pick_stream_q;
  logic pick_load;
  logic pick_take;

  fit_state_e state_q;
  mrc_job_t job_q;
  logic job_stale;
  logic job_drop;
  logic slot_next;
  logic query_sent_q;
  logic signed [FBITS_W-1:0] frame_bits_q;
  logic [LEVEL_W-1:0] level_q;
  logic [LEVEL_W-1:0] init_level_q;

  // verilator lint_off UNUSEDSIGNAL
  // Each context word is read for a few of its fields only.
  mrc_sstate_t stream_word;
  mrc_fsum_t sum_word;
  // verilator lint_on UNUSEDSIGNAL
  mrc_level_t level_word;
  mrc_level_t level_init;
  mrc_level_t level_update;
  mrc_hist_t hist_entry;
  logic sum_usable;
  logic [CTX_ADDR_W-1:0] hist_addr;

  logic divide_start;
  logic [BITS_DIV_W-1:0] bits_dividend;
  logic [SUMC_W-1:0] cavg_quotient;
  logic [BITS_DIV_W-1:0] bits_quotient;
  logic [QP_DIV_W-1:0] qp_quotient;
  logic [SUM_MAD_W-1:0] mad_quotient;
  logic [SUM_VOD_W-1:0] vod_quotient;
  logic [4:0] divider_busy;

  logic fit_ctx_req_valid_q;
  mrc_ctx_req_t fit_ctx_req_q;
  logic fit_ledger_query_valid_q;
  logic fit_alloc_job_valid_q;
  mrc_job_t fit_alloc_job_q;
  logic handoff_load;
  logic [NUM_STREAMS-1:0] busy_q;

  // QUEUE ENTRY
  // A start and a frame-end mask of the same cycle share one entry, because
  // they name different streams and only the ascending order matters.
  always_comb begin
    start_onehot = '0;
    if (regs_fit_start_valid && 32'(regs_fit_start_stream) < NUM_STREAMS) begin
      start_onehot[PICK_W'(regs_fit_start_stream)] = 1'b1;
    end
  end

  assign push_mask  = (regs_fe_valid ? regs_fe_mask : '0) | start_onehot;
  assign push_valid = (push_mask != '0);

  // PER-STREAM JOB DESCRIPTORS
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_job
    always_ff @(posedge clk) begin
      if (push_mask[s]) begin
        job_kind_q[s]  <= start_onehot[s] ? JOB_START : JOB_FRAME;
        job_frame_q[s] <= start_onehot[s] ? '0 : regs_stream_frame[s];
        job_gen_q[s]   <= regs_stream_gen[s];
      end
    end
  end

  // MASK QUEUE
  // A mask is read only into an empty head register, and only after the cycle
  // that wrote it, so the same-address read of the macro never happens.
  assign queue_read = (queue_fill_q != '0) && !head_valid_q && !queue_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_ptr_q <= '0;
      queue_read_ptr_q  <= '0;
      queue_fill_q      <= '0;
      queue_read_q      <= 1'b0;
    end else begin
      queue_read_q <= queue_read;
      if (push_valid) begin
        queue_write_ptr_q <= queue_write_ptr_q + 1'b1;
      end
      if (queue_read) begin
        queue_read_ptr_q <= queue_read_ptr_q + 1'b1;
      end
      if (push_valid != queue_read) begin
        queue_fill_q <= push_valid ? queue_fill_q + 1'b1 : queue_fill_q - 1'b1;
      end
    end
  end

  mrc_ram_1r1w #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(NUM_STREAMS)
  ) u_queue_ram (
      .clk  (clk),
      .re   (queue_read),
      .raddr(queue_read_ptr_q),
      .rdata(queue_rdata),
      .we   (push_valid),
      .waddr(queue_write_ptr_q),
      .wdata(push_mask)
  );

  // EXPANSION
  // Lowest set stream by halving, so the encoder is log-depth.
  always_comb begin
    logic [NUM_STREAMS-1:0] remaining;
    remaining   = head_mask_q;
    head_lowest = '0;
    for (int level = PICK_W - 1; level >= 0; level--) begin
      if ((remaining & ((NUM_STREAMS'(1) << (1 << level)) - 1'b1)) == '0) begin
        head_lowest[level] = 1'b1;
        remaining          = remaining >> (1 << level);
      end
    end
  end

  always_comb begin
    head_rest = head_mask_q;
    head_rest[head_lowest] = 1'b0;
  end

  assign pick_take = pick_valid_q && (state_q == FIT_IDLE);
  assign pick_load = head_valid_q && (!pick_valid_q || pick_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      pick_valid_q <= 1'b0;
    end else begin
      if (queue_read_q) begin
        head_valid_q <= 1'b1;
      end else if (pick_load && head_rest == '0) begin
        head_valid_q <= 1'b0;
      end
      if (pick_load) begin
        pick_valid_q <= 1'b1;
      end else if (pick_take) begin
        pick_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_read_q) begin
      head_mask_q <= queue_rdata;
    end else if (pick_load) begin
      head_mask_q <= head_rest;
    end
    if (pick_load) begin
      pick_stream_q <= head_lowest;
    end
  end

  // JOB SEQUENCE
  assign slot_next = (ctx_phase == PHASE_ALLOC);
  assign job_stale = (job_q.gen != regs_stream_gen[PICK_W'(job_q.stream)]);
  assign job_drop = (state_q == FIT_CHECK || state_q == FIT_POLL) && job_stale;

  assign stream_word = mrc_sstate_t'(ctx_fit_rdata[$bits(mrc_sstate_t)-1:0]);
  assign sum_word = mrc_fsum_t'(ctx_fit_rdata[$bits(mrc_fsum_t)-1:0]);
  assign level_word = mrc_level_t'(ctx_fit_rdata[$bits(mrc_level_t)-1:0]);
  assign sum_usable = sum_word.valid && (sum_word.frame == job_q.frame) && (sum_word.count != '0);

  assign handoff_load = (state_q == FIT_HANDOFF) && (!fit_alloc_job_valid_q || alloc_fit_job_ready);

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
            state_q <= FIT_READ_STREAM;
          end
        end
        FIT_READ_STREAM: begin
          if (slot_next) begin
            state_q <= FIT_READ_SUM;
          end
        end
        FIT_READ_SUM: begin
          if (slot_next) begin
            state_q <= FIT_READ_LEVEL;
          end
        end
        FIT_READ_LEVEL: begin
          if (slot_next) begin
            state_q <= divider_busy[0] ? FIT_DIVIDE : FIT_HANDOFF;
          end
        end
        FIT_DIVIDE: begin
          if (slot_next && divider_busy == '0) begin
            state_q <= FIT_WRITE_LEVEL;
          end
        end
        FIT_WRITE_LEVEL: begin
          if (slot_next) begin
            state_q <= FIT_HANDOFF;
          end
        end
        FIT_INIT_LEVELS: begin
          if (slot_next && init_level_q == LAST_LEVEL) begin
            state_q <= FIT_HANDOFF;
          end
        end
        FIT_HANDOFF: begin
          if (handoff_load) begin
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
      job_q.kind   <= job_kind_q[pick_stream_q];
      job_q.stream <= STREAM_W'(pick_stream_q);
      job_q.frame  <= job_frame_q[pick_stream_q];
      job_q.gen    <= job_gen_q[pick_stream_q];
      job_q.bits   <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == FIT_POLL && query_sent_q && ledger_fit_slot.closed) begin
      frame_bits_q <= ledger_fit_slot.bits;
    end
  end

  // The stream word of the first read arrives in the phase before the frame
  // sum read is issued, which is the only cycle it can be taken.
  always_ff @(posedge clk) begin
    if (state_q == FIT_READ_SUM && ctx_phase == PHASE_BLK_WRITE) begin
      level_q <= level_of_position(stream_word.cfg.gop_log2, job_q.frame[3:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == FIT_CHECK) begin
      init_level_q <= '0;
    end else if (state_q == FIT_INIT_LEVELS && slot_next) begin
      init_level_q <= init_level_q + 1'b1;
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
  // All five divisions start together when the frame sum word arrives and
  // share the block count as divisor.
  assign divide_start = (state_q == FIT_READ_LEVEL) && (ctx_phase == PHASE_BLK_WRITE) && sum_usable;
  assign bits_dividend = frame_bits_q[FBITS_W-1] ? '0 : {frame_bits_q, SCALED_W'(0)};

  mrc_div_iter #(
      .DIVIDEND_W(SUMC_W),
      .DIVISOR_W (BLOCK_W)
  ) u_cavg_div (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (divide_start),
      .start_dividend(sum_word.sum_c),
      .start_divisor (sum_word.count),
      .busy          (divider_busy[0]),
      .quotient      (cavg_quotient)
  );

  mrc_div_iter #(
      .DIVIDEND_W(BITS_DIV_W),
      .DIVISOR_W (BLOCK_W)
  ) u_bits_div (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (divide_start),
      .start_dividend(bits_dividend),
      .start_divisor (sum_word.count),
      .busy          (divider_busy[1]),
      .quotient      (bits_quotient)
  );

  mrc_div_iter #(
      .DIVIDEND_W(QP_DIV_W),
      .DIVISOR_W (BLOCK_W)
  ) u_qp_div (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (divide_start),
      .start_dividend({sum_word.sum_qp, SCALED_W'(0)}),
      .start_divisor (sum_word.count),
      .busy          (divider_busy[2]),
      .quotient      (qp_quotient)
  );

  mrc_div_iter #(
      .DIVIDEND_W(SUM_MAD_W),
      .DIVISOR_W (BLOCK_W)
  ) u_mad_div (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (divide_start),
      .start_dividend(sum_word.sum_mad),
      .start_divisor (sum_word.count),
      .busy          (divider_busy[3]),
      .quotient      (mad_quotient)
  );

  mrc_div_iter #(
      .DIVIDEND_W(SUM_VOD_W),
      .DIVISOR_W (BLOCK_W)
  ) u_vod_div (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (divide_start),
      .start_dividend(sum_word.sum_vod),
      .start_divisor (sum_word.count),
      .busy          (divider_busy[4]),
      .quotient      (vod_quotient)
  );

  // HISTORY ENTRY AND LEVEL UPDATE
  // Averages of consistent sums always fit their fields. The quotients still
  // saturate so that a bad frame total cannot wrap into a small value.
  always_comb begin
    hist_entry = '0;
    hist_entry.valid = 1'b1;
    hist_entry.bits_avg = (bits_quotient >> BITS_AVG_W) != '0 ? '1 : bits_quotient[BITS_AVG_W-1:0];
    hist_entry.qp_avg = (qp_quotient >> QP_AVG_W) != '0 ? '1 : qp_quotient[QP_AVG_W-1:0];
    hist_entry.mad_avg = (mad_quotient >> MAD_W) != '0 ? '1 : mad_quotient[MAD_W-1:0];
    hist_entry.vod_avg = (vod_quotient >> VOD_W) != '0 ? '1 : vod_quotient[VOD_W-1:0];
  end

  // The level word read last is still held in the read data register,
  // because the fit issues no other read before both writes.
  always_comb begin
    level_update = level_word;
    level_update.cavg = (cavg_quotient >> C_W) != '0 ? '1 : cavg_quotient[C_W-1:0];
    level_update.cavg_valid = 1'b1;
    level_update.hist_next = level_word.hist_next + 1'b1;
    level_update.hist_count = (level_word.hist_count >= HIST_FULL) ? HIST_FULL :
                              level_word.hist_count + 1'b1;
  end

  always_comb begin
    level_init = '0;
    level_init.model = mrc_model_t'(regs_gcfg.def_model[init_level_q]);
  end

  assign hist_addr = (CTX_ADDR_W'(job_q.stream) << 6) + (CTX_ADDR_W'(job_q.stream) << 4) +
                     (CTX_ADDR_W'(level_q) << 4) + CTX_ADDR_W'(level_word.hist_next);

  // CTX REQUESTS
  // Requests are loaded in the alloc phase and go out in the fit phase.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_ctx_req_valid_q <= 1'b0;
    end else begin
      fit_ctx_req_valid_q <= slot_next && (state_q == FIT_READ_STREAM ||
                                           state_q == FIT_READ_SUM ||
                                           (state_q == FIT_READ_LEVEL && divider_busy[0]) ||
                                           (state_q == FIT_DIVIDE && divider_busy == '0) ||
                                           state_q == FIT_WRITE_LEVEL ||
                                           state_q == FIT_INIT_LEVELS);
    end
  end

  always_ff @(posedge clk) begin
    if (slot_next) begin
      fit_ctx_req_q.write <= 1'b0;
      fit_ctx_req_q.wdata <= '0;
      case (state_q)
        FIT_READ_STREAM: begin
          fit_ctx_req_q.bank <= BANK_STREAM;
          fit_ctx_req_q.addr <= CTX_ADDR_W'(job_q.stream);
        end
        FIT_READ_SUM: begin
          fit_ctx_req_q.bank <= BANK_FSUM;
          fit_ctx_req_q.addr <= CTX_ADDR_W'({job_q.stream, job_q.frame[0]});
        end
        FIT_READ_LEVEL: begin
          fit_ctx_req_q.bank <= BANK_LEVEL;
          fit_ctx_req_q.addr <= CTX_ADDR_W'({job_q.stream, level_q});
        end
        FIT_DIVIDE: begin
          fit_ctx_req_q.write <= 1'b1;
          fit_ctx_req_q.bank  <= BANK_HIST;
          fit_ctx_req_q.addr  <= hist_addr;
          fit_ctx_req_q.wdata <= WORD_W'(hist_entry);
        end
        FIT_WRITE_LEVEL: begin
          fit_ctx_req_q.write <= 1'b1;
          fit_ctx_req_q.bank  <= BANK_LEVEL;
          fit_ctx_req_q.addr  <= CTX_ADDR_W'({job_q.stream, level_q});
          fit_ctx_req_q.wdata <= WORD_W'(level_update);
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

  assign fit_ctx_req_valid = fit_ctx_req_valid_q;
  assign fit_ctx_req       = fit_ctx_req_q;

  // HAND-OFF
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_alloc_job_valid_q <= 1'b0;
    end else if (handoff_load) begin
      fit_alloc_job_valid_q <= 1'b1;
    end else if (alloc_fit_job_ready) begin
      fit_alloc_job_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (handoff_load) begin
      fit_alloc_job_q      <= job_q;
      fit_alloc_job_q.bits <= (job_q.kind == JOB_FRAME) ? frame_bits_q : '0;
    end
  end

  assign fit_alloc_job_valid = fit_alloc_job_valid_q;
  assign fit_alloc_job       = fit_alloc_job_q;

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
