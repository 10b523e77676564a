// TURN ORDER OF PORT SERVICE
// A port's oldest unanswered request is eligible from 4 cycles after the later of its acceptance
// and the response to the last earlier request of its stream on any port. From the cycle it is
// both eligible and the oldest of its port until it is answered, every other port may answer at
// most one request. A response in the cycle of its answer does not come before it.
class turn_request;
  longint accepted;
  int stream;
  longint eligible = -1;  // -1 while the earlier request of the stream is unanswered
  longint answered = -1;
  bit joined;  // accepted on an idle port while another port waited
  turn_request next_of_stream;
endclass

bit turn_check;
turn_request turn_queue[NUM_PORTS][$];
turn_request turn_stream_last[NUM_STREAMS];
longint turn_oldest_since[NUM_PORTS];
int turn_ahead[NUM_PORTS][NUM_PORTS];  // [p][q]: answers of port q while p's oldest waits
longint turn_checks[NUM_PORTS + 1];  // responses, by the ports with an open window
longint turn_joins;
int turn_faults;

function automatic void turn_reset();
  for (int p = 0; p < NUM_PORTS; p++) begin
    turn_queue[p].delete();
    turn_oldest_since[p] = -1;
  end
  for (int s = 0; s < NUM_STREAMS; s++) turn_stream_last[s] = null;
  for (int n = 0; n <= NUM_PORTS; n++) turn_checks[n] = 0;
  turn_joins = 0;
  turn_faults = 0;
endfunction

// First cycle in which the port's oldest request is eligible and the oldest, or -1.
function automatic longint turn_window(int p);
  turn_request head;
  if (turn_queue[p].size() == 0) return -1;
  head = turn_queue[p][0];
  if (head.eligible < 0) return -1;
  return head.eligible > turn_oldest_since[p] ? head.eligible : turn_oldest_since[p];
endfunction

function automatic void turn_new_oldest(int p, longint since);
  turn_oldest_since[p] = since;
  for (int q = 0; q < NUM_PORTS; q++) turn_ahead[p][q] = 0;
endfunction

function automatic void turn_fault(int p, int s, string text);
  turn_faults++;
  if (turn_faults == 1) begin
    $display("first response out of turn @%0d: port %0d stream %0d", cycle, p, s);
  end
  note_mismatch($sformatf("port %0d stream %0d answered out of turn: %s", p, s, text));
endfunction

// OBSERVE A CYCLE
function automatic void observe_turns(longint ended);
  bit answered[NUM_PORTS];
  longint window[NUM_PORTS];
  bit waiting[NUM_PORTS];
  turn_request item;
  turn_request earlier;
  int open;
  int s;
  bit others_waiting;

  // responses, judged on the windows as they stood before this cycle
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (mrc_pipe_rsp_valid[p] && !pipe_mrc_rsp_ready[p]) begin
      note_mismatch($sformatf("port %0d: response held back while the turn order is judged", p));
    end
    answered[p] = mrc_pipe_rsp_valid[p] && pipe_mrc_rsp_ready[p] && turn_queue[p].size() > 0;
    window[p] = turn_window(p);
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (!answered[p]) continue;
    s = int'(mrc_pipe_rsp[p].stream);
    open = 1;
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (q == p || answered[q] || window[q] < 0 || window[q] > ended) continue;
      open++;
      turn_ahead[q][p]++;
      if (turn_ahead[q][p] > 1) begin
        item = turn_queue[q][0];
        turn_fault(p, s, $sformatf({"port %0d has waited since @%0d with its oldest request ",
                                    "(stream %0d, accepted @%0d, eligible @%0d%s), and this is ",
                                    "port %0d's answer number %0d since then"}, q, window[q],
                                   item.stream, item.accepted, item.eligible,
                                   item.joined ? ", joining a running backlog" : "", p,
                                   turn_ahead[q][p]));
      end
    end
    turn_checks[open]++;
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (!answered[p]) continue;
    item = turn_queue[p].pop_front();
    item.answered = ended;
    if (item.joined) turn_joins++;
    if (item.next_of_stream != null) item.next_of_stream.eligible = ended + 4;
    turn_new_oldest(p, ended + 1);
  end

  // requests, in port order as the model takes them
  for (int p = 0; p < NUM_PORTS; p++) waiting[p] = turn_queue[p].size() > 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (!(pipe_mrc_req_valid[p] && mrc_pipe_req_ready[p])) continue;
    s = int'(pipe_mrc_req[p].stream);
    item = new();
    item.accepted = ended;
    item.stream = s;
    earlier = turn_stream_last[s];
    if (earlier == null || earlier.answered >= 0) item.eligible = ended + 4;
    else earlier.next_of_stream = item;
    turn_stream_last[s] = item;
    if (!waiting[p]) begin
      others_waiting = 1'b0;
      for (int q = 0; q < NUM_PORTS; q++) others_waiting |= q != p && waiting[q];
      item.joined = others_waiting;
      turn_new_oldest(p, ended + 1);
    end
    turn_queue[p].push_back(item);
  end
endfunction
