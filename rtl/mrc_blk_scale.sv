// Scales the remaining bits by a ratio mantissa and exponent, saturating to the allocation width.
module mrc_blk_scale
  import mrc_pkg::*;
#(
    localparam int unsigned SHIFT_W = 7
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               bits_valid,   // one cycle before in_valid
    input  logic [FBITS_W-1:0] in_bits,      // positive remaining bits, with bits_valid
    input  logic               in_valid,
    input  logic [RATIO_W-1:0] in_mantissa,
    input  logic [SHIFT_W-1:0] in_shift,
    output logic               out_valid,    // combinational, two cycles after in_valid
    output logic [ALLOC_W-1:0] out_scaled    // min((bits * mantissa) >> shift, 2^20 - 1)
);

  localparam int unsigned DIGITS = (RATIO_W - 1) / 2;  // radix-4 digits below the leading bit
  localparam int unsigned MULTIPLE_W = FBITS_W + 2;
  localparam int unsigned PRODUCT_W = FBITS_W + RATIO_W;

  typedef struct packed {
    logic [PRODUCT_W-1:0] sum;
    logic [PRODUCT_W-1:0] carry;
  } carry_save_t;

  logic [MULTIPLE_W-1:0] bits_x1_q;
  logic [MULTIPLE_W-1:0] bits_x3_q;
  logic [DIGITS:0][PRODUCT_W-1:0] rows;
  carry_save_t tree_low;
  carry_save_t tree_high;
  carry_save_t tree_mid;
  carry_save_t tree_last;
  carry_save_t partial;
  carry_save_t partial_q;
  logic [SHIFT_W-1:0] shift_a_q;
  logic [PRODUCT_W-1:0] product_q;
  logic [SHIFT_W-1:0] shift_b_q;
  logic [1:0] valid_q;
  logic [PRODUCT_W-1:0] shifted;

  if (DIGITS != 6) begin : g_param_check
    $error("mrc_blk_scale: the carry-save tree takes seven rows");
  end

  // One radix-4 digit picks 0, 1, 2 or 3 times the bits.
  function automatic logic [MULTIPLE_W-1:0] digit_multiple(
      input logic [1:0] digit, input logic [MULTIPLE_W-1:0] x1, input logic [MULTIPLE_W-1:0] x3);
    case (digit)
      2'd0: digit_multiple = '0;
      2'd1: digit_multiple = x1;
      2'd2: digit_multiple = x1 << 1;
      default: digit_multiple = x3;
    endcase
  endfunction

  // Three rows into a sum and a carry row.
  function automatic carry_save_t compress(
      input logic [PRODUCT_W-1:0] a, input logic [PRODUCT_W-1:0] b, input logic [PRODUCT_W-1:0] c);
    compress.sum   = a ^ b ^ c;
    compress.carry = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[0], in_valid};
    end
  end

  // MULTIPLES OF THE BITS
  // The bits are known a cycle ahead of the mantissa, so three times the bits is formed then and
  // the mantissa digits only select multiples.
  always_ff @(posedge clk) begin
    if (bits_valid) begin
      bits_x1_q <= MULTIPLE_W'(in_bits);
      bits_x3_q <= MULTIPLE_W'({in_bits, 1'b0}) + MULTIPLE_W'(in_bits);
    end
  end

  // PARTIAL PRODUCTS
  // The rows are only reduced to carry-save form here. The mantissa comes straight from the divider
  // register with a wide fan-out, so the carry chain is left to the next stage.
  always_comb begin
    for (int unsigned digit = 0; digit < DIGITS; digit++) begin
      rows[digit] = PRODUCT_W'(digit_multiple(in_mantissa[2*digit+:2], bits_x1_q, bits_x3_q)) <<
          (2 * digit);
    end
    rows[DIGITS] = in_mantissa[RATIO_W-1] ? PRODUCT_W'(bits_x1_q) << (2 * DIGITS) : '0;
  end

  assign tree_low  = compress(rows[0], rows[1], rows[2]);
  assign tree_high = compress(rows[3], rows[4], rows[5]);
  assign tree_mid  = compress(tree_low.sum, tree_low.carry, tree_high.sum);
  assign tree_last = compress(tree_mid.sum, tree_mid.carry, tree_high.carry);
  assign partial   = compress(tree_last.sum, tree_last.carry, rows[6]);

  always_ff @(posedge clk) begin
    if (in_valid) begin
      partial_q <= partial;
      shift_a_q <= in_shift;
    end
  end

  // PRODUCT
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      product_q <= partial_q.sum + partial_q.carry;
      shift_b_q <= shift_a_q;
    end
  end

  // SHIFT AND SATURATE
  assign shifted = product_q >> shift_b_q;
  assign out_scaled = (|shifted[PRODUCT_W-1:ALLOC_W]) ? '1 : shifted[ALLOC_W-1:0];
  assign out_valid = valid_q[1];

endmodule
