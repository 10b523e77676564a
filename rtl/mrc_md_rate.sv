// Rate estimate, coded-block flag and zero count of a 4x4 level block.
module mrc_md_rate
  import mrc_md_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                in_valid,
    input  logic           [      MD_COEFFS-1:0][MD_COEF_W-1:0] in_level,
    input  logic                                                in_skip,
    input  logic                                                in_chroma,
    input  logic                                                in_bank,
    input  mrc_md_tables_t                                      regs_lane_tables,
    output logic                                                out_valid,
    output logic           [MD_BLOCK_RATE_W-1:0]                out_rate,
    output logic                                                out_cbf,
    output logic           [    MD_ZEROS4_W-1:0]                out_zeros
);

  localparam int unsigned POSITION_W = 4;
  localparam int unsigned ESCAPE_BASE = 15;
  localparam int unsigned EXCESS_W = MD_COEF_W + 1;  // |level| - ESCAPE_BASE, signed
  localparam int unsigned ESCAPE_W = 4;  // floor(log2(|level| - 15)), at most 14
  localparam int unsigned ESCAPE_SHIFT = 5;  // 32 per escape step
  localparam int unsigned TERM_W = MD_TABLE_W + 2;  // Tsig + Tmag + escape
  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_SIZE = MD_COEFFS / GROUPS;
  localparam int unsigned GROUP_W = TERM_W + 2;
  localparam int unsigned HEADER_W = MD_TABLE_W + 1;  // Tcbf1 + Tlast, or Tcbf0

  // Position of the highest set bit of a nonzero value, as a tree of halving steps. Bit 0 of a
  // value never decides the result, so only bits 15 to 1 are passed.
  function automatic logic [3:0] floor_log2(input logic [15:1] value);
    logic [3:0] result;
    logic [7:1] byte_part;
    logic [3:1] nibble_part;
    result[3]   = |value[15:8];
    byte_part   = result[3] ? value[15:9] : value[7:1];
    result[2]   = |byte_part[7:4];
    nibble_part = result[2] ? byte_part[7:5] : byte_part[3:1];
    result[1]   = |nibble_part[3:2];
    result[0]   = result[1] ? nibble_part[3] : nibble_part[1];
    return result;
  endfunction

  logic valid_s1;
  logic valid_s2;
  logic valid_s3;

  // VALIDS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  // STAGE 1: ZIGZAG SCAN AND LEVEL CLASSES
  // A skip block is scanned as all zero, so it leaves with no coded flag and 16 zeros, and only
  // its rate needs forcing in stage 3.
  logic [MD_COEF_W-1:0] scan_s0[MD_COEFFS];
  logic [MD_COEFFS-1:0] nonzero_s0;
  logic [MD_COEFFS-1:0] coded_zero_s0;  // zero levels below the last position
  logic signed [EXCESS_W-1:0] excess_s0[MD_COEFFS];
  logic [POSITION_W-1:0] magnitude_index_s0[MD_COEFFS];
  logic [ESCAPE_W-1:0] escape_s0[MD_COEFFS];

  always_comb begin
    for (int position = 0; position < MD_COEFFS; position++) begin
      scan_s0[position] = in_level[MD_ZIGZAG[position]];
      nonzero_s0[position] = !in_skip && (scan_s0[position] != '0);
    end
  end

  // The one's complement of a negative level is its magnitude less one, so both signs reach
  // |level| - 15 and |level| - 1 with one adder each.
  always_comb begin
    for (int position = 0; position < MD_COEFFS; position++) begin
      coded_zero_s0[position] = !nonzero_s0[position] && (nonzero_s0 >> (position + 1)) != '0;

      if (scan_s0[position][MD_COEF_W-1]) begin
        excess_s0[position] = $signed({1'b0, ~scan_s0[position]}) - EXCESS_W'(ESCAPE_BASE - 1);
        magnitude_index_s0[position] = ~scan_s0[position][POSITION_W-1:0];
      end else begin
        excess_s0[position] = $signed({1'b0, scan_s0[position]}) - EXCESS_W'(ESCAPE_BASE);
        magnitude_index_s0[position] = scan_s0[position][POSITION_W-1:0] - 1'b1;
      end

      if (excess_s0[position] > 0) begin
        magnitude_index_s0[position] = '1;
        escape_s0[position] = floor_log2(excess_s0[position][15:1]);
      end else begin
        escape_s0[position] = '0;
      end
    end
  end

  logic [MD_COEFFS-1:0] nonzero_s1;
  logic [MD_COEFFS-1:0] coded_zero_s1;
  logic [POSITION_W-1:0] magnitude_index_s1[MD_COEFFS];
  logic [ESCAPE_W-1:0] escape_s1[MD_COEFFS];
  logic [POSITION_W-1:0] last_s1;
  logic skip_s1;
  logic chroma_s1;
  logic bank_s1;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      nonzero_s1         <= nonzero_s0;
      coded_zero_s1      <= coded_zero_s0;
      magnitude_index_s1 <= magnitude_index_s0;
      escape_s1          <= escape_s0;
      last_s1            <= floor_log2(nonzero_s0[15:1]);
      skip_s1            <= in_skip;
      chroma_s1          <= in_chroma;
      bank_s1            <= in_bank;
    end
  end

  // STAGE 2: TABLE LOOKUPS AND GROUP SUMS
  mrc_md_rate_set_t table_s1;
  logic [TERM_W-1:0] term_s1[MD_COEFFS];
  logic [GROUP_W-1:0] group_s1[GROUPS];
  logic [HEADER_W-1:0] header_s1;
  logic [MD_ZEROS4_W-1:0] zeros_s1;

  assign table_s1 = regs_lane_tables[bank_s1][chroma_s1];

  always_comb begin
    for (int position = 0; position < MD_COEFFS; position++) begin
      if (nonzero_s1[position]) begin
        term_s1[position] = TERM_W'(table_s1.sig[position]) +
            TERM_W'(table_s1.mag[magnitude_index_s1[position]]) +
            (TERM_W'(escape_s1[position]) << ESCAPE_SHIFT);
      end else if (coded_zero_s1[position]) begin
        term_s1[position] = TERM_W'(table_s1.zero[position]);
      end else begin
        term_s1[position] = '0;
      end
    end

    for (int group = 0; group < GROUPS; group++) begin
      group_s1[group] = '0;
      for (int member = 0; member < GROUP_SIZE; member++) begin
        group_s1[group] += GROUP_W'(term_s1[GROUP_SIZE*group+member]);
      end
    end

    if (nonzero_s1 != '0) begin
      header_s1 = HEADER_W'(table_s1.cbf1) + HEADER_W'(table_s1.last[last_s1]);
    end else begin
      header_s1 = HEADER_W'(table_s1.cbf0);
    end

    zeros_s1 = '0;
    for (int position = 0; position < MD_COEFFS; position++) begin
      zeros_s1 += MD_ZEROS4_W'(!nonzero_s1[position]);
    end
  end

  logic [GROUP_W-1:0] group_s2[GROUPS];
  logic [HEADER_W-1:0] header_s2;
  logic [MD_ZEROS4_W-1:0] zeros_s2;
  logic cbf_s2;
  logic skip_s2;

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      group_s2  <= group_s1;
      header_s2 <= header_s1;
      zeros_s2  <= zeros_s1;
      cbf_s2    <= nonzero_s1 != '0;
      skip_s2   <= skip_s1;
    end
  end

  // STAGE 3: BLOCK RATE
  logic [MD_BLOCK_RATE_W-1:0] rate_s2;
  logic [MD_BLOCK_RATE_W-1:0] rate_s3;
  logic [MD_ZEROS4_W-1:0] zeros_s3;
  logic cbf_s3;

  always_comb begin
    rate_s2 = MD_BLOCK_RATE_W'(header_s2);
    for (int group = 0; group < GROUPS; group++) begin
      rate_s2 += MD_BLOCK_RATE_W'(group_s2[group]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      rate_s3  <= skip_s2 ? '0 : rate_s2;
      zeros_s3 <= zeros_s2;
      cbf_s3   <= cbf_s2;
    end
  end

  assign out_valid = valid_s3;
  assign out_rate  = rate_s3;
  assign out_cbf   = cbf_s3;
  assign out_zeros = zeros_s3;

endmodule
