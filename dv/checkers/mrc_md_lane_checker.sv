// Latency, skip and range checks bound into every mrc_md_lane.
module mrc_md_lane_checker
  import mrc_md_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             port_lane_valid,
    input logic             port_lane_skip,
    input mrc_md_lane_out_t lane_cost_out,
    input logic             fwd_quant_valid,
    input logic             quant_back_valid,
    input logic             rate_out_valid,
    input logic             inv_out_valid
);

  logic armed;

  mrc_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  // Limits of one 4x4 block from the interface specification, sections Rate and Reconstruction
  // and distortion.
  localparam logic [MD_BLOCK_RATE_W-1:0] BLOCK_RATE_MAX = MD_BLOCK_RATE_W'(15838);
  localparam logic [MD_SSE_W-1:0] BLOCK_SSE_MAX = MD_SSE_W'(1) << 35;
  localparam logic [MD_ZEROS4_W-1:0] BLOCK_ZEROS = MD_ZEROS4_W'(MD_COEFFS);

  // LANE TIMING
  a_output_follows_input :
  assert property (@(posedge clk) disable iff (!armed)
      port_lane_valid |-> ##MD_LANE_LATENCY lane_cost_out.valid)
  else $error("mrc_md_lane_checker: no output MD_LANE_LATENCY cycles after an input");

  a_output_has_input :
  assert property (@(posedge clk) disable iff (!armed) lane_cost_out.valid |-> $past(
      port_lane_valid, MD_LANE_LATENCY
  ))
  else $error("mrc_md_lane_checker: output without an input MD_LANE_LATENCY cycles before");

  // UNIT TIMING
  a_fwd_latency :
  assert property (@(posedge clk) disable iff (!armed)
      port_lane_valid |-> ##MD_FWD_LATENCY fwd_quant_valid)
  else $error("mrc_md_lane_checker: transform result missing after MD_FWD_LATENCY");

  a_fwd_has_input :
  assert property (@(posedge clk) disable iff (!armed) fwd_quant_valid |-> $past(
      port_lane_valid, MD_FWD_LATENCY
  ))
  else $error("mrc_md_lane_checker: transform result without an input");

  a_quant_latency :
  assert property (@(posedge clk) disable iff (!armed)
      fwd_quant_valid |-> ##MD_QUANT_LATENCY quant_back_valid)
  else $error("mrc_md_lane_checker: quantizer result missing after MD_QUANT_LATENCY");

  a_quant_has_input :
  assert property (@(posedge clk) disable iff (!armed) quant_back_valid |-> $past(
      fwd_quant_valid, MD_QUANT_LATENCY
  ))
  else $error("mrc_md_lane_checker: quantizer result without an input");

  a_rate_latency :
  assert property (@(posedge clk) disable iff (!armed)
      quant_back_valid |-> ##MD_RATE_LATENCY rate_out_valid)
  else $error("mrc_md_lane_checker: rate result missing after MD_RATE_LATENCY");

  a_rate_has_input :
  assert property (@(posedge clk) disable iff (!armed) rate_out_valid |-> $past(
      quant_back_valid, MD_RATE_LATENCY
  ))
  else $error("mrc_md_lane_checker: rate result without an input");

  a_inv_latency :
  assert property (@(posedge clk) disable iff (!armed)
      quant_back_valid |-> ##MD_INV_LATENCY inv_out_valid)
  else $error("mrc_md_lane_checker: distortion result missing after MD_INV_LATENCY");

  a_inv_has_input :
  assert property (@(posedge clk) disable iff (!armed) inv_out_valid |-> $past(
      quant_back_valid, MD_INV_LATENCY
  ))
  else $error("mrc_md_lane_checker: distortion result without an input");

  // KNOWN OUTPUTS
  a_valid_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(lane_cost_out.valid))
  else $error("mrc_md_lane_checker: unknown output valid");

  a_result_known :
  assert property (@(posedge clk) disable iff (!armed) lane_cost_out.valid |-> !$isunknown(
      lane_cost_out
  ))
  else $error("mrc_md_lane_checker: unknown bit in a valid result");

  // SKIP BLOCKS
  a_skip_result :
  assert property (@(posedge clk) disable iff (!armed)
      port_lane_valid && port_lane_skip |-> ##MD_LANE_LATENCY
      lane_cost_out.rate == '0 && !lane_cost_out.cbf && lane_cost_out.zeros == BLOCK_ZEROS)
  else $error("mrc_md_lane_checker: skip block with a rate, coded flag or nonzero level");

  // RANGES
  a_sse_range :
  assert property (@(posedge clk) disable iff (!armed)
      lane_cost_out.valid |-> lane_cost_out.sse <= BLOCK_SSE_MAX)
  else $error("mrc_md_lane_checker: sse %0d above its maximum", lane_cost_out.sse);

  a_rate_range :
  assert property (@(posedge clk) disable iff (!armed)
      lane_cost_out.valid |-> lane_cost_out.rate <= BLOCK_RATE_MAX)
  else $error("mrc_md_lane_checker: rate %0d above its maximum", lane_cost_out.rate);

  a_zeros_range :
  assert property (@(posedge clk) disable iff (!armed)
      lane_cost_out.valid |-> lane_cost_out.zeros <= BLOCK_ZEROS)
  else $error("mrc_md_lane_checker: zero count %0d above 16", lane_cost_out.zeros);

  // A block is coded exactly when one of its levels is nonzero.
  a_cbf_matches_zeros :
  assert property (@(posedge clk) disable iff (!armed)
      lane_cost_out.valid |-> lane_cost_out.cbf == (lane_cost_out.zeros != BLOCK_ZEROS))
  else $error("mrc_md_lane_checker: coded flag disagrees with the zero count");

endmodule

bind mrc_md_lane mrc_md_lane_checker u_mrc_md_lane_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .port_lane_valid (port_lane_in.valid),
    .port_lane_skip  (port_lane_in.skip),
    .lane_cost_out   (lane_cost_out),
    .fwd_quant_valid (fwd_quant_valid),
    .quant_back_valid(quant_back_valid),
    .rate_out_valid  (rate_out_valid),
    .inv_out_valid   (inv_out_valid)
);
