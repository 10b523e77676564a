// Scales the remaining bits by a ratio mantissa and exponent, saturating to the allocation width.
module mrc_blk_scale
  import mrc_pkg::*;
#(
    localparam int unsigned SHIFT_W = 7
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    input  logic [FBITS_W-1:0] in_bits,      // positive remaining bits
    input  logic [RATIO_W-1:0] in_mantissa,
    input  logic [SHIFT_W-1:0] in_shift,
    output logic               out_valid,    // combinational, two cycles after in_valid
    output logic [ALLOC_W-1:0] out_scaled    // min((bits * mantissa) >> shift, 2^20 - 1)
);

  localparam int unsigned HALF_W = FBITS_W / 2;
  localparam int unsigned PARTIAL_W = HALF_W + RATIO_W;
  localparam int unsigned PRODUCT_W = FBITS_W + RATIO_W;

  logic [PARTIAL_W-1:0] partial_low_q;
  logic [PARTIAL_W-1:0] partial_high_q;
  logic [SHIFT_W-1:0] shift_a_q;
  logic [PRODUCT_W-1:0] product_q;
  logic [SHIFT_W-1:0] shift_b_q;
  logic [1:0] valid_q;
  logic [PRODUCT_W-1:0] shifted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[0], in_valid};
    end
  end

  // PARTIAL PRODUCTS
  always_ff @(posedge clk) begin
    if (in_valid) begin
      partial_low_q  <= in_bits[HALF_W-1:0] * in_mantissa;
      partial_high_q <= in_bits[FBITS_W-1:HALF_W] * in_mantissa;
      shift_a_q      <= in_shift;
    end
  end

  // PRODUCT
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      product_q <= {partial_high_q, HALF_W'(0)} + PRODUCT_W'(partial_low_q);
      shift_b_q <= shift_a_q;
    end
  end

  // SHIFT AND SATURATE
  assign shifted = product_q >> shift_b_q;
  assign out_scaled = (|shifted[PRODUCT_W-1:ALLOC_W]) ? '1 : shifted[ALLOC_W-1:0];
  assign out_valid = valid_q[1];

endmodule
