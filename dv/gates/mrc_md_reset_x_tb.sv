// Reset of the mode-decision engine's synthesized netlist from an unknown power-up state.
module mrc_md_reset_x_tb;
  import mrc_md_pkg::*;

  localparam int NUM_PORTS = MD_DEF_NUM_PORTS;
  localparam int RESET_CYCLES = 8;
  localparam int IDLE_CYCLES = 16;
  localparam int CHECK_CYCLES = 96;
  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_ERR_ENABLE_LO = 16'h0018;
  localparam logic [15:0] ADDR_UNLISTED = 16'h0ffc;
  localparam logic [31:0] MD_ID = 32'h4D44_0100;

  // CLOCK AND RESET
  // The reset is low from time 0 and every register starts unknown, as at
  // power-up, so nothing but the reset can make an output known.
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // INPUTS
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [15:0] apb_paddr = '0;
  logic [31:0] apb_pwdata = '0;
  logic [3:0] apb_pstrb = '0;
  logic [2:0] apb_pprot = '0;
  logic [NUM_PORTS-1:0] pipe_md_beat_valid = '0;
  mrc_md_beat_t [NUM_PORTS-1:0] pipe_md_beat = '0;
  logic [NUM_PORTS-1:0] pipe_md_dec_ready = '1;

  // OUTPUTS
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic [NUM_PORTS-1:0] md_pipe_beat_ready;
  logic [NUM_PORTS-1:0] md_pipe_dec_valid;
  mrc_md_dec_t [NUM_PORTS-1:0] md_pipe_dec;
  logic md_host_irq;

  mrc_md_top u_dut (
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

  // CHECK
  int unknown_cycles = 0;
  int failures = 0;
  int decisions = 0;
  bit irq_seen = 1'b0;

  task automatic check_known(int cycle);
    string names = "";
    if ($isunknown(md_pipe_beat_ready)) names = {names, " md_pipe_beat_ready"};
    if ($isunknown(md_pipe_dec_valid)) names = {names, " md_pipe_dec_valid"};
    if ($isunknown(apb_pready)) names = {names, " apb_pready"};
    if ($isunknown(apb_pslverr)) names = {names, " apb_pslverr"};
    if ($isunknown(md_host_irq)) names = {names, " md_host_irq"};
    if (names != "") begin
      unknown_cycles++;
      $error("cycle %0d after reset: unknown%s", cycle, names);
    end
  endtask

  // The traffic only has to reach the control paths, so its results are
  // compared with the specification's fixed answers and nothing else.
  task automatic note_outputs();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (md_pipe_dec_valid[p] === 1'b1 && pipe_md_dec_ready[p]) begin
        decisions++;
        if (md_pipe_dec[p].status !== MD_STATUS_DISABLED || md_pipe_dec[p].stream !== p) begin
          failures++;
          $error("port %0d: decision of stream %0d with status %0d, expected stream %0d DISABLED",
                 p, md_pipe_dec[p].stream, md_pipe_dec[p].status, p);
        end
      end
    end
    if (md_host_irq === 1'b1) irq_seen = 1'b1;
  endtask

  // APB
  task automatic apb_access(input logic write, input logic [15:0] addr, input logic [31:0] data,
                            input logic expect_error, input logic [31:0] expect_data);
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = data;
    apb_pstrb = 4'hf;
    @(negedge clk);
    apb_penable = 1'b1;
    do @(posedge clk); while (apb_pready !== 1'b1);
    if (apb_pslverr !== expect_error || (!write && !expect_error && apb_prdata !== expect_data)) begin
      failures++;
      $error("APB %s of 0x%04h: pslverr %b, read data 0x%08h", write ? "write" : "read", addr,
             apb_pslverr, apb_prdata);
    end
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  // BEATS
  // A one-beat block of a stream that reset left disabled, and a beat outside
  // any block, which is dropped.
  task automatic send_beat(int port, logic first, logic last);
    @(negedge clk);
    pipe_md_beat[port] = '0;
    pipe_md_beat[port].first = first;
    pipe_md_beat[port].last = last;
    pipe_md_beat[port].header.stream = MD_STREAM_W'(port);
    pipe_md_beat[port].header.count = 4'd1;
    pipe_md_beat_valid[port] = 1'b1;
    do @(posedge clk); while (md_pipe_beat_ready[port] !== 1'b1);
    @(negedge clk);
    pipe_md_beat_valid[port] = 1'b0;
  endtask

  task automatic traffic();
    repeat (IDLE_CYCLES) @(negedge clk);
    apb_access(1'b1, ADDR_ERR_ENABLE_LO, 32'hffff_ffff, 1'b0, '0);
    for (int p = 0; p < NUM_PORTS; p++) begin
      fork
        automatic int port = p;
        begin
          send_beat(port, 1'b1, 1'b1);
          send_beat(port, 1'b0, 1'b0);
        end
      join_none
    end
    apb_access(1'b0, ADDR_ID, '0, 1'b0, MD_ID);
    apb_access(1'b0, ADDR_UNLISTED, '0, 1'b1, '0);
  endtask

  initial begin
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    fork
      traffic();
    join_none
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #0.5 check_known(cycle);
      note_outputs();
    end
    if (decisions != NUM_PORTS) begin
      failures++;
      $error("%0d decisions, expected %0d", decisions, NUM_PORTS);
    end
    if (!irq_seen) begin
      failures++;
      $error("md_host_irq never rose for the disabled streams' errors");
    end
    if (unknown_cycles == 0 && failures == 0) begin
      $display("every control output known for %0d cycles after reset", CHECK_CYCLES);
      $display("TEST PASSED");
    end else begin
      $display("control outputs unknown in %0d of %0d cycles, %0d other failures",
               unknown_cycles, CHECK_CYCLES, failures);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
