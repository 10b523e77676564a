// Formal harness of the result timing of mrc_md_cost.
module mrc_md_cost_formal
  import mrc_md_pkg::*;
(
    input logic clk,

    input mrc_md_slot_t                              port_cost_slot,
    input mrc_md_lane_out_t [MD_BLOCKS_PER_BEAT-1:0] lane_cost_out
);

  localparam int unsigned DELAY = MD_LANE_LATENCY + MD_COST_LATENCY;

  // RESET
  logic reset_done_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    reset_done_q <= 1'b1;
  end

  assign rst_n = reset_done_q;

  // DESIGN
  logic cost_port_result_valid;
  mrc_md_result_t cost_port_result;

  mrc_md_cost u_cost (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .port_cost_slot        (port_cost_slot),
      .lane_cost_out         (lane_cost_out),
      .cost_port_result_valid(cost_port_result_valid),
      .cost_port_result      (cost_port_result)
  );

  // CLOSES IN FLIGHT
  logic [DELAY-1:0] close_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_q <= '0;
    end else begin
      close_q <= {close_q[DELAY-2:0], port_cost_slot.close};
    end
  end

  // The unit's own stages hold the same closes, so the proof needs no depth.
  logic [DELAY-1:0] unit_close;

  for (genvar stage = 1; stage <= MD_LANE_LATENCY; stage++) begin : g_delay
    assign unit_close[stage-1] = u_cost.delay_ctrl_q[stage].close;
  end

  assign unit_close[MD_LANE_LATENCY] = u_cost.ctrl_s1.close;

  for (genvar stage = 2; stage <= MD_COST_LATENCY; stage++) begin : g_stage
    assign unit_close[MD_LANE_LATENCY+stage-1] = u_cost.close_q[stage];
  end

  a_close_stages :
  assert property (@(posedge clk) unit_close == close_q);

  a_result_latency :
  assert property (@(posedge clk) cost_port_result_valid == close_q[DELAY-1]);

endmodule
