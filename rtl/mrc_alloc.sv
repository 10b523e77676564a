// Stream start, budget allocation and the frame parameter records.
module mrc_alloc
  import mrc_pkg::*;
  import mrc_alloc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Context memory
    input  logic         [       1:0] ctx_phase,
    output logic                      alloc_ctx_req_valid,
    output mrc_ctx_req_t              alloc_ctx_req,
    input  logic         [WORD_W-1:0] ctx_alloc_rdata,

    // Configuration
    input  mrc_gcfg_t                regs_gcfg,
    output logic                     alloc_regs_shadow_valid,
    output logic      [STREAM_W-1:0] alloc_regs_shadow_stream,
    input  logic                     regs_alloc_shadow_ready,
    input  logic                     regs_alloc_shadow_rvalid,
    input  mrc_scfg_t                regs_alloc_shadow_rdata,

    // Jobs
    input  logic                    fit_alloc_job_valid,
    input  mrc_job_t                fit_alloc_job,
    output logic                    alloc_fit_job_ready,
    input  logic                    fit_alloc_result_valid,
    input  mrc_job_result_t         fit_alloc_result,
    output logic                    alloc_fit_result_ready,
    output logic                    alloc_fit_job_done_valid,
    output logic     [STREAM_W-1:0] alloc_fit_job_done_stream,

    // Ledger set-up, committed rate and completion reports
    output logic                              alloc_ledger_cfg_valid,
    output mrc_ledger_cfg_t                   alloc_ledger_cfg,
    output logic                              alloc_ledger_update_valid,
    output mrc_ledger_update_t                alloc_ledger_update,
    output logic                              alloc_regs_start_done_valid,
    output logic               [STREAM_W-1:0] alloc_regs_start_done_stream,
    output logic                              alloc_regs_job_done_valid,
    output logic               [STREAM_W-1:0] alloc_regs_job_done_stream,
    output logic               [ FRAME_W-1:0] alloc_regs_job_done_frame,
    output logic                              alloc_regs_commit_done_valid,
    output logic               [STREAM_W-1:0] alloc_regs_commit_done_stream
);

  typedef enum logic [4:0] {
    ALLOC_IDLE,
    ALLOC_SHADOW_REQ,
    ALLOC_SHADOW_WAIT,
    ALLOC_WRITE_STREAM,
    ALLOC_READ_COMMIT,
    ALLOC_READ_STREAM,
    ALLOC_READ_LOW,
    ALLOC_READ_LIMIT,
    ALLOC_READ_HIGH,
    ALLOC_APPLY,
    ALLOC_READ_LEVEL,
    ALLOC_CLEAR_SUM,
    ALLOC_WAIT,
    ALLOC_WRITE_RECORD,
    ALLOC_WRITE_LOW,
    ALLOC_WRITE_HIGH,
    ALLOC_WRITE_LIMIT,
    ALLOC_WRITE_COMMIT,
    ALLOC_LEDGER,
    ALLOC_FINISH
  } alloc_state_e;

  typedef enum logic [2:0] {
    READ_NONE,
    READ_STREAM,
    READ_LOW,
    READ_HIGH,
    READ_COMMIT,
    READ_LEVEL,
    READ_LIMIT
  } read_kind_e;

  alloc_state_e state_q;
  read_kind_e read_kind_q;
  mrc_job_t job_q;
  logic result_taken_q;
  logic result_take;
  logic level_go;
  logic applied_q;  // apply step done, budget not yet started
  logic high_in_q;  // word 1 data in
  logic is_start;
  logic slot_next;
  logic data_arrival;
  logic shadow_arrival;
  logic second_record_q;
  logic [FRAME_W-1:0] record_frame_q;
  logic [LEVEL_W-1:0] record_level;
  logic [LEVEL_W-1:0] record_level_q;
  logic [LEVEL_W-1:0] record_slot_q;  // step-limit slot

  mrc_scfg_t cfg;
  mrc_sstate_t stream_word;
  mrc_level_t level_word_q;
  mrc_budget_lo_t budget_lo_q;
  mrc_budget_hi_t budget_hi_q;
  mrc_budget_limit_t budget_limit_q;
  mrc_budget_lo_t record_lo;
  mrc_budget_hi_t record_hi;
  mrc_budget_lo_t write_lo;
  mrc_budget_commit_t commit_read;
  mrc_budget_commit_t commit;
  logic apply_limits;
  logic apply_rate;
  logic commit_arrival;
  logic commit_write;
  logic commit_report;
  logic rate_applied;
  mrc_fparam_t record;
  mrc_fsum_t sum_clear;

  logic count_start;
  logic count_busy;
  logic [QP_W-1:0] init_qp;

  logic engine_start;
  logic budget_target_valid;
  logic [TARGET_W-1:0] budget_target;
  logic budget_done_valid;
  mrc_budget_lo_t budget_done_lo;
  mrc_budget_hi_t budget_done_hi;
  logic budget_done_q;
  logic even_clear;
  logic even_write;
  logic [LEVEL_W-1:0] even_level;
  logic [TARGET_W-1:0] even_value;
  logic level_prev_valid;
  logic [QP_W-1:0] level_prev_qp;
  logic level_arrival;
  logic qp_sens_valid;
  logic signed [SENS_W-1:0] qp_sens;
  logic qp_valid;
  logic qp_model;
  logic [QP_W-1:0] qp_frame_qp;
  logic signed [LOG2_W-1:0] qp_log2_xi1;
  logic qp_done_q;
  logic record_ready;

  logic alloc_ctx_req_valid_q;
  mrc_ctx_req_t alloc_ctx_req_q;
  logic alloc_regs_shadow_valid_q;
  logic alloc_ledger_cfg_valid_q;
  logic alloc_ledger_update_valid_q;
  logic alloc_regs_commit_done_valid_q;
  logic alloc_regs_start_done_valid_q;
  logic alloc_regs_job_done_valid_q;
  logic alloc_fit_job_done_valid_q;

  logic unused_inputs;
  assign unused_inputs = ^{regs_gcfg.guard_cycles, regs_gcfg.fb_timeout, regs_gcfg.mad_max,
                           regs_gcfg.vod_max, regs_gcfg.p0_max, regs_gcfg.block_cap,
                           regs_gcfg.fallback_qp, regs_gcfg.fit_spread, regs_gcfg.xi2_share,
                           regs_gcfg.def_model, job_q.gen, stream_word.valid,
                           fit_alloc_result.stream, fit_alloc_result.frame};

  assign is_start = (job_q.kind == JOB_START);
  assign slot_next = (ctx_phase == PHASE_BLK_WRITE);
  assign data_arrival = (ctx_phase == PHASE_BLK_READ);
  assign stream_word = mrc_sstate_t'(ctx_alloc_rdata[$bits(mrc_sstate_t)-1:0]);

  // JOB SEQUENCE
  // A start prepares records 0 and 1 from a zero budget state. A frame job
  // charges frame f and prepares record f + 2. The descriptor is taken when
  // idle and the fit's result only at the level read, once per job, because
  // the back stage writes the level word before it hands the result over.
  assign shadow_arrival = regs_alloc_shadow_rvalid &&
                          (state_q == ALLOC_SHADOW_WAIT ||
                           (state_q == ALLOC_SHADOW_REQ && regs_alloc_shadow_ready));
  assign record_ready = budget_done_q && qp_done_q && !count_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ALLOC_IDLE;
    end else begin
      case (state_q)
        ALLOC_IDLE: begin
          if (fit_alloc_job_valid) begin
            state_q <= (fit_alloc_job.kind == JOB_START) ? ALLOC_SHADOW_REQ : ALLOC_READ_COMMIT;
          end
        end
        ALLOC_SHADOW_REQ: begin
          if (shadow_arrival) begin
            state_q <= is_start ? ALLOC_WRITE_STREAM : ALLOC_APPLY;
          end else if (regs_alloc_shadow_ready) begin
            state_q <= ALLOC_SHADOW_WAIT;
          end
        end
        ALLOC_SHADOW_WAIT: begin
          if (shadow_arrival) begin
            state_q <= is_start ? ALLOC_WRITE_STREAM : ALLOC_APPLY;
          end
        end
        ALLOC_READ_COMMIT: begin
          if (slot_next) begin
            state_q <= ALLOC_READ_STREAM;
          end
        end
        ALLOC_WRITE_STREAM: begin
          if (slot_next) begin
            state_q <= ALLOC_READ_LEVEL;
          end
        end
        ALLOC_READ_STREAM: begin
          if (slot_next) begin
            state_q <= ALLOC_READ_LOW;
          end
        end
        ALLOC_READ_LOW: begin
          if (slot_next) begin
            state_q <= ALLOC_READ_LIMIT;
          end
        end
        ALLOC_READ_LIMIT: begin
          if (slot_next) begin
            state_q <= ALLOC_READ_HIGH;
          end
        end
        ALLOC_READ_HIGH: begin
          if (slot_next) begin
            state_q <= job_q.commit ? ALLOC_SHADOW_REQ : ALLOC_APPLY;
          end
        end
        ALLOC_APPLY: begin
          state_q <= (apply_limits || apply_rate) ? ALLOC_WRITE_STREAM : ALLOC_READ_LEVEL;
        end
        ALLOC_READ_LEVEL: begin
          if (level_go) begin
            state_q <= ALLOC_CLEAR_SUM;
          end
        end
        ALLOC_CLEAR_SUM: begin
          if (slot_next) begin
            state_q <= ALLOC_WAIT;
          end
        end
        ALLOC_WAIT: begin
          if (record_ready) begin
            state_q <= ALLOC_WRITE_RECORD;
          end
        end
        ALLOC_WRITE_RECORD: begin
          if (slot_next) begin
            state_q <= (is_start && !second_record_q) ? ALLOC_READ_LEVEL : ALLOC_WRITE_LOW;
          end
        end
        ALLOC_WRITE_LOW: begin
          if (slot_next) begin
            state_q <= ALLOC_WRITE_HIGH;
          end
        end
        ALLOC_WRITE_HIGH: begin
          if (slot_next) begin
            state_q <= ALLOC_WRITE_LIMIT;
          end
        end
        ALLOC_WRITE_LIMIT: begin
          if (slot_next) begin
            if (commit_write) begin
              state_q <= ALLOC_WRITE_COMMIT;
            end else begin
              state_q <= (is_start || rate_applied) ? ALLOC_LEDGER : ALLOC_FINISH;
            end
          end
        end
        ALLOC_WRITE_COMMIT: begin
          if (slot_next) begin
            state_q <= (is_start || rate_applied) ? ALLOC_LEDGER : ALLOC_FINISH;
          end
        end
        ALLOC_LEDGER: begin
          state_q <= ALLOC_FINISH;
        end
        ALLOC_FINISH: begin
          state_q <= ALLOC_IDLE;
        end
        default: begin
          state_q <= ALLOC_IDLE;
        end
      endcase
    end
  end

  assign alloc_fit_job_ready = (state_q == ALLOC_IDLE);

  // RESULT
  // A start takes its one result at record 0, and record 1 goes on without.
  assign result_take = (state_q == ALLOC_READ_LEVEL) && !result_taken_q && fit_alloc_result_valid;
  assign level_go = (state_q == ALLOC_READ_LEVEL) && slot_next && (result_taken_q || result_take);
  assign alloc_fit_result_ready = result_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_taken_q <= 1'b0;
    end else if (state_q == ALLOC_IDLE && fit_alloc_job_valid) begin
      result_taken_q <= 1'b0;
    end else if (result_take) begin
      result_taken_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ALLOC_IDLE && fit_alloc_job_valid) begin
      job_q <= fit_alloc_job;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ALLOC_IDLE && fit_alloc_job_valid) begin
      second_record_q <= 1'b0;
      record_frame_q  <= (fit_alloc_job.kind == JOB_START) ? '0 : fit_alloc_job.frame + FRAME_W'(2);
    end else if (state_q == ALLOC_WRITE_RECORD && slot_next) begin
      second_record_q <= 1'b1;
      record_frame_q  <= record_frame_q + 1'b1;
    end
  end

  // CONTEXT WORDS
  // A read goes out in the alloc phase and its data is taken two cycles later,
  // in the block read phase.
  always_ff @(posedge clk) begin
    if (shadow_arrival && is_start) begin
      budget_lo_q <= '0;
      budget_hi_q <= '0;
    end else begin
      if (data_arrival && read_kind_q == READ_LOW) begin
        budget_lo_q <= mrc_budget_lo_t'(ctx_alloc_rdata[$bits(mrc_budget_lo_t)-1:0]);
      end else if (result_take && fit_alloc_result.xoff_valid) begin
        budget_lo_q.xoff <= fit_alloc_result.xoff;
      end else if (state_q == ALLOC_APPLY && apply_rate) begin
        budget_lo_q.hgops_begun <= '0;
        budget_lo_q.seeded      <= '0;
        budget_lo_q.position    <= '0;
        budget_lo_q.hgop        <= '0;
      end
      if (data_arrival && read_kind_q == READ_HIGH) begin
        budget_hi_q <= mrc_budget_hi_t'(ctx_alloc_rdata[$bits(mrc_budget_hi_t)-1:0]);
      end
    end
  end

  // Word 3 is read before word 1, so that its data is in before the commit
  // groups are applied. The HGOP split writes the even shares, and a frame
  // QP of the model inversion the qprev of its slot.
  always_ff @(posedge clk) begin
    if (shadow_arrival && is_start) begin
      budget_limit_q <= '0;
    end else if (data_arrival && read_kind_q == READ_LIMIT) begin
      budget_limit_q <= mrc_budget_limit_t'(ctx_alloc_rdata[$bits(mrc_budget_limit_t)-1:0]);
    end else begin
      if (state_q == ALLOC_APPLY && apply_rate) begin
        budget_limit_q.qp_prev_valid <= '0;
      end
      if (even_clear) begin
        budget_limit_q.even <= '0;
      end
      for (int l = 0; l < NUM_LEVELS; l++) begin
        if (even_write && even_level == LEVEL_W'(l)) begin
          budget_limit_q.even[l] <= even_value;
        end
      end
      for (int slot = 0; slot < QP_SLOTS; slot++) begin
        if (qp_valid && qp_model && record_slot_q == LEVEL_W'(slot)) begin
          budget_limit_q.qp_prev[slot]       <= qp_frame_qp;
          budget_limit_q.qp_prev_valid[slot] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    level_prev_valid = 1'b0;
    level_prev_qp    = '0;
    for (int slot = 0; slot < QP_SLOTS; slot++) begin
      if (record_slot_q == LEVEL_W'(slot)) begin
        level_prev_valid = budget_limit_q.qp_prev_valid[slot];
        level_prev_qp    = budget_limit_q.qp_prev[slot];
      end
    end
  end

  // CONFIGURATION AND COMMIT
  assign commit_arrival = data_arrival && (read_kind_q == READ_COMMIT);
  assign commit_read = mrc_budget_commit_t'(ctx_alloc_rdata[$bits(mrc_budget_commit_t)-1:0]);

  mrc_alloc_commit u_commit (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (state_q == ALLOC_IDLE && fit_alloc_job_valid),
      .job_start    (fit_alloc_job.kind == JOB_START),
      .is_start     (is_start),
      .shadow_valid (shadow_arrival),
      .shadow_rdata (regs_alloc_shadow_rdata),
      .stream_valid (data_arrival && read_kind_q == READ_STREAM),
      .stream_cfg   (stream_word.cfg),
      .commit_valid (commit_arrival),
      .commit_rdata (commit_read),
      .apply        (state_q == ALLOC_APPLY),
      .position     (budget_lo_q.position),
      .hgop         (budget_lo_q.hgop),
      .cfg          (cfg),
      .commit       (commit),
      .apply_limits (apply_limits),
      .apply_rate   (apply_rate),
      .commit_write (commit_write),
      .commit_report(commit_report),
      .rate_applied (rate_applied)
  );

  assign level_arrival = data_arrival && (read_kind_q == READ_LEVEL);

  always_ff @(posedge clk) begin
    if (level_arrival) begin
      level_word_q <= mrc_level_t'(ctx_alloc_rdata[$bits(mrc_level_t)-1:0]);
    end
  end

  // The second record of a start goes on from the state the first one left.
  assign record_lo = second_record_q ? budget_done_lo : budget_lo_q;
  assign record_hi = second_record_q ? budget_done_hi : budget_hi_q;
  assign record_level = level_of_position(cfg.gop_log2, record_lo.position);

  // The budget unit took word 0 before the result, so the offset comes from
  // the word as it stands.
  always_comb begin
    write_lo      = budget_done_lo;
    write_lo.xoff = budget_lo_q.xoff;
  end

  always_ff @(posedge clk) begin
    if (engine_start) begin
      record_level_q <= record_level;
      record_slot_q  <= (record_lo.position == '0 && record_lo.hgop == '0) ? SLOT_INTRA :
                                                                            record_level;
    end
  end

  // INITIAL QP
  assign count_start = (shadow_arrival && is_start) || (state_q == ALLOC_APPLY);

  mrc_alloc_initqp u_initqp (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (count_start),
      .res_class     (cfg.res_class),
      .blocks        (cfg.blocks),
      .bits_per_frame(cfg.bits_per_frame),
      .thresholds    (regs_gcfg.initqp_thresh),
      .qps           (regs_gcfg.initqp_qp),
      .busy          (count_busy),
      .init_qp       (init_qp)
  );

  // BUDGET AND FRAME QP
  // A frame job starts both once the apply step is done and word 1 is in, so
  // the charge and the HGOP split run while the job waits for its result.
  // Without a commit, word 1 arrives two cycles after the apply step. A start
  // begins each record with its level read. The QP side waits for the level
  // word, and the budget side waits for its sensitivity before the target.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_q <= 1'b0;
      high_in_q <= 1'b0;
    end else begin
      if (state_q == ALLOC_APPLY) begin
        applied_q <= 1'b1;
      end else if (engine_start) begin
        applied_q <= 1'b0;
      end
      if (state_q == ALLOC_IDLE) begin
        high_in_q <= 1'b0;
      end else if (data_arrival && read_kind_q == READ_HIGH) begin
        high_in_q <= 1'b1;
      end
    end
  end

  assign engine_start = (applied_q && high_in_q) || (is_start && level_go);

  mrc_alloc_budget u_budget (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (engine_start),
      .start_charge  (!is_start),
      .start_bits    (job_q.bits),
      .start_parity  (record_frame_q[0]),
      .start_lo      (record_lo),
      .start_hi      (record_hi),
      .bits_per_frame(cfg.bits_per_frame),
      .gop_log2      (cfg.gop_log2),
      .hgops         (cfg.hgops),
      .weight        (cfg.weight),
      .sens_valid    (qp_sens_valid),
      .sens          (qp_sens),
      .even          (budget_limit_q.even),
      .target_spread (regs_gcfg.target_spread),
      .even_clear    (even_clear),
      .even_write    (even_write),
      .even_level    (even_level),
      .even_value    (even_value),
      .target_valid  (budget_target_valid),
      .target        (budget_target),
      .done_valid    (budget_done_valid),
      .done_lo       (budget_done_lo),
      .done_hi       (budget_done_hi)
  );

  mrc_alloc_qp u_qp (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_valid (engine_start),
      .level_valid (level_arrival),
      .level_word  (level_word_q),
      .xoff        (budget_lo_q.xoff),
      .level       (record_level_q),
      .qp_min      (cfg.qp_min),
      .qp_max      (cfg.qp_max),
      .blocks      (cfg.blocks),
      .init_qp     (init_qp),
      .prev_valid  (level_prev_valid),
      .prev_qp     (level_prev_qp),
      .qp_step     (regs_gcfg.qp_step),
      .sens_valid  (qp_sens_valid),
      .sens        (qp_sens),
      .target_valid(budget_target_valid),
      .target      (budget_target),
      .qp_valid    (qp_valid),
      .qp_model    (qp_model),
      .frame_qp    (qp_frame_qp),
      .log2_xi1    (qp_log2_xi1)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      budget_done_q <= 1'b0;
      qp_done_q     <= 1'b0;
    end else if (engine_start) begin
      budget_done_q <= 1'b0;
      qp_done_q     <= 1'b0;
    end else begin
      if (budget_done_valid) begin
        budget_done_q <= 1'b1;
      end
      if (qp_valid) begin
        qp_done_q <= 1'b1;
      end
    end
  end

  // RECORD
  always_comb begin
    record                = '0;
    record.valid          = 1'b1;
    record.frame          = record_frame_q;
    record.target         = FBITS_W'(budget_target);
    record.frame_qp       = qp_frame_qp;
    record.qp_min         = cfg.qp_min;
    record.qp_max         = cfg.qp_max;
    record.blocks         = cfg.blocks;
    record.level          = record_level_q;
    record.model          = level_word_q.model;
    record.model.log2_xi1 = qp_log2_xi1;
    record.cprev_valid    = level_word_q.cavg_valid;
    record.cprev          = level_word_q.cavg;
    record.buf_high       = cfg.buf_high;
    record.buf_low        = cfg.buf_low;
    record.buf_step       = cfg.buf_step;
  end

  // The frame sum word of a new record is written with zero sums before its
  // frame can begin. Left alone it could still hold a matching frame index from
  // before a restart, from power-up, or from 65,536 frames earlier.
  always_comb begin
    sum_clear       = '0;
    sum_clear.valid = 1'b1;
    sum_clear.frame = record_frame_q;
  end

  // CTX REQUESTS
  // Requests are loaded in the block write phase and go out in the alloc phase.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ctx_req_valid_q <= 1'b0;
      read_kind_q           <= READ_NONE;
    end else if (slot_next) begin
      alloc_ctx_req_valid_q <= (state_q == ALLOC_WRITE_STREAM || state_q == ALLOC_READ_COMMIT ||
                                state_q == ALLOC_READ_STREAM || state_q == ALLOC_READ_LOW ||
                                state_q == ALLOC_READ_LIMIT || state_q == ALLOC_READ_HIGH ||
                                level_go || state_q == ALLOC_CLEAR_SUM ||
                                state_q == ALLOC_WRITE_RECORD || state_q == ALLOC_WRITE_LOW ||
                                state_q == ALLOC_WRITE_HIGH || state_q == ALLOC_WRITE_LIMIT ||
                                state_q == ALLOC_WRITE_COMMIT);
      case (state_q)
        ALLOC_READ_COMMIT: read_kind_q <= READ_COMMIT;
        ALLOC_READ_STREAM: read_kind_q <= READ_STREAM;
        ALLOC_READ_LOW:    read_kind_q <= READ_LOW;
        ALLOC_READ_LIMIT:  read_kind_q <= READ_LIMIT;
        ALLOC_READ_HIGH:   read_kind_q <= READ_HIGH;
        ALLOC_READ_LEVEL:  read_kind_q <= level_go ? READ_LEVEL : READ_NONE;
        default:           read_kind_q <= READ_NONE;
      endcase
    end else begin
      alloc_ctx_req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_next) begin
      alloc_ctx_req_q.write <= 1'b0;
      alloc_ctx_req_q.wdata <= '0;
      case (state_q)
        ALLOC_WRITE_STREAM: begin
          alloc_ctx_req_q.write <= 1'b1;
          alloc_ctx_req_q.bank  <= BANK_STREAM;
          alloc_ctx_req_q.addr  <= CTX_ADDR_W'(job_q.stream);
          alloc_ctx_req_q.wdata <= WORD_W'({1'b1, cfg});
        end
        ALLOC_READ_STREAM: begin
          alloc_ctx_req_q.bank <= BANK_STREAM;
          alloc_ctx_req_q.addr <= CTX_ADDR_W'(job_q.stream);
        end
        ALLOC_READ_COMMIT: begin
          alloc_ctx_req_q.bank <= BANK_BUDGET;
          alloc_ctx_req_q.addr <= CTX_ADDR_W'({job_q.stream, WORD_COMMIT});
        end
        ALLOC_READ_LOW: begin
          alloc_ctx_req_q.bank <= BANK_BUDGET;
          alloc_ctx_req_q.addr <= CTX_ADDR_W'({job_q.stream, WORD_LOW});
        end
        ALLOC_READ_LIMIT: begin
          alloc_ctx_req_q.bank <= BANK_BUDGET;
          alloc_ctx_req_q.addr <= CTX_ADDR_W'({job_q.stream, WORD_LIMIT});
        end
        ALLOC_READ_HIGH: begin
          alloc_ctx_req_q.bank <= BANK_BUDGET;
          alloc_ctx_req_q.addr <= CTX_ADDR_W'({job_q.stream, WORD_HIGH});
        end
        ALLOC_READ_LEVEL: begin
          alloc_ctx_req_q.bank <= BANK_LEVEL;
          alloc_ctx_req_q.addr <= CTX_ADDR_W'({job_q.stream, record_level});
        end
        ALLOC_CLEAR_SUM: begin
          alloc_ctx_req_q.write <= 1'b1;
          alloc_ctx_req_q.bank  <= BANK_FSUM;
          alloc_ctx_req_q.addr  <= CTX_ADDR_W'({job_q.stream, record_frame_q[0]});
          alloc_ctx_req_q.wdata <= WORD_W'(sum_clear);
        end
        ALLOC_WRITE_RECORD: begin
          alloc_ctx_req_q.write <= 1'b1;
          alloc_ctx_req_q.bank  <= BANK_FPARAM;
          alloc_ctx_req_q.addr  <= CTX_ADDR_W'({job_q.stream, record_frame_q[0]});
          alloc_ctx_req_q.wdata <= WORD_W'(record);
        end
        ALLOC_WRITE_LOW: begin
          alloc_ctx_req_q.write <= 1'b1;
          alloc_ctx_req_q.bank  <= BANK_BUDGET;
          alloc_ctx_req_q.addr  <= CTX_ADDR_W'({job_q.stream, WORD_LOW});
          alloc_ctx_req_q.wdata <= WORD_W'(write_lo);
        end
        ALLOC_WRITE_HIGH: begin
          alloc_ctx_req_q.write <= 1'b1;
          alloc_ctx_req_q.bank  <= BANK_BUDGET;
          alloc_ctx_req_q.addr  <= CTX_ADDR_W'({job_q.stream, WORD_HIGH});
          alloc_ctx_req_q.wdata <= WORD_W'(budget_done_hi);
        end
        ALLOC_WRITE_LIMIT: begin
          alloc_ctx_req_q.write <= 1'b1;
          alloc_ctx_req_q.bank  <= BANK_BUDGET;
          alloc_ctx_req_q.addr  <= CTX_ADDR_W'({job_q.stream, WORD_LIMIT});
          alloc_ctx_req_q.wdata <= WORD_W'(budget_limit_q);
        end
        ALLOC_WRITE_COMMIT: begin
          alloc_ctx_req_q.write <= 1'b1;
          alloc_ctx_req_q.bank  <= BANK_BUDGET;
          alloc_ctx_req_q.addr  <= CTX_ADDR_W'({job_q.stream, WORD_COMMIT});
          alloc_ctx_req_q.wdata <= WORD_W'(commit);
        end
        default: begin
          alloc_ctx_req_q.bank <= BANK_STREAM;
          alloc_ctx_req_q.addr <= '0;
        end
      endcase
    end
  end

  assign alloc_ctx_req_valid = alloc_ctx_req_valid_q;
  assign alloc_ctx_req       = alloc_ctx_req_q;

  // SHADOW READ
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_regs_shadow_valid_q <= 1'b0;
    end else if (state_q == ALLOC_IDLE && fit_alloc_job_valid && fit_alloc_job.kind == JOB_START) begin
      alloc_regs_shadow_valid_q <= 1'b1;
    end else if (state_q == ALLOC_READ_HIGH && slot_next && job_q.commit) begin
      alloc_regs_shadow_valid_q <= 1'b1;
    end else if (regs_alloc_shadow_ready) begin
      alloc_regs_shadow_valid_q <= 1'b0;
    end
  end

  assign alloc_regs_shadow_valid  = alloc_regs_shadow_valid_q;
  assign alloc_regs_shadow_stream = job_q.stream;

  // COMPLETION
  // The ledger is set up or updated one cycle before the job is reported
  // done. A commit is reported done with the job, so CTRL.commit clears in
  // the cycle JOB_FRAME moves to that job.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ledger_cfg_valid_q       <= 1'b0;
      alloc_ledger_update_valid_q    <= 1'b0;
      alloc_regs_start_done_valid_q  <= 1'b0;
      alloc_regs_job_done_valid_q    <= 1'b0;
      alloc_regs_commit_done_valid_q <= 1'b0;
      alloc_fit_job_done_valid_q     <= 1'b0;
    end else begin
      alloc_ledger_cfg_valid_q       <= (state_q == ALLOC_LEDGER) && is_start;
      alloc_ledger_update_valid_q    <= (state_q == ALLOC_LEDGER) && !is_start;
      alloc_regs_start_done_valid_q  <= (state_q == ALLOC_FINISH) && (job_q.kind == JOB_START);
      alloc_regs_job_done_valid_q    <= (state_q == ALLOC_FINISH) && (job_q.kind == JOB_FRAME);
      alloc_regs_commit_done_valid_q <= (state_q == ALLOC_FINISH) && commit_report;
      alloc_fit_job_done_valid_q     <= (state_q == ALLOC_FINISH);
    end
  end

  assign alloc_ledger_cfg_valid             = alloc_ledger_cfg_valid_q;
  assign alloc_ledger_cfg.stream            = job_q.stream;
  assign alloc_ledger_cfg.bits_per_frame    = cfg.bits_per_frame;
  assign alloc_ledger_cfg.buf_size          = cfg.buf_size;
  assign alloc_ledger_cfg.buf_init          = cfg.buf_init;

  assign alloc_ledger_update_valid          = alloc_ledger_update_valid_q;
  assign alloc_ledger_update.stream         = job_q.stream;
  assign alloc_ledger_update.bits_per_frame = cfg.bits_per_frame;
  assign alloc_ledger_update.buf_size       = cfg.buf_size;

  assign alloc_regs_start_done_valid        = alloc_regs_start_done_valid_q;
  assign alloc_regs_start_done_stream       = job_q.stream;
  assign alloc_regs_job_done_valid          = alloc_regs_job_done_valid_q;
  assign alloc_regs_job_done_stream         = job_q.stream;
  assign alloc_regs_job_done_frame          = job_q.frame;
  assign alloc_regs_commit_done_valid       = alloc_regs_commit_done_valid_q;
  assign alloc_regs_commit_done_stream      = job_q.stream;
  assign alloc_fit_job_done_valid           = alloc_fit_job_done_valid_q;
  assign alloc_fit_job_done_stream          = job_q.stream;

endmodule
