// Synchronous FIFO held in flops.
module mrc_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_valid,
    output logic               push_ready,
    input  logic [  WIDTH-1:0] push_data,
    output logic               pop_valid,
    input  logic               pop_ready,
    output logic [  WIDTH-1:0] pop_data,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  if (DEPTH < 2) begin : g_depth_check
    $error("mrc_fifo: DEPTH must be at least 2");
  end

  logic [WIDTH-1:0] entry_q[DEPTH];
  logic [INDEX_W-1:0] write_index_q;
  logic [INDEX_W-1:0] read_index_q;
  logic [COUNT_W-1:0] count_q;
  logic push_fire;
  logic pop_fire;

  // HANDSHAKES
  assign push_ready = (count_q != FULL_COUNT);
  assign pop_valid  = (count_q != '0);
  assign push_fire  = push_valid && push_ready;
  assign pop_fire   = pop_valid && pop_ready;

  // STORAGE
  always_ff @(posedge clk) begin
    if (push_fire) begin
      entry_q[write_index_q] <= push_data;
    end
  end

  // An AND-OR select keeps a non-power-of-two depth free of reads past the end.
  always_comb begin
    pop_data = '0;
    for (int index = 0; index < DEPTH; index++) begin
      if (read_index_q == INDEX_W'(index)) begin
        pop_data = entry_q[index];
      end
    end
  end

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index_q <= '0;
    end else if (push_fire) begin
      write_index_q <= (write_index_q == LAST_INDEX) ? '0 : write_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_index_q <= '0;
    end else if (pop_fire) begin
      read_index_q <= (read_index_q == LAST_INDEX) ? '0 : read_index_q + 1'b1;
    end
  end

  // OCCUPANCY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push_fire != pop_fire) begin
      count_q <= push_fire ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  assign count = count_q;

endmodule
