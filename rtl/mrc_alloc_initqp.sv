// Initial QP of a stream from the thresholds of its resolution class.
module mrc_alloc_initqp
  import mrc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                       start_valid,
    input logic [        1:0]                         res_class,
    input logic [BLOCK_W-1:0]                         blocks,
    input logic [FBITS_W-1:0]                         bits_per_frame,
    input logic [        2:0][     4:0][THRESH_W-1:0] thresholds,      // [class][threshold]
    input logic [        5:0][QP_W-1:0]               qps,

    output logic            busy,
    output logic [QP_W-1:0] init_qp
);

  localparam int unsigned CLASS_COUNT = 3;
  localparam int unsigned THRESH_COUNT = 5;
  localparam int unsigned THRESH_INDEX_W = 3;
  localparam int unsigned PRODUCT_W = THRESH_W + BLOCK_W;
  localparam logic [1:0] LAST_CLASS = 2'(CLASS_COUNT - 1);

  logic count_busy_q;
  logic product_valid_q;
  logic [THRESH_INDEX_W-1:0] thresh_index_q;
  logic [1:0] thresh_class;
  logic [THRESH_W-1:0] thresh_value;
  logic [PRODUCT_W-1:0] product_q;
  logic [THRESH_INDEX_W-1:0] thresh_met_q;

  // THRESHOLD SELECT
  // Indices past the tables read zero instead of running off their ends.
  // Such a read is never used, because the class is clamped, a threshold is
  // read only below index five and at most five thresholds are met.
  assign thresh_class = (res_class > LAST_CLASS) ? LAST_CLASS : res_class;

  always_comb begin
    thresh_value = '0;
    for (int c = 0; c < CLASS_COUNT; c++) begin
      for (int t = 0; t < THRESH_COUNT; t++) begin
        if (thresh_class == 2'(c) && thresh_index_q == THRESH_INDEX_W'(t)) begin
          thresh_value = thresholds[c][t];
        end
      end
    end
  end

  always_comb begin
    init_qp = '0;
    for (int t = 0; t <= THRESH_COUNT; t++) begin
      if (thresh_met_q == THRESH_INDEX_W'(t)) begin
        init_qp = qps[t];
      end
    end
  end

  // THRESHOLD COUNT
  // One multiplier walks the five thresholds of the class, and the compare
  // runs a cycle behind it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_busy_q    <= 1'b0;
      product_valid_q <= 1'b0;
    end else begin
      if (start_valid) begin
        count_busy_q <= 1'b1;
      end else if (count_busy_q && thresh_index_q == THRESH_INDEX_W'(THRESH_COUNT - 1)) begin
        count_busy_q <= 1'b0;
      end
      product_valid_q <= count_busy_q;
    end
  end

  always_ff @(posedge clk) begin
    if (start_valid) begin
      thresh_index_q <= '0;
    end else if (count_busy_q) begin
      thresh_index_q <= thresh_index_q + 1'b1;
    end
    if (count_busy_q) begin
      product_q <= thresh_value * blocks;
    end
  end

  always_ff @(posedge clk) begin
    if (start_valid) begin
      thresh_met_q <= '0;
    end else if (product_valid_q && bits_per_frame >= FBITS_W'(product_q)) begin
      thresh_met_q <= thresh_met_q + 1'b1;
    end
  end

  assign busy = count_busy_q || product_valid_q;

endmodule
