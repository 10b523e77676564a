// Phase discipline and bank exclusivity checks bound into mrc_ctx.
module mrc_ctx_checker
  import mrc_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic      [           1:0] ctx_phase,
    input logic                       blk_ctx_rd_valid,
    input logic                       blk_ctx_wr_valid,
    input logic                       alloc_ctx_req_valid,
    input mrc_bank_e                  alloc_ctx_bank,
    input logic      [CTX_ADDR_W-1:0] alloc_ctx_addr,
    input logic                       fit_ctx_req_valid,
    input logic                       fit_ctx_write,
    input mrc_bank_e                  fit_ctx_bank,
    input logic      [CTX_ADDR_W-1:0] fit_ctx_addr,
    input logic                       fit_write_taken,
    input logic                       fit_rdata_load,
    input mrc_bank_e                  fit_rdata_bank,
    input logic                       regs_ctx_dbg_valid,
    input mrc_bank_e                  regs_ctx_dbg_bank,
    input logic      [CTX_ADDR_W-1:0] regs_ctx_dbg_addr,
    input logic                       ctx_regs_dbg_ready,
    input logic                       ctx_regs_dbg_rvalid
);

  logic armed;

  mrc_checker_arm u_arm (
      .clk    (clk),
      .rst_n  (rst_n),
      .armed  (armed)
  );

  localparam int unsigned BANK_COUNT = 6;

  logic debug_take;
  logic fit_phase_open;
  logic fit_read;
  logic [BANK_COUNT-1:0][2:0] bank_users;
  logic [1:0] phase_past_q;
  logic phase_past_valid_q;

  assign debug_take = regs_ctx_dbg_valid && ctx_regs_dbg_ready;

  // The fit reaches the history bank in every phase but the alloc phase, and
  // every other bank in its own phase only.
  assign fit_phase_open = (ctx_phase == PHASE_FIT) ||
                          (fit_ctx_bank == BANK_HIST && ctx_phase != PHASE_ALLOC);
  assign fit_read = fit_ctx_req_valid && !fit_ctx_write && fit_phase_open;

  function automatic logic in_range(mrc_bank_e bank, logic [CTX_ADDR_W-1:0] addr);
    case (bank)
      BANK_FPARAM, BANK_FSUM: in_range = 32'(addr) < 2 * MAX_STREAMS;
      BANK_BUDGET: in_range = 32'(addr) < 4 * MAX_STREAMS;
      BANK_LEVEL:
      in_range = 32'(addr) < MAX_STREAMS * LEVEL_SLOTS && 32'(addr[LEVEL_W-1:0]) < NUM_LEVELS;
      BANK_HIST: in_range = 32'(addr) < MAX_STREAMS * NUM_LEVELS * HISTORY_DEPTH;
      BANK_STREAM: in_range = 32'(addr) < MAX_STREAMS;
      default: in_range = 1'b0;
    endcase
  endfunction

  // BANK USERS PER CYCLE
  // Every client is counted whatever its phase, so a client that strays out of
  // its phase onto a busy bank shows up here as well as in the phase checks.
  always_comb begin
    bank_users = '0;
    if (blk_ctx_rd_valid) begin
      bank_users[BANK_FPARAM] = bank_users[BANK_FPARAM] + 1'b1;
      bank_users[BANK_FSUM]   = bank_users[BANK_FSUM] + 1'b1;
    end
    if (blk_ctx_wr_valid) begin
      bank_users[BANK_FSUM] = bank_users[BANK_FSUM] + 1'b1;
    end
    if (alloc_ctx_req_valid && 32'(alloc_ctx_bank) < BANK_COUNT) begin
      bank_users[alloc_ctx_bank] = bank_users[alloc_ctx_bank] + 1'b1;
    end
    if (fit_ctx_req_valid && 32'(fit_ctx_bank) < BANK_COUNT) begin
      bank_users[fit_ctx_bank] = bank_users[fit_ctx_bank] + 1'b1;
    end
    if (debug_take && 32'(regs_ctx_dbg_bank) < BANK_COUNT) begin
      bank_users[regs_ctx_dbg_bank] = bank_users[regs_ctx_dbg_bank] + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_past_valid_q <= 1'b0;
    end else begin
      phase_past_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    phase_past_q <= ctx_phase;
  end

  // PHASE COUNTER
  a_phase_counts :
  assert property (@(posedge clk) disable iff (!armed)
      phase_past_valid_q |-> ctx_phase == phase_past_q + 2'd1)
  else $error("mrc_ctx_checker: phase %0d does not follow %0d", ctx_phase, phase_past_q);

  // PHASE DISCIPLINE
  a_blk_read_phase :
  assert property (@(posedge clk) disable iff (!armed)
      blk_ctx_rd_valid |-> ctx_phase == PHASE_BLK_READ)
  else $error("mrc_ctx_checker: block read in phase %0d", ctx_phase);

  a_blk_write_phase :
  assert property (@(posedge clk) disable iff (!armed)
      blk_ctx_wr_valid |-> ctx_phase == PHASE_BLK_WRITE)
  else $error("mrc_ctx_checker: block write in phase %0d", ctx_phase);

  a_alloc_phase :
  assert property (@(posedge clk) disable iff (!armed)
      alloc_ctx_req_valid |-> ctx_phase == PHASE_ALLOC)
  else $error("mrc_ctx_checker: alloc access in phase %0d", ctx_phase);

  a_fit_phase :
  assert property (@(posedge clk) disable iff (!armed) fit_ctx_req_valid |-> fit_phase_open)
  else $error("mrc_ctx_checker: fit access to bank %0d in phase %0d", fit_ctx_bank, ctx_phase);

  a_debug_phase :
  assert property (@(posedge clk) disable iff (!armed)
      ctx_regs_dbg_ready |-> ctx_phase == PHASE_ALLOC && !alloc_ctx_req_valid)
  else $error("mrc_ctx_checker: debug read offered outside a free alloc slot");

  // BANK EXCLUSIVITY
  for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_bank
    a_one_user :
    assert property (@(posedge clk) disable iff (!armed) bank_users[bank] <= 3'd1)
    else $error("mrc_ctx_checker: %0d accesses meet on bank %0d", bank_users[bank], bank);
  end

  // CLIENT ADDRESSES
  // The level words of the padding levels 5 to 7 belong to no level, so no
  // client reads or writes them. The debug window may.
  a_alloc_range :
  assert property (@(posedge clk) disable iff (!armed) alloc_ctx_req_valid |-> in_range(
      alloc_ctx_bank, alloc_ctx_addr
  ))
  else
    $error("mrc_ctx_checker: alloc bank %0d word %0d out of range", alloc_ctx_bank, alloc_ctx_addr);

  a_fit_range :
  assert property (@(posedge clk) disable iff (!armed) fit_ctx_req_valid |-> in_range(
      fit_ctx_bank, fit_ctx_addr
  ))
  else $error("mrc_ctx_checker: fit bank %0d word %0d out of range", fit_ctx_bank, fit_ctx_addr);

  // FIT READ DATA
  // The fit may read in three cycles of four, so every fit read must load the
  // fit's data register once, in the cycle after the read, with the word of the
  // bank it named, and no other cycle may load it. An out-of-range read names
  // no bank and returns zero.
  logic fit_read_q;
  mrc_bank_e fit_read_bank_q;
  logic fit_read_in_range_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_read_q <= 1'b0;
    end else begin
      fit_read_q <= fit_read;
    end
  end

  always_ff @(posedge clk) begin
    fit_read_bank_q     <= fit_ctx_bank;
    fit_read_in_range_q <= in_range(fit_ctx_bank, fit_ctx_addr);
  end

  a_fit_read_returns :
  assert property (@(posedge clk) disable iff (!armed) fit_rdata_load == fit_read_q)
  else
    $error(
        "mrc_ctx_checker: fit data register %0s",
        fit_read_q ? "not loaded for a fit read" : "loaded without a fit read"
    );

  a_fit_read_bank :
  assert property (@(posedge clk) disable iff (!armed)
      fit_read_q && fit_read_in_range_q |-> fit_rdata_bank == fit_read_bank_q)
  else
    $error(
        "mrc_ctx_checker: fit read of bank %0d returned the word of bank %0d",
        fit_read_bank_q,
        fit_rdata_bank
    );

  // Fit writes in an open phase
  a_fit_write_taken :
  assert property (@(posedge clk) disable iff (!armed)
      fit_ctx_req_valid && fit_ctx_write && fit_phase_open && in_range(
      fit_ctx_bank, fit_ctx_addr
  ) |-> fit_write_taken)
  else
    $error(
        "mrc_ctx_checker: fit write to bank %0d in phase %0d not taken", fit_ctx_bank, ctx_phase
    );

  // DEBUG HANDSHAKE
  a_debug_held :
  assert property (@(posedge clk) disable iff (!armed)
      regs_ctx_dbg_valid && !ctx_regs_dbg_ready |=>
      regs_ctx_dbg_valid && $stable(
      regs_ctx_dbg_bank
  ) && $stable(
      regs_ctx_dbg_addr
  ))
  else $error("mrc_ctx_checker: debug request dropped or changed before ready");

  a_debug_latency :
  assert property (@(posedge clk) disable iff (!armed) debug_take |-> ##2 ctx_regs_dbg_rvalid)
  else $error("mrc_ctx_checker: debug data not returned two cycles after the read");

  a_debug_no_spurious :
  assert property (@(posedge clk) disable iff (!armed) !debug_take |-> ##2 !ctx_regs_dbg_rvalid)
  else $error("mrc_ctx_checker: debug data returned without a read");

endmodule

bind mrc_ctx mrc_ctx_checker u_mrc_ctx_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctx_phase          (ctx_phase),
    .blk_ctx_rd_valid   (blk_ctx_rd_valid),
    .blk_ctx_wr_valid   (blk_ctx_wr_valid),
    .alloc_ctx_req_valid(alloc_ctx_req_valid),
    .alloc_ctx_bank     (alloc_ctx_req.bank),
    .alloc_ctx_addr     (alloc_ctx_req.addr),
    .fit_ctx_req_valid  (fit_ctx_req_valid),
    .fit_ctx_write      (fit_ctx_req.write),
    .fit_ctx_bank       (fit_ctx_req.bank),
    .fit_ctx_addr       (fit_ctx_req.addr),
    .fit_write_taken    (shared_access && shared_req.write && shared_client == CLIENT_FIT),
    .fit_rdata_load     (shared_read_q && shared_client_q == CLIENT_FIT),
    .fit_rdata_bank     (shared_bank_q),
    .regs_ctx_dbg_valid (regs_ctx_dbg_valid),
    .regs_ctx_dbg_bank  (regs_ctx_dbg_bank),
    .regs_ctx_dbg_addr  (regs_ctx_dbg_addr),
    .ctx_regs_dbg_ready (ctx_regs_dbg_ready),
    .ctx_regs_dbg_rvalid(ctx_regs_dbg_rvalid)
);
