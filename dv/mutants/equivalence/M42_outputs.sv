// The fit engine with every output but busy, for the eqy proof of mutant M42.
module mrc_fit_engine_m42_outputs
  import mrc_pkg::*;
#(
    parameter int unsigned FIT_S_W = 24,
    parameter int unsigned FIT_A_W = 27,
    parameter int unsigned FIT_B_W = 23
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     fill_valid,
    input  logic       [        4:0] fill_addr,
    input  logic       [FIT_S_W-1:0] fill_bits,
    input  logic       [FIT_A_W-1:0] fill_a,
    input  logic       [FIT_B_W-1:0] fill_b,
    input  logic       [  MAD_W-1:0] fill_mad,
    input  logic       [  VOD_W-1:0] fill_vod,
    input  logic                     start_valid,
    input  logic                     start_half,
    input  logic       [        4:0] start_count,
    input  mrc_model_t               start_model,
    input  logic       [        4:0] start_fits,
    output logic                     done_valid,
    output logic                     done_fitted,
    output mrc_model_t               done_model,
    output logic       [        4:0] done_fits,
    output logic       [  MAD_W-1:0] done_mad_pred,
    output logic       [  VOD_W-1:0] done_vod_pred
);

  logic busy;

  mrc_fit_engine #(
      .FIT_S_W(FIT_S_W),
      .FIT_A_W(FIT_A_W),
      .FIT_B_W(FIT_B_W)
  ) u_engine (
      .clk          (clk),
      .rst_n        (rst_n),
      .fill_valid   (fill_valid),
      .fill_addr    (fill_addr),
      .fill_bits    (fill_bits),
      .fill_a       (fill_a),
      .fill_b       (fill_b),
      .fill_mad     (fill_mad),
      .fill_vod     (fill_vod),
      .start_valid  (start_valid),
      .start_half   (start_half),
      .start_count  (start_count),
      .start_model  (start_model),
      .start_fits   (start_fits),
      .busy         (busy),
      .done_valid   (done_valid),
      .done_fitted  (done_fitted),
      .done_model   (done_model),
      .done_fits    (done_fits),
      .done_mad_pred(done_mad_pred),
      .done_vod_pred(done_vod_pred)
  );

endmodule
