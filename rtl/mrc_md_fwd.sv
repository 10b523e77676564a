// Forward 4x4 core transform of a residual block.
module mrc_md_fwd
  import mrc_md_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          in_valid,
    input  mrc_md_block4_t                                in_residual,
    output logic                                          out_valid,
    output logic           [MD_COEFFS-1:0][MD_COEF_W-1:0] out_coef
);

  localparam int unsigned GAIN_W = 8;  // no row of the core matrix sums past 256 in magnitude
  localparam int unsigned ROW_SUM_W = MD_SAMPLE_W + GAIN_W;
  localparam int unsigned ROW_W = ROW_SUM_W - 1;
  localparam int unsigned COL_SUM_W = ROW_W + GAIN_W;
  localparam int unsigned COL_SHIFT = 8;

  localparam int CORE[4][4] = '{
      '{64, 64, 64, 64},
      '{83, 36, -36, -83},
      '{64, -64, -64, 64},
      '{36, -83, 83, -36}
  };

  logic valid_s1;
  logic valid_s2;

  // VALIDS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
    end
  end

  // STAGE 1: ROWS
  logic signed [ROW_SUM_W-1:0] row_sum[4][4];  // [row][k]
  logic signed [ROW_W-1:0] row_s1[4][4];

  always_comb begin
    for (int row = 0; row < 4; row++) begin
      for (int k = 0; k < 4; k++) begin
        row_sum[row][k] = ROW_SUM_W'(1);
        for (int col = 0; col < 4; col++) begin
          row_sum[row][k] += ROW_SUM_W'(CORE[k][col]) * ROW_SUM_W'(in_residual[4*row+col]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int row = 0; row < 4; row++) begin
        for (int k = 0; k < 4; k++) begin
          row_s1[row][k] <= ROW_W'(row_sum[row][k] >>> 1);
        end
      end
    end
  end

  // STAGE 2: COLUMNS
  // Every coefficient lies in -32768 to 32704, so the clip to 16 bits never acts and the shifted
  // sum is kept as it is.
  logic signed [COL_SUM_W-1:0] col_sum[4][4];  // [k][l]
  logic [MD_COEFFS-1:0][MD_COEF_W-1:0] coef_s2;

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      for (int l = 0; l < 4; l++) begin
        col_sum[k][l] = COL_SUM_W'(128);
        for (int row = 0; row < 4; row++) begin
          col_sum[k][l] += COL_SUM_W'(CORE[k][row]) * COL_SUM_W'(row_s1[row][l]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      for (int k = 0; k < 4; k++) begin
        for (int l = 0; l < 4; l++) begin
          coef_s2[4*k+l] <= MD_COEF_W'(col_sum[k][l] >>> COL_SHIFT);
        end
      end
    end
  end

  assign out_valid = valid_s2;
  assign out_coef  = coef_s2;

endmodule
