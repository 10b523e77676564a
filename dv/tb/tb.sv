module tb;
  import mrc_pkg::*;

  localparam int NUM_PORTS = DEF_NUM_PORTS;
  localparam int NUM_STREAMS = DEF_NUM_STREAMS;
  localparam int TAG_COUNT = 1 << TAG_W;
  localparam int REPORT_LIMIT = 40;  // mismatch lines printed before the rest are only counted

  `include "mrc_model_dpi.svh"

  // Under a name of its own, so that it can sit beside the same import in the model's include
  // file.
  import "DPI-C" mrcm_protocol_faults = function int tb_model_faults();
  `include "tb_items.svh"

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  // Power-on reset falls before the first clock edge, so the asynchronous
  // reset sees an edge even when the design starts from a random state.
  initial #0.5 rst_n = 1'b0;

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

  logic [NUM_PORTS-1:0] pipe_mrc_req_valid = '0;
  logic [NUM_PORTS-1:0] mrc_pipe_req_ready;
  mrc_req_t [NUM_PORTS-1:0] pipe_mrc_req = '0;
  logic [NUM_PORTS-1:0] mrc_pipe_rsp_valid;
  logic [NUM_PORTS-1:0] pipe_mrc_rsp_ready = '0;
  mrc_rsp_t [NUM_PORTS-1:0] mrc_pipe_rsp;

  logic [NUM_PORTS-1:0] ec_mrc_fb_valid = '0;
  logic [NUM_PORTS-1:0] mrc_ec_fb_ready;
  mrc_fb_t [NUM_PORTS-1:0] ec_mrc_fb = '0;

  logic pipe_mrc_fe_valid = 1'b0;
  logic mrc_pipe_fe_ready;
  logic [NUM_STREAMS-1:0] pipe_mrc_fe_mask = '0;

  logic mrc_host_irq;

  // A synthesized netlist has no parameters and is built at the package sizes.
`ifdef MRC_GATES
  mrc_top u_dut (
`else
  mrc_top #(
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
      .pipe_mrc_req_valid(pipe_mrc_req_valid),
      .mrc_pipe_req_ready(mrc_pipe_req_ready),
      .pipe_mrc_req      (pipe_mrc_req),
      .mrc_pipe_rsp_valid(mrc_pipe_rsp_valid),
      .pipe_mrc_rsp_ready(pipe_mrc_rsp_ready),
      .mrc_pipe_rsp      (mrc_pipe_rsp),
      .ec_mrc_fb_valid   (ec_mrc_fb_valid),
      .mrc_ec_fb_ready   (mrc_ec_fb_ready),
      .ec_mrc_fb         (ec_mrc_fb),
      .pipe_mrc_fe_valid (pipe_mrc_fe_valid),
      .mrc_pipe_fe_ready (mrc_pipe_fe_ready),
      .pipe_mrc_fe_mask  (pipe_mrc_fe_mask),
      .mrc_host_irq      (mrc_host_irq)
  );

  // RUN STATE
  string test_name;
  int unsigned tb_seed;
  longint cycle = 0;  // TIMESTAMP of the cycle now running
  bit in_reset = 1'b1;
  int release_edges;
  longint total_edges;
  longint watchdog_edges = 2_000_000;
  int resets_released;
  int mismatches;
  int model_disagreements;
  int guard_cycles = 30000;
  int fb_timeout_cycles = 13000;
  real plant_noise = 0.15;
  int fb_delay_min;  // feedback after its response, or after acceptance while fb_delay_max is 0
  int fb_delay_max;

  // RANDOM-WALK PLANT
  bit walk_plant;
  real walk_base[NUM_STREAMS][int];  // MAD base per frame, u12.4 code
  real walk_xi1[NUM_STREAMS][int];
  real walk_sigma[NUM_STREAMS][int];
  real walk_xi2[NUM_STREAMS][int];

  // PORT STATE
  int port_spacing[NUM_PORTS];
  int port_phase[NUM_PORTS];
  int port_burst[NUM_PORTS];
  int port_burst_left[NUM_PORTS];
  longint port_next_slot[NUM_PORTS];
  int port_next_stream[NUM_PORTS];
  longint port_fb_offset[NUM_PORTS];
  int port_ready_percent[NUM_PORTS];
  block_item port_request[NUM_PORTS];
  block_item directed_queue[NUM_PORTS][$];
  block_item expect_queue[NUM_PORTS][$];
  block_item feedback_queue[NUM_PORTS][$];
  block_item held_queue[NUM_PORTS][$];
  feedback_item extra_queue[NUM_PORTS][$];
  feedback_item port_feedback[NUM_PORTS];
  block_item tag_holder[NUM_PORTS][TAG_COUNT];  // last response given the tag
  longint port_accepted[NUM_PORTS];  // requests accepted since reset
  longint head_valid_cycle[NUM_PORTS];

  // STREAM STATE
  bit stream_traffic[NUM_STREAMS];
  int stream_port[NUM_STREAMS];
  int stream_blocks[NUM_STREAMS];
  int stream_width[NUM_STREAMS];
  int stream_bar_rows[NUM_STREAMS];
  int stream_pattern[NUM_STREAMS];
  int stream_fade_frames[NUM_STREAMS];
  int stream_skip_from[NUM_STREAMS];
  int stream_skip_to[NUM_STREAMS];
  int stream_frame[NUM_STREAMS];
  int stream_next_block[NUM_STREAMS];
  int stream_frames_left[NUM_STREAMS];
  int stream_outstanding[NUM_STREAMS];
  bit stream_fe_wait[NUM_STREAMS];
  bit stream_had_fe[NUM_STREAMS];
  longint stream_last_fe[NUM_STREAMS];
  longint stream_active_cycle[NUM_STREAMS];
  bit stream_feedback_lost[NUM_STREAMS];  // every feedback of the stream is dropped
  bit one_request_per_stream;  // a stream sends again only once its request is answered
  int stream_fb_bits[NUM_STREAMS];  // bits of every feedback of the stream, or -1 for the plant
  int stream_plant[NUM_STREAMS];
  int stream_request_limit;  // unanswered requests a stream may have, 0 for no limit
  longint qp_log[NUM_STREAMS][$];

  typedef struct {
    int stream;
    int frame;
    int block;
    int action;
  } feedback_rule_t;
  feedback_rule_t feedback_rules[$];

  // FRAME-END CONTROL
  localparam int FE_OFF = 0;
  localparam int FE_SYNC = 1;  // every stream with traffic ends together
  localparam int FE_FREE = 2;  // each stream ends as soon as it may
  int fe_mode = FE_OFF;
  longint fe_next_allowed = 0;
  bit fe_directed_pending;
  longint fe_directed_at;
  logic [NUM_STREAMS-1:0] fe_directed_mask;
  bit fe_directed_driven;  // the frame end on the port is the directed one
  longint fe_queue_at[$];  // directed frame ends waiting behind the pending one
  logic [NUM_STREAMS-1:0] fe_queue_mask[$];
  longint fe_last_cycle = -1;
  logic [NUM_STREAMS-1:0] fe_last_mask;
  bit fe_driven;

  // APB STATE
  apb_command apb_queue[$];
  apb_command apb_current;
  apb_command apb_last;
  bit apb_access_phase;
  int apb_issued;
  int apb_completed;
  int apb_wait_cycles;
  bit apb_early_setup;  // start a queued access in the last cycle of reset

  // CHECK REQUESTS AND COUNTERS
  bit irq_check_pending;
  int irq_checks;
  int irq_unpredicted;
  logic irq_seen;
  int apb_unpredicted;
  bit reset_noise;
  bit twin_check;
  longint twin_compared;
  longint twin_outside;
  longint twin_unknown;
  longint frame_bits[NUM_STREAMS][int];  // plant bits fed back, by stream and frame
  longint frame_fed[NUM_STREAMS][int];  // cycle of the last feedback accepted, by stream and frame
  bit frame_lost[NUM_STREAMS][int];  // some feedback of the frame dropped

  // FRAME RECORDS SEEN BY THE MODEL
  typedef struct {
    int level;
    longint target;
    int frame_qp;
    int sigma;
    int xi2;
    int log2_xi1;
    int xoff;
  } frame_record_t;
  bit record_capture;
  frame_record_t frame_records[NUM_STREAMS][int];
  longint frame_qp_sum[NUM_STREAMS][int];  // served block QPs, by stream and frame
  int frame_qp_count[NUM_STREAMS][int];
  bit latency_check = 1'b0;
  int latency_limit = 40;
  int latency_min[NUM_PORTS];
  int latency_max[NUM_PORTS];
  longint latency_sum[NUM_PORTS];
  int latency_count[NUM_PORTS];
  int latency_over;
  longint stall_cycles[NUM_PORTS];
  int next_request_id;
  longint requests_accepted;
  longint responses_checked;
  longint feedback_sent;
  longint feedback_dropped;
  longint frame_ends_sent;
  longint register_reads_compared;
  int status_seen[8];

  `include "tb_stimulus.svh"
  `include "tb_turns.svh"
  `include "tb_engine.svh"
  `include "tb_tasks.svh"
  `include "tb_coverage.svh"
  `include "tests_basic.svh"
  `include "tests_load.svh"
  `include "tests_job_time.svh"
  `include "tests_job_late.svh"
  `include "tests_job_hgop.svh"
  `include "tests_errors.svh"
  `include "tests_mutants.svh"
  `include "tests_commit.svh"
  `include "tests_isolation.svh"
  `include "tests_reset.svh"
  `include "tests_error_table.svh"
  `include "tests_meetings.svh"
  `include "tests_rate.svh"
  `include "tests_regs.svh"
  `include "tests_coverage.svh"
  `include "tests_ledger_age.svh"
  `include "tests_turns.svh"
  `include "tests_corners.svh"

  // TEST SELECTION
  initial begin : main
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", tb_seed)) tb_seed = 0;
    $display("test %s, stimulus seed %0d", test_name, tb_seed);
    defaults();
    // Each test runs in a fork of its own, so that Verilator compiles it into a
    // function of its own. One function holding every test took most of the C++
    // build and could not be spread over several compiler jobs.
    case (test_name)
      "smoke": fork test_smoke(); join
      "random_init": fork test_random_init(); join
      "backpressure": fork test_backpressure(); join
      "burst_same_stream": fork test_burst_same_stream(); join
      "letterbox": fork test_letterbox(); join
      "fade_to_black": fork test_fade_to_black(); join
      "full_load": fork test_full_load(); join
      "big_frame": fork test_big_frame(); join
      "reset_mid_traffic": fork test_reset_mid_traffic(); join
      "reset_random_start": fork test_reset_mid_traffic(); join
      "errors_isolation": fork test_errors_isolation(); join
      "gating": fork test_gating(); join
      "timeout": fork test_timeout(); join
      "reset_registers": fork test_reset_registers(); join
      "register_scope": fork test_register_scope(); join
      "full_load_aligned": fork test_full_load_aligned(); join
      "refit_bound": fork test_refit_bound(); join
      "job_time_mixed": fork test_job_time_mixed(); join
      "job_time_full": fork test_job_time_full(); join
      "job_time_nofit": fork test_job_time_nofit(); join
      "job_time_cross": fork test_job_time_cross(); join
      "job_time_commit": fork test_job_time_commit(); join
      "job_time_split": fork test_job_time_split(); join
      "job_time_late": fork test_job_time_late(); join
      "job_time_hgop": fork test_job_time_hgop(); join
      "isolation": fork test_isolation(); join
      "isolation_collide": fork test_isolation_collide(); join
      "reset_quiet": fork test_reset_quiet(); join
      "apb_reset_hold": fork test_apb_reset_hold(); join
      "error_table": fork test_error_table(); join
      "no_record": fork test_no_record(); join
      "identical_q": fork test_identical_q(); join
      "regs_header": fork test_regs_header(); join
      "meetings": fork test_meetings(); join
      "buffer_clamp": fork test_buffer_clamp(); join
      "levels": fork test_levels(); join
      "commit_quiet": fork test_commit_quiet(); join
      "commit_load": fork test_commit_load(); join
      "commit_sensitivity": fork test_commit_sensitivity(); join
      "accuracy": fork test_accuracy(); join
      "accuracy_small": fork test_accuracy_small(); join
      "loop_limits": fork test_loop_limits(); join
      "timeout_edges": fork test_timeout_edges(); join
      "commit_structure": fork test_commit_structure(); join
      "debug_reads": fork test_debug_reads(); join
      "global_registers": fork test_global_registers(); join
      "target_xi2": fork test_target_xi2(); join
      "bounds": fork test_bounds(); join
      "ctrl_meetings": fork test_ctrl_meetings(); join
      "stale_job": fork test_stale_job(); join
      "full_fifos": fork test_full_fifos(); join
      "budget_limits": fork test_budget_limits(); join
      "long_fit": fork test_long_fit(); join
      "age_edges": fork test_age_edges(); join
      "flush_generations": fork test_flush_generations(); join
      "lost_feedback": fork test_lost_feedback(); join
      "port_turns": fork test_port_turns(); join
      "late_feedback": fork test_late_feedback(); join
      "timeout_queue": fork test_timeout_queue(); join
      "frame_end_flush": fork test_frame_end_flush(); join
      "guard_writes": fork test_guard_writes(); join
      "buffer_limits": fork test_buffer_limits(); join
      "flat_fit": fork test_flat_fit(); join
      default: begin
        note_mismatch($sformatf("unknown test name %s", test_name));
      end
    endcase
    finish_test();
  end

endmodule
