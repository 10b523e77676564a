// Stream configuration of a job and the commit carried in budget word 2.
module mrc_alloc_commit
  import mrc_pkg::*;
  import mrc_alloc_pkg::*;
(
    input logic clk,

    // Job hand-off
    input logic job_valid,
    input logic job_start,
    input logic is_start,   // the job in work is a start

    // Word arrivals
    input logic               shadow_valid,
    input mrc_scfg_t          shadow_rdata,
    input logic               stream_valid,
    input mrc_scfg_t          stream_cfg,
    input logic               commit_valid,
    input mrc_budget_commit_t commit_rdata,

    // Apply step and the budget position as read
    input logic                  apply,
    input logic [POSITION_W-1:0] position,
    input logic [   HGOPS_W-1:0] hgop,

    output mrc_scfg_t          cfg,
    output mrc_budget_commit_t commit,
    output logic               apply_limits,
    output logic               apply_rate,
    output logic               commit_write,   // word 2 changed in this job
    output logic               commit_report,  // this job retires an applied commit
    output logic               rate_applied
);

  localparam logic [GOP_LOG2_W-1:0] GOP_LOG2_MAX = 3'd4;
  localparam logic [QP_W-1:0] QP_LIMIT = QP_W'(QP_MAX_LEGAL);

  mrc_scfg_t shadow_clean;
  mrc_scfg_t cfg_q;
  mrc_scfg_t cfg_applied;
  mrc_budget_commit_t commit_q;
  mrc_budget_commit_t commit_shadow;
  logic hgop_start;
  logic period_start;
  logic commit_write_q;
  logic commit_report_q;
  logic rate_applied_q;

  // SHADOW SANITIZING
  always_comb begin
    shadow_clean = shadow_rdata;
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

  // CONFIGURATION
  always_ff @(posedge clk) begin
    if (shadow_valid && is_start) begin
      cfg_q <= shadow_clean;
    end else if (stream_valid) begin
      cfg_q <= stream_cfg;
    end else if (apply) begin
      cfg_q <= cfg_applied;
    end
  end

  // COMMIT
  // A job whose frame end carried the commit stores the shadow in word 2. The
  // groups are applied at step 1 of this and later records, each at the first
  // record that begins an HGOP or an intra period under the structure they
  // replace, so both tests use the position counters as read. The job after
  // the one that applied the last group reports the commit done.
  always_comb begin
    commit_shadow                = '0;
    commit_shadow.valid          = 1'b1;
    commit_shadow.weight         = shadow_clean.weight;
    commit_shadow.qp_min         = shadow_clean.qp_min;
    commit_shadow.qp_max         = shadow_clean.qp_max;
    commit_shadow.buf_high       = shadow_clean.buf_high;
    commit_shadow.buf_low        = shadow_clean.buf_low;
    commit_shadow.buf_step       = shadow_clean.buf_step;
    commit_shadow.bits_per_frame = shadow_clean.bits_per_frame;
    commit_shadow.gop_log2       = shadow_clean.gop_log2;
    commit_shadow.hgops          = shadow_clean.hgops;
    commit_shadow.blocks         = shadow_clean.blocks;
    commit_shadow.res_class      = shadow_clean.res_class;
    commit_shadow.buf_size       = shadow_clean.buf_size;
  end

  assign hgop_start   = (position == '0);
  assign period_start = hgop_start && (hgop == '0);
  assign apply_limits = commit_q.valid && !commit_q.limits_done && hgop_start;
  assign apply_rate   = commit_q.valid && !commit_q.rate_done && period_start;

  always_comb begin
    cfg_applied = cfg_q;
    if (apply_limits) begin
      cfg_applied.weight   = commit_q.weight;
      cfg_applied.qp_min   = commit_q.qp_min;
      cfg_applied.qp_max   = commit_q.qp_max;
      cfg_applied.buf_high = commit_q.buf_high;
      cfg_applied.buf_low  = commit_q.buf_low;
      cfg_applied.buf_step = commit_q.buf_step;
    end
    if (apply_rate) begin
      cfg_applied.bits_per_frame = commit_q.bits_per_frame;
      cfg_applied.gop_log2       = commit_q.gop_log2;
      cfg_applied.hgops          = commit_q.hgops;
      cfg_applied.blocks         = commit_q.blocks;
      cfg_applied.res_class      = commit_q.res_class;
      cfg_applied.buf_size       = commit_q.buf_size;
    end
  end

  always_ff @(posedge clk) begin
    if (job_valid) begin
      commit_write_q  <= job_start;
      commit_report_q <= 1'b0;
      rate_applied_q  <= 1'b0;
      commit_q        <= '0;
    end else if (commit_valid) begin
      commit_q <= commit_rdata;
      if (commit_rdata.valid && commit_rdata.limits_done && commit_rdata.rate_done) begin
        commit_q.valid  <= 1'b0;
        commit_write_q  <= 1'b1;
        commit_report_q <= 1'b1;
      end
    end else if (shadow_valid && !is_start) begin
      commit_q       <= commit_shadow;
      commit_write_q <= 1'b1;
    end else if (apply) begin
      if (apply_limits) begin
        commit_q.limits_done <= 1'b1;
        commit_write_q       <= 1'b1;
      end
      if (apply_rate) begin
        commit_q.rate_done <= 1'b1;
        commit_write_q     <= 1'b1;
        rate_applied_q     <= 1'b1;
      end
    end
  end

  assign cfg           = cfg_q;
  assign commit        = commit_q;
  assign commit_write  = commit_write_q;
  assign commit_report = commit_report_q;
  assign rate_applied  = rate_applied_q;

endmodule
