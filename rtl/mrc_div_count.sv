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
  localparam int unsigned PRODUCT_W = DIVIDEND_W + RECIP_W;

  // The product is taken in six parts. Each is short enough for one cycle, and
  // a reciprocal bit still drives one AND per dividend bit.
  localparam int unsigned X_PARTS = 2;
  localparam int unsigned R_PARTS = 3;
  localparam int unsigned X_PART_W = (DIVIDEND_W + X_PARTS - 1) / X_PARTS;
  localparam int unsigned R_PART_W = (RECIP_W + R_PARTS - 1) / R_PARTS;
  localparam int unsigned PART_W = X_PART_W + R_PART_W;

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

  // Operands, padded to whole parts
  logic [X_PARTS*X_PART_W-1:0] dividend_q;
  logic [R_PARTS*R_PART_W-1:0] recip_q;
  logic zero_q;

  logic [X_PARTS-1:0][R_PARTS-1:0][PART_W-1:0] part_q;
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
      dividend_q <= (X_PARTS * X_PART_W)'(start_dividend);
      recip_q    <= (R_PARTS * R_PART_W)'(RECIP[start_divisor]);
      zero_q     <= (start_divisor == '0);
    end
  end

  // PARTIAL PRODUCTS
  always_ff @(posedge clk) begin
    if (stage_valid_q[1]) begin
      for (int x = 0; x < X_PARTS; x++) begin
        for (int r = 0; r < R_PARTS; r++) begin
          part_q[x][r] <= PART_W'(dividend_q[x*X_PART_W+:X_PART_W]) *
                          PART_W'(recip_q[r*R_PART_W+:R_PART_W]);
        end
      end
      zero_product_q <= zero_q;
    end
  end

  // SUM AND SHIFT
  always_comb begin
    product = '0;
    for (int x = 0; x < X_PARTS; x++) begin
      for (int r = 0; r < R_PARTS; r++) begin
        product = product + (PRODUCT_W'(part_q[x][r]) << (x * X_PART_W + r * R_PART_W));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[2]) begin
      quotient_q <= zero_product_q ? '1 : product[SHIFT+:DIVIDEND_W];
    end
  end

  assign busy     = (stage_valid_q != '0);
  assign quotient = quotient_q;

endmodule
