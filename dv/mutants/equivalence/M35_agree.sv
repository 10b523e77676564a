module mrc_fit_m35_agree
  import mrc_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      hist_next,
    input logic                      slot_next,
    input logic                      back_write,
    input logic                      history_write,
    input logic                      init_levels,
    input logic         [WORD_W-1:0] back_word,
    input logic         [WORD_W-1:0] hist_word,
    input logic         [WORD_W-1:0] level_word,
    input logic                      request_valid,
    input mrc_ctx_req_t              request
);

  logic started_q = 1'b0;
  logic [WORD_W-1:0] mutant_wdata_q;  // write data of the faulty unit

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ROW TEXT
  // The write data of the request register with the new default. It loads in
  // the three phases before a history access, and only the level write of the
  // back stage is tied to the fit phase.
  always_ff @(posedge clk) begin
    if (hist_next) begin
      mutant_wdata_q <= '1;
      if (slot_next && back_write) begin
        mutant_wdata_q <= back_word;
      end else if (history_write) begin
        mutant_wdata_q <= hist_word;
      end else if (init_levels) begin
        mutant_wdata_q <= level_word;
      end
    end
  end

  // AGREEMENT WHERE THE CONTEXT WRITES
  always_comb begin
    if (started_q && request_valid && request.write) begin
      assert (mutant_wdata_q == request.wdata);
    end
  end

endmodule

bind mrc_fit mrc_fit_m35_agree u_m35_agree (
    .clk          (clk),
    .rst_n        (rst_n),
    .hist_next    (hist_next),
    .slot_next    (slot_next),
    .back_write   (back_write),
    .history_write(state_q == FIT_HISTORY && hist_reads_done),
    .init_levels  (state_q == FIT_INIT_LEVELS),
    .back_word    (WORD_W'(back_word_q)),
    .hist_word    (WORD_W'(hist_entry)),
    .level_word   (WORD_W'(level_init)),
    .request_valid(fit_ctx_req_valid),
    .request      (fit_ctx_req)
);
