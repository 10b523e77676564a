// Frame-end job queue: one stream mask per transfer, expanded in ascending stream order.
module mrc_fit_queue
  import mrc_pkg::*;
#(
    parameter  int unsigned NUM_STREAMS = DEF_NUM_STREAMS,
    localparam int unsigned PICK_W      = $clog2(NUM_STREAMS)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic     [NUM_STREAMS-1:0][  GEN_W-1:0] regs_stream_gen_prev,
    input  logic     [NUM_STREAMS-1:0][FRAME_W-1:0] regs_stream_frame,
    input  logic                                    regs_fe_valid,
    input  logic     [NUM_STREAMS-1:0]              regs_fe_mask,
    input  logic     [NUM_STREAMS-1:0]              regs_fe_commit_mask,
    input  logic                                    regs_fit_start_valid,
    input  logic     [   STREAM_W-1:0]              regs_fit_start_stream,
    output logic     [NUM_STREAMS-1:0]              push_mask,
    output logic                                    pick_valid,
    output logic     [     PICK_W-1:0]              pick_stream,
    output mrc_job_t                                pick_job,
    input  logic                                    pick_take,
    output logic     [            7:0]              queue_fill
);

  // The queue holds one stream mask per frame-end transfer or stream start.
  // Every entry carries at least one pending job and a stream has at most one,
  // so at most NUM_STREAMS entries are in use. The depth is that of the
  // register-file macro.
  localparam int unsigned QUEUE_DEPTH = 128;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_FILL_W = QUEUE_PTR_W + 1;

  logic [NUM_STREAMS-1:0] start_onehot;
  logic push_valid;

  mrc_job_kind_e job_kind_q[NUM_STREAMS];
  logic [FRAME_W-1:0] job_frame_q[NUM_STREAMS];
  logic [GEN_W-1:0] job_gen_q[NUM_STREAMS];
  logic job_commit_q[NUM_STREAMS];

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
  // A job is pushed the cycle after its frame end or start was taken, and a
  // flush taken in that same cycle has already advanced the generation. The
  // job takes the generation of the cycle before, so that such a job is stale.
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_job
    always_ff @(posedge clk) begin
      if (push_mask[s]) begin
        job_kind_q[s] <= start_onehot[s] ? JOB_START : JOB_FRAME;
        job_frame_q[s] <= start_onehot[s] ? '0 : regs_stream_frame[s];
        job_gen_q[s] <= regs_stream_gen_prev[s];
        job_commit_q[s] <= !start_onehot[s] && regs_fe_commit_mask[s];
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

  // PICKED JOB
  assign pick_valid  = pick_valid_q;
  assign pick_stream = pick_stream_q;
  assign queue_fill  = 8'(queue_fill_q);

  always_comb begin
    pick_job        = '0;
    pick_job.kind   = job_kind_q[pick_stream_q];
    pick_job.stream = STREAM_W'(pick_stream_q);
    pick_job.frame  = job_frame_q[pick_stream_q];
    pick_job.gen    = job_gen_q[pick_stream_q];
    pick_job.commit = job_commit_q[pick_stream_q];
  end

endmodule
