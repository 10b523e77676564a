// Mode-decision engine: four beat ports, two lanes and a cost unit per port, and the registers.
module mrc_md_top
  import mrc_md_pkg::*;
#(
    parameter int unsigned NUM_PORTS   = MD_DEF_NUM_PORTS,
    parameter int unsigned NUM_STREAMS = MD_DEF_NUM_STREAMS
) (
    input  logic clk,
    input  logic rst_n,

    // APB
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [15:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    input  logic [ 2:0] apb_pprot,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,

    // BEATS
    input  logic         [NUM_PORTS-1:0] pipe_md_beat_valid,
    output logic         [NUM_PORTS-1:0] md_pipe_beat_ready,
    input  mrc_md_beat_t [NUM_PORTS-1:0] pipe_md_beat,

    // DECISIONS
    output logic        [NUM_PORTS-1:0] md_pipe_dec_valid,
    input  logic        [NUM_PORTS-1:0] pipe_md_dec_ready,
    output mrc_md_dec_t [NUM_PORTS-1:0] md_pipe_dec,

    output logic md_host_irq
);

  localparam int unsigned LANES = MD_BLOCKS_PER_BEAT;

  logic rst_sync_n;

  mrc_md_lookup_req_t [NUM_PORTS-1:0] port_regs_lookup;
  mrc_md_lookup_rsp_t [NUM_PORTS-1:0] regs_port_lookup;
  logic [NUM_PORTS-1:0][MD_NUM_BANKS-1:0] port_regs_claim;
  logic [NUM_PORTS-1:0] port_regs_error_valid;
  logic [NUM_PORTS-1:0][MD_STREAM_W-1:0] port_regs_error_stream;
  logic [NUM_PORTS-1:0] port_regs_drop;
  mrc_md_tables_t regs_lane_tables;

  // RESET
  mrc_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_async_n(rst_n),
      .rst_sync_n (rst_sync_n)
  );

  // REGISTERS
  mrc_md_regs #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_regs (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .apb_psel              (apb_psel),
      .apb_penable           (apb_penable),
      .apb_pwrite            (apb_pwrite),
      .apb_paddr             (apb_paddr),
      .apb_pwdata            (apb_pwdata),
      .apb_pstrb             (apb_pstrb),
      .apb_pprot             (apb_pprot),
      .apb_prdata            (apb_prdata),
      .apb_pready            (apb_pready),
      .apb_pslverr           (apb_pslverr),
      .port_regs_lookup      (port_regs_lookup),
      .regs_port_lookup      (regs_port_lookup),
      .port_regs_claim       (port_regs_claim),
      .port_regs_error_valid (port_regs_error_valid),
      .port_regs_error_stream(port_regs_error_stream),
      .port_regs_drop        (port_regs_drop),
      .regs_lane_tables      (regs_lane_tables),
      .md_host_irq           (md_host_irq)
  );

  // PORTS, LANES AND COST UNITS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    mrc_md_lane_in_t [LANES-1:0] port_lane_in;
    mrc_md_lane_out_t [LANES-1:0] lane_cost_out;
    mrc_md_slot_t port_cost_slot;
    logic cost_port_result_valid;
    mrc_md_result_t cost_port_result;

    mrc_md_port #(
        .PORT_INDEX (port),
        .NUM_PORTS  (NUM_PORTS),
        .NUM_STREAMS(NUM_STREAMS)
    ) u_port (
        .clk                   (clk),
        .rst_n                 (rst_sync_n),
        .pipe_md_beat_valid    (pipe_md_beat_valid[port]),
        .md_pipe_beat_ready    (md_pipe_beat_ready[port]),
        .pipe_md_beat          (pipe_md_beat[port]),
        .md_pipe_dec_valid     (md_pipe_dec_valid[port]),
        .pipe_md_dec_ready     (pipe_md_dec_ready[port]),
        .md_pipe_dec           (md_pipe_dec[port]),
        .port_regs_lookup      (port_regs_lookup[port]),
        .regs_port_lookup      (regs_port_lookup[port]),
        .port_regs_claim       (port_regs_claim[port]),
        .port_regs_error_valid (port_regs_error_valid[port]),
        .port_regs_error_stream(port_regs_error_stream[port]),
        .port_regs_drop        (port_regs_drop[port]),
        .port_lane_in          (port_lane_in),
        .port_cost_slot        (port_cost_slot),
        .cost_port_result_valid(cost_port_result_valid),
        .cost_port_result      (cost_port_result)
    );

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      mrc_md_lane u_lane (
          .clk             (clk),
          .rst_n           (rst_sync_n),
          .port_lane_in    (port_lane_in[lane]),
          .regs_lane_tables(regs_lane_tables),
          .lane_cost_out   (lane_cost_out[lane])
      );
    end

    mrc_md_cost u_cost (
        .clk                   (clk),
        .rst_n                 (rst_sync_n),
        .port_cost_slot        (port_cost_slot),
        .lane_cost_out         (lane_cost_out),
        .cost_port_result_valid(cost_port_result_valid),
        .cost_port_result      (cost_port_result)
    );
  end

endmodule
