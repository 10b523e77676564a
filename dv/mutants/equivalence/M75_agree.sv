module mrc_md_top_m75_agree
  import mrc_md_pkg::*;
#(
    parameter int unsigned NUM_PORTS   = 2,
    parameter int unsigned NUM_STREAMS = 4
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [NUM_PORTS-1:0]                  close_s1,
    input logic [NUM_PORTS-1:0]                  close_failed_s1,
    input logic [NUM_PORTS-1:0][MD_STREAM_W-1:0] close_stream_s1,
    input logic [NUM_PORTS-1:0]                  port_regs_error_valid,
    input logic [NUM_PORTS-1:0][MD_STREAM_W-1:0] port_regs_error_stream,
    input logic [NUM_STREAMS-1:0]                err_set
);

  logic started_q = 1'b0;
  logic [NUM_PORTS-1:0] original_known;
  logic [NUM_PORTS-1:0] mutant_known;
  logic [NUM_PORTS-1:0] original_valid;
  logic [NUM_PORTS-1:0] mutant_valid;
  logic [NUM_STREAMS-1:0] original_set;
  logic [NUM_STREAMS-1:0] mutant_set;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ROW TEXT
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign original_known[p] = (close_stream_s1[p] < MD_STREAM_W'(NUM_STREAMS));
    assign mutant_known[p] = (close_stream_s1[p] <= MD_STREAM_W'(NUM_STREAMS));
    assign original_valid[p] = close_s1[p] && original_known[p] && close_failed_s1[p];
    assign mutant_valid[p] = close_s1[p] && mutant_known[p] && close_failed_s1[p];
  end

  // ERROR BITS SET FROM EITHER VALID
  always_comb begin
    original_set = '0;
    mutant_set = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (original_valid[p] && (port_regs_error_stream[p] == MD_STREAM_W'(s))) begin
          original_set[s] = 1'b1;
        end
        if (mutant_valid[p] && (port_regs_error_stream[p] == MD_STREAM_W'(s))) begin
          mutant_set[s] = 1'b1;
        end
      end
    end
  end

  // AGREEMENT WHERE THE VALID IS USED
  // The error valid is read only where the register file sets its error bits.
  always_comb begin
    if (started_q) begin
      assert (original_valid == port_regs_error_valid);
      assert (original_set == err_set);
      assert (mutant_set == original_set);
    end
  end

endmodule

bind mrc_md_top mrc_md_top_m75_agree #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_STREAMS(NUM_STREAMS)
) u_m75_agree (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .close_s1              ({g_port[1].u_port.close_s1, g_port[0].u_port.close_s1}),
    .close_failed_s1       ({g_port[1].u_port.close_failed_s1, g_port[0].u_port.close_failed_s1}),
    .close_stream_s1       ({g_port[1].u_port.close_entry_s1.stream,
                             g_port[0].u_port.close_entry_s1.stream}),
    .port_regs_error_valid (port_regs_error_valid),
    .port_regs_error_stream(port_regs_error_stream),
    .err_set               (u_regs.err_set)
);
