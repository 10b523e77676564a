// Inverse 4x4 core transform and squared error against the residual.
module mrc_md_inv
  import mrc_md_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          in_valid,
    input  logic           [MD_COEFFS-1:0][MD_COEF_W-1:0] in_dequant,
    input  mrc_md_block4_t                                in_residual,
    output logic                                          out_valid,
    output logic           [ MD_SSE_W-1:0]                out_sse
);

  localparam int unsigned GAIN_W = 8;  // every column of the core matrix sums to 247 in magnitude
  localparam int unsigned COL_SUM_W = MD_COEF_W + GAIN_W;
  localparam int unsigned COL_SHIFT = 7;
  localparam int unsigned COL_SHIFTED_W = COL_SUM_W - COL_SHIFT;
  localparam int unsigned ROW_SUM_W = MD_COEF_W + GAIN_W;
  localparam int unsigned ROW_SHIFT = 12;
  localparam int unsigned RECON_W = 12;  // reconstruction, -1976 to 1976
  localparam int unsigned DIFF_W = RECON_W + 1;
  localparam int unsigned SQUARE_W = 2 * DIFF_W - 3;  // at most 2232^2
  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_SIZE = MD_COEFFS / GROUPS;
  localparam int unsigned GROUP_W = SQUARE_W + 2;
  localparam int unsigned TOTAL_W = GROUP_W + 2;

  localparam int CORE[4][4] = '{
      '{64, 64, 64, 64},
      '{83, 36, -36, -83},
      '{64, -64, -64, 64},
      '{36, -83, 83, -36}
  };

  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  logic valid_s5;

  // VALIDS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
    end
  end

  // STAGE 1: COLUMNS
  logic signed [COL_SUM_W-1:0] col_sum[4][4];  // [row][l]
  logic signed [COL_SHIFTED_W-1:0] col_shifted[4][4];
  logic signed [MD_COEF_W-1:0] col_s1[4][4];
  mrc_md_block4_t residual_s1;

  always_comb begin
    for (int row = 0; row < 4; row++) begin
      for (int l = 0; l < 4; l++) begin
        col_sum[row][l] = COL_SUM_W'(64);
        for (int k = 0; k < 4; k++) begin
          col_sum[row][l] += COL_SUM_W'(CORE[k][row]) * COL_SUM_W'($signed(in_dequant[4*k+l]));
        end
        col_shifted[row][l] = COL_SHIFTED_W'(col_sum[row][l] >>> COL_SHIFT);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int row = 0; row < 4; row++) begin
        for (int l = 0; l < 4; l++) begin
          if (col_shifted[row][l] > COL_SHIFTED_W'(32767)) begin
            col_s1[row][l] <= 16'sh7fff;
          end else if (col_shifted[row][l] < -COL_SHIFTED_W'(32768)) begin
            col_s1[row][l] <= 16'sh8000;
          end else begin
            col_s1[row][l] <= MD_COEF_W'(col_shifted[row][l]);
          end
        end
      end
      residual_s1 <= in_residual;
    end
  end

  // STAGE 2: ROWS
  // With the first stage clipped to 16 bits the row sums stay within 247 * 2^15, so the
  // reconstruction lies in -1976 to 1976, the clip to 16 bits never acts and 12 bits hold it.
  logic signed [ROW_SUM_W-1:0] row_sum[4][4];  // [row][c]
  logic signed [RECON_W-1:0] recon_s2[4][4];
  mrc_md_block4_t residual_s2;

  always_comb begin
    for (int row = 0; row < 4; row++) begin
      for (int col = 0; col < 4; col++) begin
        row_sum[row][col] = ROW_SUM_W'(2048);
        for (int l = 0; l < 4; l++) begin
          row_sum[row][col] += ROW_SUM_W'(CORE[l][col]) * ROW_SUM_W'(col_s1[row][l]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      for (int row = 0; row < 4; row++) begin
        for (int col = 0; col < 4; col++) begin
          recon_s2[row][col] <= RECON_W'(row_sum[row][col] >>> ROW_SHIFT);
        end
      end
      residual_s2 <= residual_s1;
    end
  end

  // STAGE 3: SQUARED ERRORS
  logic signed [DIFF_W-1:0] diff_s2[MD_COEFFS];
  logic [SQUARE_W-1:0] square_s3[MD_COEFFS];

  always_comb begin
    for (int row = 0; row < 4; row++) begin
      for (int col = 0; col < 4; col++) begin
        diff_s2[4*row+col] = DIFF_W'(residual_s2[4*row+col]) - DIFF_W'(recon_s2[row][col]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      for (int index = 0; index < MD_COEFFS; index++) begin
        square_s3[index] <= SQUARE_W'(diff_s2[index] * diff_s2[index]);
      end
    end
  end

  // STAGES 4 AND 5: SUM
  logic [GROUP_W-1:0] group_s3 [GROUPS];
  logic [GROUP_W-1:0] group_s4 [GROUPS];
  logic [TOTAL_W-1:0] total_s4;
  logic [TOTAL_W-1:0] total_s5;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_s3[group] = '0;
      for (int member = 0; member < GROUP_SIZE; member++) begin
        group_s3[group] += GROUP_W'(square_s3[GROUP_SIZE*group+member]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      group_s4 <= group_s3;
    end
  end

  always_comb begin
    total_s4 = '0;
    for (int group = 0; group < GROUPS; group++) begin
      total_s4 += TOTAL_W'(group_s4[group]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      total_s5 <= total_s4;
    end
  end

  assign out_valid = valid_s5;
  assign out_sse   = MD_SSE_W'(total_s5);

endmodule
