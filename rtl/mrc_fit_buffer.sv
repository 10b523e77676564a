// Fit buffer of a level's history entries and the read of one pass over them.
module mrc_fit_buffer
  import mrc_pkg::*;
#(
    parameter int unsigned FIT_S_W = 24,
    parameter int unsigned FIT_A_W = 27,
    parameter int unsigned FIT_B_W = 23
) (
    input logic clk,
    input logic rst_n,

    // Fill
    input logic               fill_valid,
    input logic [        4:0] fill_addr,   // {half, entry}
    input logic [FIT_S_W-1:0] fill_bits,   // S, u20.4
    input logic [FIT_A_W-1:0] fill_a,      // sqrt(VOD)/Q, u.16
    input logic [FIT_B_W-1:0] fill_b,      // sqrt(MAD)/Q, u.16
    input logic [  MAD_W-1:0] fill_mad,
    input logic [  VOD_W-1:0] fill_vod,

    // Pass
    input logic       launch,
    input logic       half,
    input logic [4:0] count,

    output logic               entry_valid,
    output logic               entry_last,
    output logic [FIT_S_W-1:0] entry_bits,
    output logic [FIT_A_W-1:0] entry_a,
    output logic [FIT_B_W-1:0] entry_b,
    output logic [  MAD_W-1:0] entry_mad,
    output logic [  VOD_W-1:0] entry_vod
);

  localparam int unsigned ENTRY_W = FIT_S_W + FIT_A_W + FIT_B_W + MAD_W + VOD_W;
  localparam int unsigned BUFFER_DEPTH = 2 * HISTORY_DEPTH;

  logic issue_active_q;
  logic [3:0] issue_index_q;
  logic issue_last;
  logic [ENTRY_W-1:0] buffer_rdata;
  logic read_valid_q;
  logic read_last_q;
  logic entry_valid_q;
  logic entry_last_q;
  logic [ENTRY_W-1:0] entry_q;

  // BUFFER
  // Two halves, so the front end fills the next job's entries while a pass
  // reads the current ones.
  mrc_ram_1r1w #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .clk  (clk),
      .re   (issue_active_q),
      .raddr({half, issue_index_q}),
      .rdata(buffer_rdata),
      .we   (fill_valid),
      .waddr(fill_addr),
      .wdata({fill_bits, fill_a, fill_b, fill_mad, fill_vod})
  );

  // READ
  assign issue_last = issue_active_q && (issue_index_q == 4'(count - 1'b1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active_q <= 1'b0;
      read_valid_q   <= 1'b0;
      entry_valid_q  <= 1'b0;
    end else begin
      if (launch) begin
        issue_active_q <= 1'b1;
      end else if (issue_last) begin
        issue_active_q <= 1'b0;
      end
      read_valid_q  <= issue_active_q;
      entry_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      issue_index_q <= '0;
    end else if (issue_active_q) begin
      issue_index_q <= issue_index_q + 1'b1;
    end
    if (issue_active_q) begin
      read_last_q <= issue_last;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      entry_last_q <= read_last_q;
      entry_q      <= buffer_rdata;
    end
  end

  assign entry_valid = entry_valid_q;
  assign entry_last = entry_last_q;
  assign {entry_bits, entry_a, entry_b, entry_mad, entry_vod} = entry_q;

endmodule
