// Log2 of the fitted xi1 and the model offset that the newest history entry asks for.
module mrc_fit_log
  import mrc_pkg::*;
#(
    parameter int unsigned FIT_S_W = 24,
    localparam int unsigned Z_W = FIT_Z_W
) (
    input logic clk,
    input logic rst_n,

    // xi1 of the final linear step
    input  logic                      xi1_valid,
    input  logic        [RATIO_W-1:0] xi1_quotient,
    input  logic signed [        7:0] xi1_shift,
    output logic signed [ LOG2_W-1:0] log2_xi1,      // two cycles after xi1_valid

    // Newest entry at the end of each regressor pass
    input logic               entry_valid,
    input logic               entry_first,  // pass of the old sigma
    input logic [    Z_W-1:0] entry_z,
    input logic [FIT_S_W-1:0] entry_bits,

    // Offset against the level's model as the fit leaves it
    input  logic                     offset_start,
    input  logic                     offset_fitted,
    input  mrc_model_t               offset_model,
    output logic                     offset_done,
    output logic                     offset_valid,
    output logic signed [XOFF_W-1:0] offset
);

  localparam int unsigned EXCESS_W = FIT_S_W + 2;  // S - xi2, signed
  localparam int unsigned SCAN_W = FIT_S_W + 1;
  localparam int unsigned MSB_W = 5;
  localparam int unsigned LOG_W = MSB_W + LOG2_FRAC;  // LOG2 of a positive integer below 2^25
  localparam int unsigned SUM_W = LOG2_W + 2;
  localparam int unsigned LOG2_ONE = 1 << LOG2_FRAC;
  localparam logic signed [SUM_W-1:0] BASE = SUM_W'(8 * LOG2_ONE);
  localparam logic signed [SUM_W-1:0] OFFSET_HIGH = SUM_W'(4 * LOG2_ONE);
  localparam logic signed [SUM_W-1:0] OFFSET_LOW = -SUM_W'(4 * LOG2_ONE);
  localparam logic signed [LOG2_W-1:0] LOG2_LOW = {1'b1, (LOG2_W - 1)'(0)};
  localparam logic signed [LOG2_W-1:0] LOG2_HIGH = {1'b0, {(LOG2_W - 1) {1'b1}}};
  localparam int unsigned STAGES = 6;

  // LOG2 TABLE
  // The offset runs after the fit, so it never meets the xi1 lookup.
  logic [STAGES-1:0] stage_q;  // stage_q[k] is high in offset stage k + 1
  logic [7:0] xi1_index;
  logic [7:0] excess_index_q;
  logic [7:0] z_index_q;
  logic [7:0] log_index;
  logic [LOG2_FRAC-1:0] log_fraction;

  assign xi1_index = xi1_quotient[RATIO_W-1] ? xi1_quotient[11:4] : xi1_quotient[10:3];

  always_comb begin
    if (xi1_valid) begin
      log_index = xi1_index;
    end else if (stage_q[2]) begin
      log_index = excess_index_q;
    end else begin
      log_index = z_index_q;
    end
  end

  mrc_log2_rom u_log2 (
      .index(log_index),
      .value(log_fraction)
  );

  // LOG2 OF XI1
  logic xi1_sum_q;
  logic [3:0] xi1_exponent;
  logic signed [LOG2_W+4:0] xi1_mantissa_q;
  logic signed [8:0] xi1_offset_q;
  logic signed [LOG2_W+4:0] xi1_log;
  logic signed [LOG2_W-1:0] log2_xi1_q;

  assign xi1_exponent = xi1_quotient[RATIO_W-1] ? 4'd12 : 4'd11;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xi1_sum_q <= 1'b0;
    end else begin
      xi1_sum_q <= xi1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (xi1_valid) begin
      xi1_mantissa_q <= (LOG2_W + 5)'({xi1_exponent, log_fraction});
      xi1_offset_q   <= 9'sd8 - 9'(xi1_shift);
    end
  end

  assign xi1_log = xi1_mantissa_q + ((LOG2_W + 5)'(xi1_offset_q) <<< LOG2_FRAC);

  always_ff @(posedge clk) begin
    if (xi1_sum_q) begin
      log2_xi1_q <= (xi1_log < (LOG2_W + 5)'(LOG2_LOW)) ? LOG2_LOW :
                    (xi1_log > (LOG2_W + 5)'(LOG2_HIGH)) ? LOG2_HIGH : LOG2_W'(xi1_log);
    end
  end

  assign log2_xi1 = log2_xi1_q;

  // NEWEST ENTRY
  // The first pass takes Z with the old sigma, the last with the fitted one.
  logic [Z_W-1:0] z_kept_q;
  logic [Z_W-1:0] z_fitted_q;
  logic [FIT_S_W-1:0] bits_q;

  always_ff @(posedge clk) begin
    if (entry_valid) begin
      bits_q <= entry_bits;
      if (entry_first) begin
        z_kept_q <= entry_z;
      end else begin
        z_fitted_q <= entry_z;
      end
    end
  end

  // MODEL OFFSET
  logic signed [EXCESS_W-1:0] excess_q;  // X = S - xi2
  logic signed [SUM_W-1:0] base_q;  // 8 * 4096 - log2_xi1
  logic [Z_W-1:0] z_q;
  logic excess_positive_q;
  logic z_positive_q;
  logic [MSB_W-1:0] excess_msb_q;
  logic [MSB_W-1:0] z_msb_q;
  logic [LOG_W-1:0] excess_log_q;
  logic [LOG_W-1:0] z_log_q;
  logic signed [SUM_W-1:0] sum_q;
  logic signed [SUM_W-1:0] difference_q;
  logic offset_done_q;
  logic offset_valid_q;
  logic signed [XOFF_W-1:0] offset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], offset_start};
    end
  end

  always_ff @(posedge clk) begin
    if (offset_start) begin
      excess_q <= $signed({2'b00, bits_q}) - EXCESS_W'(offset_model.xi2);
      base_q   <= BASE - SUM_W'(offset_model.log2_xi1);
      z_q      <= offset_fitted ? z_fitted_q : z_kept_q;
    end
    if (stage_q[0]) begin
      excess_msb_q <= MSB_W'(msb_index(LOG2_SCAN_W'(excess_q[SCAN_W-1:0])));
      z_msb_q      <= MSB_W'(msb_index(LOG2_SCAN_W'(z_q)));
    end
    if (stage_q[1]) begin
      excess_index_q <= log2_index(LOG2_SCAN_W'(excess_q[SCAN_W-1:0]), LOG2_MSB_W'(excess_msb_q));
      z_index_q      <= log2_index(LOG2_SCAN_W'(z_q), LOG2_MSB_W'(z_msb_q));
    end
    if (stage_q[2]) begin
      excess_log_q <= {excess_msb_q, log_fraction};
    end
    if (stage_q[3]) begin
      z_log_q <= {z_msb_q, log_fraction};
      sum_q   <= base_q + $signed(SUM_W'(excess_log_q));
    end
    if (stage_q[4]) begin
      difference_q <= sum_q - $signed(SUM_W'(z_log_q));
    end
    if (stage_q[5]) begin
      offset_q       <= (difference_q < OFFSET_LOW) ? XOFF_W'(OFFSET_LOW) :
                        (difference_q > OFFSET_HIGH) ? XOFF_W'(OFFSET_HIGH) :
                                                       XOFF_W'(difference_q);
    end
  end

  // OFFSET FLAGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      excess_positive_q <= 1'b0;
      z_positive_q      <= 1'b0;
    end else if (stage_q[0]) begin
      excess_positive_q <= (excess_q > 0);
      z_positive_q      <= (z_q != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_valid_q <= 1'b0;
    end else if (stage_q[5]) begin
      offset_valid_q <= excess_positive_q && z_positive_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_done_q <= 1'b0;
    end else if (offset_start) begin
      offset_done_q <= 1'b0;
    end else if (stage_q[STAGES-1]) begin
      offset_done_q <= 1'b1;
    end
  end

  assign offset_done  = offset_done_q;
  assign offset_valid = offset_valid_q;
  assign offset       = offset_q;

  logic unused_model;
  assign unused_model = ^offset_model.sigma;

endmodule
