// Transform, quantization, rate and distortion of one 4x4 block per cycle.
module mrc_md_lane
  import mrc_md_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  mrc_md_lane_in_t  port_lane_in,
    input  mrc_md_tables_t   regs_lane_tables,
    output mrc_md_lane_out_t lane_cost_out
);

  localparam int unsigned QUANT_DELAY = MD_FWD_LATENCY;
  localparam int unsigned BACK_DELAY = MD_FWD_LATENCY + MD_QUANT_LATENCY;  // to rate and inv
  localparam int unsigned RATE_DELAY = MD_INV_LATENCY - MD_RATE_LATENCY;

  if (BACK_DELAY + MD_INV_LATENCY != MD_LANE_LATENCY) begin : g_latency_check
    $error("mrc_md_lane: unit latencies do not add up to MD_LANE_LATENCY");
  end
  if (RATE_DELAY < 2) begin : g_delay_check
    $error("mrc_md_lane: the rate delay line is written for two stages or more");
  end

  // SIDE BAND DELAYS
  // Stage d of each delay line holds the input of d cycles before and loads under valid_d[d - 1].
  logic [BACK_DELAY-1:0] valid_d;  // bit d: the input valid of d cycles before
  logic [BACK_DELAY-1:1] valid_q;
  logic [MD_QP_W-1:0] qp_q[1:QUANT_DELAY];
  logic [MD_ROUND_W-1:0] rounding_q[1:QUANT_DELAY];
  logic skip_q[1:BACK_DELAY];
  logic chroma_q[1:BACK_DELAY];
  logic bank_q[1:BACK_DELAY];
  mrc_md_block4_t residual_q[1:BACK_DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d[BACK_DELAY-2:0];
    end
  end

  assign valid_d = {valid_q, port_lane_in.valid};

  always_ff @(posedge clk) begin
    if (port_lane_in.valid) begin
      qp_q[1]       <= port_lane_in.qp;
      rounding_q[1] <= port_lane_in.rounding;
      skip_q[1]     <= port_lane_in.skip;
      chroma_q[1]   <= port_lane_in.chroma;
      bank_q[1]     <= port_lane_in.bank;
      residual_q[1] <= port_lane_in.residual;
    end
  end

  for (genvar delay = 2; delay <= BACK_DELAY; delay++) begin : g_delay
    if (delay <= QUANT_DELAY) begin : g_quant_side
      always_ff @(posedge clk) begin
        if (valid_d[delay-1]) begin
          qp_q[delay]       <= qp_q[delay-1];
          rounding_q[delay] <= rounding_q[delay-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (valid_d[delay-1]) begin
        skip_q[delay]     <= skip_q[delay-1];
        chroma_q[delay]   <= chroma_q[delay-1];
        bank_q[delay]     <= bank_q[delay-1];
        residual_q[delay] <= residual_q[delay-1];
      end
    end
  end

  // FORWARD TRANSFORM
  logic fwd_quant_valid;
  logic [MD_COEFFS-1:0][MD_COEF_W-1:0] fwd_quant_coef;

  mrc_md_fwd u_fwd (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (port_lane_in.valid),
      .in_residual(port_lane_in.residual),
      .out_valid  (fwd_quant_valid),
      .out_coef   (fwd_quant_coef)
  );

  // QUANTIZATION
  logic quant_back_valid;
  logic [MD_COEFFS-1:0][MD_COEF_W-1:0] quant_rate_level;
  logic [MD_COEFFS-1:0][MD_COEF_W-1:0] quant_inv_dequant;

  mrc_md_quant u_quant (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (fwd_quant_valid),
      .in_coef    (fwd_quant_coef),
      .in_qp      (qp_q[QUANT_DELAY]),
      .in_rounding(rounding_q[QUANT_DELAY]),
      .in_skip    (skip_q[QUANT_DELAY]),
      .out_valid  (quant_back_valid),
      .out_level  (quant_rate_level),
      .out_dequant(quant_inv_dequant)
  );

  // RATE
  logic rate_out_valid;
  logic [MD_BLOCK_RATE_W-1:0] rate_out_rate;
  logic rate_out_cbf;
  logic [MD_ZEROS4_W-1:0] rate_out_zeros;

  mrc_md_rate u_rate (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (quant_back_valid),
      .in_level        (quant_rate_level),
      .in_skip         (skip_q[BACK_DELAY]),
      .in_chroma       (chroma_q[BACK_DELAY]),
      .in_bank         (bank_q[BACK_DELAY]),
      .regs_lane_tables(regs_lane_tables),
      .out_valid       (rate_out_valid),
      .out_rate        (rate_out_rate),
      .out_cbf         (rate_out_cbf),
      .out_zeros       (rate_out_zeros)
  );

  // DISTORTION
  logic inv_out_valid;
  logic [MD_SSE_W-1:0] inv_out_sse;

  mrc_md_inv u_inv (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (quant_back_valid),
      .in_dequant (quant_inv_dequant),
      .in_residual(residual_q[BACK_DELAY]),
      .out_valid  (inv_out_valid),
      .out_sse    (inv_out_sse)
  );

  // RATE ALIGNMENT
  // The rate result waits RATE_DELAY cycles to leave with the distortion of the same block.
  typedef struct packed {
    logic [MD_BLOCK_RATE_W-1:0] rate;
    logic cbf;
    logic [MD_ZEROS4_W-1:0] zeros;
  } rate_result_t;

  logic [RATE_DELAY-1:0] rate_valid_d;  // bit d: the rate result valid of d cycles before
  logic [RATE_DELAY-1:1] rate_valid_q;
  rate_result_t rate_result_q[1:RATE_DELAY];

  assign rate_valid_d = {rate_valid_q, rate_out_valid};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_valid_q <= '0;
    end else begin
      rate_valid_q <= rate_valid_d[RATE_DELAY-2:0];
    end
  end

  always_ff @(posedge clk) begin
    if (rate_out_valid) begin
      rate_result_q[1] <= '{rate: rate_out_rate, cbf: rate_out_cbf, zeros: rate_out_zeros};
    end
  end

  for (genvar delay = 2; delay <= RATE_DELAY; delay++) begin : g_rate_delay
    always_ff @(posedge clk) begin
      if (rate_valid_d[delay-1]) begin
        rate_result_q[delay] <= rate_result_q[delay-1];
      end
    end
  end

  // OUTPUT
  assign lane_cost_out = '{
          valid: inv_out_valid,
          sse: inv_out_sse,
          rate: rate_result_q[RATE_DELAY].rate,
          cbf: rate_result_q[RATE_DELAY].cbf,
          zeros: rate_result_q[RATE_DELAY].zeros
      };

endmodule
