// Context phase, job hand-off, record and budget checks bound into mrc_alloc.
module mrc_alloc_checker
  import mrc_pkg::*;
  import mrc_alloc_pkg::*;
#(
    parameter int unsigned JOB_CYCLES_MAX = 262  // longest frame job, its own work
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic            [           1:0]               ctx_phase,
    input logic                                           alloc_ctx_req_valid,
    input mrc_ctx_req_t                                   alloc_ctx_req,
    input logic                                           fit_alloc_job_valid,
    input mrc_job_t                                       fit_alloc_job,
    input logic                                           alloc_fit_job_ready,
    input logic                                           fit_alloc_result_valid,
    input mrc_job_result_t                                fit_alloc_result,
    input logic                                           alloc_fit_result_ready,
    input logic                                           result_wait,
    input logic                                           alloc_fit_job_done_valid,
    input logic            [  STREAM_W-1:0]               alloc_fit_job_done_stream,
    input logic                                           alloc_regs_shadow_valid,
    input logic                                           alloc_ledger_update_valid,
    input logic                                           alloc_regs_job_done_valid,
    input logic            [  STREAM_W-1:0]               alloc_regs_job_done_stream,
    input logic                                           alloc_regs_commit_done_valid,
    input logic            [  STREAM_W-1:0]               alloc_regs_commit_done_stream,
    input logic                                           commit_report,
    input logic                                           commit_held,
    input logic                                           budget_done_valid,
    input mrc_budget_lo_t                                 budget_done_lo,
    input logic                                           share_write,
    input logic            [   LEVEL_W-1:0]               share_level,
    input logic                                           adjust_valid,
    input logic            [   LEVEL_W-1:0]               adjust_level,
    input logic            [   LEVEL_W-1:0]               record_level,
    input logic            [      QP_W-1:0]               qp_step,
    input logic            [           3:0]               target_spread,
    input logic                                           target_valid,
    input logic            [  TARGET_W-1:0]               target,
    input logic            [NUM_LEVELS-1:0][TARGET_W-1:0] even,
    input logic                                           qp_valid,
    input logic            [      QP_W-1:0]               frame_qp,
    input logic            [      QP_W-1:0]               qp_min,
    input logic            [      QP_W-1:0]               qp_max,
    input logic                                           prev_valid,
    input logic            [      QP_W-1:0]               prev_qp
);

  logic armed;

  mrc_checker_arm u_arm (
      .clk    (clk),
      .rst_n  (rst_n),
      .armed  (armed)
  );

  // JOB TRACKING
  // A job's own cycles run from its hand-off to its done, less those spent
  // at the level read waiting for a result that the fit has not yet loaded.
  logic handoff;
  logic take;
  logic idle_wait;
  logic busy_q;
  mrc_job_t job_q;
  logic taken_q;
  mrc_job_result_t result_q;
  int unsigned cycles_q;
  int unsigned waited_q;
  longint unsigned frame_jobs_q;
  longint unsigned frame_cycles_q;
  int unsigned longest_q;
  int unsigned longest_wait_q;

  mrc_fparam_t written_record;
  mrc_budget_lo_t written_lo;

  assign handoff = fit_alloc_job_valid && alloc_fit_job_ready;
  assign take = fit_alloc_result_valid && alloc_fit_result_ready;
  assign idle_wait = result_wait && !fit_alloc_result_valid;
  assign written_record = mrc_fparam_t'(alloc_ctx_req.wdata[$bits(mrc_fparam_t)-1:0]);
  assign written_lo = mrc_budget_lo_t'(alloc_ctx_req.wdata[$bits(mrc_budget_lo_t)-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= 1'b0;
      cycles_q <= 0;
      waited_q <= 0;
    end else if (handoff) begin
      busy_q   <= 1'b1;
      cycles_q <= 1;
      waited_q <= 0;
    end else if (alloc_fit_job_done_valid) begin
      busy_q <= 1'b0;
    end else if (busy_q && idle_wait) begin
      waited_q <= waited_q + 1;
    end else if (busy_q) begin
      cycles_q <= cycles_q + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (handoff) begin
      job_q <= fit_alloc_job;
    end
    if (take) begin
      result_q <= fit_alloc_result;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= 1'b0;
    end else if (handoff) begin
      taken_q <= 1'b0;
    end else if (take) begin
      taken_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_jobs_q   <= 0;
      frame_cycles_q <= 0;
      longest_q      <= 0;
      longest_wait_q <= 0;
    end else if (alloc_fit_job_done_valid && busy_q && job_q.kind == JOB_FRAME) begin
      frame_jobs_q   <= frame_jobs_q + 1;
      frame_cycles_q <= frame_cycles_q + longint'(cycles_q);
      if (cycles_q > longest_q) begin
        longest_q <= cycles_q;
      end
      if (waited_q > longest_wait_q) begin
        longest_wait_q <= waited_q;
      end
    end
  end

  final begin
    if (frame_jobs_q != 0) begin
      $display("mrc_alloc_checker: %0d frame jobs, %0d cycles on average, %0d at most",
               frame_jobs_q, frame_cycles_q / frame_jobs_q, longest_q);
      $display("mrc_alloc_checker: a frame job waited at most %0d cycles for its result",
               longest_wait_q);
    end
  end

  // HAND-OFF AND COMPLETION
  assert property (@(posedge clk) disable iff (!armed)
      handoff |-> !busy_q || alloc_fit_job_done_valid)
  else $error("mrc_alloc_checker: job taken while another is in work");

  assert property (@(posedge clk) disable iff (!armed) alloc_fit_job_done_valid |-> busy_q)
  else $error("mrc_alloc_checker: job done without a job in work");

  assert property (@(posedge clk) disable iff (!armed)
      alloc_fit_job_done_valid |-> alloc_fit_job_done_stream == job_q.stream)
  else
    $error(
        "mrc_alloc_checker: done for stream %0d, job of stream %0d",
        alloc_fit_job_done_stream,
        job_q.stream
    );

  assert property (@(posedge clk) disable iff (!armed)
      busy_q && job_q.kind == JOB_FRAME |-> cycles_q <= JOB_CYCLES_MAX)
  else
    $error(
        "mrc_alloc_checker: job of stream %0d frame %0d works past %0d cycles",
        job_q.stream,
        job_q.frame,
        JOB_CYCLES_MAX
    );

  // RESULT
  assert property (@(posedge clk) disable iff (!armed) take |-> busy_q && !taken_q && !handoff)
  else $error("mrc_alloc_checker: result taken with no job in work that still lacks one");

  assert property (@(posedge clk) disable iff (!armed)
      take |-> fit_alloc_result.stream == job_q.stream && fit_alloc_result.frame == job_q.frame)
  else
    $error(
        "mrc_alloc_checker: result of stream %0d frame %0d taken by the job of stream %0d frame %0d",
        fit_alloc_result.stream,
        fit_alloc_result.frame,
        job_q.stream,
        job_q.frame
    );

  assert property (@(posedge clk) disable iff (!armed) alloc_fit_job_done_valid |-> taken_q)
  else $error("mrc_alloc_checker: job of stream %0d done without its result", job_q.stream);

  // A start runs no fit, so its result carries no offset.
  assert property (@(posedge clk) disable iff (!armed)
      take && job_q.kind == JOB_START |-> !fit_alloc_result.xoff_valid)
  else $error("mrc_alloc_checker: start of stream %0d takes a model offset", job_q.stream);

  // The back stage writes the level word before it loads the result.
  assert property (@(posedge clk) disable iff (!armed)
      alloc_ctx_req_valid && !alloc_ctx_req.write && alloc_ctx_req.bank == BANK_LEVEL |-> taken_q)
  else $error("mrc_alloc_checker: level read of stream %0d before its result", job_q.stream);

  assert property (@(posedge clk) disable iff (!armed)
      alloc_ctx_req_valid && alloc_ctx_req.write && alloc_ctx_req.bank == BANK_BUDGET &&
      alloc_ctx_req.addr[1:0] == WORD_LOW && taken_q && result_q.xoff_valid
      |-> written_lo.xoff == result_q.xoff)
  else
    $error(
        "mrc_alloc_checker: word 0 of stream %0d written with offset %0d, result gave %0d",
        job_q.stream,
        written_lo.xoff,
        result_q.xoff
    );

  // CONTEXT ACCESS
  assert property (@(posedge clk) disable iff (!armed)
      alloc_ctx_req_valid |-> ctx_phase == PHASE_ALLOC)
  else $error("mrc_alloc_checker: context request outside the alloc phase");

  assert property (@(posedge clk) disable iff (!armed) alloc_ctx_req_valid |-> busy_q)
  else $error("mrc_alloc_checker: context request without a job");

  assert property (@(posedge clk) disable iff (!armed)
      alloc_ctx_req_valid && alloc_ctx_req.write && alloc_ctx_req.bank == BANK_FPARAM &&
      job_q.kind == JOB_FRAME
      |-> alloc_ctx_req.addr == CTX_ADDR_W'({job_q.stream, job_q.frame[0]}) &&
          written_record.frame == job_q.frame + FRAME_W'(2))
  else
    $error(
        "mrc_alloc_checker: job of stream %0d frame %0d writes another record",
        job_q.stream,
        job_q.frame
    );

  assert property (@(posedge clk) disable iff (!armed)
      alloc_ctx_req_valid && alloc_ctx_req.bank == BANK_BUDGET
      |-> alloc_ctx_req.addr[CTX_ADDR_W-1:2] == (CTX_ADDR_W - 2)'(job_q.stream))
  else $error("mrc_alloc_checker: budget access to a stream without a job");

  // COMMIT
  assert property (@(posedge clk) disable iff (!armed)
      alloc_regs_shadow_valid |-> busy_q && (job_q.kind == JOB_START || job_q.commit))
  else $error("mrc_alloc_checker: shadow read by a job that neither starts nor commits");

  // A job that carries a commit comes after the one that retired the last.
  assert property (@(posedge clk) disable iff (!armed) busy_q && job_q.commit |-> !commit_report)
  else
    $error(
        "mrc_alloc_checker: job of stream %0d frame %0d carries a commit while one is retiring",
        job_q.stream,
        job_q.frame
    );

  assert property (@(posedge clk) disable iff (!armed)
      busy_q && job_q.kind == JOB_FRAME && job_q.commit && alloc_fit_job_done_valid |-> commit_held)
  else $error("mrc_alloc_checker: commit job of stream %0d stored no commit", job_q.stream);

  assert property (@(posedge clk) disable iff (!armed)
      alloc_ledger_update_valid |-> busy_q && job_q.kind == JOB_FRAME && !alloc_fit_job_done_valid)
  else $error("mrc_alloc_checker: ledger update outside a frame job");

  assert property (@(posedge clk) disable iff (!armed)
      alloc_regs_commit_done_valid
      |-> alloc_regs_job_done_valid && alloc_regs_commit_done_stream == alloc_regs_job_done_stream)
  else $error("mrc_alloc_checker: commit done without the job done of its stream");

  // BUDGET STATE
  // Level indices select among five entries, so 5 to 7 must never occur.
  assert property (@(posedge clk) disable iff (!armed)
      budget_done_valid |-> 32'(record_level) < NUM_LEVELS)
  else $error("mrc_alloc_checker: record level %0d out of range", record_level);

  assert property (@(posedge clk) disable iff (!armed)
      adjust_valid |-> 32'(adjust_level) < NUM_LEVELS)
  else $error("mrc_alloc_checker: level budget %0d out of range", adjust_level);

  assert property (@(posedge clk) disable iff (!armed)
      share_write |-> 32'(share_level) < NUM_LEVELS)
  else $error("mrc_alloc_checker: HGOP split level %0d out of range", share_level);

  assert property (@(posedge clk) disable iff (!armed)
      share_write && adjust_valid |-> share_level != adjust_level)
  else $error("mrc_alloc_checker: HGOP split and spend write level %0d at once", share_level);

  assert property (@(posedge clk) disable iff (!armed)
      budget_done_valid |-> budget_done_lo.left[0] <= LEFT_W'(1) &&
                            budget_done_lo.left[1] <= LEFT_W'(1) &&
                            budget_done_lo.left[2] <= LEFT_W'(2) &&
                            budget_done_lo.left[3] <= LEFT_W'(4) &&
                            budget_done_lo.left[4] <= LEFT_W'(8))
  else $error("mrc_alloc_checker: more frames left in a level than an HGOP holds");

  // TARGET BOUND AND QP STEP
  logic [TARGET_W-1:0] target_even;
  longint target_spread_bits;
  longint target_low;
  longint target_high;
  int qp_low;
  int qp_high;

  always_comb begin
    target_even = '0;
    for (int l = 0; l < NUM_LEVELS; l++) begin
      if (record_level == LEVEL_W'(l)) begin
        target_even = even[l];
      end
    end
  end

  assign target_spread_bits = (longint'(target_even) * longint'(target_spread)) >>> 4;
  assign target_low = longint'(target_even) - target_spread_bits;
  assign target_high = longint'(target_even) + target_spread_bits;
  assign qp_low = int'(prev_qp) - int'(qp_step);
  assign qp_high = int'(prev_qp) + int'(qp_step);

  assert property (@(posedge clk) disable iff (!armed)
      target_valid |-> longint'(target) >= target_low && longint'(target) <= target_high)
  else
    $error(
        "mrc_alloc_checker: target %0d outside %0d to %0d of its level's even share",
        target,
        target_low,
        target_high
    );

  // The stream's limits come last, so only they may take a QP past the step.
  assert property (@(posedge clk) disable iff (!armed)
      qp_valid && prev_valid |-> (int'(frame_qp) >= qp_low && int'(frame_qp) <= qp_high) ||
                                 frame_qp == qp_min || frame_qp == qp_max)
  else
    $error(
        "mrc_alloc_checker: frame QP %0d more than %0d from the previous %0d",
        frame_qp,
        qp_step,
        prev_qp
    );

endmodule

bind mrc_alloc mrc_alloc_checker u_mrc_alloc_checker (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .ctx_phase                    (ctx_phase),
    .alloc_ctx_req_valid          (alloc_ctx_req_valid),
    .alloc_ctx_req                (alloc_ctx_req),
    .fit_alloc_job_valid          (fit_alloc_job_valid),
    .fit_alloc_job                (fit_alloc_job),
    .alloc_fit_job_ready          (alloc_fit_job_ready),
    .fit_alloc_result_valid       (fit_alloc_result_valid),
    .fit_alloc_result             (fit_alloc_result),
    .alloc_fit_result_ready       (alloc_fit_result_ready),
    .result_wait                  (state_q == ALLOC_READ_LEVEL && !result_taken_q),
    .alloc_fit_job_done_valid     (alloc_fit_job_done_valid),
    .alloc_fit_job_done_stream    (alloc_fit_job_done_stream),
    .alloc_regs_shadow_valid      (alloc_regs_shadow_valid),
    .alloc_ledger_update_valid    (alloc_ledger_update_valid),
    .alloc_regs_job_done_valid    (alloc_regs_job_done_valid),
    .alloc_regs_job_done_stream   (alloc_regs_job_done_stream),
    .alloc_regs_commit_done_valid (alloc_regs_commit_done_valid),
    .alloc_regs_commit_done_stream(alloc_regs_commit_done_stream),
    .commit_report                (commit_report),
    .commit_held                  (commit.valid),
    .budget_done_valid            (budget_done_valid),
    .budget_done_lo               (budget_done_lo),
    .share_write                  (u_budget.share_write),
    .share_level                  (u_budget.share_level),
    .adjust_valid                 (u_budget.adjust_valid),
    .adjust_level                 (u_budget.adjust_level),
    .record_level                 (u_budget.level_q),
    .qp_step                      (regs_gcfg.qp_step),
    .target_spread                (regs_gcfg.target_spread),
    .target_valid                 (budget_target_valid),
    .target                       (budget_target),
    .even                         (budget_limit_q.even),
    .qp_valid                     (qp_valid),
    .frame_qp                     (qp_frame_qp),
    .qp_min                       (cfg.qp_min),
    .qp_max                       (cfg.qp_max),
    .prev_valid                   (level_prev_valid),
    .prev_qp                      (level_prev_qp)
);
