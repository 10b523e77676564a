// Fixed-latency divide by a small count through a reciprocal table.
module mrc_div_count #(
    parameter int unsigned DIVIDEND_W = 30,
    parameter int unsigned DIVISOR_W  = 5
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  start_valid,
    input  logic [DIVIDEND_W-1:0] start_dividend,
    input  logic [ DIVISOR_W-1:0] start_divisor,
    output logic                  busy,
    output logic [DIVIDEND_W-1:0] quotient
);

  // floor(x / n) = (x * ceil(2^SHIFT / n)) >> SHIFT for every x below
  // 2^DIVIDEND_W and n below 2^DIVISOR_W, because the rounding error of the
  // reciprocal times x stays below 2^SHIFT.
  localparam int unsigned SHIFT = DIVIDEND_W + DIVISOR_W;
  localparam int unsigned RECIP_W = SHIFT + 1;  // 2^SHIFT for a count of 1
  localparam int unsigned COUNTS = 2 ** DIVISOR_W;
  localparam int unsigned X_LOW_W = DIVIDEND_W / 2;
  localparam int unsigned X_HIGH_W = DIVIDEND_W - X_LOW_W;
  localparam int unsigned R_LOW_W = RECIP_W / 2;
  localparam int unsigned R_HIGH_W = RECIP_W - R_LOW_W;
  localparam int unsigned PRODUCT_W = DIVIDEND_W + RECIP_W;

  typedef logic [COUNTS-1:0][RECIP_W-1:0] recip_table_t;

  // RECIPROCAL TABLE
  // A count of 0 has no reciprocal. Its quotient is all ones, as the
  // restoring divider gives.
  function automatic recip_table_t recip_table();
    recip_table_t table_value;
    logic [RECIP_W:0] unit;
    unit = (RECIP_W + 1)'(1) << SHIFT;
    table_value[0] = '0;
    for (int unsigned n = 1; n < COUNTS; n++) begin
      table_value[n] = RECIP_W'((unit + (RECIP_W + 1)'(n - 1)) / (RECIP_W + 1)'(n));
    end
    return table_value;
  endfunction

  localparam recip_table_t RECIP = recip_table();

  logic [2:1] stage_valid_q;

  // Operands
  logic [DIVIDEND_W-1:0] dividend_q;
  logic [RECIP_W-1:0] recip_q;
  logic zero_q;

  // Partial products
  logic [X_HIGH_W+R_HIGH_W-1:0] product_hh_q;
  logic [X_HIGH_W+R_LOW_W-1:0] product_hl_q;
  logic [X_LOW_W+R_HIGH_W-1:0] product_lh_q;
  logic [X_LOW_W+R_LOW_W-1:0] product_ll_q;
  logic zero_product_q;

  // verilator lint_off UNUSEDSIGNAL
  // Only the bits above SHIFT are the quotient.
  logic [PRODUCT_W-1:0] product;
  // verilator lint_on UNUSEDSIGNAL
  logic [DIVIDEND_W-1:0] quotient_q;

  // STAGE CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[1], start_valid};
    end
  end

  // OPERANDS
  always_ff @(posedge clk) begin
    if (start_valid) begin
      dividend_q <= start_dividend;
      recip_q    <= RECIP[start_divisor];
      zero_q     <= (start_divisor == '0);
    end
  end

  // PARTIAL PRODUCTS
  always_ff @(posedge clk) begin
    if (stage_valid_q[1]) begin
      product_hh_q   <= dividend_q[DIVIDEND_W-1:X_LOW_W] * recip_q[RECIP_W-1:R_LOW_W];
      product_hl_q   <= dividend_q[DIVIDEND_W-1:X_LOW_W] * recip_q[R_LOW_W-1:0];
      product_lh_q   <= dividend_q[X_LOW_W-1:0] * recip_q[RECIP_W-1:R_LOW_W];
      product_ll_q   <= dividend_q[X_LOW_W-1:0] * recip_q[R_LOW_W-1:0];
      zero_product_q <= zero_q;
    end
  end

  // SUM AND SHIFT
  assign product = (PRODUCT_W'(product_hh_q) << (X_LOW_W + R_LOW_W)) +
                   (PRODUCT_W'(product_hl_q) << X_LOW_W) +
                   (PRODUCT_W'(product_lh_q) << R_LOW_W) +
                   PRODUCT_W'(product_ll_q);

  always_ff @(posedge clk) begin
    if (stage_valid_q[2]) begin
      quotient_q <= zero_product_q ? '1 : product[SHIFT+:DIVIDEND_W];
    end
  end

  assign busy     = (stage_valid_q != '0);
  assign quotient = quotient_q;

endmodule
