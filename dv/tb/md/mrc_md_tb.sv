module mrc_md_tb #(
    parameter int NUM_PORTS   = 4,
    parameter int NUM_STREAMS = 64
);
  import mrc_md_pkg::*;

  localparam int REPORT_LIMIT = 40;  // failures printed before the rest are only counted
  localparam int LATENCY_LIMIT = 24;  // decision valid after the closing beat, specification's
  localparam int CREDITS = MD_DEC_DEPTH;

  `include "md_model_dpi.svh"

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  // Power-on reset falls before the first edge, so the asynchronous reset sees an edge even when
  // the engine starts from a random state.
  initial begin
    #0.5 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  end

  // DUT PORTS
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [15:0] apb_paddr = '0;
  logic [31:0] apb_pwdata = '0;
  logic [3:0] apb_pstrb = '0;
  logic [2:0] apb_pprot = '0;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;

  logic [NUM_PORTS-1:0] pipe_md_beat_valid = '0;
  logic [NUM_PORTS-1:0] md_pipe_beat_ready;
  mrc_md_beat_t [NUM_PORTS-1:0] pipe_md_beat = '0;
  logic [NUM_PORTS-1:0] md_pipe_dec_valid;
  logic [NUM_PORTS-1:0] pipe_md_dec_ready = '0;
  mrc_md_dec_t [NUM_PORTS-1:0] md_pipe_dec;
  logic md_host_irq;

  // A synthesized netlist has no parameters and is built at the package sizes.
`ifdef MRC_GATES
  mrc_md_top u_dut (
`else
  mrc_md_top #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_dut (
`endif
      .clk               (clk),
      .rst_n             (rst_n),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_paddr         (apb_paddr),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_pprot         (apb_pprot),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .pipe_md_beat_valid(pipe_md_beat_valid),
      .md_pipe_beat_ready(md_pipe_beat_ready),
      .pipe_md_beat      (pipe_md_beat),
      .md_pipe_dec_valid (md_pipe_dec_valid),
      .pipe_md_dec_ready (pipe_md_dec_ready),
      .md_pipe_dec       (md_pipe_dec),
      .md_host_irq       (md_host_irq)
  );

  `include "md_tb_types.svh"

  // RUN STATE
  string test_name;
  int unsigned tb_seed;
  longint cycle = 0;  // cycle now running, 0 the first after reset release
  bit in_reset = 1'b1;
  int release_edges;
  longint total_edges;
  longint watchdog_edges = 3_000_000;
  int failures;
  int resets_released;
  bit reset_noise;  // every input asks for a transfer while in reset

  // BEAT DRIVERS
  md_block_t port_queue[NUM_PORTS][$];
  md_block_t port_block[NUM_PORTS];  // block being sent
  bit port_busy[NUM_PORTS];  // port_block has beats left
  int port_beat[NUM_PORTS];  // next beat of port_block
  bit port_offer[NUM_PORTS];  // a beat is driven with valid
  int port_gap_left[NUM_PORTS];
  int port_gap_percent[NUM_PORTS];
  int port_ready_percent[NUM_PORTS];
  int port_ready_stretch[NUM_PORTS];
  int port_ready_left[NUM_PORTS];

  // PORT OBSERVATION
  bit port_inside[NUM_PORTS];  // a block is open
  int port_open_beats[NUM_PORTS];  // beats of the open block so far
  bit port_early[NUM_PORTS];  // the cycle before accepted an early first beat
  md_pending_t pending[NUM_PORTS][$];  // accepted first beats without a decision taken
  longint ready_low_cycle[NUM_PORTS];  // last cycle with pipe_md_dec_ready low
  bit dec_held[NUM_PORTS];  // a decision was valid and not taken in the cycle before
  mrc_md_dec_t dec_held_value[NUM_PORTS];
  bit extra_noted[NUM_PORTS];

  // APB
  md_apb_t apb_queue[$];
  md_apb_t apb_now;
  int apb_state;  // 0 idle, 1 setup, 2 first access cycle, 3 waiting for pready
  int apb_wait;
  int apb_issued;
  md_apb_t apb_results[int];

  // COUNTS AND MEASUREMENTS
  longint beats_accepted;
  longint first_beats;
  longint decisions_checked;
  longint apb_checked;
  longint irq_checked;
  longint ready_checked;
  int status_seen[8];
  int latency_max[NUM_PORTS];
  int latency_min[NUM_PORTS];
  longint latency_sum[NUM_PORTS];
  int latency_count[NUM_PORTS];
  int latency_over;
  bit rate_window;
  bit rate_required;
  longint rate_offered[NUM_PORTS];
  longint rate_accepted[NUM_PORTS];
  longint rate_stalls[NUM_PORTS];
  longint rate_first[NUM_PORTS];
  longint rate_last[NUM_PORTS];
  longint rate_ready_low[NUM_PORTS];  // decision ready low cycles in the window
  longint beats_offered[NUM_PORTS];  // cycles with valid high out of reset
  longint port_accepted_total[NUM_PORTS];
  longint credit_empty_cycles[NUM_PORTS];  // cycles that began with no credit free
  bit record_on;
  md_dec_t records[$];

  `include "md_tb_api.svh"
  `include "md_tb_engine.svh"
  `include "md_tests_datapath.svh"
  `include "md_tests_control.svh"
  `include "md_tests_coverage.svh"
  `include "md_tb_coverage.svh"
  `include "md_tests_random.svh"

  // TEST SELECTION
  initial begin : main
    bit found;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", tb_seed)) tb_seed = 1;
    void'($value$plusargs("watchdog=%d", watchdog_edges));
    $display("test %s, stimulus seed %0d", test_name, tb_seed);
    process::self().srandom(tb_seed);
    md_defaults();
    wait (!in_reset);
    @(negedge clk);
    found = 1'b1;
    // Each test runs in a fork of its own, so that a compiler may build it on its own.
    case (test_name)
      "smoke": fork md_test_smoke(); join
      "full_load": fork md_test_full_load(); join
      "one_and_eight": fork md_test_one_and_eight(); join
      "qp_sweep": fork md_test_qp_sweep(); join
      "skip_vs_coded": fork md_test_skip_vs_coded(); join
      "identical_candidates": fork md_test_identical_candidates(); join
      "backpressure": fork md_test_backpressure(); join
      "random_init": fork md_test_random_init(); join
      "reset_mid_block": fork md_test_reset_mid_block(); join
      "reset_apb_straddle": fork md_test_reset_apb_straddle(); join
      "md_regs_header": fork md_test_regs_header(); join
      default: begin
        md_control_test(test_name, found);
        if (!found) md_coverage_test(test_name, found);
        if (!found) md_random_test(test_name, found);
      end
    endcase
    if (!found) md_fail($sformatf("unknown test name %s", test_name));
    md_finish();
  end

endmodule
