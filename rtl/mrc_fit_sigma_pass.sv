// Sigma pass of the fit: sums of (T - B) * A and A * A with T = ((S - xi2) / xi1)^2.
module mrc_fit_sigma_pass
  import mrc_pkg::*;
#(
    parameter int unsigned FIT_S_W = 24,
    parameter int unsigned FIT_A_W = 27,
    parameter int unsigned FIT_B_W = 23,
    localparam int unsigned SIGMA_SUM_W = 64
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,              // first cycle of the pass
    input  logic                          in_valid,
    input  logic                          in_last,
    input  logic        [    FIT_S_W-1:0] in_bits,
    input  logic        [    FIT_A_W-1:0] in_a,
    input  logic        [    FIT_B_W-1:0] in_b,
    input  logic signed [      XI2_W-1:0] in_xi2,
    input  logic        [    RATIO_W-1:0] in_recip_quotient,  // 1/xi1 as ratio()
    input  logic signed [            7:0] in_recip_shift,
    output logic                          out_done,           // the last entry is in the sums
    output logic signed [SIGMA_SUM_W-1:0] out_sum_n,
    output logic        [SIGMA_SUM_W-1:0] out_sum_d
);

  localparam int unsigned D_W = FIT_S_W + 2;
  localparam int unsigned DMAG_W = FIT_S_W + 1;
  localparam int unsigned DQ_W = DMAG_W + RATIO_W + 1;  // with the rounding half
  localparam int unsigned U_W = 20;
  localparam int unsigned T_W = 32;
  localparam int unsigned TB_W = T_W + 1;
  localparam int unsigned AA_W = 2 * FIT_A_W;

  logic [11:1] gv_q;
  logic [11:1] gl_q;
  logic [FIT_A_W-1:0] g_a_q[8:1];
  logic [FIT_B_W-1:0] g_b_q[7:1];
  logic signed [D_W-1:0] g_d_q;
  logic [DMAG_W-1:0] g_mag_q;
  logic [DQ_W-1:0] g_dq_low_q;
  logic [DQ_W-1:0] g_dq_high_q;
  logic [DQ_W-1:0] dq_half;
  logic [DQ_W-1:0] g_dq_q;
  logic [U_W-1:0] g_u_q;
  logic [2*U_W-1:0] g_uu_low_q;
  logic [2*U_W-1:0] g_uu_high_q;
  logic [T_W-1:0] g_t_q;
  logic signed [TB_W-1:0] g_tb_q;
  logic signed [SIGMA_SUM_W-1:0] g_tba_hh_q;
  logic signed [SIGMA_SUM_W-1:0] g_tba_hl_q;
  logic [SIGMA_SUM_W-1:0] g_tba_lh_q;
  logic [SIGMA_SUM_W-1:0] g_tba_ll_q;
  logic [AA_W-1:0] g_aa_hh_q;
  logic [AA_W-1:0] g_aa_hl_q;
  logic [AA_W-1:0] g_aa_ll_q;
  logic signed [SIGMA_SUM_W-1:0] g_tba_high_q;
  logic signed [SIGMA_SUM_W-1:0] g_tba_low_q;
  logic [AA_W-1:0] g_aa_outer_q;
  logic [AA_W-1:0] g_aa_cross_q;
  logic signed [SIGMA_SUM_W-1:0] g_tba_q;
  logic [AA_W-1:0] g_aa_q;
  logic signed [SIGMA_SUM_W-1:0] sum_n_q;
  logic [SIGMA_SUM_W-1:0] sum_d_q;

  // Saturating scale(value, -shift) for the (S - xi2) / xi1 term. A right
  // shift is rounded by the half that stage 3 adds.
  function automatic logic [U_W-1:0] scale_u(input logic [DQ_W-1:0] value,
                                             input logic signed [7:0] shift);
    logic [DQ_W+U_W-1:0] wide;
    logic [DQ_W-1:0] narrow;
    if (shift >= 0) begin
      narrow  = value >> shift;
      scale_u = (narrow >> U_W) != '0 ? '1 : narrow[U_W-1:0];
    end else if (value == '0) begin
      scale_u = '0;
    end else if (-shift > 8'(U_W)) begin
      scale_u = '1;
    end else begin
      wide = (DQ_W + U_W)'(value) << (-shift);
      scale_u = (wide >> U_W) != '0 ? '1 : wide[U_W-1:0];
    end
  endfunction

  // Half of the last place that scale_u keeps, 0 for a left shift or none.
  // The shift holds still through the pass.
  always_comb begin
    dq_half = '0;
    if (in_recip_shift > 0 && in_recip_shift <= 8'(DQ_W)) begin
      dq_half = DQ_W'(1) << (in_recip_shift - 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gv_q <= '0;
    end else begin
      gv_q <= {gv_q[10:1], in_valid};
    end
  end

  // Only A and B travel with the entry, S is used in the first stage.
  always_ff @(posedge clk) begin
    if (in_valid) begin
      gl_q[1]  <= in_last;
      g_a_q[1] <= in_a;
      g_b_q[1] <= in_b;
      g_d_q    <= $signed({2'b00, in_bits}) - D_W'(in_xi2);
    end
  end

  for (genvar stage = 2; stage <= 11; stage++) begin : g_sigma_carry
    always_ff @(posedge clk) begin
      if (gv_q[stage-1]) begin
        gl_q[stage] <= gl_q[stage-1];
      end
    end
  end

  for (genvar stage = 2; stage <= 8; stage++) begin : g_sigma_a
    always_ff @(posedge clk) begin
      if (gv_q[stage-1]) begin
        g_a_q[stage] <= g_a_q[stage-1];
      end
    end
  end

  for (genvar stage = 2; stage <= 7; stage++) begin : g_sigma_b
    always_ff @(posedge clk) begin
      if (gv_q[stage-1]) begin
        g_b_q[stage] <= g_b_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gv_q[1]) begin
      g_mag_q <= g_d_q < 0 ? DMAG_W'(-g_d_q) : DMAG_W'(g_d_q);
    end
    if (gv_q[2]) begin
      g_dq_low_q  <= DQ_W'(g_mag_q[12:0] * in_recip_quotient);
      g_dq_high_q <= DQ_W'(g_mag_q[DMAG_W-1:13] * in_recip_quotient);
    end
    if (gv_q[3]) begin
      g_dq_q <= (g_dq_high_q << 13) + g_dq_low_q + dq_half;
    end
    if (gv_q[4]) begin
      g_u_q <= scale_u(g_dq_q, in_recip_shift);
    end
    if (gv_q[5]) begin
      g_uu_low_q  <= (2 * U_W)'(g_u_q * g_u_q[9:0]);
      g_uu_high_q <= (2 * U_W)'(g_u_q * g_u_q[U_W-1:10]);
    end
    if (gv_q[6]) begin
      g_t_q <= T_W'(((g_uu_high_q << 10) + g_uu_low_q + (2 * U_W)'(128)) >> 8);
    end
    if (gv_q[7]) begin
      g_tb_q <= $signed({1'b0, g_t_q}) - $signed(TB_W'(g_b_q[7]));
    end
  end

  // (T - B) * A and A * A as partial products of at most 17 x 14 bits
  always_ff @(posedge clk) begin
    if (gv_q[8]) begin
      g_tba_hh_q <= SIGMA_SUM_W'($signed(
          g_tb_q[TB_W-1:17]
      ) * $signed(
          {1'b0, g_a_q[8][FIT_A_W-1:14]}
      ));
      g_tba_hl_q <= SIGMA_SUM_W'($signed(g_tb_q[TB_W-1:17]) * $signed({1'b0, g_a_q[8][13:0]}));
      g_tba_lh_q <= SIGMA_SUM_W'(g_tb_q[16:0] * g_a_q[8][FIT_A_W-1:14]);
      g_tba_ll_q <= SIGMA_SUM_W'(g_tb_q[16:0] * g_a_q[8][13:0]);
      g_aa_hh_q <= AA_W'(g_a_q[8][FIT_A_W-1:14] * g_a_q[8][FIT_A_W-1:14]);
      g_aa_hl_q <= AA_W'(g_a_q[8][FIT_A_W-1:14] * g_a_q[8][13:0]);
      g_aa_ll_q <= AA_W'(g_a_q[8][13:0] * g_a_q[8][13:0]);
    end
    if (gv_q[9]) begin
      g_tba_high_q <= (g_tba_hh_q <<< 14) + g_tba_hl_q;
      g_tba_low_q  <= $signed((g_tba_lh_q << 14) + g_tba_ll_q);
      g_aa_outer_q <= (g_aa_hh_q << 28) + g_aa_ll_q;
      g_aa_cross_q <= g_aa_hl_q << 15;
    end
    if (gv_q[10]) begin
      g_tba_q <= (g_tba_high_q <<< 17) + g_tba_low_q;
      g_aa_q  <= g_aa_outer_q + g_aa_cross_q;
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      sum_n_q <= '0;
      sum_d_q <= '0;
    end else if (gv_q[11]) begin
      sum_n_q <= sum_n_q + g_tba_q;
      sum_d_q <= sum_d_q + SIGMA_SUM_W'(g_aa_q);
    end
  end

  assign out_done  = gv_q[11] && gl_q[11];
  assign out_sum_n = sum_n_q;
  assign out_sum_d = sum_d_q;

endmodule
