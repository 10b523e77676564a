// Regressor pass of the fit: Z, the rounded root of ((g * A >> 12) + B) << 8, and its sums.
module mrc_fit_zpass
  import mrc_pkg::*;
#(
    parameter int unsigned FIT_S_W = 24,
    parameter int unsigned FIT_A_W = 27,
    parameter int unsigned FIT_B_W = 23,
    localparam int unsigned Z_W = FIT_Z_W,
    localparam int unsigned SZ_W = Z_W + 4,
    localparam int unsigned SS_W = FIT_S_W + 4,
    localparam int unsigned SZZ_W = 2 * Z_W + 4,
    localparam int unsigned SZS_W = Z_W + FIT_S_W + 4
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,       // first cycle of the pass
    input  logic               in_valid,
    input  logic               in_last,
    input  logic [SIGMA_W-1:0] in_sigma,
    input  logic [FIT_S_W-1:0] in_bits,
    input  logic [FIT_A_W-1:0] in_a,
    input  logic [FIT_B_W-1:0] in_b,
    output logic               out_done,    // the last entry is in the sums
    output logic [   SZ_W-1:0] out_sum_z,
    output logic [   SS_W-1:0] out_sum_s,
    output logic [  SZZ_W-1:0] out_sum_zz,
    output logic [  SZS_W-1:0] out_sum_zs,
    output logic [    Z_W-1:0] out_z,       // the last entry, with out_done
    output logic [FIT_S_W-1:0] out_bits
);

  localparam int unsigned GA_W = SIGMA_W + FIT_A_W;
  localparam int unsigned W_W = 31;
  localparam int unsigned RADICAND_W = 2 * Z_W + 4;  // four times W << 8
  localparam int unsigned DOUBLE_ROOT_W = RADICAND_W / 2;
  localparam int unsigned ZZ_W = 2 * Z_W;
  localparam int unsigned ZS_W = Z_W + FIT_S_W;
  localparam int unsigned ROOT_LATENCY = 7;  // the root and its rounding

  logic [3:1] zv_q;
  logic [3:1] zl_q;
  logic [FIT_S_W-1:0] z_bits_q[3:1];
  logic [FIT_B_W-1:0] z1_b_q;
  logic [GA_W-1:0] ga_low_q;
  logic [GA_W-1:0] ga_high_q;
  logic [FIT_B_W-1:0] z2_b_q;
  logic [GA_W-1:0] ga_q;
  logic [W_W-1:0] w_q;
  logic sqrt_valid;
  logic [DOUBLE_ROOT_W-1:0] sqrt_root;
  logic root_valid;
  logic [Z_W-1:0] root;
  logic [ROOT_LATENCY-1:0] root_last_q;
  logic [FIT_S_W-1:0] root_bits_q[ROOT_LATENCY];
  logic [ROOT_LATENCY-2:0] root_valid_q;
  logic zp_valid_q;
  logic zp_last_q;
  logic [Z_W-1:0] zp_z_q;
  logic [FIT_S_W-1:0] zp_bits_q;
  logic [ZZ_W-1:0] zz_low_q;
  logic [ZZ_W-1:0] zz_high_q;
  logic [ZS_W-1:0] zs_low_q;
  logic [ZS_W-1:0] zs_high_q;
  logic zq_valid_q;
  logic zq_last_q;
  logic [Z_W-1:0] zq_z_q;
  logic [FIT_S_W-1:0] zq_bits_q;
  logic [ZZ_W-1:0] zz_q;
  logic [ZS_W-1:0] zs_q;

  logic [SZ_W-1:0] sum_z_q;
  logic [SS_W-1:0] sum_s_q;
  logic [SZZ_W-1:0] sum_zz_q;
  logic [SZS_W-1:0] sum_zs_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zv_q         <= '0;
      zp_valid_q   <= 1'b0;
      zq_valid_q   <= 1'b0;
      root_valid_q <= '0;
      root_valid   <= 1'b0;
    end else begin
      zv_q         <= {zv_q[2:1], in_valid};
      root_valid_q <= {root_valid_q[ROOT_LATENCY-3:0], zv_q[3]};
      root_valid   <= sqrt_valid;
      zp_valid_q   <= root_valid;
      zq_valid_q   <= zp_valid_q;
    end
  end

  // g * A as two partial products, then W = (g * A >> 12) + B
  always_ff @(posedge clk) begin
    if (in_valid) begin
      zl_q[1]     <= in_last;
      z_bits_q[1] <= in_bits;
      z1_b_q      <= in_b;
      ga_low_q    <= GA_W'(in_sigma * in_a[13:0]);
      ga_high_q   <= GA_W'(in_sigma * in_a[FIT_A_W-1:14]);
    end
    if (zv_q[1]) begin
      zl_q[2]     <= zl_q[1];
      z_bits_q[2] <= z_bits_q[1];
      z2_b_q      <= z1_b_q;
      ga_q        <= (ga_high_q << 14) + ga_low_q;
    end
    if (zv_q[2]) begin
      zl_q[3]     <= zl_q[2];
      z_bits_q[3] <= z_bits_q[2];
      w_q         <= W_W'(ga_q >> SIGMA_FRAC) + W_W'(z2_b_q);
    end
  end

  mrc_sqrt #(
      .IN_W            (RADICAND_W),
      .DIGITS_PER_STAGE(2)
  ) u_root (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (zv_q[3]),
      .in_radicand({3'b000, w_q, 10'd0}),
      .out_valid  (sqrt_valid),
      .out_root   (sqrt_root)
  );

  // Half the root of 4x, with its last bit added back, is the root of x
  // rounded to nearest.
  always_ff @(posedge clk) begin
    if (sqrt_valid) begin
      root <= Z_W'(sqrt_root[DOUBLE_ROOT_W-1:1]) + Z_W'(sqrt_root[0]);
    end
  end

  for (genvar stage = 0; stage < ROOT_LATENCY; stage++) begin : g_root_delay
    logic stage_valid;
    logic stage_last;
    logic [FIT_S_W-1:0] stage_bits;

    if (stage == 0) begin : g_first
      assign stage_valid = zv_q[3];
      assign stage_last  = zl_q[3];
      assign stage_bits  = z_bits_q[3];
    end else begin : g_next
      assign stage_valid = root_valid_q[stage-1];
      assign stage_last  = root_last_q[stage-1];
      assign stage_bits  = root_bits_q[stage-1];
    end

    always_ff @(posedge clk) begin
      if (stage_valid) begin
        root_last_q[stage] <= stage_last;
        root_bits_q[stage] <= stage_bits;
      end
    end
  end

  // Z * Z and Z * S as partial products
  always_ff @(posedge clk) begin
    if (root_valid) begin
      zp_last_q <= root_last_q[ROOT_LATENCY-1];
      zp_z_q    <= root;
      zp_bits_q <= root_bits_q[ROOT_LATENCY-1];
      zz_low_q  <= ZZ_W'(root * root[9:0]);
      zz_high_q <= ZZ_W'(root * root[Z_W-1:10]);
      zs_low_q  <= ZS_W'(root * root_bits_q[ROOT_LATENCY-1][11:0]);
      zs_high_q <= ZS_W'(root * root_bits_q[ROOT_LATENCY-1][FIT_S_W-1:12]);
    end
    if (zp_valid_q) begin
      zq_last_q <= zp_last_q;
      zq_z_q    <= zp_z_q;
      zq_bits_q <= zp_bits_q;
      zz_q      <= (zz_high_q << 10) + zz_low_q;
      zs_q      <= (zs_high_q << 12) + zs_low_q;
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      sum_z_q  <= '0;
      sum_s_q  <= '0;
      sum_zz_q <= '0;
      sum_zs_q <= '0;
    end else if (zq_valid_q) begin
      sum_z_q  <= sum_z_q + SZ_W'(zq_z_q);
      sum_s_q  <= sum_s_q + SS_W'(zq_bits_q);
      sum_zz_q <= sum_zz_q + SZZ_W'(zz_q);
      sum_zs_q <= sum_zs_q + SZS_W'(zs_q);
    end
  end

  assign out_done   = zq_valid_q && zq_last_q;
  assign out_sum_z  = sum_z_q;
  assign out_sum_s  = sum_s_q;
  assign out_sum_zz = sum_zz_q;
  assign out_sum_zs = sum_zs_q;
  assign out_z      = zq_z_q;
  assign out_bits   = zq_bits_q;

endmodule
