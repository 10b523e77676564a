// ROUND-ROBIN SERVICE OF THE PORTS
// Every port carries 16 streams, and a stream sends again only once its request is answered. A
// port in the backlog sends whenever one of its streams is free, so its request FIFO does not run
// dry and each request is eligible long before the one ahead of it is answered. A port joins
// again only once every request it sent is answered, so that every join starts from an idle port.
localparam int TURN_BLOCKS = 8192;

bit [NUM_PORTS-1:0] turn_backlog;

function automatic bit port_idle(int p);
  return port_request[p] == null && expect_queue[p].size() == 0;
endfunction

// Ports that join begin in one cycle, in the same cycle as the others leave.
task automatic change_backlog(bit [NUM_PORTS-1:0] joining, bit [NUM_PORTS-1:0] leaving);
  for (int p = 0; p < NUM_PORTS; p++) begin
    while (joining[p] && !port_idle(p)) @(negedge clk);
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (leaving[p]) port_spacing[p] = 0;
    if (joining[p]) begin
      port_spacing[p] = 1;
      port_next_slot[p] = cycle;
    end
  end
  turn_backlog = (turn_backlog & ~leaving) | joining;
  $display("@%0d backlog on ports %b", cycle, turn_backlog);
endtask

task automatic drain_backlog();
  change_backlog('0, '1);
  wait_quiet();
endtask

task automatic test_port_turns();
  int hold;
  int steps;
  int p;

  hold = 800;
  steps = 60;
  void'($value$plusargs("hold=%d", hold));
  void'($value$plusargs("steps=%d", steps));
  reset_block();
  set_guard(30000);
  setup_streams(0, NUM_STREAMS, TURN_BLOCKS);
  for (int q = 0; q < NUM_PORTS; q++) port_spacing[q] = 0;
  one_request_per_stream = 1'b1;
  start_traffic(0, NUM_STREAMS, 1, FE_OFF);
  turn_reset();
  turn_check = 1'b1;

  // two ports from idle, then a third and a fourth join
  change_backlog(4'b0101, '0);
  wait_cycles(hold);
  change_backlog(4'b0010, '0);
  wait_cycles(hold);
  change_backlog(4'b1000, '0);
  wait_cycles(hold);

  // ports leave, and one joins as another leaves
  change_backlog('0, 4'b0001);
  wait_cycles(hold);
  change_backlog('0, 4'b0100);
  wait_cycles(hold);
  change_backlog(4'b0001, 4'b1000);
  wait_cycles(hold);
  change_backlog(4'b0100, 4'b0010);
  wait_cycles(hold);
  drain_backlog();

  // four ports from idle, two leave and the other two join in their place
  change_backlog(4'b1111, '0);
  wait_cycles(hold);
  change_backlog('0, 4'b1010);
  wait_cycles(hold);
  change_backlog(4'b1010, 4'b0101);
  wait_cycles(hold);
  drain_backlog();

  // three ports from idle
  change_backlog(4'b1011, '0);
  wait_cycles(hold);
  drain_backlog();

  // random joins and leaves, some closer together than a response takes
  for (int step = 0; step < steps; step++) begin
    p = int'(mix32(mix32(tb_seed, 71), 2 * step) % NUM_PORTS);
    if (turn_backlog[p]) change_backlog('0, NUM_PORTS'(1) << p);
    else if (port_idle(p)) change_backlog(NUM_PORTS'(1) << p, '0);
    wait_cycles(16 + int'(mix32(mix32(tb_seed, 71), 2 * step + 1) % 385));
  end
  drain_backlog();
  turn_check = 1'b0;

  $display("responses judged with 2, 3 and 4 ports waiting eligible: %0d, %0d, %0d",
           turn_checks[2], turn_checks[3], turn_checks[4]);
  $display("first requests of ports that joined a running backlog: %0d, responses out of turn: %0d",
           turn_joins, turn_faults);
  for (int n = 2; n <= NUM_PORTS; n++) begin
    if (turn_checks[n] == 0) begin
      note_mismatch($sformatf("no response judged with %0d ports waiting eligible", n));
    end
  end
  if (turn_joins == 0) note_mismatch("no port joined a running backlog");
  check_registers(0, NUM_STREAMS);
endtask
