module mrc_md_top_m90_agree
  import mrc_md_pkg::*;
#(
    parameter int unsigned NUM_PORTS   = 2,
    parameter int unsigned NUM_STREAMS = 4
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    apb_psel,
    input logic                                    apb_penable,
    input logic [NUM_STREAMS-1:0]                  enable_q,
    input logic [NUM_STREAMS-1:0][  MD_PORT_W-1:0] port_q,
    input logic [  NUM_PORTS-1:0][MD_STREAM_W-1:0] lookup_stream,
    input logic [  NUM_PORTS-1:0]                  lookup_enabled,
    input logic [  NUM_PORTS-1:0]                  lookup_bound,
    input logic [  NUM_PORTS-1:0]                  stream_known_s1,
    input logic [  NUM_PORTS-1:0]                  count_legal_s1,
    input logic [  NUM_PORTS-1:0]                  qp_legal_s1,
    input logic [  NUM_PORTS-1:0]                  level_legal_s1,
    input logic [  NUM_PORTS-1:0][MD_STATUS_W-1:0] header_status_s1,
    input logic                                    apb_decide,
    input logic [                2:0]              access_sel,
    input logic [    MD_STREAM_W-1:0]              access_stream,
    input logic [                3:0]              access_word,
    input logic [      MD_PORT_W-1:0]              write_port,
    input logic [               31:0]              ctrl_rdata,
    input logic                                    stream_refused
);

  localparam int unsigned STREAM_SLOTS = 2 ** MD_STREAM_W;
  localparam logic [2:0] SEL_STREAM = 3'd6;  // of access_sel_e in mrc_md_regs
  localparam logic [3:0] WORD_CTRL = 4'd0;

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
  logic setup_seen_q = 1'b0;
  logic [STREAM_SLOTS-1:0] original_enable;
  logic [STREAM_SLOTS-1:0] mutant_enable;
  logic [STREAM_SLOTS-1:0] slot_present;
  logic [STREAM_SLOTS-1:0][MD_PORT_W-1:0] slot_port;
  logic [NUM_PORTS-1:0] original_enabled;
  logic [NUM_PORTS-1:0] mutant_enabled;
  logic [NUM_PORTS-1:0][MD_STATUS_W-1:0] original_status;
  logic [NUM_PORTS-1:0][MD_STATUS_W-1:0] mutant_status;
  logic original_refused;
  logic mutant_refused;
  logic stream_access;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    setup_seen_q <= setup_seen_q || (apb_psel && !apb_penable);
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Every APB access phase follows a setup phase.
  always_comb begin
    if (apb_psel && apb_penable) begin
      assume (setup_seen_q);
    end
  end

  // ROW TEXT
  // Only a stream slot beyond the build takes the row's constant.
  for (genvar s = 0; s < STREAM_SLOTS; s++) begin : g_slot
    if (s < NUM_STREAMS) begin : g_present
      assign original_enable[s] = enable_q[s];
      assign mutant_enable[s] = enable_q[s];
      assign slot_present[s] = 1'b1;
      assign slot_port[s] = port_q[s];
    end else begin : g_absent
      assign original_enable[s] = 1'b0;
      assign mutant_enable[s] = 1'b1;
      assign slot_present[s] = 1'b0;
      assign slot_port[s] = '0;
    end
  end

  // LOOKUP ANSWER AND HEADER STATUS OF EACH PORT
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign original_enabled[p] = original_enable[lookup_stream[p]];
    assign mutant_enabled[p] = mutant_enable[lookup_stream[p]];
    assign original_status[p] = status(stream_known_s1[p], original_enabled[p], lookup_bound[p],
                                       count_legal_s1[p], qp_legal_s1[p], level_legal_s1[p]);
    assign mutant_status[p] = status(stream_known_s1[p], mutant_enabled[p], lookup_bound[p],
                                     count_legal_s1[p], qp_legal_s1[p], level_legal_s1[p]);
  end

  // CONTROL READ AND REFUSAL OF THE ACCESSED STREAM
  assign original_refused = (32'(write_port) >= NUM_PORTS) ||
      (original_enable[access_stream] && (write_port != slot_port[access_stream]));
  assign mutant_refused = (32'(write_port) >= NUM_PORTS) ||
      (mutant_enable[access_stream] && (write_port != slot_port[access_stream]));
  assign stream_access = apb_decide && (access_sel == SEL_STREAM);

  // AGREEMENT WHERE THE ENABLE IS USED
  // A port reads the enabled flag only in its header status. The register
  // file reads the stream's control word and refusal only for a stream
  // access, and registers them only in the first access cycle.
  always_comb begin
    if (started_q) begin
      assert (original_enabled == lookup_enabled);
      assert (original_status == header_status_s1);
      assert (mutant_status == original_status);
      assert (original_enable[access_stream] == ctrl_rdata[0]);
      if (access_word == WORD_CTRL) begin
        assert (original_refused == stream_refused);
      end
      if (apb_decide) begin
        assert (setup_seen_q);
      end
      if (setup_seen_q && (access_sel == SEL_STREAM)) begin
        assert (32'(access_stream) < NUM_STREAMS);
      end
      if (stream_access) begin
        assert (mutant_enable[access_stream] == original_enable[access_stream]);
        assert (mutant_refused == original_refused);
      end
    end
  end

endmodule

bind mrc_md_top mrc_md_top_m90_agree #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_STREAMS(NUM_STREAMS)
) u_m90_agree (
    .clk             (clk),
    .rst_n           (rst_n),
    .apb_psel        (apb_psel),
    .apb_penable     (apb_penable),
    .enable_q        (u_regs.u_stream.enable_q),
    .port_q          (u_regs.u_stream.port_q),
    .lookup_stream   ({port_regs_lookup[1].stream, port_regs_lookup[0].stream}),
    .lookup_enabled  ({regs_port_lookup[1].enabled, regs_port_lookup[0].enabled}),
    .lookup_bound    ({regs_port_lookup[1].bound, regs_port_lookup[0].bound}),
    .stream_known_s1 ({g_port[1].u_port.stream_known_s1, g_port[0].u_port.stream_known_s1}),
    .count_legal_s1  ({g_port[1].u_port.count_legal_s1, g_port[0].u_port.count_legal_s1}),
    .qp_legal_s1     ({g_port[1].u_port.qp_legal_s1, g_port[0].u_port.qp_legal_s1}),
    .level_legal_s1  ({g_port[1].u_port.level_legal_s1, g_port[0].u_port.level_legal_s1}),
    .header_status_s1({g_port[1].u_port.header_status_s1, g_port[0].u_port.header_status_s1}),
    .apb_decide      (u_regs.apb_decide),
    .access_sel      (u_regs.access_q.sel),
    .access_stream   (u_regs.access_q.stream),
    .access_word     (u_regs.access_q.stream_word),
    .write_port      (u_regs.u_stream.write_port),
    .ctrl_rdata      (u_regs.u_stream.ctrl_rdata),
    .stream_refused  (u_regs.u_stream.stream_regs_refused)
);
