// Protocol, stream, bank and interrupt checks bound into mrc_md_regs.
module mrc_md_regs_checker
  import mrc_md_pkg::*;
#(
    parameter int unsigned NUM_PORTS   = MD_DEF_NUM_PORTS,
    parameter int unsigned NUM_STREAMS = MD_DEF_NUM_STREAMS
) (
    input logic clk,
    input logic rst_n,

    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [15:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [ 3:0] apb_pstrb,
    input logic [31:0] apb_prdata,
    input logic        apb_pready,
    input logic        apb_pslverr,

    input mrc_md_lookup_req_t [NUM_PORTS-1:0]                   port_regs_lookup,
    input mrc_md_lookup_rsp_t [NUM_PORTS-1:0]                   regs_port_lookup,
    input logic               [NUM_PORTS-1:0][MD_NUM_BANKS-1:0] port_regs_claim,
    input logic               [NUM_PORTS-1:0]                   port_regs_error_valid,
    input logic               [NUM_PORTS-1:0][ MD_STREAM_W-1:0] port_regs_error_stream,
    input logic                                                 md_host_irq,

    input logic           [NUM_STREAMS-1:0]                stream_enable,
    input logic           [NUM_STREAMS-1:0][MD_PORT_W-1:0] stream_port,
    input logic           [NUM_STREAMS-1:0]                stream_pending,
    input mrc_md_cfg_t    [NUM_STREAMS-1:0]                stream_shadow,
    input mrc_md_cfg_t    [NUM_STREAMS-1:0]                stream_active,
    input mrc_md_tables_t                                  tables,
    input logic           [NUM_STREAMS-1:0]                err_status,
    input logic           [NUM_STREAMS-1:0]                err_enable
);

  localparam logic [3:0] REGION_STREAM = 4'h1;
  localparam int unsigned CTRL_ENABLE_BIT = 0;
  localparam int unsigned CTRL_COMMIT_BIT = 8;

  logic armed;

  mrc_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  // REFERENCE HISTORY
  logic irq_expected_q;
  logic [NUM_STREAMS-1:0][MD_PORT_W-1:0] port_prev_q;
  mrc_md_cfg_t [NUM_STREAMS-1:0] shadow_prev_q;
  mrc_md_cfg_t [NUM_STREAMS-1:0] active_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_expected_q <= 1'b0;
    end else begin
      irq_expected_q <= |(err_status & err_enable);
    end
  end

  always_ff @(posedge clk) begin
    port_prev_q   <= stream_port;
    shadow_prev_q <= stream_shadow;
    active_prev_q <= stream_active;
  end

  // APB COMPLETION
  a_pready_second_access :
  assert property (@(posedge clk) disable iff (!armed)
                   apb_psel && !apb_penable |=> !apb_pready ##1 apb_pready)
  else $error("mrc_md_regs_checker: PREADY not high exactly in the second access cycle");

  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!armed) apb_pready |-> apb_psel && apb_penable)
  else $error("mrc_md_regs_checker: PREADY outside an access phase");

  a_pready_single :
  assert property (@(posedge clk) disable iff (!armed) apb_pready |=> !apb_pready)
  else $error("mrc_md_regs_checker: PREADY high in two cycles in a row");

  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!armed) apb_pslverr |-> apb_pready)
  else $error("mrc_md_regs_checker: PSLVERR without PREADY");

  // Every listed register can be read, so a refused read is an unlisted one.
  a_refused_read_zero :
  assert property (@(posedge clk) disable iff (!armed)
                   apb_pslverr && !apb_pwrite |-> apb_prdata == '0)
  else $error("mrc_md_regs_checker: refused read at 0x%04h returned data", apb_paddr);

  // The first edge after power-up still samples power-up values, because a
  // reset that starts low gives the asynchronous clears no edge to act on.
  logic edge_seen = 1'b0;

  always_ff @(posedge clk) begin
    edge_seen <= 1'b1;
  end

  a_quiet_in_reset :
  assert property (@(posedge clk) edge_seen && !rst_n |->
                   !apb_pready && !apb_pslverr && (apb_prdata == '0) && !md_host_irq)
  else $error("mrc_md_regs_checker: output active in reset");

  // APB MASTER
  // These constrain the testbench, and a formal harness takes them as assumptions.
  logic [$bits(apb_paddr)+$bits(apb_pwdata)+$bits(apb_pstrb):0] apb_request;
  logic [$bits(apb_paddr)+$bits(apb_pwdata)+$bits(apb_pstrb):0] apb_request_q;

  assign apb_request = {apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb};

  always_ff @(posedge clk) begin
    apb_request_q <= apb_request;
  end

  m_setup_then_access :
  assume property (@(posedge clk) disable iff (!armed)
                   apb_psel && !apb_penable |=>
                   apb_psel && apb_penable && (apb_request == apb_request_q))
  else $error("mrc_md_regs_checker: setup phase not followed by a stable access phase");

  m_access_held :
  assume property (@(posedge clk) disable iff (!armed)
                   apb_psel && apb_penable && !apb_pready |=>
                   apb_psel && apb_penable && (apb_request == apb_request_q))
  else $error("mrc_md_regs_checker: APB access changed before PREADY");

  // LOOKUPS
  logic [NUM_PORTS-1:0] lookup_pass;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_lookup
    assign lookup_pass[p] = port_regs_lookup[p].valid && port_regs_lookup[p].header_ok &&
        regs_port_lookup[p].enabled && regs_port_lookup[p].bound;

    a_absent_stream_disabled :
    assert property (@(posedge clk) disable iff (!armed)
                     32'(port_regs_lookup[p].stream) >= NUM_STREAMS |->
                     !regs_port_lookup[p].enabled && !regs_port_lookup[p].bound)
    else
      $error(
          "mrc_md_regs_checker: port %0d sees stream %0d, which is not in this build",
          p,
          port_regs_lookup[p].stream
      );
  end

  // STREAMS
  // Every term of a property below is declared at module level, because the
  // coverage simulator mixes up generate-local terms of |=> across instances.
  logic apb_write_done;
  logic [NUM_STREAMS-1:0][NUM_PORTS-1:0] stream_pass;
  logic [NUM_STREAMS-1:0] stream_error;
  logic [NUM_STREAMS-1:0] commit_event;

  assign apb_write_done = apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    logic [NUM_PORTS-1:0] error_from;
    logic ctrl_write_done;

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      assign stream_pass[s][p] = lookup_pass[p] && (port_regs_lookup[p].stream == MD_STREAM_W'(s));
      assign error_from[p] = port_regs_error_valid[p] &&
          (port_regs_error_stream[p] == MD_STREAM_W'(s));
    end

    assign stream_error[s] = |error_from;
    assign ctrl_write_done = apb_write_done && (apb_paddr[15:12] == REGION_STREAM) &&
        (apb_paddr[11:6] == MD_STREAM_W'(s)) && (apb_paddr[5:2] == '0);

    // A copy to the active configuration needs a pending request taken by a
    // block or by a disable, or a commit written to a disabled stream.
    assign commit_event[s] = (stream_pending[s] && |stream_pass[s]) ||
        (ctrl_write_done && !apb_pwdata[CTRL_ENABLE_BIT] &&
         (stream_pending[s] || apb_pwdata[CTRL_COMMIT_BIT]));

    a_one_port_per_stream :
    assert property (@(posedge clk) disable iff (!armed) $onehot0(stream_pass[s]))
    else $error("mrc_md_regs_checker: two ports update stream %0d in one cycle", s);

    a_port_fixed_while_enabled :
    assert property (@(posedge clk) disable iff (!armed)
                     stream_enable[s] |=> stream_port[s] == port_prev_q[s])
    else $error("mrc_md_regs_checker: port of enabled stream %0d changed", s);

    a_pending_only_enabled :
    assert property (@(posedge clk) disable iff (!armed) stream_pending[s] |-> stream_enable[s])
    else $error("mrc_md_regs_checker: commit pending on disabled stream %0d", s);

    a_active_on_commit :
    assert property (@(posedge clk) disable iff (!armed)
                     !commit_event[s] |=> stream_active[s] == active_prev_q[s])
    else
      $error("mrc_md_regs_checker: active configuration of stream %0d changed without a commit", s);

    a_active_from_shadow :
    assert property (@(posedge clk) disable iff (!armed)
                     stream_active[s] != active_prev_q[s] |-> stream_active[s] == shadow_prev_q[s])
    else $error("mrc_md_regs_checker: stream %0d activated something other than its shadow", s);

    a_error_sets_bit :
    assert property (@(posedge clk) disable iff (!armed) stream_error[s] |=> err_status[s])
    else $error("mrc_md_regs_checker: error of stream %0d not recorded", s);
  end

  // BANKS
  logic [MD_NUM_BANKS-1:0] bank_in_use;

  always_comb begin
    bank_in_use = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (stream_enable[s]) begin
        bank_in_use[stream_active[s].bank] = 1'b1;
      end
      if (stream_pending[s]) begin
        bank_in_use[stream_shadow[s].bank] = 1'b1;
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      bank_in_use |= port_regs_claim[p];
    end
  end

  for (genvar b = 0; b < MD_NUM_BANKS; b++) begin : g_bank
    // A write is refused on the state of its first access cycle.
    a_table_refused_in_use :
    assert property (@(posedge clk) disable iff (!armed) bank_in_use[b] |=> ##1 $stable(tables[b]))
    else $error("mrc_md_regs_checker: table of bank %0d written while in use", b);

    // This one relies on the ports, which raise a claim only on a bank that
    // their block's configuration already kept in use.
    a_table_stable_in_use :
    assert property (@(posedge clk) disable iff (!armed) bank_in_use[b] |=> $stable(tables[b]))
    else $error("mrc_md_regs_checker: table of bank %0d changed while in use", b);
  end

  // ERRORS AND INTERRUPT
  a_irq_registered :
  assert property (@(posedge clk) disable iff (!armed) md_host_irq == irq_expected_q)
  else $error("mrc_md_regs_checker: interrupt is not the registered OR of status and enable");

endmodule

bind mrc_md_regs mrc_md_regs_checker #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_STREAMS(NUM_STREAMS)
) u_mrc_md_regs_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .apb_psel              (apb_psel),
    .apb_penable           (apb_penable),
    .apb_pwrite            (apb_pwrite),
    .apb_paddr             (apb_paddr),
    .apb_pwdata            (apb_pwdata),
    .apb_pstrb             (apb_pstrb),
    .apb_prdata            (apb_prdata),
    .apb_pready            (apb_pready),
    .apb_pslverr           (apb_pslverr),
    .port_regs_lookup      (port_regs_lookup),
    .regs_port_lookup      (regs_port_lookup),
    .port_regs_claim       (port_regs_claim),
    .port_regs_error_valid (port_regs_error_valid),
    .port_regs_error_stream(port_regs_error_stream),
    .md_host_irq           (md_host_irq),
    .stream_enable         (u_stream.enable_q),
    .stream_port           (u_stream.port_q),
    .stream_pending        (u_stream.pending_q),
    .stream_shadow         (u_stream.shadow_q),
    .stream_active         (u_stream.active_q),
    .tables                (u_tables.tables_q),
    .err_status            (err_status_q),
    .err_enable            (err_enable_q)
);
