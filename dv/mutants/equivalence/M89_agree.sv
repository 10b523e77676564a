module mrc_md_top_m89_agree
  import mrc_md_pkg::*;
#(
    parameter int unsigned NUM_PORTS   = 2,
    parameter int unsigned NUM_STREAMS = 4
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [NUM_STREAMS-1:0]                  enable_q,
    input logic [NUM_STREAMS-1:0][  MD_PORT_W-1:0] port_q,
    input logic [  NUM_PORTS-1:0][MD_STREAM_W-1:0] lookup_stream,
    input logic [  NUM_PORTS-1:0]                  lookup_enabled,
    input logic [  NUM_PORTS-1:0]                  lookup_bound,
    input logic [  NUM_PORTS-1:0]                  stream_known_s1,
    input logic [  NUM_PORTS-1:0]                  count_legal_s1,
    input logic [  NUM_PORTS-1:0]                  qp_legal_s1,
    input logic [  NUM_PORTS-1:0]                  level_legal_s1,
    input logic [  NUM_PORTS-1:0][MD_STATUS_W-1:0] header_status_s1
);

  localparam int unsigned STREAM_SLOTS = 2 ** MD_STREAM_W;

  function automatic logic [MD_STATUS_W-1:0] status(input logic known, input logic enabled,
                                                     input logic bound, input logic count_legal,
                                                     input logic qp_legal,
                                                     input logic level_legal);
    if (!known || !enabled) return MD_STATUS_DISABLED;
    if (!bound) return MD_STATUS_WRONG_PORT;
    if (!count_legal) return MD_STATUS_BAD_COUNT;
    if (!qp_legal) return MD_STATUS_BAD_QP;
    if (!level_legal) return MD_STATUS_BAD_LEVEL;
    return MD_STATUS_OK;
  endfunction

  logic started_q = 1'b0;
  logic [STREAM_SLOTS-1:0] original_present;
  logic [STREAM_SLOTS-1:0] mutant_present;
  logic [STREAM_SLOTS-1:0] slot_enable;
  logic [STREAM_SLOTS-1:0][MD_PORT_W-1:0] slot_port;
  logic [NUM_PORTS-1:0] original_bound;
  logic [NUM_PORTS-1:0] mutant_bound;
  logic [NUM_PORTS-1:0][MD_STATUS_W-1:0] original_status;
  logic [NUM_PORTS-1:0][MD_STATUS_W-1:0] mutant_status;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ROW TEXT
  // Only a stream slot beyond the build takes the row's constant.
  for (genvar s = 0; s < STREAM_SLOTS; s++) begin : g_slot
    if (s < NUM_STREAMS) begin : g_present
      assign original_present[s] = 1'b1;
      assign mutant_present[s] = 1'b1;
      assign slot_enable[s] = enable_q[s];
      assign slot_port[s] = port_q[s];
    end else begin : g_absent
      assign original_present[s] = 1'b0;
      assign mutant_present[s] = 1'b1;
      assign slot_enable[s] = 1'b0;
      assign slot_port[s] = '0;
    end
  end

  // ANSWER AND HEADER STATUS OF EACH PORT
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign original_bound[p] = original_present[lookup_stream[p]] &&
        (slot_port[lookup_stream[p]] == MD_PORT_W'(p));
    assign mutant_bound[p] = mutant_present[lookup_stream[p]] &&
        (slot_port[lookup_stream[p]] == MD_PORT_W'(p));
    assign original_status[p] = status(stream_known_s1[p], lookup_enabled[p], original_bound[p],
                                       count_legal_s1[p], qp_legal_s1[p], level_legal_s1[p]);
    assign mutant_status[p] = status(stream_known_s1[p], lookup_enabled[p], mutant_bound[p],
                                     count_legal_s1[p], qp_legal_s1[p], level_legal_s1[p]);
  end

  // AGREEMENT WHERE THE ANSWER IS USED
  // A port reads the bound flag only in its header status.
  always_comb begin
    if (started_q) begin
      assert (original_bound == lookup_bound);
      assert (original_status == header_status_s1);
      assert (mutant_status == original_status);
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_enabled
    always_comb begin
      if (started_q) begin
        assert (slot_enable[lookup_stream[p]] == lookup_enabled[p]);
      end
    end
  end

endmodule

bind mrc_md_top mrc_md_top_m89_agree #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_STREAMS(NUM_STREAMS)
) u_m89_agree (
    .clk             (clk),
    .rst_n           (rst_n),
    .enable_q        (u_regs.u_stream.enable_q),
    .port_q          (u_regs.u_stream.port_q),
    .lookup_stream   ({port_regs_lookup[1].stream, port_regs_lookup[0].stream}),
    .lookup_enabled  ({regs_port_lookup[1].enabled, regs_port_lookup[0].enabled}),
    .lookup_bound    ({regs_port_lookup[1].bound, regs_port_lookup[0].bound}),
    .stream_known_s1 ({g_port[1].u_port.stream_known_s1, g_port[0].u_port.stream_known_s1}),
    .count_legal_s1  ({g_port[1].u_port.count_legal_s1, g_port[0].u_port.count_legal_s1}),
    .qp_legal_s1     ({g_port[1].u_port.qp_legal_s1, g_port[0].u_port.qp_legal_s1}),
    .level_legal_s1  ({g_port[1].u_port.level_legal_s1, g_port[0].u_port.level_legal_s1}),
    .header_status_s1({g_port[1].u_port.header_status_s1, g_port[0].u_port.header_status_s1})
);
