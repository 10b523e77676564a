module mrc_ledger_m13_agree
  import mrc_pkg::*;
#(
    parameter int unsigned NUM_PORTS   = DEF_NUM_PORTS,
    parameter int unsigned NUM_STREAMS = DEF_NUM_STREAMS
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS-1:0] sample_valid_q2,
    input logic [NUM_PORTS-1:0][STREAM_W-1:0] sample_stream_q2
);

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // AGREEMENT WHERE THE SAMPLE LOADS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    always_comb begin
      if (started_q && sample_valid_q2[port]) begin
        assert ((32'(sample_stream_q2[port]) < NUM_STREAMS) ==
                (32'(sample_stream_q2[port]) <= NUM_STREAMS));
      end
    end
  end

endmodule

bind mrc_ledger mrc_ledger_m13_agree #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_STREAMS(NUM_STREAMS)
) u_m13_agree (
    .clk             (clk),
    .rst_n           (rst_n),
    .sample_valid_q2 (sample_valid_q2),
    .sample_stream_q2(sample_stream_q2)
);
