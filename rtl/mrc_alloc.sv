// Stream start and preparation of the frame parameter records.
module mrc_alloc
  import mrc_pkg::*;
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
    output logic                    alloc_fit_job_done_valid,
    output logic     [STREAM_W-1:0] alloc_fit_job_done_stream,

    // Ledger set-up and completion reports
    output logic                           alloc_ledger_cfg_valid,
    output mrc_ledger_cfg_t                alloc_ledger_cfg,
    output logic                           alloc_regs_start_done_valid,
    output logic            [STREAM_W-1:0] alloc_regs_start_done_stream,
    output logic                           alloc_regs_job_done_valid,
    output logic            [STREAM_W-1:0] alloc_regs_job_done_stream,
    output logic            [ FRAME_W-1:0] alloc_regs_job_done_frame
);

  localparam int unsigned THRESH_COUNT = 5;
  localparam int unsigned THRESH_INDEX_W = 3;
  localparam int unsigned PRODUCT_W = THRESH_W + BLOCK_W;
  localparam int unsigned FRAME_QP_W = QP_W + 1;
  localparam logic [GOP_LOG2_W-1:0] GOP_LOG2_MAX = 3'd4;
  localparam logic [1:0] LAST_CLASS = 2'd2;
  localparam logic [QP_W-1:0] QP_LIMIT = QP_W'(QP_MAX_LEGAL);

  typedef enum logic [3:0] {
    ALLOC_IDLE,
    ALLOC_SHADOW_REQ,
    ALLOC_SHADOW_WAIT,
    ALLOC_WRITE_STREAM,
    ALLOC_READ_STREAM,
    ALLOC_LOAD_STREAM,
    ALLOC_READ_LEVEL,
    ALLOC_WRITE_RECORD,
    ALLOC_CLEAR_SUM,
    ALLOC_LEDGER,
    ALLOC_FINISH
  } alloc_state_e;

  alloc_state_e state_q;
  mrc_job_t job_q;
  logic slot_next;
  logic shadow_arrival;
  logic first_record_q;
  logic [FRAME_W-1:0] record_frame_q;
  logic [LEVEL_W-1:0] record_level;

  mrc_scfg_t shadow_clean;
  mrc_scfg_t cfg_q;
  // verilator lint_off UNUSEDSIGNAL
  // Each context word is read for a few of its fields only.
  mrc_sstate_t stream_word;
  mrc_level_t level_word;
  // verilator lint_on UNUSEDSIGNAL
  mrc_fparam_t record;
  mrc_fsum_t sum_clear;
  logic record_write;

  logic count_start;
  logic count_busy_q;
  logic product_valid_q;
  logic [THRESH_INDEX_W-1:0] thresh_index_q;
  logic [1:0] thresh_class;
  logic [PRODUCT_W-1:0] product_q;
  logic [THRESH_INDEX_W-1:0] thresh_met_q;
  logic [FRAME_QP_W-1:0] qp_raw;
  logic [QP_W-1:0] frame_qp;

  logic alloc_ctx_req_valid_q;
  mrc_ctx_req_t alloc_ctx_req_q;
  logic alloc_regs_shadow_valid_q;
  logic alloc_ledger_cfg_valid_q;
  logic alloc_regs_start_done_valid_q;
  logic alloc_regs_job_done_valid_q;
  logic alloc_fit_job_done_valid_q;

  // The budgets will use the remaining global fields.
  logic unused_inputs;
  assign unused_inputs = ^{regs_gcfg.min_frame_cycles, regs_gcfg.fb_timeout, regs_gcfg.mad_max,
                           regs_gcfg.vod_max, regs_gcfg.p0_max, regs_gcfg.block_cap,
                           regs_gcfg.fallback_qp, regs_gcfg.def_model, job_q.gen};

  assign slot_next = (ctx_phase == PHASE_BLK_WRITE);
  assign stream_word = mrc_sstate_t'(ctx_alloc_rdata[$bits(mrc_sstate_t)-1:0]);
  assign level_word = mrc_level_t'(ctx_alloc_rdata[$bits(mrc_level_t)-1:0]);

  // SHADOW SANITIZING
  always_comb begin
    shadow_clean = regs_alloc_shadow_rdata;
    if (shadow_clean.blocks == '0) begin
      shadow_clean.blocks = BLOCK_W'(1);
    end
    if (shadow_clean.gop_log2 > GOP_LOG2_MAX) begin
      shadow_clean.gop_log2 = GOP_LOG2_MAX;
    end
    if (shadow_clean.hgops == '0) begin
      shadow_clean.hgops = HGOPS_W'(1);
    end
    if (shadow_clean.qp_max > QP_LIMIT) begin
      shadow_clean.qp_max = QP_LIMIT;
    end
    if (shadow_clean.qp_min > shadow_clean.qp_max) begin
      shadow_clean.qp_min = shadow_clean.qp_max;
    end
  end

  // JOB SEQUENCE
  assign shadow_arrival = regs_alloc_shadow_rvalid &&
                          (state_q == ALLOC_SHADOW_WAIT ||
                           (state_q == ALLOC_SHADOW_REQ && regs_alloc_shadow_ready));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ALLOC_IDLE;
    end else begin
      case (state_q)
        ALLOC_IDLE: begin
          if (fit_alloc_job_valid) begin
            state_q <= (fit_alloc_job.kind == JOB_START) ? ALLOC_SHADOW_REQ : ALLOC_READ_STREAM;
          end
        end
        ALLOC_SHADOW_REQ: begin
          if (shadow_arrival) begin
            state_q <= ALLOC_WRITE_STREAM;
          end else if (regs_alloc_shadow_ready) begin
            state_q <= ALLOC_SHADOW_WAIT;
          end
        end
        ALLOC_SHADOW_WAIT: begin
          if (shadow_arrival) begin
            state_q <= ALLOC_WRITE_STREAM;
          end
        end
        ALLOC_WRITE_STREAM: begin
          if (slot_next) begin
            state_q <= ALLOC_READ_LEVEL;
          end
        end
        ALLOC_READ_STREAM: begin
          if (slot_next) begin
            state_q <= ALLOC_LOAD_STREAM;
          end
        end
        ALLOC_LOAD_STREAM: begin
          if (ctx_phase == PHASE_BLK_READ) begin
            state_q <= ALLOC_READ_LEVEL;
          end
        end
        ALLOC_READ_LEVEL: begin
          if (slot_next) begin
            state_q <= ALLOC_WRITE_RECORD;
          end
        end
        ALLOC_WRITE_RECORD: begin
          if (record_write) begin
            state_q <= ALLOC_CLEAR_SUM;
          end
        end
        ALLOC_CLEAR_SUM: begin
          if (slot_next) begin
            if (job_q.kind == JOB_START && first_record_q) begin
              state_q <= ALLOC_READ_LEVEL;
            end else if (job_q.kind == JOB_START) begin
              state_q <= ALLOC_LEDGER;
            end else begin
              state_q <= ALLOC_FINISH;
            end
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

  always_ff @(posedge clk) begin
    if (state_q == ALLOC_IDLE && fit_alloc_job_valid) begin
      job_q <= fit_alloc_job;
    end
  end

  // The start prepares frames 0 and 1, and frame job f prepares frame f + 2.
  always_ff @(posedge clk) begin
    if (state_q == ALLOC_IDLE && fit_alloc_job_valid) begin
      first_record_q <= 1'b1;
      record_frame_q <= (fit_alloc_job.kind == JOB_START) ? '0 : fit_alloc_job.frame + FRAME_W'(2);
    end else if (state_q == ALLOC_CLEAR_SUM && slot_next) begin
      first_record_q <= 1'b0;
      record_frame_q <= record_frame_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (shadow_arrival) begin
      cfg_q <= shadow_clean;
    end else if (state_q == ALLOC_LOAD_STREAM && ctx_phase == PHASE_BLK_READ) begin
      cfg_q <= stream_word.cfg;
    end
  end

  assign record_level = level_of_position(cfg_q.gop_log2, record_frame_q[3:0]);

  // INITIAL QP THRESHOLDS
  // One multiplier walks the five thresholds of the stream's class, and the
  // compare runs a cycle behind it.
  assign count_start = shadow_arrival || (state_q == ALLOC_LOAD_STREAM && ctx_phase == PHASE_BLK_READ);
  assign thresh_class = (cfg_q.res_class > LAST_CLASS) ? LAST_CLASS : cfg_q.res_class;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_busy_q    <= 1'b0;
      product_valid_q <= 1'b0;
    end else begin
      if (count_start) begin
        count_busy_q <= 1'b1;
      end else if (count_busy_q && thresh_index_q == THRESH_INDEX_W'(THRESH_COUNT - 1)) begin
        count_busy_q <= 1'b0;
      end
      product_valid_q <= count_busy_q;
    end
  end

  always_ff @(posedge clk) begin
    if (count_start) begin
      thresh_index_q <= '0;
    end else if (count_busy_q) begin
      thresh_index_q <= thresh_index_q + 1'b1;
    end
    if (count_busy_q) begin
      product_q <= regs_gcfg.initqp_thresh[thresh_class][thresh_index_q] * cfg_q.blocks;
    end
  end

  always_ff @(posedge clk) begin
    if (count_start) begin
      thresh_met_q <= '0;
    end else if (product_valid_q && cfg_q.bits_per_frame >= FBITS_W'(product_q)) begin
      thresh_met_q <= thresh_met_q + 1'b1;
    end
  end

  // RECORD
  always_comb begin
    qp_raw = FRAME_QP_W'(regs_gcfg.initqp_qp[thresh_met_q]);
    if (record_level != '0) begin
      qp_raw = qp_raw + FRAME_QP_W'(record_level) + 1'b1;
    end
    if (qp_raw < FRAME_QP_W'(cfg_q.qp_min)) begin
      frame_qp = cfg_q.qp_min;
    end else if (qp_raw > FRAME_QP_W'(cfg_q.qp_max)) begin
      frame_qp = cfg_q.qp_max;
    end else begin
      frame_qp = qp_raw[QP_W-1:0];
    end
  end

  always_comb begin
    record             = '0;
    record.valid       = 1'b1;
    record.frame       = record_frame_q;
    record.target      = cfg_q.bits_per_frame;
    record.frame_qp    = frame_qp;
    record.qp_min      = cfg_q.qp_min;
    record.qp_max      = cfg_q.qp_max;
    record.blocks      = cfg_q.blocks;
    record.level       = record_level;
    record.model       = level_word.model;
    record.cprev_valid = level_word.cavg_valid;
    record.cprev       = level_word.cavg;
    record.buf_high    = cfg_q.buf_high;
    record.buf_low     = cfg_q.buf_low;
    record.buf_step    = cfg_q.buf_step;
  end

  // The frame sum word of a new record is written with zero sums before its
  // frame can begin. Left alone it could still hold a matching frame index from
  // before a restart, from power-up, or from 65,536 frames earlier.
  always_comb begin
    sum_clear       = '0;
    sum_clear.valid = 1'b1;
    sum_clear.frame = record_frame_q;
  end

  assign record_write = (state_q == ALLOC_WRITE_RECORD) && slot_next && !count_busy_q &&
                        !product_valid_q;

  // CTX REQUESTS
  // Requests are loaded in the block write phase and go out in the alloc phase.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ctx_req_valid_q <= 1'b0;
    end else begin
      alloc_ctx_req_valid_q <= slot_next && (state_q == ALLOC_WRITE_STREAM ||
                                             state_q == ALLOC_READ_STREAM ||
                                             state_q == ALLOC_READ_LEVEL ||
                                             state_q == ALLOC_CLEAR_SUM || record_write);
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
          alloc_ctx_req_q.wdata <= WORD_W'({1'b1, cfg_q});
        end
        ALLOC_READ_STREAM: begin
          alloc_ctx_req_q.bank <= BANK_STREAM;
          alloc_ctx_req_q.addr <= CTX_ADDR_W'(job_q.stream);
        end
        ALLOC_READ_LEVEL: begin
          alloc_ctx_req_q.bank <= BANK_LEVEL;
          alloc_ctx_req_q.addr <= CTX_ADDR_W'({job_q.stream, record_level});
        end
        ALLOC_WRITE_RECORD: begin
          alloc_ctx_req_q.write <= 1'b1;
          alloc_ctx_req_q.bank  <= BANK_FPARAM;
          alloc_ctx_req_q.addr  <= CTX_ADDR_W'({job_q.stream, record_frame_q[0]});
          alloc_ctx_req_q.wdata <= WORD_W'(record);
        end
        ALLOC_CLEAR_SUM: begin
          alloc_ctx_req_q.write <= 1'b1;
          alloc_ctx_req_q.bank  <= BANK_FSUM;
          alloc_ctx_req_q.addr  <= CTX_ADDR_W'({job_q.stream, record_frame_q[0]});
          alloc_ctx_req_q.wdata <= WORD_W'(sum_clear);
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
    end else if (regs_alloc_shadow_ready) begin
      alloc_regs_shadow_valid_q <= 1'b0;
    end
  end

  assign alloc_regs_shadow_valid  = alloc_regs_shadow_valid_q;
  assign alloc_regs_shadow_stream = job_q.stream;

  // COMPLETION
  // The ledger is set up one cycle before the start is reported done.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ledger_cfg_valid_q      <= 1'b0;
      alloc_regs_start_done_valid_q <= 1'b0;
      alloc_regs_job_done_valid_q   <= 1'b0;
      alloc_fit_job_done_valid_q    <= 1'b0;
    end else begin
      alloc_ledger_cfg_valid_q      <= (state_q == ALLOC_LEDGER);
      alloc_regs_start_done_valid_q <= (state_q == ALLOC_FINISH) && (job_q.kind == JOB_START);
      alloc_regs_job_done_valid_q   <= (state_q == ALLOC_FINISH) && (job_q.kind == JOB_FRAME);
      alloc_fit_job_done_valid_q    <= (state_q == ALLOC_FINISH);
    end
  end

  assign alloc_ledger_cfg_valid          = alloc_ledger_cfg_valid_q;
  assign alloc_ledger_cfg.stream         = job_q.stream;
  assign alloc_ledger_cfg.bits_per_frame = cfg_q.bits_per_frame;
  assign alloc_ledger_cfg.buf_size       = cfg_q.buf_size;
  assign alloc_ledger_cfg.buf_init       = cfg_q.buf_init;

  assign alloc_regs_start_done_valid     = alloc_regs_start_done_valid_q;
  assign alloc_regs_start_done_stream    = job_q.stream;
  assign alloc_regs_job_done_valid       = alloc_regs_job_done_valid_q;
  assign alloc_regs_job_done_stream      = job_q.stream;
  assign alloc_regs_job_done_frame       = job_q.frame;
  assign alloc_fit_job_done_valid        = alloc_fit_job_done_valid_q;
  assign alloc_fit_job_done_stream       = job_q.stream;

endmodule
