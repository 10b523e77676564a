// Per-stream job status, error bits and the host interrupt of mrc_regs.
module mrc_regs_status
  import mrc_pkg::*;
  import mrc_regs_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = DEF_NUM_STREAMS,
    parameter type access_t = logic
) (
    input logic clk,
    input logic rst_n,

    // Register access
    input logic write_fire,
    /* verilator lint_off UNUSEDSIGNAL */
    input access_t access_q,  // index unused
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [31:0] wdata_q,
    input logic [3:0] wstrb_q,
    input logic [TIME_W-1:0] timestamp_q,
    output logic [31:0] status_rdata,

    // Events
    input logic                           alloc_regs_job_done_valid,
    input logic         [   STREAM_W-1:0] alloc_regs_job_done_stream,
    input logic         [    FRAME_W-1:0] alloc_regs_job_done_frame,
    input mrc_err_vec_t                   arb_regs_err,
    input mrc_err_vec_t                   blk_regs_err,
    input mrc_err_vec_t                   ledger_regs_err,
    input logic         [NUM_STREAMS-1:0] stream_fe_ignored,

    output logic mrc_host_irq
);

  localparam int unsigned INDEX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;

  // PER-STREAM STATUS
  logic [NUM_STREAMS-1:0] job_valid_q;
  logic [NUM_STREAMS-1:0][FRAME_W-1:0] job_frame_q;
  logic [NUM_STREAMS-1:0][TIME_W-1:0] job_time_q;
  logic [NUM_STREAMS-1:0][ERR_COUNT-1:0] error_q;
  logic [NUM_STREAMS-1:0][ERR_COUNT-1:0] error_enable_q;
  logic [NUM_STREAMS-1:0][ERR_COUNT-1:0] error_event_q;
  logic [NUM_STREAMS-1:0] stream_irq;
  logic host_irq_q;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream

    logic access_hit;
    logic job_done_hit;
    logic [ERR_COUNT-1:0] error_event;
    logic [ERR_COUNT-1:0] error_clear;

    assign access_hit = (access_q.stream == INDEX_W'(s));
    assign job_done_hit = alloc_regs_job_done_valid && (alloc_regs_job_done_stream == STREAM_W'(s));

    always_comb begin
      for (int bit_index = 0; bit_index < ERR_COUNT; bit_index++) begin
        error_event[bit_index] = arb_regs_err[bit_index][s] || blk_regs_err[bit_index][s] ||
            ledger_regs_err[bit_index][s];
      end
      error_event[ERR_FE_IGNORED] = error_event[ERR_FE_IGNORED] || stream_fe_ignored[s];
    end

    assign error_clear = (write_fire && (access_q.sel == SEL_ERROR) && access_hit) ?
        ERR_COUNT'(byte_merge(
        '0, wdata_q, wstrb_q
    )) : '0;

    // JOB COMPLETION
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        job_valid_q[s] <= 1'b0;
      end else if (job_done_hit) begin
        job_valid_q[s] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (job_done_hit) begin
        job_frame_q[s] <= alloc_regs_job_done_frame;
        job_time_q[s]  <= timestamp_q;
      end
    end

    // ERROR BITS
    // Events are registered once before they reach the W1C bits, so an event
    // and a clear of one bit in one cycle leave the bit set.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        error_event_q[s] <= '0;
        error_q[s] <= '0;
        error_enable_q[s] <= '0;
      end else begin
        error_event_q[s] <= error_event;
        error_q[s] <= (error_q[s] & ~error_clear) | error_event_q[s];
        if (write_fire && (access_q.sel == SEL_ERROR_ENABLE) && access_hit) begin
          error_enable_q[s] <= ERR_COUNT'(byte_merge(32'(error_enable_q[s]), wdata_q, wstrb_q));
        end
      end
    end

    assign stream_irq[s] = |(error_q[s] & error_enable_q[s]);

  end

  // INTERRUPT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_irq_q <= 1'b0;
    end else begin
      host_irq_q <= |stream_irq;
    end
  end

  assign mrc_host_irq = host_irq_q;

  // READ DATA
  logic [63:0] irq_summary;

  assign irq_summary = 64'(stream_irq);

  always_comb begin
    status_rdata = '0;
    case (access_q.sel)
      SEL_IRQ_LO: status_rdata = irq_summary[31:0];
      SEL_IRQ_HI: status_rdata = irq_summary[63:32];
      SEL_JOB_FRAME: begin
        status_rdata[31] = job_valid_q[access_q.stream];
        status_rdata[FRAME_W-1:0] = job_valid_q[access_q.stream] ? job_frame_q[access_q.stream] : '0;
      end
      SEL_JOB_TIME: begin
        status_rdata = job_valid_q[access_q.stream] ? job_time_q[access_q.stream] : '0;
      end
      SEL_ERROR: status_rdata = 32'(error_q[access_q.stream]);
      SEL_ERROR_ENABLE: status_rdata = 32'(error_enable_q[access_q.stream]);
      default: ;
    endcase
  end

endmodule
