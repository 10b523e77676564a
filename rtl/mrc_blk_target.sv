// Stages 10 to 17 of the block pipeline: cap and share targets, block target B and LOG2 of X.
module mrc_blk_target
  import mrc_pkg::*;
  import mrc_blk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Stage control
    /* verilator lint_off UNUSEDSIGNAL */
    // Each group reads the valids and slots of its own stages only.
    input logic [  BLK_LATENCY:1]             stage_valid_q,
    input logic [BLK_LATENCY-1:1][SLOT_W-1:0] stage_slot_q,
    /* verilator lint_on UNUSEDSIGNAL */

    // Ratios and records
    input logic [RATIO_W-1:0] div_out_quotient,
    input logic [SHIFT_W-1:0] cap_shift_s11,
    input logic cap_active_s13,
    input logic cap_zero_s13,
    input logic [SHIFT_W-1:0] share_shift_s13,
    input logic num_zero_s15,
    /* verilator lint_off UNUSEDSIGNAL */
    // Each stage reads only the fields it needs from the records.
    input blk_record_t record_s10,
    input blk_record_t record_s12,
    input blk_record_t record_s13,
    input blk_record_t record_s14,
    input blk_record_t record_s15,
    input blk_record_t record_s16,
    /* verilator lint_on UNUSEDSIGNAL */

    // Results for stage 18 and later
    output logic [LOG_IDX_W-1:0] x_log_s18,
    output logic x_positive_s18,
    output blk_target_t target_s18,
    output blk_target_t target_s21
);

  // STAGES 10 TO 13: CAP TARGET
  /* verilator lint_off UNUSEDSIGNAL */
  // The valid outputs of the scalers are compared with the stage valids by the checker.
  logic cap_scale_valid;
  logic share_scale_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ALLOC_W-1:0] cap_scale_value;
  logic [ALLOC_W-1:0] bits_capped_s13;
  logic [ALLOC_W-1:0] cap_target_s14;

  mrc_blk_scale u_scale_cap (
      .clk        (clk),
      .rst_n      (rst_n),
      .bits_valid (stage_valid_q[10]),
      .in_bits    (record_s10.bits),
      .in_valid   (stage_valid_q[11]),
      .in_mantissa(div_out_quotient),
      .in_shift   (cap_shift_s11),
      .out_valid  (cap_scale_valid),
      .out_scaled (cap_scale_value)
  );

  assign bits_capped_s13 = (|record_s13.bits[FBITS_W-1:ALLOC_W]) ? '1 :
      record_s13.bits[ALLOC_W-1:0];

  always_ff @(posedge clk) begin
    if (stage_valid_q[13]) begin
      cap_target_s14 <= !record_s13.bits_positive ? '0 :
                        !cap_active_s13 ? bits_capped_s13 :
                        cap_zero_s13 ? '0 : cap_scale_value;
    end
  end

  // STAGE 14: X OF THE CAP TARGET
  logic [ALLOC_W-1:0] cap_target_s15;
  logic signed [X_W-1:0] cap_x_s15;

  always_ff @(posedge clk) begin
    if (stage_valid_q[14]) begin
      cap_target_s15 <= cap_target_s14;
      cap_x_s15 <= X_W'({cap_target_s14, 4'd0}) - X_W'(record_s14.xi2);
    end
  end

  // STAGES 12 TO 15: SHARE TARGET, BLOCK TARGET B AND X = (B << 4) - xi2
  logic [ALLOC_W-1:0] share_scale_value;
  logic [ALLOC_W-1:0] share_target_s15;
  logic signed [X_W-1:0] share_x_s15;
  logic share_lower_s15;
  logic [ALLOC_W-1:0] target_s16;
  logic signed [X_W-1:0] x_s16;

  mrc_blk_scale u_scale_share (
      .clk        (clk),
      .rst_n      (rst_n),
      .bits_valid (stage_valid_q[12]),
      .in_bits    (record_s12.bits),
      .in_valid   (stage_valid_q[13]),
      .in_mantissa(div_out_quotient),
      .in_shift   (share_shift_s13),
      .out_valid  (share_scale_valid),
      .out_scaled (share_scale_value)
  );

  assign share_target_s15 = num_zero_s15 ? '0 : share_scale_value;
  assign share_x_s15 = X_W'({share_target_s15, 4'd0}) - X_W'(record_s15.xi2);
  assign share_lower_s15 = share_target_s15 < cap_target_s15;

  always_ff @(posedge clk) begin
    if (stage_valid_q[15]) begin
      target_s16 <= share_lower_s15 ? share_target_s15 : cap_target_s15;
      x_s16 <= share_lower_s15 ? share_x_s15 : cap_x_s15;
    end
  end

  // STAGE 16: LEADING ONE OF X, FRAME ALLOCATION SUM
  blk_target_t target_table_q[SHORT_SLOTS];
  /* verilator lint_off UNUSEDSIGNAL */
  // The sign of X is known positive wherever its magnitude is used.
  logic signed [X_W-1:0] x_s17;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [EXP_W-1:0] x_msb_s17;
  logic x_positive_s17;

  always_ff @(posedge clk) begin
    if (stage_valid_q[16]) begin
      target_table_q[stage_slot_q[16][SHORT_SLOT_W-1:0]] <= '{
          alloc: target_s16,
          alloc_sum: record_s16.alloc + FBITS_W'(target_s16)
      };
      x_s17 <= x_s16;
      x_msb_s17 <= EXP_W'(msb_index(SCAN_W'(x_s16[X_W-2:0])));
      x_positive_s17 <= !x_s16[X_W-1] && x_s16 != '0;
    end
  end

  // STAGE 17: LOG2 OF X
  logic [LOG2_FRAC-1:0] x_log_frac_s17;

  mrc_log2_rom u_log2_x_rom (
      .index(log2_index(SCAN_W'(x_s17[X_W-2:0]), MSB_W'(x_msb_s17))),
      .value(x_log_frac_s17)
  );

  always_ff @(posedge clk) begin
    if (stage_valid_q[17]) begin
      x_log_s18 <= {x_msb_s17, x_log_frac_s17};
      x_positive_s18 <= x_positive_s17;
    end
  end

  // TABLE READS
  assign target_s18 = target_table_q[stage_slot_q[18][SHORT_SLOT_W-1:0]];
  assign target_s21 = target_table_q[stage_slot_q[21][SHORT_SLOT_W-1:0]];

endmodule
