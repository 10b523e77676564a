// Job queue order, stage, busy flag and hand-off checks bound into mrc_fit.
module mrc_fit_checker
  import mrc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = DEF_NUM_STREAMS
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic         [            1:0]              ctx_phase,
    input logic                                        fit_ctx_req_valid,
    input logic         [NUM_STREAMS-1:0][  GEN_W-1:0] regs_stream_gen,
    input logic         [NUM_STREAMS-1:0][FRAME_W-1:0] regs_stream_frame,
    input logic                                        regs_fe_valid,
    input logic         [NUM_STREAMS-1:0]              regs_fe_mask,
    input logic         [NUM_STREAMS-1:0]              regs_fe_commit_mask,
    input logic                                        regs_fit_start_valid,
    input logic         [   STREAM_W-1:0]              regs_fit_start_stream,
    input logic         [NUM_STREAMS-1:0]              fit_regs_job_busy,
    input logic                                        fit_ledger_query_valid,
    input logic         [    FRAME_W-1:0]              fit_ledger_query_frame,
    input logic                                        ledger_slot_closed,
    input logic         [    FRAME_W-1:0]              ledger_slot_frame,
    input logic                                        fit_alloc_job_valid,
    input mrc_job_t                                    fit_alloc_job,
    input logic                                        alloc_fit_job_ready,
    input logic                                        fit_alloc_result_valid,
    input mrc_job_result_t                             fit_alloc_result,
    input logic                                        alloc_fit_result_ready,
    input logic                                        alloc_fit_job_done_valid,
    input logic         [   STREAM_W-1:0]              alloc_fit_job_done_stream,
    input logic                                        pick_take,
    input logic         [   STREAM_W-1:0]              pick_stream,
    input logic                                        job_drop,
    input logic         [   STREAM_W-1:0]              job_stream,
    input logic         [            7:0]              queue_fill,
    input logic                                        front_leave,
    input logic                                        job_push_ready,
    input logic         [            2:0]              job_count,
    input logic                                        engine_stage_busy,
    input logic                                        engine_leave,
    input logic                                        back_busy,
    input logic                                        back_enter,
    input logic         [   STREAM_W-1:0]              back_enter_stream,
    input logic                                        handoff_load,
    input mrc_job_result_t                             handoff_result,
    input logic                                        fill_valid,
    input logic                                        fill_half,
    input logic         [            3:0]              fill_entry,
    input logic         [            4:0]              engine_start_count,
    input logic                                        front_filling,
    input logic                                        engine_half,
    input mrc_model_t                                  engine_start_model,
    input logic                                        engine_start,
    input logic                                        engine_busy,
    input logic                                        engine_done,
    input logic                                        engine_fitted,
    input mrc_model_t                                  engine_model,
    input mrc_ctx_req_t                                fit_ctx_req,
    input logic                                        record_arrival,
    input mrc_fparam_t                                 record_word,
    input logic         [    FRAME_W-1:0]              job_frame,
    input logic                                        back_level_pending,
    input logic                                        back_level_write,
    input logic                                        start_level_write,
    input logic                                        log_xi1_lookup,
    input logic                                        log_offset_lookup,
    input logic         [            3:0]              xi2_share,
    input logic         [           27:0]              engine_sum_s,
    input logic         [            4:0]              engine_count,
    input logic                                        engine_divide_start,
    input logic                                        engine_divide_busy,
    input logic         [           29:0]              engine_divide_dividend
);

  logic armed;

  mrc_checker_arm u_arm (
      .clk    (clk),
      .rst_n  (rst_n),
      .armed  (armed)
  );

  localparam int unsigned ORDER_DEPTH = 256;
  localparam int unsigned ORDER_PTR_W = $clog2(ORDER_DEPTH);
  localparam int unsigned LEAVE_DEPTH = 8;
  localparam int unsigned LEAVE_PTR_W = $clog2(LEAVE_DEPTH);
  localparam logic [2:0] JOB_FIFO_MOST = 3'd3;  // engine stage, back stage, result register

  logic [NUM_STREAMS-1:0] push_mask;
  logic handoff;
  logic result_take;
  logic [STREAM_W-1:0] order_q[ORDER_DEPTH];
  logic [ORDER_PTR_W-1:0] order_head_q;
  logic [ORDER_PTR_W-1:0] order_tail_q;
  logic [STREAM_W-1:0] leave_q[LEAVE_DEPTH];
  logic [LEAVE_PTR_W-1:0] leave_tail_q;
  logic [LEAVE_PTR_W-1:0] take_head_q;
  logic [LEAVE_PTR_W-1:0] result_head_q;
  logic [NUM_STREAMS-1:0] queued_q;
  logic [NUM_STREAMS-1:0] waiting_q;  // descriptor in the FIFO
  logic [NUM_STREAMS-1:0] in_alloc_q;
  mrc_job_t expected_q[NUM_STREAMS];
  logic [STREAM_W-1:0] front_expected;
  logic [STREAM_W-1:0] handoff_expected;
  logic [STREAM_W-1:0] result_expected;
  logic query_sent_q;
  logic [FRAME_W-1:0] query_frame_q;
  mrc_job_t held_job_q;
  logic held_valid_q;
  mrc_job_result_t held_result_q;
  logic held_result_valid_q;
  logic level_write;
  logic [NUM_STREAMS-1:0][GEN_W-1:0] gen_taken_q;  // generation of the cycle before

  always_comb begin
    push_mask = regs_fe_valid ? regs_fe_mask : '0;
    if (regs_fit_start_valid && 32'(regs_fit_start_stream) < NUM_STREAMS) begin
      push_mask[regs_fit_start_stream] = 1'b1;
    end
  end

  assign handoff = fit_alloc_job_valid && alloc_fit_job_ready;
  assign result_take = fit_alloc_result_valid && alloc_fit_result_ready;

  // A job belongs to the generation of the cycle its frame end or start was
  // taken, one cycle before it is queued.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_taken_q <= '0;
    end else begin
      gen_taken_q <= regs_stream_gen;
    end
  end

  // REFERENCE ORDER
  // Jobs leave the front end in queue order, by a push of their descriptor or
  // by a drop, so the front end's job is always the oldest queued one. The
  // pushed jobs are kept in a second list, which both the descriptor takes and
  // the result loads must follow. A job holds its stream's busy flag from its
  // queueing until its done, so expected_q[s] stays its own until then.
  assign front_expected   = order_q[order_head_q];
  assign handoff_expected = leave_q[take_head_q];
  assign result_expected  = leave_q[result_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_head_q  <= '0;
      order_tail_q  <= '0;
      leave_tail_q  <= '0;
      take_head_q   <= '0;
      result_head_q <= '0;
      queued_q      <= '0;
      waiting_q     <= '0;
      in_alloc_q    <= '0;
    end else begin
      logic [ORDER_PTR_W-1:0] tail;
      tail = order_tail_q;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (push_mask[s]) begin
          order_q[tail] <= STREAM_W'(s);
          tail = tail + 1'b1;
          queued_q[s] <= 1'b1;
          expected_q[s].kind <= (regs_fit_start_valid && 32'(regs_fit_start_stream) == s) ?
                                JOB_START : JOB_FRAME;
          expected_q[s].stream <= STREAM_W'(s);
          expected_q[s].frame <= (regs_fit_start_valid && 32'(regs_fit_start_stream) == s) ?
                                 '0 : regs_stream_frame[s];
          expected_q[s].gen <= gen_taken_q[s];
          expected_q[s].commit <= regs_fe_valid && regs_fe_commit_mask[s];
        end
      end
      order_tail_q <= tail;
      if (front_leave || job_drop) begin
        order_head_q <= order_head_q + 1'b1;
      end
      if (front_leave) begin
        leave_q[leave_tail_q] <= front_expected;
        leave_tail_q <= leave_tail_q + 1'b1;
        waiting_q[front_expected] <= 1'b1;
      end
      if (handoff) begin
        take_head_q <= take_head_q + 1'b1;
        queued_q[fit_alloc_job.stream] <= 1'b0;
        waiting_q[fit_alloc_job.stream] <= 1'b0;
        in_alloc_q[fit_alloc_job.stream] <= 1'b1;
      end
      if (handoff_load) begin
        result_head_q <= result_head_q + 1'b1;
      end
      if (job_drop) begin
        queued_q[job_stream] <= 1'b0;
      end
      if (alloc_fit_job_done_valid) begin
        in_alloc_q[alloc_fit_job_done_stream] <= 1'b0;
      end
    end
  end

  a_leave_in_order :
  assert property (@(posedge clk) disable iff (!armed)
      front_leave |-> job_stream == front_expected && !job_drop)
  else
    $error(
        "mrc_fit_checker: job of stream %0d left the front end, stream %0d is next in order",
        job_stream,
        front_expected
    );

  a_drop_in_order :
  assert property (@(posedge clk) disable iff (!armed) job_drop |-> job_stream == front_expected)
  else
    $error(
        "mrc_fit_checker: job of stream %0d dropped, stream %0d is next in order",
        job_stream,
        front_expected
    );

  a_handoff_in_order :
  assert property (@(posedge clk) disable iff (!armed)
      handoff |-> take_head_q != leave_tail_q && fit_alloc_job.stream == handoff_expected)
  else
    $error(
        "mrc_fit_checker: job of stream %0d handed off, stream %0d is next in order",
        fit_alloc_job.stream,
        handoff_expected
    );

  a_handoff_descriptor :
  assert property (@(posedge clk) disable iff (!armed)
      handoff |-> fit_alloc_job.kind == expected_q[fit_alloc_job.stream].kind &&
      fit_alloc_job.frame == expected_q[fit_alloc_job.stream].frame &&
      fit_alloc_job.gen == expected_q[fit_alloc_job.stream].gen &&
      fit_alloc_job.commit == expected_q[fit_alloc_job.stream].commit &&
      (fit_alloc_job.kind == JOB_FRAME || fit_alloc_job.bits == '0))
  else
    $error(
        "mrc_fit_checker: job of stream %0d handed off with a descriptor unlike its job",
        fit_alloc_job.stream
    );

  // Results are loaded in the order the descriptors were pushed, one per
  // pushed job, with the stream and frame of that job. A start job's result
  // carries the frame field of its descriptor.
  a_result_in_order :
  assert property (@(posedge clk) disable iff (!armed)
      handoff_load |-> result_head_q != leave_tail_q && handoff_result.stream == result_expected &&
      handoff_result.frame == expected_q[result_expected].frame)
  else
    $error(
        "mrc_fit_checker: result of stream %0d frame %0d loaded, stream %0d frame %0d is next",
        handoff_result.stream,
        handoff_result.frame,
        result_expected,
        expected_q[result_expected].frame
    );

  // An offset stays within the clamp of 4 * 4096.
  a_handoff_offset :
  assert property (@(posedge clk) disable iff (!armed)
      result_take && fit_alloc_result.xoff_valid |->
      fit_alloc_result.xoff >= -16384 && fit_alloc_result.xoff <= 16384)
  else
    $error(
        "mrc_fit_checker: result of stream %0d handed off with offset %0d",
        fit_alloc_result.stream,
        fit_alloc_result.xoff
    );

  // A job enters the back stage only when every job pushed before it has its
  // result loaded, and the engine stage only from the front end.
  a_back_in_order :
  assert property (@(posedge clk) disable iff (!armed)
      back_enter |-> back_enter_stream == (engine_leave ? result_expected :
                                           front_expected) &&
      (engine_leave || result_head_q == leave_tail_q))
  else
    $error(
        "mrc_fit_checker: job of stream %0d entered the back stage, stream %0d is next in order",
        back_enter_stream,
        engine_leave ? result_expected : front_expected
    );

  a_engine_in_order :
  assert property (@(posedge clk) disable iff (!armed)
      engine_start |-> job_stream == front_expected)
  else
    $error(
        "mrc_fit_checker: job of stream %0d entered the engine stage, stream %0d is next in order",
        job_stream,
        front_expected
    );

  // DESCRIPTOR FIFO
  // The FIFO holds the descriptors of pushed jobs that mrc_alloc has not
  // taken. Each of them has its result still to be taken, and at most three
  // jobs can be in that state, so a push never finds the FIFO full.
  a_job_fifo_room :
  assert property (@(posedge clk) disable iff (!armed) front_leave |-> job_push_ready)
  else $error("mrc_fit_checker: descriptor pushed into a full FIFO");

  a_job_fifo_count :
  assert property (@(posedge clk) disable iff (!armed)
      job_count <= JOB_FIFO_MOST && job_count == 3'(leave_tail_q - take_head_q))
  else
    $error(
        "mrc_fit_checker: %0d descriptors in the FIFO, %0d pushed and not taken",
        job_count,
        3'(leave_tail_q - take_head_q)
    );

  a_drop_is_stale :
  assert property (@(posedge clk) disable iff (!armed)
      job_drop |-> regs_stream_gen[job_stream] != expected_q[job_stream].gen)
  else $error("mrc_fit_checker: job of stream %0d dropped at its current generation", job_stream);

  // BUSY FLAGS
  a_busy_matches_jobs :
  assert property (@(posedge clk) disable iff (!armed) fit_regs_job_busy == (queued_q | in_alloc_q))
  else
    $error(
        "mrc_fit_checker: busy %h, jobs queued %h, in alloc %h",
        fit_regs_job_busy,
        queued_q,
        in_alloc_q
    );

  // ONE JOB PER STREAM
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    a_no_second_job :
    assert property (@(posedge clk) disable iff (!armed)
        push_mask[s] |-> !fit_regs_job_busy[s] && !queued_q[s] && !in_alloc_q[s])
    else $error("mrc_fit_checker: job queued for stream %0d while its previous job is pending", s);
  end

  a_take_not_in_alloc :
  assert property (@(posedge clk) disable iff (!armed)
      pick_take |-> !in_alloc_q[pick_stream] && !waiting_q[pick_stream])
  else
    $error(
        "mrc_fit_checker: job of stream %0d started while its previous job is in alloc", pick_stream
    );

  a_done_from_alloc :
  assert property (@(posedge clk) disable iff (!armed)
      alloc_fit_job_done_valid |-> in_alloc_q[alloc_fit_job_done_stream])
  else
    $error(
        "mrc_fit_checker: job done for stream %0d, which has no job in alloc",
        alloc_fit_job_done_stream
    );

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!armed) 32'(queue_fill) <= NUM_STREAMS)
  else $error("mrc_fit_checker: %0d masks queued", queue_fill);

  // STAGE OCCUPANCY
  // Jobs are counted into and out of each stage from its own events, so a
  // stage that took a second job or lost one shows as a count off 0 or 1.
  int unsigned engine_jobs_in;
  int unsigned back_jobs_in;
  int unsigned output_results_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_jobs_in    <= 0;
      back_jobs_in      <= 0;
      output_results_in <= 0;
    end else begin
      engine_jobs_in    <= engine_jobs_in + int'(engine_start) - int'(engine_leave);
      back_jobs_in      <= back_jobs_in + int'(back_enter) - int'(handoff_load);
      output_results_in <= output_results_in + int'(handoff_load) - int'(result_take);
    end
  end

  a_one_job_per_stage :
  assert property (@(posedge clk) disable iff (!armed)
      engine_jobs_in <= 1 && back_jobs_in <= 1 && output_results_in <= 1 &&
      (engine_jobs_in == 1) == engine_stage_busy && (back_jobs_in == 1) == back_busy &&
      (output_results_in == 1) == fit_alloc_result_valid)
  else
    $error(
        "mrc_fit_checker: %0d jobs in the engine stage, %0d in the back stage, %0d results out",
        engine_jobs_in,
        back_jobs_in,
        output_results_in
    );

  a_engine_done_of_stage :
  assert property (@(posedge clk) disable iff (!armed)
      engine_done |-> engine_stage_busy && engine_busy)
  else $error("mrc_fit_checker: fit done with no job in the engine stage");

  // BUFFER HALVES
  // The front end never fills the half that the engine reads, and a job
  // enters the engine stage on the half its front end filled.
  logic fill_half_q;

  always_ff @(posedge clk) begin
    if (fill_valid) begin
      fill_half_q <= fill_half;
    end
  end

  a_fill_other_half :
  assert property (@(posedge clk) disable iff (!armed)
      fill_valid && engine_busy |-> fill_half != engine_half)
  else $error("mrc_fit_checker: buffer half %0d filled while the engine reads it", fill_half);

  a_engine_half_filled :
  assert property (@(posedge clk) disable iff (!armed)
      engine_start |=> engine_half == fill_half_q)
  else $error("mrc_fit_checker: fit started on half %0d, the job filled the other", engine_half);

  // BUFFER ENTRIES
  // The older entries come back from the history bank in up to three cycles of
  // four, and the new entry goes in between them, so each entry of the job is
  // counted here. A fit starts on entries 0 to n - 1, each filled once.
  logic [HISTORY_DEPTH-1:0] filled_entries_q;
  logic [HISTORY_DEPTH-1:0] start_entries;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_entries_q <= '0;
    end else if (engine_start) begin
      filled_entries_q <= '0;
    end else if (fill_valid) begin
      filled_entries_q[fill_entry] <= 1'b1;
    end
  end

  assign start_entries = HISTORY_DEPTH'((32'd1 << engine_start_count) - 32'd1);

  a_fill_once :
  assert property (@(posedge clk) disable iff (!armed)
      fill_valid |-> !filled_entries_q[fill_entry] && !engine_start)
  else $error("mrc_fit_checker: buffer entry %0d filled twice for one job", fill_entry);

  // After the history write the last older entry arrives within 3 cycles, the
  // new entry goes in by then, and the terms pipe takes 9 more. An entry lost
  // between the reads and the terms pipe leaves the front end filling for good.
  localparam int unsigned FILL_CYCLES_MAX = 16;

  a_fill_bound :
  assert property (@(posedge clk) disable iff (!armed) $rose(
      front_filling
  ) |-> ##[1:FILL_CYCLES_MAX] !front_filling)
  else
    $error(
        "mrc_fit_checker: buffer fill not done %0d cycles after the history write", FILL_CYCLES_MAX
    );

  a_fill_complete :
  assert property (@(posedge clk) disable iff (!armed)
      engine_start |-> filled_entries_q == start_entries)
  else
    $error(
        "mrc_fit_checker: fit of %0d entries started with entries %h filled",
        engine_start_count,
        filled_entries_q
    );

  // SHARED LOG2 TABLE
  a_log_table_shared :
  assert property (@(posedge clk) disable iff (!armed) !(log_xi1_lookup && log_offset_lookup))
  else $error("mrc_fit_checker: xi1 and offset lookups of the LOG2 table in one cycle");

  // HAND-OFF HANDSHAKE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
    end else begin
      held_valid_q <= fit_alloc_job_valid && !alloc_fit_job_ready;
    end
  end

  always_ff @(posedge clk) begin
    held_job_q <= fit_alloc_job;
  end

  a_job_held :
  assert property (@(posedge clk) disable iff (!armed)
      held_valid_q |-> fit_alloc_job_valid && fit_alloc_job == held_job_q)
  else $error("mrc_fit_checker: job withdrawn or changed before alloc took it");

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_result_valid_q <= 1'b0;
    end else begin
      held_result_valid_q <= fit_alloc_result_valid && !alloc_fit_result_ready;
    end
  end

  always_ff @(posedge clk) begin
    held_result_q <= fit_alloc_result;
  end

  a_result_held :
  assert property (@(posedge clk) disable iff (!armed)
      held_result_valid_q |-> fit_alloc_result_valid && fit_alloc_result == held_result_q)
  else $error("mrc_fit_checker: result withdrawn or changed before alloc took it");

  // MODEL FIT
  // Engine time of each fit, start to done
  int unsigned engine_cycles_q;
  longint unsigned engine_jobs_q;
  longint unsigned engine_total_q;
  int unsigned engine_longest_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_cycles_q  <= 0;
      engine_jobs_q    <= 0;
      engine_total_q   <= 0;
      engine_longest_q <= 0;
    end else if (engine_start) begin
      engine_cycles_q <= 1;
    end else if (engine_done) begin
      engine_jobs_q  <= engine_jobs_q + 1;
      engine_total_q <= engine_total_q + longint'(engine_cycles_q);
      if (engine_cycles_q > engine_longest_q) begin
        engine_longest_q <= engine_cycles_q;
      end
    end else if (engine_busy) begin
      engine_cycles_q <= engine_cycles_q + 1;
    end
  end

  final begin
    if (engine_jobs_q != 0) begin
      $display("mrc_fit_checker: %0d fits, %0d engine cycles on average, %0d at most",
               engine_jobs_q, engine_total_q / engine_jobs_q, engine_longest_q);
    end
  end

  a_engine_start_idle :
  assert property (@(posedge clk) disable iff (!armed) engine_start |-> !engine_busy)
  else $error("mrc_fit_checker: fit started while the engine is busy");

  // A fit keeps the level's sigma when SD = 0, so a stored zero sigma must be
  // the one the fit started from. The start model waits in the engine stage.
  a_engine_physical :
  assert property (@(posedge clk) disable iff (!armed)
      engine_done && engine_fitted |->
          engine_model.sigma != '0 || engine_start_model.sigma == '0)
  else $error("mrc_fit_checker: fit computed and stored a zero sigma");

  // A stored model keeps sigma within 0.25 to 4.0 and xi2 within 0 to XMAX,
  // XMAX = min((floor(SS / n) * m) >> 4, 2^23 - 1). SS is the same in every
  // pass of the job, so the last pass's sum serves.
  longint xi2_bound;

  assign xi2_bound = (engine_count == '0) ? 0 :
      ((longint'(engine_sum_s) / longint'(engine_count)) * longint'(xi2_share)) >>> 4;

  a_engine_bounds :
  assert property (@(posedge clk) disable iff (!armed)
      engine_done && engine_fitted |->
          engine_model.sigma >= SIGMA_W'(1024) && engine_model.sigma <= SIGMA_W'(16384) &&
          engine_model.xi2 >= 0 && longint'(engine_model.xi2) <= xi2_bound &&
          engine_model.xi2 <= 24'sh7FFFFF)
  else
    $error(
        "mrc_fit_checker: fit stored sigma %0d and xi2 %0d, xi2 bound %0d",
        engine_model.sigma,
        engine_model.xi2,
        xi2_bound
    );

  // The count divider is exact only for counts of 1 to 31 and dividends
  // below 2^30, and it takes one divide at a time here. A negative offset
  // reaches it as a magnitude, and a large one is capped at 2^28.
  a_engine_divide_count :
  assert property (@(posedge clk) disable iff (!armed)
      engine_divide_start |-> engine_count >= 5'd1 && engine_count <= 5'd16 &&
                              !engine_divide_busy && engine_divide_dividend <= 30'(1 << 28))
  else
    $error(
        "mrc_fit_checker: divide of %0d by the entry count %0d started, busy %0b",
        engine_divide_dividend,
        engine_count,
        engine_divide_busy
    );

  assign level_write = fit_ctx_req_valid && fit_ctx_req.write && fit_ctx_req.bank == BANK_LEVEL;

  a_level_writer :
  assert property (@(posedge clk) disable iff (!armed)
      level_write |-> back_level_write || start_level_write)
  else $error("mrc_fit_checker: level word written outside the back stage and stream start");

  // The back stage's level write has the first fit phase, whatever history
  // access the front end has for it.
  a_level_write_first :
  assert property (@(posedge clk) disable iff (!armed)
      back_level_pending && ctx_phase == PHASE_ALLOC |=> level_write)
  else $error("mrc_fit_checker: back stage level write not in the next fit phase");

  // The job takes its frame's level from the frame's own record, which job
  // f - 2 or the start wrote and job f has not yet replaced.
  a_record_of_frame :
  assert property (@(posedge clk) disable iff (!armed)
      record_arrival |-> record_word.valid && record_word.frame == job_frame &&
                         32'(record_word.level) < NUM_LEVELS)
  else
    $error(
        "mrc_fit_checker: job of frame %0d read the record of frame %0d",
        job_frame,
        record_word.frame
    );

  // CTX AND LEDGER
  a_fit_phase :
  assert property (@(posedge clk) disable iff (!armed)
      fit_ctx_req_valid |-> ctx_phase == PHASE_FIT ||
      (fit_ctx_req.bank == BANK_HIST && ctx_phase != PHASE_ALLOC))
  else $error("mrc_fit_checker: ctx access to bank %0d in phase %0d", fit_ctx_req.bank, ctx_phase);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_sent_q <= 1'b0;
    end else begin
      query_sent_q <= fit_ledger_query_valid;
    end
  end

  always_ff @(posedge clk) begin
    query_frame_q <= fit_ledger_query_frame;
  end

  a_closed_slot_frame :
  assert property (@(posedge clk) disable iff (!armed)
      query_sent_q && ledger_slot_closed |-> ledger_slot_frame == query_frame_q)
  else
    $error(
        "mrc_fit_checker: ledger closed frame %0d for a query of frame %0d",
        ledger_slot_frame,
        query_frame_q
    );

endmodule

bind mrc_fit mrc_fit_checker #(
    .NUM_STREAMS(NUM_STREAMS)
) u_mrc_fit_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .ctx_phase                (ctx_phase),
    .fit_ctx_req_valid        (fit_ctx_req_valid),
    .regs_stream_gen          (regs_stream_gen),
    .regs_stream_frame        (regs_stream_frame),
    .regs_fe_valid            (regs_fe_valid),
    .regs_fe_mask             (regs_fe_mask),
    .regs_fe_commit_mask      (regs_fe_commit_mask),
    .regs_fit_start_valid     (regs_fit_start_valid),
    .regs_fit_start_stream    (regs_fit_start_stream),
    .fit_regs_job_busy        (fit_regs_job_busy),
    .fit_ledger_query_valid   (fit_ledger_query_valid),
    .fit_ledger_query_frame   (fit_ledger_query_frame),
    .ledger_slot_closed       (ledger_fit_slot.closed),
    .ledger_slot_frame        (ledger_fit_slot.frame),
    .fit_alloc_job_valid      (fit_alloc_job_valid),
    .fit_alloc_job            (fit_alloc_job),
    .alloc_fit_job_ready      (alloc_fit_job_ready),
    .fit_alloc_result_valid   (fit_alloc_result_valid),
    .fit_alloc_result         (fit_alloc_result),
    .alloc_fit_result_ready   (alloc_fit_result_ready),
    .alloc_fit_job_done_valid (alloc_fit_job_done_valid),
    .alloc_fit_job_done_stream(alloc_fit_job_done_stream),
    .pick_take                (pick_take),
    .pick_stream              (STREAM_W'(pick_stream)),
    .job_drop                 (job_drop),
    .job_stream               (job_q.stream),
    .queue_fill               (queue_fill),
    .front_leave              (front_leave),
    .job_push_ready           (job_push_ready),
    .job_count                (job_count),
    .engine_stage_busy        (engine_stage_q != STAGE_IDLE),
    .engine_leave             (engine_leave),
    .back_busy                (back_state_q != BACK_IDLE),
    .back_enter               (engine_leave || back_enter),
    .back_enter_stream        (engine_leave ? engine_result_q.stream : job_q.stream),
    .handoff_load             (handoff_load),
    .handoff_result           (back_result_q),
    .fill_valid               (fill_valid),
    .fill_half                (fill_addr[4]),
    .fill_entry               (fill_addr[3:0]),
    .engine_start_count       (5'(older_q) + 5'd1),
    .front_filling            (state_q == FIT_FILL),
    .engine_half              (u_engine.half_q),
    .engine_start_model       (engine_word_q.model),
    .engine_start             (engine_start),
    .engine_busy              (engine_busy),
    .engine_done              (engine_done),
    .engine_fitted            (engine_fitted),
    .engine_model             (engine_model),
    .fit_ctx_req              (fit_ctx_req),
    .record_arrival           (read_arrival && read_kind_q[1] == READ_RECORD),
    .record_word              (record_word),
    .job_frame                (job_q.frame),
    .back_level_pending       (back_state_q == BACK_WRITE_LEVEL),
    .back_level_write         (back_state_q == BACK_HANDOFF),
    .start_level_write        (state_q == FIT_INIT_LEVELS || state_q == FIT_QUEUE),
    .log_xi1_lookup           (u_engine.u_log.xi1_valid),
    .log_offset_lookup        (u_engine.u_log.stage_q[2] || u_engine.u_log.stage_q[3]),
    .xi2_share                (regs_xi2_share),
    .engine_sum_s             (u_engine.sum_s_q),
    .engine_count             (u_engine.count_q),
    .engine_divide_start      (u_engine.divide_start),
    .engine_divide_busy       (u_engine.divide_busy),
    .engine_divide_dividend   (u_engine.divide_dividend)
);
