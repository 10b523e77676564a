// Quotient, latency and hold checks bound into the divide by a small count.
module mrc_div_count_checker #(
    parameter int unsigned DIVIDEND_W = 30,
    parameter int unsigned DIVISOR_W  = 5
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  start_valid,
    input logic [DIVIDEND_W-1:0] start_dividend,
    input logic [ DIVISOR_W-1:0] start_divisor,
    input logic                  busy,
    input logic [DIVIDEND_W-1:0] quotient
);

  localparam int unsigned LATENCY = 3;

  logic armed;

  mrc_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  // START DELAY LINE
  // Each start's expected quotient is formed from integer arithmetic here and
  // carried to the cycle its result is due.
  logic [LATENCY:1] started_q;
  logic [DIVIDEND_W-1:0] expected_q[LATENCY+1];
  logic [DIVIDEND_W-1:0] expected;
  logic [DIVIDEND_W-1:0] quotient_last_q;
  logic result_q;  // a result has landed since reset

  assign expected = (start_divisor == '0) ? '1 :
                    DIVIDEND_W'(longint'(start_dividend) / longint'(start_divisor));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= '0;
      result_q  <= 1'b0;
    end else begin
      started_q <= {started_q[LATENCY-1:1], start_valid};
      if (started_q[LATENCY]) begin
        result_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    expected_q[1] <= expected;
    for (int unsigned stage = 2; stage <= LATENCY; stage++) begin
      expected_q[stage] <= expected_q[stage-1];
    end
    quotient_last_q <= quotient;
  end

  // RESULT
  a_quotient :
  assert property (@(posedge clk) disable iff (!armed)
      started_q[LATENCY] |-> quotient == expected_q[LATENCY])
  else
    $error(
        "mrc_div_count_checker: quotient %0d, expected %0d", quotient, expected_q[LATENCY]
    );

  a_busy :
  assert property (@(posedge clk) disable iff (!armed)
      busy == (started_q[LATENCY-1:1] != '0))
  else $error("mrc_div_count_checker: busy %0b with starts %b in flight", busy, started_q);

  // A quotient stays until the next result lands.
  a_quotient_held :
  assert property (@(posedge clk) disable iff (!armed)
      result_q && !started_q[LATENCY] |-> quotient == quotient_last_q)
  else $error("mrc_div_count_checker: quotient changed with no result due");

endmodule

bind mrc_div_count mrc_div_count_checker #(
    .DIVIDEND_W(DIVIDEND_W),
    .DIVISOR_W (DIVISOR_W)
) u_mrc_div_count_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .start_valid   (start_valid),
    .start_dividend(start_dividend),
    .start_divisor (start_divisor),
    .busy          (busy),
    .quotient      (quotient)
);
