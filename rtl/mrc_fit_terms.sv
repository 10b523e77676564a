// Per-entry fit terms: sqrt(VOD)/Q and sqrt(MAD)/Q from a history entry.
module mrc_fit_terms
  import mrc_pkg::*;
#(
    parameter int unsigned FIT_S_W = 24,
    parameter int unsigned FIT_A_W = 27,
    parameter int unsigned FIT_B_W = 23
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  logic      [        4:0] in_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  mrc_hist_t               in_entry,   // valid and spare bits unused
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    out_valid,
    output logic      [        4:0] out_addr,
    output logic      [FIT_S_W-1:0] out_bits,
    output logic      [FIT_A_W-1:0] out_a,
    output logic      [FIT_B_W-1:0] out_b,
    output logic      [  MAD_W-1:0] out_mad,
    output logic      [  VOD_W-1:0] out_vod
);

  localparam int unsigned QP_AVG_W = 10;
  localparam int unsigned V_W = QP_AVG_W + 1;
  localparam int unsigned OCTAVE_W = 4;  // 1/Q = 2^(k - 10) * 2^(r/96)
  localparam int unsigned STEP_W96 = 7;
  localparam int unsigned EXP2_W = 17;
  localparam int unsigned SV_W = VOD_W / 2 + 5;  // rounded, up to 2^16
  localparam int unsigned SM_W = MAD_W / 2 + 5;
  localparam int unsigned SV_ROOT_W = VOD_W / 2 + 6;
  localparam int unsigned SM_ROOT_W = MAD_W / 2 + 6;
  localparam int unsigned LAST_STAGE = 8;

  typedef struct packed {
    logic [4:0] addr;
    logic [FIT_S_W-1:0] bits;
    logic [MAD_W-1:0] mad;
    logic [VOD_W-1:0] vod;
  } carry_t;

  logic [LAST_STAGE:0] valid_q;
  carry_t carry_q[LAST_STAGE+1];
  logic [V_W-1:0] v_q;
  logic [OCTAVE_W-1:0] octave_q[1:LAST_STAGE-1];
  logic [OCTAVE_W-1:0] octave;
  logic [V_W-1:0] v1_q;
  logic [STEP_W96-1:0] residue_q;
  logic [7:0] index_q;
  logic [EXP2_W-1:0] exp2_value;
  logic [EXP2_W-1:0] exp2_q[4:6];
  logic sv_valid;
  logic [SV_ROOT_W-1:0] sv_root;
  logic sm_valid;
  logic [SM_ROOT_W-1:0] sm_root;
  logic [SM_ROOT_W-1:0] sm_root_q;
  logic [SV_W-1:0] sv_q;
  logic [SM_W-1:0] sm_q;
  logic [SV_W+EXP2_W-1:0] a_product_q;
  logic [SM_W+EXP2_W-1:0] b_product_q;

  // VALID CHAIN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LAST_STAGE-1:0], in_valid};
    end
  end

  for (genvar stage = 1; stage <= LAST_STAGE; stage++) begin : g_carry
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        carry_q[stage] <= carry_q[stage-1];
      end
    end
  end

  // INPUT
  always_ff @(posedge clk) begin
    if (in_valid) begin
      carry_q[0] <= '{
          addr: in_addr,
          bits: in_entry.bits_avg,
          mad: in_entry.mad_avg,
          vod: in_entry.vod_avg
      };
      v_q <= V_W'(1024) - V_W'(in_entry.qp_avg);
    end
  end

  // 1/Q FROM THE MEAN QP
  // With v = 1024 - qp, the octave k = floor(v / 96) is e + 10 and the
  // residue r = v - 96k indexes EXP2_TAB through m = floor(8r / 3).
  always_comb begin
    octave = '0;
    for (int step = 1; step <= 10; step++) begin
      if (v_q >= V_W'(96 * step)) begin
        octave = OCTAVE_W'(step);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      octave_q[1] <= octave;
      v1_q        <= v_q;
    end
    if (valid_q[1]) begin
      residue_q <= STEP_W96'(v1_q - V_W'(96) * V_W'(octave_q[1]));
    end
    if (valid_q[2]) begin
      index_q <= 8'((19'(residue_q) * 19'd2731) >> 10);
    end
    if (valid_q[3]) begin
      exp2_q[4] <= exp2_value;
    end
    if (valid_q[4]) begin
      exp2_q[5] <= exp2_q[4];
    end
    if (valid_q[5]) begin
      exp2_q[6] <= exp2_q[5];
    end
  end

  for (genvar stage = 2; stage <= LAST_STAGE - 1; stage++) begin : g_octave
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        octave_q[stage] <= octave_q[stage-1];
      end
    end
  end

  mrc_exp2_rom u_exp2 (
      .index(index_q),
      .value(exp2_value)
  );

  // SQUARE ROOTS
  // Each root is taken of four times the radicand and halved with its last
  // bit added back, which rounds it to nearest.
  mrc_sqrt #(
      .IN_W            (VOD_W + 12),
      .DIGITS_PER_STAGE(2)
  ) u_vod_root (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (valid_q[0]),
      .in_radicand({2'b00, carry_q[0].vod, 10'd0}),
      .out_valid  (sv_valid),
      .out_root   (sv_root)
  );

  mrc_sqrt #(
      .IN_W            (MAD_W + 12),
      .DIGITS_PER_STAGE(2)
  ) u_mad_root (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (valid_q[0]),
      .in_radicand({2'b00, carry_q[0].mad, 10'd0}),
      .out_valid  (sm_valid),
      .out_root   (sm_root)
  );

  always_ff @(posedge clk) begin
    if (sm_valid) begin
      sm_root_q <= sm_root;
    end
    if (valid_q[5]) begin
      sv_q <= SV_W'(sv_root[SV_ROOT_W-1:1]) + SV_W'(sv_root[0]);
      sm_q <= SM_W'(sm_root_q[SM_ROOT_W-1:1]) + SM_W'(sm_root_q[0]);
    end
  end

  // PRODUCTS AND SHIFT
  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      a_product_q <= sv_q * exp2_q[6];
      b_product_q <= sm_q * exp2_q[6];
    end
  end

  assign out_valid = valid_q[LAST_STAGE];
  assign out_addr  = carry_q[LAST_STAGE].addr;
  assign out_bits  = carry_q[LAST_STAGE].bits;
  assign out_mad   = carry_q[LAST_STAGE].mad;
  assign out_vod   = carry_q[LAST_STAGE].vod;

  always_ff @(posedge clk) begin
    if (valid_q[LAST_STAGE-1]) begin
      out_a <= FIT_A_W'(a_product_q >> (OCTAVE_W'(15) - octave_q[LAST_STAGE-1]));
      out_b <= FIT_B_W'(b_product_q >> (OCTAVE_W'(15) - octave_q[LAST_STAGE-1]));
    end
  end

  logic unused_valid;
  assign unused_valid = sv_valid;

endmodule
