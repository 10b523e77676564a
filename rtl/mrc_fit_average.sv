// Frame averages of a job: bits per block, mean QP, MAD and VOD, and complexity.
module mrc_fit_average
  import mrc_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  mrc_fsum_t                 start_sums,   // P0 sum and frame fields unused
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic signed [FBITS_W-1:0] start_bits,
    output logic                      busy,
    output mrc_hist_t                 hist_entry,
    output logic        [    C_W-1:0] cavg
);

  localparam int unsigned SCALED_W = 4;  // u.4 averages
  localparam int unsigned SUM_QP_W = QP_W + BLOCK_W;
  localparam int unsigned SUM_MAD_W = MAD_W + BLOCK_W;
  localparam int unsigned SUM_VOD_W = VOD_W + BLOCK_W;
  localparam int unsigned BITS_DIV_W = FBITS_W + SCALED_W;
  localparam int unsigned QP_DIV_W = SUM_QP_W + SCALED_W;
  localparam int unsigned BITS_AVG_W = 24;
  localparam int unsigned QP_AVG_W = 10;

  logic [BITS_DIV_W-1:0] bits_dividend;
  logic [SUMC_W-1:0] cavg_quotient;
  logic [BITS_DIV_W-1:0] bits_quotient;
  logic [QP_DIV_W-1:0] qp_quotient;
  logic [SUM_MAD_W-1:0] mad_quotient;
  logic [SUM_VOD_W-1:0] vod_quotient;
  logic [4:0] divider_busy;

  // DIVISIONS
  // All five start together and share the block count as divisor.
  assign bits_dividend = start_bits[FBITS_W-1] ? '0 : {start_bits, SCALED_W'(0)};

  mrc_div_iter #(
      .DIVIDEND_W(SUMC_W),
      .DIVISOR_W (BLOCK_W)
  ) u_cavg_div (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (start_valid),
      .start_dividend(start_sums.sum_c),
      .start_divisor (start_sums.count),
      .busy          (divider_busy[0]),
      .quotient      (cavg_quotient)
  );

  mrc_div_iter #(
      .DIVIDEND_W(BITS_DIV_W),
      .DIVISOR_W (BLOCK_W)
  ) u_bits_div (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (start_valid),
      .start_dividend(bits_dividend),
      .start_divisor (start_sums.count),
      .busy          (divider_busy[1]),
      .quotient      (bits_quotient)
  );

  mrc_div_iter #(
      .DIVIDEND_W(QP_DIV_W),
      .DIVISOR_W (BLOCK_W)
  ) u_qp_div (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (start_valid),
      .start_dividend({start_sums.sum_qp, SCALED_W'(0)}),
      .start_divisor (start_sums.count),
      .busy          (divider_busy[2]),
      .quotient      (qp_quotient)
  );

  mrc_div_iter #(
      .DIVIDEND_W(SUM_MAD_W),
      .DIVISOR_W (BLOCK_W)
  ) u_mad_div (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (start_valid),
      .start_dividend(start_sums.sum_mad),
      .start_divisor (start_sums.count),
      .busy          (divider_busy[3]),
      .quotient      (mad_quotient)
  );

  mrc_div_iter #(
      .DIVIDEND_W(SUM_VOD_W),
      .DIVISOR_W (BLOCK_W)
  ) u_vod_div (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (start_valid),
      .start_dividend(start_sums.sum_vod),
      .start_divisor (start_sums.count),
      .busy          (divider_busy[4]),
      .quotient      (vod_quotient)
  );

  // HISTORY ENTRY AND LEVEL UPDATE
  // Averages of consistent sums always fit their fields. The quotients still
  // saturate so that a bad frame total cannot wrap into a small value.
  always_comb begin
    hist_entry = '0;
    hist_entry.valid = 1'b1;
    hist_entry.bits_avg = (bits_quotient >> BITS_AVG_W) != '0 ? '1 : bits_quotient[BITS_AVG_W-1:0];
    hist_entry.qp_avg = (qp_quotient >> QP_AVG_W) != '0 ? '1 : qp_quotient[QP_AVG_W-1:0];
    hist_entry.mad_avg = (mad_quotient >> MAD_W) != '0 ? '1 : mad_quotient[MAD_W-1:0];
    hist_entry.vod_avg = (vod_quotient >> VOD_W) != '0 ? '1 : vod_quotient[VOD_W-1:0];
  end

  assign busy = (divider_busy != '0);
  assign cavg = (cavg_quotient >> C_W) != '0 ? '1 : cavg_quotient[C_W-1:0];

endmodule
