module mrc_ledger_m14_agree
  import mrc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 4
) (
    input logic                                       clk,
    input logic [(NUM_STREAMS > 1 ? $clog2(NUM_STREAMS) : 1)-1:0] watch_stream,
    input logic                                       query_valid,
    input logic [STREAM_W-1:0]                        query_stream,
    input logic                                       query_holds,
    input logic                                       query_slot,
    input logic [NUM_STREAMS-1:0][1:0]                slot_done,
    input logic [NUM_STREAMS-1:0][1:0]                slot_timed_out,
    input logic [NUM_STREAMS-1:0][1:0][FBITS_W-1:0]   slot_out_alloc
);

  localparam int unsigned INDEX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;

  logic [INDEX_W-1:0] query_index;
  logic old_timed_out;
  logic new_timed_out;
  logic [FBITS_W-1:0] old_added;
  logic [FBITS_W-1:0] new_added;
  logic read_by_fit;

  assign query_index = INDEX_W'(query_stream);
  assign old_timed_out = query_holds && slot_timed_out[query_index][query_slot];
  assign new_timed_out = query_holds || slot_timed_out[query_index][query_slot];
  assign old_added = old_timed_out ? slot_out_alloc[query_index][query_slot] : '0;
  assign new_added = new_timed_out ? slot_out_alloc[query_index][query_slot] : '0;

  // The fit takes the bits only from an answer that shows the frame closed,
  // and never reads the timed-out flag.
  assign read_by_fit = query_valid && query_stream == STREAM_W'(watch_stream) && query_holds &&
      slot_done[query_index][query_slot];

  // AGREEMENT WHERE THE FIT READS THE BITS
  a_bits_agree :
  assert property (@(posedge clk) !read_by_fit || old_added == new_added);

endmodule

bind mrc_ledger_formal mrc_ledger_m14_agree #(
    .NUM_STREAMS(NUM_STREAMS)
) u_m14_agree (
    .clk           (clk),
    .watch_stream  (watch_stream_q),
    .query_valid   (fit_ledger_query_valid),
    .query_stream  (fit_ledger_query_stream),
    .query_holds   (u_ledger.query_holds),
    .query_slot    (u_ledger.query_slot),
    .slot_done     (u_ledger.slot_done),
    .slot_timed_out(u_ledger.slot_timed_out),
    .slot_out_alloc(u_ledger.slot_out_alloc)
);
