// Context banks on RAM macros, shared through a fixed four-phase schedule.
module mrc_ctx
  import mrc_pkg::*;
#(
    localparam int unsigned RECORD_ADDR_W = STREAM_W + 1  // {stream, frame[0]}
) (
    input logic clk,
    input logic rst_n,

    output logic [1:0] ctx_phase,

    // Block path
    input  logic                     blk_ctx_rd_valid,
    input  logic [RECORD_ADDR_W-1:0] blk_ctx_rd_addr,
    output logic [       WORD_W-1:0] ctx_blk_fparam,
    output logic [       WORD_W-1:0] ctx_blk_fsum,
    input  logic                     blk_ctx_wr_valid,
    input  logic [RECORD_ADDR_W-1:0] blk_ctx_wr_addr,
    input  logic [       WORD_W-1:0] blk_ctx_wr_data,

    // Record preparation
    input  logic                      alloc_ctx_req_valid,
    input  mrc_ctx_req_t              alloc_ctx_req,
    output logic         [WORD_W-1:0] ctx_alloc_rdata,

    // Frame statistics
    input  logic                      fit_ctx_req_valid,
    input  mrc_ctx_req_t              fit_ctx_req,
    output logic         [WORD_W-1:0] ctx_fit_rdata,

    // Debug window
    input  logic                       regs_ctx_dbg_valid,
    input  mrc_bank_e                  regs_ctx_dbg_bank,
    input  logic      [CTX_ADDR_W-1:0] regs_ctx_dbg_addr,
    output logic                       ctx_regs_dbg_ready,
    output logic                       ctx_regs_dbg_rvalid,
    output logic      [    WORD_W-1:0] ctx_regs_dbg_rdata
);

  // BANK GEOMETRY
  localparam int unsigned RECORD_DEPTH = 2 * MAX_STREAMS;
  localparam int unsigned LEVEL_DEPTH = MAX_STREAMS * LEVEL_SLOTS;
  localparam int unsigned HIST_DEPTH = MAX_STREAMS * NUM_LEVELS * HISTORY_DEPTH;
  localparam int unsigned STREAM_DEPTH = MAX_STREAMS;
  localparam int unsigned BUDGET_DEPTH = 4 * MAX_STREAMS;
  localparam int unsigned LEVEL_ADDR_W = $clog2(LEVEL_DEPTH);
  localparam int unsigned HIST_ADDR_W = $clog2(HIST_DEPTH);
  localparam int unsigned STREAM_ADDR_W = $clog2(STREAM_DEPTH);
  localparam int unsigned BUDGET_ADDR_W = $clog2(BUDGET_DEPTH);

  typedef enum logic [1:0] {
    CLIENT_ALLOC = 2'd0,
    CLIENT_DEBUG = 2'd1,
    CLIENT_FIT   = 2'd2
  } ctx_client_e;

  mrc_phase_e ctx_phase_q;

  logic blk_read;
  logic blk_write;
  logic shared_valid;
  ctx_client_e shared_client;
  mrc_ctx_req_t shared_req;
  logic shared_in_range;
  logic shared_access;
  logic shared_read;

  logic blk_read_q;
  logic shared_read_q;
  ctx_client_e shared_client_q;
  mrc_bank_e shared_bank_q;

  logic fparam_ce;
  logic fparam_we;
  logic [RECORD_ADDR_W-1:0] fparam_addr;
  logic [WORD_W-1:0] fparam_rdata;
  logic fsum_ce;
  logic fsum_we;
  logic [RECORD_ADDR_W-1:0] fsum_addr;
  logic [WORD_W-1:0] fsum_wdata;
  logic [WORD_W-1:0] fsum_rdata;
  logic level_ce;
  logic [WORD_W-1:0] level_rdata;
  logic hist_ce;
  logic [HIST_W-1:0] hist_rdata;
  logic stream_ce;
  logic [WORD_W-1:0] stream_rdata;
  logic budget_ce;
  logic [WORD_W-1:0] budget_rdata;
  logic [WORD_W-1:0] shared_rdata;

  logic [WORD_W-1:0] ctx_blk_fparam_q;
  logic [WORD_W-1:0] ctx_blk_fsum_q;
  logic [WORD_W-1:0] ctx_alloc_rdata_q;
  logic [WORD_W-1:0] ctx_fit_rdata_q;
  logic [WORD_W-1:0] ctx_regs_dbg_rdata_q;
  logic ctx_regs_dbg_rvalid_q;

  // PHASE COUNTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_phase_q <= PHASE_BLK_READ;
    end else begin
      ctx_phase_q <= mrc_phase_e'(ctx_phase_q + 2'd1);
    end
  end

  assign ctx_phase = ctx_phase_q;

  // ACCESS SELECT
  // A client request outside its own phase is ignored, so a misbehaving client
  // can never reach a bank that another client owns in that cycle. The block
  // path uses only the frame parameter and frame sum banks, so the fit may reach
  // the history bank in both block phases as well as in its own.
  assign blk_read = blk_ctx_rd_valid && (ctx_phase_q == PHASE_BLK_READ);
  assign blk_write = blk_ctx_wr_valid && (ctx_phase_q == PHASE_BLK_WRITE);

  assign ctx_regs_dbg_ready = (ctx_phase_q == PHASE_ALLOC) && !alloc_ctx_req_valid;

  always_comb begin
    shared_valid  = 1'b0;
    shared_client = CLIENT_FIT;
    shared_req    = fit_ctx_req;
    case (ctx_phase_q)
      PHASE_ALLOC: begin
        if (alloc_ctx_req_valid) begin
          shared_valid  = 1'b1;
          shared_client = CLIENT_ALLOC;
          shared_req    = alloc_ctx_req;
        end else if (regs_ctx_dbg_valid) begin
          shared_valid     = 1'b1;
          shared_client    = CLIENT_DEBUG;
          shared_req.write = 1'b0;
          shared_req.bank  = regs_ctx_dbg_bank;
          shared_req.addr  = regs_ctx_dbg_addr;
          shared_req.wdata = '0;
        end
      end
      PHASE_FIT: begin
        shared_valid = fit_ctx_req_valid;
      end
      default: begin
        shared_valid = fit_ctx_req_valid && (fit_ctx_req.bank == BANK_HIST);
      end
    endcase
  end

  // Debug addresses come from firmware and may name no word at all. Such a
  // read touches no macro and returns zero.
  always_comb begin
    case (shared_req.bank)
      BANK_FPARAM: shared_in_range = 32'(shared_req.addr) < RECORD_DEPTH;
      BANK_FSUM:   shared_in_range = 32'(shared_req.addr) < RECORD_DEPTH;
      BANK_LEVEL:  shared_in_range = 32'(shared_req.addr) < LEVEL_DEPTH;
      BANK_HIST:   shared_in_range = 32'(shared_req.addr) < HIST_DEPTH;
      BANK_STREAM: shared_in_range = 32'(shared_req.addr) < STREAM_DEPTH;
      BANK_BUDGET: shared_in_range = 32'(shared_req.addr) < BUDGET_DEPTH;
      default:     shared_in_range = 1'b0;
    endcase
  end

  assign shared_access = shared_valid && shared_in_range;
  assign shared_read = shared_valid && !shared_req.write;

  // BANK CONTROLS
  assign fparam_ce = blk_read || (shared_access && shared_req.bank == BANK_FPARAM);
  assign fparam_we = !blk_read && shared_req.write;
  assign fparam_addr = blk_read ? blk_ctx_rd_addr : shared_req.addr[RECORD_ADDR_W-1:0];

  assign fsum_ce = blk_read || blk_write || (shared_access && shared_req.bank == BANK_FSUM);
  assign fsum_we = blk_write || (!blk_read && shared_req.write);
  always_comb begin
    if (blk_read) begin
      fsum_addr = blk_ctx_rd_addr;
    end else if (blk_write) begin
      fsum_addr = blk_ctx_wr_addr;
    end else begin
      fsum_addr = shared_req.addr[RECORD_ADDR_W-1:0];
    end
  end
  assign fsum_wdata = blk_write ? blk_ctx_wr_data : shared_req.wdata;

  assign level_ce = shared_access && shared_req.bank == BANK_LEVEL;
  assign hist_ce = shared_access && shared_req.bank == BANK_HIST;
  assign stream_ce = shared_access && shared_req.bank == BANK_STREAM;
  assign budget_ce = shared_access && shared_req.bank == BANK_BUDGET;

  // BANKS
  mrc_ram_sp #(
      .DEPTH(RECORD_DEPTH),
      .WIDTH(WORD_W),
      .MACRO("fakeram7_64x256")
  ) u_fparam_ram (
      .clk  (clk),
      .ce   (fparam_ce),
      .we   (fparam_we),
      .addr (fparam_addr),
      .wdata(shared_req.wdata),
      .rdata(fparam_rdata)
  );

  mrc_ram_sp #(
      .DEPTH(RECORD_DEPTH),
      .WIDTH(WORD_W),
      .MACRO("fakeram7_64x256")
  ) u_fsum_ram (
      .clk  (clk),
      .ce   (fsum_ce),
      .we   (fsum_we),
      .addr (fsum_addr),
      .wdata(fsum_wdata),
      .rdata(fsum_rdata)
  );

  mrc_ram_sp #(
      .DEPTH(LEVEL_DEPTH),
      .WIDTH(WORD_W),
      .MACRO("fakeram7_256x256")
  ) u_level_ram (
      .clk  (clk),
      .ce   (level_ce),
      .we   (shared_req.write),
      .addr (shared_req.addr[LEVEL_ADDR_W-1:0]),
      .wdata(shared_req.wdata),
      .rdata(level_rdata)
  );

  mrc_ram_sp #(
      .DEPTH(HIST_DEPTH),
      .WIDTH(HIST_W),
      .MACRO("fakeram7_2048x39")
  ) u_hist_ram (
      .clk  (clk),
      .ce   (hist_ce),
      .we   (shared_req.write),
      .addr (shared_req.addr[HIST_ADDR_W-1:0]),
      .wdata(shared_req.wdata[HIST_W-1:0]),
      .rdata(hist_rdata)
  );

  mrc_ram_sp #(
      .DEPTH(STREAM_DEPTH),
      .WIDTH(WORD_W),
      .MACRO("fakeram7_64x256")
  ) u_stream_ram (
      .clk  (clk),
      .ce   (stream_ce),
      .we   (shared_req.write),
      .addr (shared_req.addr[STREAM_ADDR_W-1:0]),
      .wdata(shared_req.wdata),
      .rdata(stream_rdata)
  );

  mrc_ram_sp #(
      .DEPTH(BUDGET_DEPTH),
      .WIDTH(WORD_W),
      .MACRO("fakeram7_256x256")
  ) u_budget_ram (
      .clk  (clk),
      .ce   (budget_ce),
      .we   (shared_req.write),
      .addr (shared_req.addr[BUDGET_ADDR_W-1:0]),
      .wdata(shared_req.wdata),
      .rdata(budget_rdata)
  );

  // READ TRACKING
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_read_q    <= 1'b0;
      shared_read_q <= 1'b0;
    end else begin
      blk_read_q    <= blk_read;
      shared_read_q <= shared_read;
    end
  end

  // An out-of-range debug read is remembered as a read of no bank, which the
  // data select turns into zero.
  always_ff @(posedge clk) begin
    if (shared_read) begin
      shared_client_q <= shared_client;
      shared_bank_q   <= shared_in_range ? shared_req.bank : mrc_bank_e'(3'd7);
    end
  end

  always_comb begin
    case (shared_bank_q)
      BANK_FPARAM: shared_rdata = fparam_rdata;
      BANK_FSUM:   shared_rdata = fsum_rdata;
      BANK_LEVEL:  shared_rdata = level_rdata;
      BANK_HIST:   shared_rdata = WORD_W'(hist_rdata);
      BANK_STREAM: shared_rdata = stream_rdata;
      BANK_BUDGET: shared_rdata = budget_rdata;
      default:     shared_rdata = '0;
    endcase
  end

  // READ DATA REGISTERS
  // Each register holds its word until the same client reads again.
  always_ff @(posedge clk) begin
    if (blk_read_q) begin
      ctx_blk_fparam_q <= fparam_rdata;
      ctx_blk_fsum_q   <= fsum_rdata;
    end
  end

  always_ff @(posedge clk) begin
    if (shared_read_q && shared_client_q == CLIENT_ALLOC) begin
      ctx_alloc_rdata_q <= shared_rdata;
    end
  end

  always_ff @(posedge clk) begin
    if (shared_read_q && shared_client_q == CLIENT_FIT) begin
      ctx_fit_rdata_q <= shared_rdata;
    end
  end

  always_ff @(posedge clk) begin
    if (shared_read_q && shared_client_q == CLIENT_DEBUG) begin
      ctx_regs_dbg_rdata_q <= shared_rdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_regs_dbg_rvalid_q <= 1'b0;
    end else begin
      ctx_regs_dbg_rvalid_q <= shared_read_q && (shared_client_q == CLIENT_DEBUG);
    end
  end

  assign ctx_blk_fparam      = ctx_blk_fparam_q;
  assign ctx_blk_fsum        = ctx_blk_fsum_q;
  assign ctx_alloc_rdata     = ctx_alloc_rdata_q;
  assign ctx_fit_rdata       = ctx_fit_rdata_q;
  assign ctx_regs_dbg_rdata  = ctx_regs_dbg_rdata_q;
  assign ctx_regs_dbg_rvalid = ctx_regs_dbg_rvalid_q;

endmodule
