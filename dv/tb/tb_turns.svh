// TURN ORDER OF PORT SERVICE
// A port waits while it holds accepted requests without a response. Between two responses of
// a waiting port, every other port that waited all along and is in the turn answers exactly
// once. A port that begins to wait while no other port waits is in the turn at once. One that
// joins a running backlog is in the turn from its first response, because requests already
// inside the block answer ahead of it. Until then each other port may answer at most one more
// request than it held when the port began to wait.
bit turn_check;
int turn_unanswered[NUM_PORTS];
int turn_period[NUM_PORTS];  // waiting periods begun since reset
longint turn_wait_start[NUM_PORTS];
bit turn_in_turn[NUM_PORTS];
longint turn_answers[NUM_PORTS];
longint turn_last[NUM_PORTS];  // last response of the current period, -1 before the first
longint turn_seen_answers[NUM_PORTS][NUM_PORTS];  // answers of each port at that response
int turn_seen_period[NUM_PORTS][NUM_PORTS];  // -1 for a port that was not waiting
bit turn_seen_in_turn[NUM_PORTS][NUM_PORTS];
int turn_join_left[NUM_PORTS][NUM_PORTS];  // answers still allowed ahead of a joining port
int turn_join_held[NUM_PORTS][NUM_PORTS];
int turn_stream_open[NUM_STREAMS];
longint turn_checks[NUM_PORTS + 1];  // checked responses, by the ports in the turn
longint turn_joins;
int turn_faults;

function automatic void turn_reset();
  for (int p = 0; p < NUM_PORTS; p++) begin
    turn_unanswered[p] = 0;
    turn_period[p] = 0;
    turn_wait_start[p] = -1;
    turn_in_turn[p] = 1'b0;
    turn_answers[p] = 0;
    turn_last[p] = -1;
  end
  for (int s = 0; s < NUM_STREAMS; s++) turn_stream_open[s] = 0;
  for (int n = 0; n <= NUM_PORTS; n++) turn_checks[n] = 0;
  turn_joins = 0;
  turn_faults = 0;
endfunction

function automatic void turn_fault(int p, int s, string text);
  turn_faults++;
  if (turn_faults == 1) begin
    $display("first response out of turn @%0d: port %0d stream %0d", cycle, p, s);
  end
  note_mismatch($sformatf("port %0d stream %0d answered out of turn: %s", p, s, text));
endfunction

// CHECK ONE RESPONSE
// Runs on the state at the end of the previous cycle, before any response of this cycle counts.
function automatic void turn_judge(int p, int s);
  int in_turn;
  if (turn_last[p] >= 0) begin
    in_turn = 1;
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (q == p || turn_unanswered[q] == 0) continue;
      if (turn_seen_period[p][q] != turn_period[q] || !turn_seen_in_turn[p][q]) continue;
      in_turn++;
      if (turn_answers[q] == turn_seen_answers[p][q]) begin
        turn_fault(p, s, $sformatf({"port %0d, waiting since @%0d, owes an answer first, since ",
                                    "port %0d last answered @%0d"}, q, turn_wait_start[q], p,
                                   turn_last[p]));
      end
    end
    turn_checks[in_turn]++;
  end

  for (int q = 0; q < NUM_PORTS; q++) begin
    if (q == p || turn_unanswered[q] == 0 || turn_in_turn[q]) continue;
    turn_join_left[q][p]--;
    if (turn_join_left[q][p] < 0) begin
      turn_fault(p, s, $sformatf({"port %0d joined @%0d and has not answered, and port %0d held ",
                                  "%0d requests then, so at most %0d answers may come first"}, q,
                                 turn_wait_start[q], p, turn_join_held[q][p],
                                 turn_join_held[q][p] + 1));
    end
  end
endfunction

// OBSERVE A CYCLE
function automatic void observe_turns(longint ended);
  bit answered[NUM_PORTS];
  bit begun[NUM_PORTS];
  int answers;
  int s;
  bit others_waiting;

  // responses
  answers = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (mrc_pipe_rsp_valid[p] && !pipe_mrc_rsp_ready[p]) begin
      note_mismatch($sformatf("port %0d: response held back while the turn order is judged", p));
    end
    answered[p] = mrc_pipe_rsp_valid[p] && pipe_mrc_rsp_ready[p] && turn_unanswered[p] > 0;
    if (answered[p]) answers++;
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (!answered[p]) continue;
    s = int'(mrc_pipe_rsp[p].stream);
    if (answers > 1) turn_fault(p, s, $sformatf("%0d ports answered in one cycle", answers));
    turn_judge(p, s);
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (!answered[p]) continue;
    s = int'(mrc_pipe_rsp[p].stream);
    if (turn_stream_open[s] > 0) turn_stream_open[s]--;
    if (!turn_in_turn[p]) turn_joins++;
    turn_in_turn[p] = 1'b1;
    turn_answers[p]++;
    turn_unanswered[p]--;
    turn_last[p] = turn_unanswered[p] > 0 ? ended : -1;
  end

  // requests
  for (int p = 0; p < NUM_PORTS; p++) begin
    begun[p] = 1'b0;
    if (!(pipe_mrc_req_valid[p] && mrc_pipe_req_ready[p])) continue;
    s = int'(pipe_mrc_req[p].stream);
    if (turn_stream_open[s] > 0) begin
      note_mismatch($sformatf("port %0d: stream %0d sent a second request before its answer", p,
                              s));
    end
    turn_stream_open[s]++;
    begun[p] = turn_unanswered[p] == 0;
    turn_unanswered[p]++;
  end

  // periods begun
  others_waiting = 1'b0;
  for (int q = 0; q < NUM_PORTS; q++) others_waiting |= !begun[q] && turn_unanswered[q] > 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (!begun[p]) continue;
    turn_period[p]++;
    turn_wait_start[p] = ended;
    turn_last[p] = -1;
    turn_in_turn[p] = !others_waiting;
    for (int q = 0; q < NUM_PORTS; q++) begin
      turn_join_held[p][q] = turn_unanswered[q];
      turn_join_left[p][q] = turn_unanswered[q] + 1;
    end
  end

  // what each port that answered sees of the others
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (!answered[p] || turn_last[p] < 0) continue;
    for (int q = 0; q < NUM_PORTS; q++) begin
      turn_seen_answers[p][q] = turn_answers[q];
      turn_seen_period[p][q] = turn_unanswered[q] > 0 ? turn_period[q] : -1;
      turn_seen_in_turn[p][q] = turn_in_turn[q];
    end
  end
endfunction
