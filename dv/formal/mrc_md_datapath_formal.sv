// Lanes and cost unit of the mode-decision engine reduced to the timing of their valid and close.

// LANE
// The valid keeps its exact latency and the results are free in every cycle.
module mrc_md_lane
  import mrc_md_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  mrc_md_lane_in_t  port_lane_in,
    input  mrc_md_tables_t   regs_lane_tables,
    output mrc_md_lane_out_t lane_cost_out
);

  logic [MD_LANE_LATENCY-1:0] valid_q;
  mrc_md_lane_out_t free_result;  // undriven, so free in every cycle

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[MD_LANE_LATENCY-2:0], port_lane_in.valid};
    end
  end

  always_comb begin
    lane_cost_out = free_result;
    lane_cost_out.valid = valid_q[MD_LANE_LATENCY-1];
  end

endmodule

// COST UNIT
// Every close slot gives one result MD_LANE_LATENCY + MD_COST_LATENCY cycles
// later, as mrc_md_cost_formal proves of the real unit, and the result fields
// are free.
module mrc_md_cost
  import mrc_md_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  mrc_md_slot_t                             port_cost_slot,
    input  mrc_md_lane_out_t [MD_BLOCKS_PER_BEAT-1:0] lane_cost_out,
    output logic                                     cost_port_result_valid,
    output mrc_md_result_t                           cost_port_result
);

  localparam int unsigned DELAY = MD_LANE_LATENCY + MD_COST_LATENCY;

  logic [DELAY-1:0] close_q;
  mrc_md_result_t free_result;  // undriven, so free in every cycle

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_q <= '0;
    end else begin
      close_q <= {close_q[DELAY-2:0], port_cost_slot.close};
    end
  end

  assign cost_port_result_valid = close_q[DELAY-1];
  assign cost_port_result = free_result;

endmodule
