// TURN ORDER OF PORT SERVICE
// A request answered in cycle a was served in cycle a - 24. A port's oldest unserved request is
// eligible from 4 cycles after the later of its acceptance and the answer to the last earlier
// request of its stream on any port. From the cycle it is both eligible and the oldest unserved
// request of its port until it is served, every other port may be served at most once. Services
// are at least 4 cycles apart, so none shares the cycle of another.
localparam int TURN_ANSWER_DELAY = 24;
localparam int TURN_HISTORY = 4096;  // cycles of service history kept per port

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
longint turn_oldest_since[NUM_PORTS];  // oldest unanswered, for the count of waiting ports
longint turn_unserved_since[NUM_PORTS];  // oldest unserved, for the rule
longint turn_served[NUM_PORTS][$];  // service cycles, oldest first
longint turn_checks[NUM_PORTS + 1];  // responses, by the ports with an open window
longint turn_joins;
int turn_faults;

function automatic void turn_reset();
  for (int p = 0; p < NUM_PORTS; p++) begin
    turn_queue[p].delete();
    turn_served[p].delete();
    turn_oldest_since[p] = -1;
    turn_unserved_since[p] = -1;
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
endfunction

function automatic void turn_fault(int p, int s, string text);
  turn_faults++;
  if (turn_faults == 1) begin
    $display("first response out of turn @%0d: port %0d stream %0d", cycle, p, s);
  end
  note_mismatch($sformatf("port %0d stream %0d answered out of turn: %s", p, s, text));
endfunction

// Services of port q in cycles from first up to, not including, last.
function automatic int turn_services(int q, longint first, longint last);
  int count = 0;
  foreach (turn_served[q][n]) begin
    if (turn_served[q][n] >= first && turn_served[q][n] < last) count++;
  end
  return count;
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
  // count of the ports waiting when a response leaves
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (!answered[p]) continue;
    open = 1;
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (q == p || answered[q] || window[q] < 0 || window[q] > ended) continue;
      open++;
    end
    turn_checks[open]++;
  end

  // the rule, at the service cycle of each answer
  for (int p = 0; p < NUM_PORTS; p++) begin
    longint served;
    longint since;
    int count;
    if (!answered[p]) continue;
    s = int'(mrc_pipe_rsp[p].stream);
    item = turn_queue[p][0];
    served = ended - TURN_ANSWER_DELAY;
    since = (item.eligible > turn_unserved_since[p]) ? item.eligible : turn_unserved_since[p];
    if (item.eligible >= 0 && since < served) begin
      for (int q = 0; q < NUM_PORTS; q++) begin
        if (q == p) continue;
        count = turn_services(q, since, served);
        if (count > 1) begin
          turn_fault(p, s, $sformatf({"its request (accepted @%0d, eligible @%0d%s) waited from ",
                                      "@%0d to its service @%0d, and port %0d was served %0d ",
                                      "times in between"}, item.accepted, item.eligible,
                                     item.joined ? ", joining a running backlog" : "", since,
                                     served, q, count));
        end
      end
    end
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (!answered[p]) continue;
    item = turn_queue[p].pop_front();
    item.answered = ended;
    if (item.joined) turn_joins++;
    if (item.next_of_stream != null) item.next_of_stream.eligible = ended + 4;
    turn_new_oldest(p, ended + 1);
    turn_served[p].push_back(ended - TURN_ANSWER_DELAY);
    turn_unserved_since[p] = ended - TURN_ANSWER_DELAY + 1;
    while (turn_served[p].size() > 0 && turn_served[p][0] < ended - TURN_HISTORY) begin
      void'(turn_served[p].pop_front());
    end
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
      if (turn_unserved_since[p] < ended + 1) turn_unserved_since[p] = ended + 1;
    end
    turn_queue[p].push_back(item);
  end
endfunction
