// Split of the intra-period budget over the levels of a new HGOP.
module mrc_alloc_split
  import mrc_pkg::*;
  import mrc_alloc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Budget sequence
    input logic record_start,
    input logic hgop_valid,    // capture H and the HGOPs left
    input logic split_start,   // divide H by the HGOPs left
    input logic split_wait,    // take the quotient once the divider is free

    // Budget state as the record found it
    input logic signed [  BUDGET_W-1:0]                     period,
    input logic        [   HGOPS_W-1:0]                     hgop,
    input logic        [   HGOPS_W-1:0]                     hgops,
    input logic        [   LEVEL_W-1:0]                     top_level,
    input logic        [NUM_LEVELS-1:0][LEVEL_WEIGHT_W-1:0] level_weight,
    input logic        [NUM_LEVELS-1:0][  WEIGHT_SUM_W-1:0] weight_tail,

    output logic                       busy,
    output logic                       idle,
    output logic                       first_done,
    output logic                       share_write,
    output logic        [ LEVEL_W-1:0] share_level,
    output logic signed [BUDGET_W-1:0] share_value,
    output logic                       share_negative,
    output logic        [BUDGET_W-1:0] share_magnitude
);

  localparam int unsigned SHARE_DIV_W = 58;
  localparam int unsigned CHUNK_W = 16;

  typedef enum logic [1:0] {
    SHARE_IDLE,
    SHARE_MUL,
    SHARE_SUM,
    SHARE_DIVIDE
  } share_state_e;

  share_state_e share_state_q;

  // Shares are worked on magnitudes. Every share has the sign of H, and X
  // shrinks toward zero without changing sign.
  logic [SHARE_DIV_W-1:0] split_dividend;
  logic [WEIGHT_SUM_W-1:0] split_divisor;
  logic split_launch;
  logic split_busy;
  logic [BUDGET_W-1:0] split_quotient;
  logic [BUDGET_W-1:0] period_magnitude_q;
  logic period_negative_q;
  logic [WEIGHT_SUM_W-1:0] hgops_left_q;  // hgops - h
  logic [BUDGET_W-1:0] rest_q;  // |X|
  logic [LEVEL_W-1:0] share_level_q;
  logic [LEVEL_WEIGHT_W-1:0] share_weight;
  logic [WEIGHT_SUM_W-1:0] share_tail;
  logic first_share_done_q;
  logic [2:0][CHUNK_W+LEVEL_WEIGHT_W-1:0] share_partial_q;
  logic [SHARE_DIV_W-1:0] share_product;

  // PERIOD MAGNITUDE
  always_ff @(posedge clk) begin
    if (hgop_valid) begin
      period_magnitude_q <= period[BUDGET_W-1] ? BUDGET_W'(-period) : BUDGET_W'(period);
      period_negative_q  <= period[BUDGET_W-1];
      hgops_left_q       <= WEIGHT_SUM_W'(hgops) - WEIGHT_SUM_W'(hgop);
    end
  end

  // LEVEL SELECT
  // The share level passes the top level once the last share is written,
  // where these read zero instead of running off the arrays.
  always_comb begin
    share_weight = '0;
    share_tail   = '0;
    for (int l = 0; l < NUM_LEVELS; l++) begin
      if (share_level_q == LEVEL_W'(l)) begin
        share_weight = level_weight[l];
        share_tail   = weight_tail[l];
      end
    end
  end

  // SHARE PRODUCT AND DIVIDE
  always_ff @(posedge clk) begin
    if (share_state_q == SHARE_MUL) begin
      for (int chunk = 0; chunk < 3; chunk++) begin
        share_partial_q[chunk] <= (CHUNK_W + LEVEL_WEIGHT_W)'(
            (rest_q >> (CHUNK_W * chunk)) & BUDGET_W'({CHUNK_W{1'b1}})) *
            (CHUNK_W + LEVEL_WEIGHT_W)'(share_weight);
      end
    end
  end

  assign share_product = SHARE_DIV_W'(share_partial_q[0]) +
                         (SHARE_DIV_W'(share_partial_q[1]) << CHUNK_W) +
                         (SHARE_DIV_W'(share_partial_q[2]) << (2 * CHUNK_W));

  assign split_launch = split_start || (share_state_q == SHARE_SUM);
  assign split_dividend = (share_state_q == SHARE_SUM) ? share_product :
                                                         SHARE_DIV_W'(period_magnitude_q);
  assign split_divisor = (share_state_q == SHARE_SUM) ? share_tail : hgops_left_q;

  // Only the quotient bits a budget can hold are formed. H is at most |P|, and
  // a share at most X because the tail holds W[l], so the dividend's bits
  // above the quotient stay below the divisor, as the short divide needs.
  mrc_div_iter #(
      .DIVIDEND_W(SHARE_DIV_W),
      .DIVISOR_W (WEIGHT_SUM_W),
      .QUOTIENT_W(BUDGET_W)
  ) u_split_div (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (split_launch),
      .start_dividend(split_dividend),
      .start_divisor (split_divisor),
      .busy          (split_busy),
      .quotient      (split_quotient)
  );

  // SHARES
  // Level L takes what the lower levels leave, without a divide.
  assign share_write = (share_state_q == SHARE_MUL && share_level_q == top_level) ||
                       (share_state_q == SHARE_DIVIDE && !split_busy);
  assign share_magnitude = (share_state_q == SHARE_MUL) ? rest_q : split_quotient;
  assign share_value = period_negative_q ? -share_magnitude : share_magnitude;
  assign share_negative = period_negative_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_state_q <= SHARE_IDLE;
    end else begin
      case (share_state_q)
        SHARE_IDLE: begin
          if (split_wait && !split_busy) begin
            share_state_q <= SHARE_MUL;
          end
        end
        SHARE_MUL: begin
          if (share_level_q == top_level) begin
            share_state_q <= SHARE_IDLE;
          end else begin
            share_state_q <= SHARE_SUM;
          end
        end
        SHARE_SUM: begin
          share_state_q <= SHARE_DIVIDE;
        end
        SHARE_DIVIDE: begin
          if (!split_busy) begin
            share_state_q <= SHARE_MUL;
          end
        end
        default: begin
          share_state_q <= SHARE_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (split_wait && !split_busy) begin
      rest_q        <= split_quotient;
      share_level_q <= '0;
    end else if (share_write) begin
      // The top level takes all that is left, so the rest is cleared instead of subtracted. That
      // keeps the state decode off the carry chain.
      rest_q        <= (share_state_q == SHARE_MUL) ? '0 : rest_q - split_quotient;
      share_level_q <= share_level_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_share_done_q <= 1'b0;
    end else if (record_start) begin
      first_share_done_q <= 1'b0;
    end else if (share_write && share_level_q == '0) begin
      first_share_done_q <= 1'b1;
    end
  end

  assign busy        = split_busy;
  assign idle        = (share_state_q == SHARE_IDLE);
  assign first_done  = first_share_done_q;
  assign share_level = share_level_q;

endmodule
