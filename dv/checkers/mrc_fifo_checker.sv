// Protocol and occupancy checks bound into every mrc_fifo.
module mrc_fifo_checker #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push_valid,
    input logic               push_ready,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop_valid,
    input logic               pop_ready,
    input logic [  WIDTH-1:0] pop_data,
    input logic [COUNT_W-1:0] count
);

  logic armed;

  mrc_checker_arm u_arm (
      .clk    (clk),
      .rst_n  (rst_n),
      .armed  (armed)
  );

  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic push_fire;
  logic pop_fire;
  logic [COUNT_W-1:0] count_next_q;  // count expected after this cycle's transfers
  logic [WIDTH-1:0] pop_data_q;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  always_ff @(posedge clk) begin
    count_next_q <= count + COUNT_W'(push_fire) - COUNT_W'(pop_fire);
    pop_data_q   <= pop_data;
  end

  // FULL AND EMPTY
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!armed) (count == FULL_COUNT) |-> !push_fire)
  else $error("mrc_fifo_checker: push accepted while full");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!armed) (count == '0) |-> !pop_fire)
  else $error("mrc_fifo_checker: pop while empty");

  // OCCUPANCY
  // The count cannot pass the depth when DEPTH + 1 is a power of two.
  if (DEPTH + 1 < (1 << COUNT_W)) begin : g_count_range
    a_count_in_range :
    assert property (@(posedge clk) disable iff (!armed) count <= FULL_COUNT)
    else $error("mrc_fifo_checker: count %0d above depth", count);
  end

  a_count_follows_transfers :
  assert property (@(posedge clk) disable iff (!armed) 1'b1 |=> count == count_next_q)
  else $error("mrc_fifo_checker: count does not follow push and pop");

  a_ready_matches_count :
  assert property (@(posedge clk) disable iff (!armed) push_ready == (count != FULL_COUNT))
  else $error("mrc_fifo_checker: push_ready disagrees with count");

  a_valid_matches_count :
  assert property (@(posedge clk) disable iff (!armed) pop_valid == (count != '0))
  else $error("mrc_fifo_checker: pop_valid disagrees with count");

  // POINTERS
  // The write pointer leads the read pointer by the count, modulo the depth.
  a_pointers_follow_count :
  assert property (@(posedge clk) disable iff (!armed)
      32'(mrc_fifo.read_index_q) < DEPTH && 32'(mrc_fifo.write_index_q) ==
          (32'(mrc_fifo.read_index_q) + 32'(count)) % DEPTH)
  else $error("mrc_fifo_checker: write pointer is not the read pointer plus the count");

  // HEAD HOLD
  a_head_held :
  assert property (@(posedge clk) disable iff (!armed)
      pop_valid && !pop_ready |=> pop_valid && pop_data === pop_data_q)
  else $error("mrc_fifo_checker: head entry changed before it was popped");

endmodule

bind mrc_fifo mrc_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_mrc_fifo_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count)
);
