// Handshake, reset and APB checks on the ports of mrc_top.
module mrc_top_checker
  import mrc_pkg::*;
#(
    parameter int unsigned NUM_PORTS   = DEF_NUM_PORTS,
    parameter int unsigned NUM_STREAMS = DEF_NUM_STREAMS
) (
    input logic clk,
    input logic rst_n,

    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [15:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [ 3:0] apb_pstrb,
    input logic [ 2:0] apb_pprot,
    input logic [31:0] apb_prdata,
    input logic        apb_pready,
    input logic        apb_pslverr,

    input logic     [NUM_PORTS-1:0] pipe_mrc_req_valid,
    input logic     [NUM_PORTS-1:0] mrc_pipe_req_ready,
    input mrc_req_t [NUM_PORTS-1:0] pipe_mrc_req,
    input logic     [NUM_PORTS-1:0] mrc_pipe_rsp_valid,
    input logic     [NUM_PORTS-1:0] pipe_mrc_rsp_ready,
    input mrc_rsp_t [NUM_PORTS-1:0] mrc_pipe_rsp,

    input logic    [NUM_PORTS-1:0] ec_mrc_fb_valid,
    input logic    [NUM_PORTS-1:0] mrc_ec_fb_ready,
    input mrc_fb_t [NUM_PORTS-1:0] ec_mrc_fb,

    input logic                   pipe_mrc_fe_valid,
    input logic                   mrc_pipe_fe_ready,
    input logic [NUM_STREAMS-1:0] pipe_mrc_fe_mask,

    input logic mrc_host_irq
);

  int unsigned failures;  // read by the testbench summary

  // RESET AS THE BLOCK SEES IT
  // Two flops, as the specification's synchronizer, so in_reset covers the two edges after
  // rst_n rises.
  logic [1:0] sync_q;
  logic in_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign in_reset = !sync_q[1];

  // Skip the first clock edge. Under a random start state, a flop whose asynchronous reset
  // input already starts low sees no edge on it and only clears at that first clock edge.
  bit edge_seen = 1'b0;

  always @(posedge clk) edge_seen <= 1'b1;

  // OUTPUTS IN RESET
  a_reset_outputs_low :
  assert property (@(posedge clk) edge_seen && in_reset |->
      (mrc_pipe_req_ready == '0) && (mrc_pipe_rsp_valid == '0) && (mrc_ec_fb_ready == '0) &&
      !mrc_pipe_fe_ready && !apb_pready && !mrc_host_irq)
  else begin
    failures++;
    $error("ready, valid or irq high in reset");
  end

  // ALWAYS-READY PORTS
  a_fb_fe_ready :
  assert property (@(posedge clk) !in_reset |-> (mrc_ec_fb_ready == '1) && mrc_pipe_fe_ready)
  else begin
    failures++;
    $error("feedback or frame-end ready low outside reset");
  end

  // KNOWN OUTPUTS
  a_outputs_known :
  assert property (@(posedge clk) !in_reset |->
      !$isunknown({mrc_pipe_req_ready, mrc_pipe_rsp_valid, mrc_ec_fb_ready, mrc_pipe_fe_ready,
                   apb_pready, mrc_host_irq}))
  else begin
    failures++;
    $error("control output unknown outside reset");
  end

  // FRAME-END HANDSHAKE
  a_fe_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_reset && pipe_mrc_fe_valid && !mrc_pipe_fe_ready |=> pipe_mrc_fe_valid && $stable(pipe_mrc_fe_mask))
  else begin
    failures++;
    $error("frame-end valid or mask changed before ready");
  end

  // PER-PORT HANDSHAKES
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [31:0] accepted_q;
    logic [31:0] answered_q;

    always_ff @(posedge clk) begin
      if (in_reset) begin
        accepted_q <= '0;
        answered_q <= '0;
      end else begin
        accepted_q <= accepted_q + 32'(pipe_mrc_req_valid[p] && mrc_pipe_req_ready[p]);
        answered_q <= answered_q + 32'(mrc_pipe_rsp_valid[p] && pipe_mrc_rsp_ready[p]);
      end
    end

    a_req_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        !in_reset && pipe_mrc_req_valid[p] && !mrc_pipe_req_ready[p] |=>
        pipe_mrc_req_valid[p] && $stable(pipe_mrc_req[p]))
    else begin
      failures++;
      $error("request valid or payload changed before ready on port %0d", p);
    end

    a_rsp_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        !in_reset && mrc_pipe_rsp_valid[p] && !pipe_mrc_rsp_ready[p] |=>
        mrc_pipe_rsp_valid[p] && $stable(mrc_pipe_rsp[p]))
    else begin
      failures++;
      $error("response valid or payload changed before ready on port %0d", p);
    end

    a_fb_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        !in_reset && ec_mrc_fb_valid[p] && !mrc_ec_fb_ready[p] |=> ec_mrc_fb_valid[p] && $stable(ec_mrc_fb[p]))
    else begin
      failures++;
      $error("feedback valid or payload changed before ready on port %0d", p);
    end

    // A response needs a request accepted in an earlier cycle and not yet answered.
    a_rsp_after_req :
    assert property (@(posedge clk) disable iff (!rst_n)
        !in_reset && mrc_pipe_rsp_valid[p] |-> answered_q < accepted_q)
    else begin
      failures++;
      $error("response on port %0d with no request outstanding", p);
    end

    a_rsp_payload_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        !in_reset && mrc_pipe_rsp_valid[p] |-> !$isunknown(mrc_pipe_rsp[p]))
    else begin
      failures++;
      $error("response payload unknown on port %0d", p);
    end
  end

  // APB4
  a_apb_enable_in_select :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_reset && apb_penable |-> apb_psel)
  else begin
    failures++;
    $error("APB enable without select");
  end

  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_reset && apb_psel && !apb_penable |=> apb_psel && apb_penable)
  else begin
    failures++;
    $error("APB setup phase not followed by access phase");
  end

  a_apb_access_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_reset && apb_psel && apb_penable && !apb_pready |=>
      apb_psel && apb_penable && $stable({apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb, apb_pprot}))
  else begin
    failures++;
    $error("APB access changed during wait state");
  end

  a_apb_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_reset && apb_psel && apb_penable && apb_pready |=> !apb_penable)
  else begin
    failures++;
    $error("APB access phase not closed after completion");
  end

  // The shadow words sit in a RAM that reset does not clear, so a read before the first write
  // may return X. Only their PSLVERR must be known.
  logic apb_shadow_word;

  assign apb_shadow_word = apb_paddr[15:13] == 3'b001 && apb_paddr[6:0] <= 7'h23;

  a_apb_completion_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_reset && apb_psel && apb_penable && apb_pready |->
      !$isunknown(apb_pslverr) && (apb_pwrite || apb_shadow_word || !$isunknown(apb_prdata)))
  else begin
    failures++;
    $error("APB read data or slave error unknown at completion");
  end

endmodule

`ifdef MRC_GATES
bind mrc_top mrc_top_checker u_top_checker (.*);
`else
bind mrc_top mrc_top_checker #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_STREAMS(NUM_STREAMS)
) u_top_checker (
    .*
);
`endif
