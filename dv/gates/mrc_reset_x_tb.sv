// Reset of the synthesized netlist from an unknown power-up state.
module mrc_reset_x_tb;
  import mrc_pkg::*;

  localparam int NUM_PORTS = DEF_NUM_PORTS;
  localparam int NUM_STREAMS = DEF_NUM_STREAMS;
  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 64;

  // CLOCK AND RESET
  // The reset is low from time 0 and every register starts unknown, as at
  // power-up, so nothing but the reset can make an output known.
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // IDLE INPUTS
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [15:0] apb_paddr = '0;
  logic [31:0] apb_pwdata = '0;
  logic [3:0] apb_pstrb = '0;
  logic [2:0] apb_pprot = '0;
  logic [NUM_PORTS-1:0] pipe_mrc_req_valid = '0;
  mrc_req_t [NUM_PORTS-1:0] pipe_mrc_req = '0;
  logic [NUM_PORTS-1:0] pipe_mrc_rsp_ready = '1;
  logic [NUM_PORTS-1:0] ec_mrc_fb_valid = '0;
  mrc_fb_t [NUM_PORTS-1:0] ec_mrc_fb = '0;
  logic pipe_mrc_fe_valid = 1'b0;
  logic [NUM_STREAMS-1:0] pipe_mrc_fe_mask = '0;

  // CONTROL OUTPUTS
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic [NUM_PORTS-1:0] mrc_pipe_req_ready;
  logic [NUM_PORTS-1:0] mrc_pipe_rsp_valid;
  mrc_rsp_t [NUM_PORTS-1:0] mrc_pipe_rsp;
  logic [NUM_PORTS-1:0] mrc_ec_fb_ready;
  logic mrc_pipe_fe_ready;
  logic mrc_host_irq;

  mrc_top u_dut (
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

  // CHECK
  int unknown_cycles = 0;

  task automatic check_known(int cycle);
    string names = "";
    if ($isunknown(mrc_pipe_req_ready)) names = {names, " mrc_pipe_req_ready"};
    if ($isunknown(mrc_pipe_rsp_valid)) names = {names, " mrc_pipe_rsp_valid"};
    if ($isunknown(mrc_ec_fb_ready)) names = {names, " mrc_ec_fb_ready"};
    if ($isunknown(mrc_pipe_fe_ready)) names = {names, " mrc_pipe_fe_ready"};
    if ($isunknown(apb_pready)) names = {names, " apb_pready"};
    if ($isunknown(apb_pslverr)) names = {names, " apb_pslverr"};
    if ($isunknown(mrc_host_irq)) names = {names, " mrc_host_irq"};
    if (names != "") begin
      unknown_cycles++;
      $error("cycle %0d after reset: unknown%s", cycle, names);
    end
  endtask

  initial begin
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #0.5 check_known(cycle);
    end
    if (unknown_cycles == 0) begin
      $display("every control output known for %0d cycles after reset", CHECK_CYCLES);
      $display("TEST PASSED");
    end else begin
      $display("control outputs unknown in %0d of %0d cycles", unknown_cycles, CHECK_CYCLES);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
