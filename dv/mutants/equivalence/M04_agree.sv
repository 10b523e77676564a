module mrc_blk_m04_agree
  import mrc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [BLK_LATENCY:1] stage_valid_q,
    input logic [1:0] ctx_phase,
    input logic blk_ctx_rd_valid,
    input logic [WORD_W-1:0] ctx_blk_fparam,
    input logic [WORD_W-1:0] ctx_blk_fsum,
    input mrc_fparam_t fparam_q,
    input mrc_fsum_t fsum_q,
    input mrc_fparam_t fparam_s5,
    input mrc_fsum_t fsum_s5
);

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // CONTEXT PHASE
  // The context unit counts its phase 0 to 3 from reset.
  logic [1:0] phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PHASE_BLK_READ;
    end else begin
      phase_q <= phase_q + 2'd1;
    end
  end

  always_comb begin
    assume (ctx_phase == phase_q);
  end

  // MUTANT READ CAPTURE
  // These follow the row's faulty reset value. The capture registers have no
  // reset, so they start equal to the design's own.
  logic [CTX_READ_LATENCY-1:0] mutant_fire_q;
  mrc_fparam_t mutant_fparam_q;
  mrc_fsum_t mutant_fsum_q;
  mrc_fparam_t mutant_fparam_s5;
  mrc_fsum_t mutant_fsum_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mutant_fire_q <= '1;
    end else begin
      mutant_fire_q <= {mutant_fire_q[CTX_READ_LATENCY-2:0], blk_ctx_rd_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (mutant_fire_q[CTX_READ_LATENCY-1]) begin
      mutant_fparam_q <= mrc_fparam_t'(ctx_blk_fparam[$bits(mrc_fparam_t)-1:0]);
      mutant_fsum_q   <= mrc_fsum_t'(ctx_blk_fsum[$bits(mrc_fsum_t)-1:0]);
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (mutant_fparam_q == fparam_q);
      assume (mutant_fsum_q == fsum_q);
    end
  end

  assign mutant_fparam_s5 = mutant_fire_q[CTX_READ_LATENCY-1] ?
      mrc_fparam_t'(ctx_blk_fparam[$bits(mrc_fparam_t)-1:0]) : mutant_fparam_q;
  assign mutant_fsum_s5 = mutant_fire_q[CTX_READ_LATENCY-1] ?
      mrc_fsum_t'(ctx_blk_fsum[$bits(mrc_fsum_t)-1:0]) : mutant_fsum_q;

  // AGREEMENT WHERE STAGE 5 READS
  always_comb begin
    if (started_q && stage_valid_q[5]) begin
      assert (mutant_fparam_s5 == fparam_s5);
      assert (mutant_fsum_s5 == fsum_s5);
    end
  end

endmodule

bind mrc_blk_stats mrc_blk_m04_agree u_m04_agree (
    .clk             (clk),
    .rst_n           (rst_n),
    .stage_valid_q   (stage_valid_q),
    .ctx_phase       (ctx_phase),
    .blk_ctx_rd_valid(blk_ctx_rd_valid),
    .ctx_blk_fparam  (ctx_blk_fparam),
    .ctx_blk_fsum    (ctx_blk_fsum),
    .fparam_q        (fparam_q),
    .fsum_q          (fsum_q),
    .fparam_s5       (fparam_s5),
    .fsum_s5         (fsum_s5)
);
