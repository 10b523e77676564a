// Decision order, decision latency and claim drain checks bound into mrc_md_top.
module mrc_md_top_checker
  import mrc_md_pkg::*;
#(
    parameter int unsigned NUM_PORTS = MD_DEF_NUM_PORTS
) (
    input logic clk,
    input logic rst_n,

    input logic         [NUM_PORTS-1:0]                   pipe_md_beat_valid,
    input logic         [NUM_PORTS-1:0]                   md_pipe_beat_ready,
    input mrc_md_beat_t [NUM_PORTS-1:0]                   pipe_md_beat,
    input logic         [NUM_PORTS-1:0]                   md_pipe_dec_valid,
    input logic         [NUM_PORTS-1:0]                   pipe_md_dec_ready,
    input mrc_md_dec_t  [NUM_PORTS-1:0]                   md_pipe_dec,
    input logic         [NUM_PORTS-1:0][MD_NUM_BANKS-1:0] port_regs_claim
);

  logic armed;

  mrc_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned ECHO_DEPTH = 16;  // above the eight blocks a port can hold
  localparam int unsigned ECHO_INDEX_W = $clog2(ECHO_DEPTH);
  localparam int unsigned DECISION_LIMIT = 24;  // cycles from closing beat to decision, specification's
  localparam int unsigned HOLD_STAGES = MD_BANK_HOLD - 1;

  typedef struct packed {
    logic [MD_STREAM_W-1:0] stream;
    logic [MD_FRAME_W-1:0] frame;
    logic [MD_BLOCK_W-1:0] block;
  } echo_t;

  logic [NUM_PORTS-1:0] decision_late;  // a decision missed the limit, per port

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic beat_accept;
    logic first_accept;
    logic dec_take;
    logic open_q;
    logic open_next;
    logic [1:0] closes;  // blocks closed by this cycle's beat
    logic [COUNT_W-1:0] accepted_q;
    logic [COUNT_W-1:0] closed_q;
    logic [COUNT_W-1:0] taken_q;
    logic [COUNT_W-1:0] closed_through;
    logic [COUNT_W-1:0] decided;
    echo_t echo_q[ECHO_DEPTH];
    echo_t dec_echo;

    assign beat_accept = pipe_md_beat_valid[port] && md_pipe_beat_ready[port];
    assign first_accept = beat_accept && pipe_md_beat[port].first;
    assign dec_take = md_pipe_dec_valid[port] && pipe_md_dec_ready[port];
    assign open_next = (beat_accept && (pipe_md_beat[port].first || open_q)) ?
        !pipe_md_beat[port].last : open_q;
    assign closes = 2'(beat_accept && open_q && (pipe_md_beat[port].first ||
        pipe_md_beat[port].last)) + 2'(first_accept && pipe_md_beat[port].last);
    assign closed_through = closed_q + COUNT_W'(closes);
    assign decided = taken_q + COUNT_W'(md_pipe_dec_valid[port]);
    assign dec_echo = '{
            stream: md_pipe_dec[port].stream,
            frame: md_pipe_dec[port].frame,
            block: md_pipe_dec[port].block
        };

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_q     <= 1'b0;
        accepted_q <= '0;
        closed_q   <= '0;
        taken_q    <= '0;
      end else begin
        open_q     <= open_next;
        accepted_q <= accepted_q + COUNT_W'(first_accept);
        closed_q   <= closed_through;
        taken_q    <= taken_q + COUNT_W'(dec_take);
      end
    end

    always_ff @(posedge clk) begin
      if (first_accept) begin
        echo_q[accepted_q[ECHO_INDEX_W-1:0]] <= '{
            stream: pipe_md_beat[port].header.stream,
            frame: pipe_md_beat[port].header.frame,
            block: pipe_md_beat[port].header.block
        };
      end
    end

    // ORDER AND EXACTLY ONCE
    a_dec_has_block :
    assert property (@(posedge clk) disable iff (!armed)
        md_pipe_dec_valid[port] |-> accepted_q != taken_q)
    else $error("mrc_md_top_checker: port %0d shows a decision with no block waiting", port);

    a_dec_in_order :
    assert property (@(posedge clk) disable iff (!armed)
        md_pipe_dec_valid[port] |-> dec_echo == echo_q[taken_q[ECHO_INDEX_W-1:0]])
    else
      $error(
          "mrc_md_top_checker: port %0d decision for block %0d out of order",
          port,
          $sampled(
              md_pipe_dec[port].block
          )
      );

    // DECISION LATENCY
    // Blocks close and decide in order, so a block closed in cycle c has its
    // decision shown by c + 24 when the decisions shown or taken by then
    // cover every block closed up to c. The closes, the decision port's
    // ready and the count of closed blocks are kept for 24 cycles in delay
    // lines, and the flag is held at module level, because Verilator mixed
    // up the generate-local terms of a property with $past and repetition
    // across the instances of this loop.
    logic [DECISION_LIMIT-1:0] close_history_q;  // bit i: a block closed i + 1 cycles ago
    logic [DECISION_LIMIT-1:0] ready_history_q;
    logic [COUNT_W-1:0] through_history_q[DECISION_LIMIT];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        close_history_q <= '0;
        ready_history_q <= '0;
      end else begin
        close_history_q <= {close_history_q[DECISION_LIMIT-2:0], closes != '0};
        ready_history_q <= {ready_history_q[DECISION_LIMIT-2:0], pipe_md_dec_ready[port]};
      end
    end

    always_ff @(posedge clk) begin
      through_history_q[0] <= closed_through;
      for (int age = 1; age < DECISION_LIMIT; age++) begin
        through_history_q[age] <= through_history_q[age-1];
      end
    end

    assign decision_late[port] = close_history_q[DECISION_LIMIT-1] && (&ready_history_q) &&
        ($signed(COUNT_W'(through_history_q[DECISION_LIMIT-1] - decided)) > 0);

    // BANK CLAIMS
    // With no block open after cycle c and no first beat in the next 16
    // cycles, every claim of the port is released by c + 17.
    for (genvar bank = 0; bank < MD_NUM_BANKS; bank++) begin : g_bank
      logic [MD_CLAIM_W-1:0] claim_count;
      logic [1:0] release_due;

      assign claim_count = mrc_md_top.g_port[port].u_port.claim_count_q[bank];
      assign release_due = mrc_md_top.g_port[port].u_port.release_q[HOLD_STAGES-1][bank];

      a_claim_no_underflow :
      assert property (@(posedge clk) disable iff (!armed)
          MD_CLAIM_W'(release_due) <= claim_count)
      else
        $error(
            "mrc_md_top_checker: port %0d bank %0d releases %0d of %0d claims",
            port,
            bank,
            $sampled(
                release_due
            ),
            $sampled(
                claim_count
            )
        );

      a_claim_drains :
      assert property (@(posedge clk) disable iff (!armed)
          !open_next ##1 !first_accept [* MD_BANK_HOLD] |=>
          claim_count == '0 && !port_regs_claim[port][bank])
      else
        $error(
            "mrc_md_top_checker: port %0d bank %0d still claimed %0d cycles after the last block",
            port,
            bank,
            MD_BANK_HOLD + 1
        );
    end

    // COVERAGE
    c_claim_drains :
    cover property (@(posedge clk) disable iff (!armed)
        !open_next && port_regs_claim[port] != '0 ##1 !first_accept [* MD_BANK_HOLD]);

    c_decision_in_time :
    cover property (@(posedge clk) disable iff (!armed)
        closes == 2'd2 && pipe_md_dec_ready[port] ##1 pipe_md_dec_ready[port] [* DECISION_LIMIT-1]);
  end

  a_decision_in_time :
  assert property (@(posedge clk) disable iff (!armed) decision_late == '0)
  else $error("mrc_md_top_checker: decision later than %0d cycles on ports %b", DECISION_LIMIT,
              $sampled(decision_late));

endmodule

bind mrc_md_top mrc_md_top_checker #(
    .NUM_PORTS(NUM_PORTS)
) u_mrc_md_top_checker (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .pipe_md_beat_valid(pipe_md_beat_valid),
    .md_pipe_beat_ready(md_pipe_beat_ready),
    .pipe_md_beat      (pipe_md_beat),
    .md_pipe_dec_valid (md_pipe_dec_valid),
    .pipe_md_dec_ready (pipe_md_dec_ready),
    .md_pipe_dec       (md_pipe_dec),
    .port_regs_claim   (port_regs_claim)
);
