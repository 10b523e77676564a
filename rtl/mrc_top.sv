// Minnow-RC rate-control engine top level.
module mrc_top
  import mrc_pkg::*;
#(
    parameter int unsigned NUM_PORTS   = DEF_NUM_PORTS,
    parameter int unsigned NUM_STREAMS = DEF_NUM_STREAMS
) (
    input logic clk,
    input logic rst_n,

    // APB4 host access
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [15:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    input  logic [ 2:0] apb_pprot,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,

    // Block requests and QP responses
    input  logic     [NUM_PORTS-1:0] pipe_mrc_req_valid,
    output logic     [NUM_PORTS-1:0] mrc_pipe_req_ready,
    input  mrc_req_t [NUM_PORTS-1:0] pipe_mrc_req,
    output logic     [NUM_PORTS-1:0] mrc_pipe_rsp_valid,
    input  logic     [NUM_PORTS-1:0] pipe_mrc_rsp_ready,
    output mrc_rsp_t [NUM_PORTS-1:0] mrc_pipe_rsp,

    // Bit feedback from the entropy coders
    input  logic    [NUM_PORTS-1:0] ec_mrc_fb_valid,
    output logic    [NUM_PORTS-1:0] mrc_ec_fb_ready,
    input  mrc_fb_t [NUM_PORTS-1:0] ec_mrc_fb,

    // Frame end
    input  logic                   pipe_mrc_fe_valid,
    output logic                   mrc_pipe_fe_ready,
    input  logic [NUM_STREAMS-1:0] pipe_mrc_fe_mask,

    output logic mrc_host_irq
);

  // RESET
  logic rst_sync_n;

  mrc_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_async_n(rst_n),
      .rst_sync_n (rst_sync_n)
  );

  // SHARED CONTROL
  mrc_gcfg_t                                          regs_gcfg;
  logic               [     TIME_W-1:0]               regs_timestamp;
  mrc_stream_state_e  [NUM_STREAMS-1:0]               regs_stream_state;
  logic               [NUM_STREAMS-1:0][   GEN_W-1:0] regs_stream_gen;
  logic               [NUM_STREAMS-1:0][   GEN_W-1:0] regs_stream_gen_prev;
  logic               [NUM_STREAMS-1:0][  PORT_W-1:0] regs_stream_port;
  logic               [NUM_STREAMS-1:0][ FRAME_W-1:0] regs_stream_frame;
  logic                                               regs_fe_valid;
  logic               [NUM_STREAMS-1:0]               regs_fe_mask;
  logic               [NUM_STREAMS-1:0]               regs_fe_commit_mask;
  logic                                               regs_fit_start_valid;
  logic               [   STREAM_W-1:0]               regs_fit_start_stream;

  // ERRORS AND BUSY
  mrc_err_vec_t                                       arb_regs_err;
  mrc_err_vec_t                                       blk_regs_err;
  mrc_err_vec_t                                       ledger_regs_err;
  logic               [NUM_STREAMS-1:0]               arb_regs_busy;
  logic               [NUM_STREAMS-1:0]               fit_regs_job_busy;

  // ARBITER AND LEDGER
  logic               [  NUM_PORTS-1:0]               arb_ledger_sample_valid;
  logic               [  NUM_PORTS-1:0][STREAM_W-1:0] arb_ledger_sample_stream;
  mrc_sample_t        [  NUM_PORTS-1:0]               ledger_arb_sample;
  logic               [  NUM_PORTS-1:0]               ledger_arb_free_valid;
  mrc_tag_t           [  NUM_PORTS-1:0]               ledger_arb_free_tag;
  logic               [  NUM_PORTS-1:0]               arb_ledger_take;
  mrc_take_t          [  NUM_PORTS-1:0]               arb_ledger_take_entry;
  logic               [  NUM_PORTS-1:0]               arb_ledger_age_valid;
  logic               [  NUM_PORTS-1:0][AGE_GROUP_W-1:0] arb_ledger_age_group;

  // BLOCK PATH
  logic                                               arb_blk_issue_valid;
  mrc_issue_t                                         arb_blk_issue;
  logic                                               blk_arb_rsp_valid;
  mrc_blk_rsp_t                                       blk_arb_rsp;
  logic                                               blk_arb_done_valid;
  logic               [   STREAM_W-1:0]               blk_arb_done_stream;
  logic                                               blk_ledger_wb_valid;
  mrc_wb_t                                            blk_ledger_wb;
  logic               [    FBITS_W-1:0]               ledger_blk_alloc_total;

  // CONTEXT MEMORY
  logic               [            1:0]               ctx_phase;
  logic                                               blk_ctx_rd_valid;
  logic               [     STREAM_W:0]               blk_ctx_rd_addr;
  logic               [     WORD_W-1:0]               ctx_blk_fparam;
  logic               [     WORD_W-1:0]               ctx_blk_fsum;
  logic                                               blk_ctx_wr_valid;
  logic               [     STREAM_W:0]               blk_ctx_wr_addr;
  logic               [     WORD_W-1:0]               blk_ctx_wr_data;
  logic                                               alloc_ctx_req_valid;
  mrc_ctx_req_t                                       alloc_ctx_req;
  logic               [     WORD_W-1:0]               ctx_alloc_rdata;
  logic                                               fit_ctx_req_valid;
  mrc_ctx_req_t                                       fit_ctx_req;
  logic               [     WORD_W-1:0]               ctx_fit_rdata;
  logic                                               regs_ctx_dbg_valid;
  mrc_bank_e                                          regs_ctx_dbg_bank;
  logic               [ CTX_ADDR_W-1:0]               regs_ctx_dbg_addr;
  logic                                               ctx_regs_dbg_ready;
  logic                                               ctx_regs_dbg_rvalid;
  logic               [     WORD_W-1:0]               ctx_regs_dbg_rdata;

  // JOBS
  logic                                               fit_ledger_query_valid;
  logic               [   STREAM_W-1:0]               fit_ledger_query_stream;
  logic               [    FRAME_W-1:0]               fit_ledger_query_frame;
  mrc_slot_status_t                                   ledger_fit_slot;
  logic                                               fit_alloc_job_valid;
  mrc_job_t                                           fit_alloc_job;
  logic                                               alloc_fit_job_ready;
  logic                                               fit_alloc_result_valid;
  mrc_job_result_t                                    fit_alloc_result;
  logic                                               alloc_fit_result_ready;
  logic                                               alloc_fit_job_done_valid;
  logic               [   STREAM_W-1:0]               alloc_fit_job_done_stream;
  logic                                               alloc_ledger_cfg_valid;
  mrc_ledger_cfg_t                                    alloc_ledger_cfg;
  logic                                               alloc_ledger_update_valid;
  mrc_ledger_update_t                                 alloc_ledger_update;
  logic                                               alloc_regs_shadow_valid;
  logic               [   STREAM_W-1:0]               alloc_regs_shadow_stream;
  logic                                               regs_alloc_shadow_ready;
  logic                                               regs_alloc_shadow_rvalid;
  mrc_scfg_t                                          regs_alloc_shadow_rdata;
  logic                                               alloc_regs_start_done_valid;
  logic               [   STREAM_W-1:0]               alloc_regs_start_done_stream;
  logic                                               alloc_regs_job_done_valid;
  logic               [   STREAM_W-1:0]               alloc_regs_job_done_stream;
  logic               [    FRAME_W-1:0]               alloc_regs_job_done_frame;
  logic                                               alloc_regs_commit_done_valid;
  logic               [   STREAM_W-1:0]               alloc_regs_commit_done_stream;

  // LEDGER DEBUG
  logic               [   STREAM_W-1:0]               regs_ledger_dbg_stream;
  mrc_ledger_dbg_t                                    ledger_regs_dbg;

  // REGISTERS AND STREAM CONTROL
  mrc_regs #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_regs (
      .clk                          (clk),
      .rst_n                        (rst_sync_n),
      .apb_psel                     (apb_psel),
      .apb_penable                  (apb_penable),
      .apb_pwrite                   (apb_pwrite),
      .apb_paddr                    (apb_paddr),
      .apb_pwdata                   (apb_pwdata),
      .apb_pstrb                    (apb_pstrb),
      .apb_pprot                    (apb_pprot),
      .apb_prdata                   (apb_prdata),
      .apb_pready                   (apb_pready),
      .apb_pslverr                  (apb_pslverr),
      .pipe_mrc_fe_valid            (pipe_mrc_fe_valid),
      .mrc_pipe_fe_ready            (mrc_pipe_fe_ready),
      .pipe_mrc_fe_mask             (pipe_mrc_fe_mask),
      .regs_gcfg                    (regs_gcfg),
      .regs_timestamp               (regs_timestamp),
      .regs_stream_state            (regs_stream_state),
      .regs_stream_gen              (regs_stream_gen),
      .regs_stream_gen_prev         (regs_stream_gen_prev),
      .regs_stream_port             (regs_stream_port),
      .regs_stream_frame            (regs_stream_frame),
      .regs_fe_valid                (regs_fe_valid),
      .regs_fe_mask                 (regs_fe_mask),
      .regs_fe_commit_mask          (regs_fe_commit_mask),
      .regs_fit_start_valid         (regs_fit_start_valid),
      .regs_fit_start_stream        (regs_fit_start_stream),
      .arb_regs_busy                (arb_regs_busy),
      .fit_regs_job_busy            (fit_regs_job_busy),
      .alloc_regs_start_done_valid  (alloc_regs_start_done_valid),
      .alloc_regs_start_done_stream (alloc_regs_start_done_stream),
      .alloc_regs_job_done_valid    (alloc_regs_job_done_valid),
      .alloc_regs_job_done_stream   (alloc_regs_job_done_stream),
      .alloc_regs_job_done_frame    (alloc_regs_job_done_frame),
      .alloc_regs_commit_done_valid (alloc_regs_commit_done_valid),
      .alloc_regs_commit_done_stream(alloc_regs_commit_done_stream),
      .arb_regs_err                 (arb_regs_err),
      .blk_regs_err                 (blk_regs_err),
      .ledger_regs_err              (ledger_regs_err),
      .alloc_regs_shadow_valid      (alloc_regs_shadow_valid),
      .alloc_regs_shadow_stream     (alloc_regs_shadow_stream),
      .regs_alloc_shadow_ready      (regs_alloc_shadow_ready),
      .regs_alloc_shadow_rvalid     (regs_alloc_shadow_rvalid),
      .regs_alloc_shadow_rdata      (regs_alloc_shadow_rdata),
      .regs_ledger_dbg_stream       (regs_ledger_dbg_stream),
      .ledger_regs_dbg              (ledger_regs_dbg),
      .regs_ctx_dbg_valid           (regs_ctx_dbg_valid),
      .regs_ctx_dbg_bank            (regs_ctx_dbg_bank),
      .regs_ctx_dbg_addr            (regs_ctx_dbg_addr),
      .ctx_regs_dbg_ready           (ctx_regs_dbg_ready),
      .ctx_regs_dbg_rvalid          (ctx_regs_dbg_rvalid),
      .ctx_regs_dbg_rdata           (ctx_regs_dbg_rdata),
      .mrc_host_irq                 (mrc_host_irq)
  );

  // REQUEST ARBITER
  mrc_arb #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_arb (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .pipe_mrc_req_valid      (pipe_mrc_req_valid),
      .mrc_pipe_req_ready      (mrc_pipe_req_ready),
      .pipe_mrc_req            (pipe_mrc_req),
      .mrc_pipe_rsp_valid      (mrc_pipe_rsp_valid),
      .pipe_mrc_rsp_ready      (pipe_mrc_rsp_ready),
      .mrc_pipe_rsp            (mrc_pipe_rsp),
      .regs_stream_state       (regs_stream_state),
      .regs_stream_gen         (regs_stream_gen),
      .regs_stream_gen_prev    (regs_stream_gen_prev),
      .regs_stream_port        (regs_stream_port),
      .regs_stream_frame       (regs_stream_frame),
      .regs_fe_valid           (regs_fe_valid),
      .regs_fe_mask            (regs_fe_mask),
      .arb_ledger_sample_valid (arb_ledger_sample_valid),
      .arb_ledger_sample_stream(arb_ledger_sample_stream),
      .ledger_arb_sample       (ledger_arb_sample),
      .ledger_arb_free_valid   (ledger_arb_free_valid),
      .ledger_arb_free_tag     (ledger_arb_free_tag),
      .arb_ledger_take         (arb_ledger_take),
      .arb_ledger_take_entry   (arb_ledger_take_entry),
      .arb_ledger_age_valid    (arb_ledger_age_valid),
      .arb_ledger_age_group    (arb_ledger_age_group),
      .arb_blk_issue_valid     (arb_blk_issue_valid),
      .arb_blk_issue           (arb_blk_issue),
      .blk_arb_rsp_valid       (blk_arb_rsp_valid),
      .blk_arb_rsp             (blk_arb_rsp),
      .blk_arb_done_valid      (blk_arb_done_valid),
      .blk_arb_done_stream     (blk_arb_done_stream),
      .arb_regs_busy           (arb_regs_busy),
      .arb_regs_err            (arb_regs_err)
  );

  // BLOCK QP PIPELINE
  mrc_blk u_blk (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .arb_blk_issue_valid   (arb_blk_issue_valid),
      .arb_blk_issue         (arb_blk_issue),
      .ledger_blk_alloc_total(ledger_blk_alloc_total),
      .ctx_phase             (ctx_phase),
      .ctx_blk_fparam        (ctx_blk_fparam),
      .ctx_blk_fsum          (ctx_blk_fsum),
      .regs_gcfg             (regs_gcfg),
      .blk_ctx_rd_valid      (blk_ctx_rd_valid),
      .blk_ctx_rd_addr       (blk_ctx_rd_addr),
      .blk_ctx_wr_valid      (blk_ctx_wr_valid),
      .blk_ctx_wr_addr       (blk_ctx_wr_addr),
      .blk_ctx_wr_data       (blk_ctx_wr_data),
      .blk_arb_rsp_valid     (blk_arb_rsp_valid),
      .blk_arb_rsp           (blk_arb_rsp),
      .blk_arb_done_valid    (blk_arb_done_valid),
      .blk_arb_done_stream   (blk_arb_done_stream),
      .blk_ledger_wb_valid   (blk_ledger_wb_valid),
      .blk_ledger_wb         (blk_ledger_wb),
      .blk_regs_err          (blk_regs_err)
  );

  // LEDGER
  mrc_ledger #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_ledger (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .ec_mrc_fb_valid          (ec_mrc_fb_valid),
      .mrc_ec_fb_ready          (mrc_ec_fb_ready),
      .ec_mrc_fb                (ec_mrc_fb),
      .regs_gcfg                (regs_gcfg),
      .regs_timestamp           (regs_timestamp),
      .regs_stream_gen          (regs_stream_gen),
      .regs_stream_frame        (regs_stream_frame),
      .regs_fe_valid            (regs_fe_valid),
      .regs_fe_mask             (regs_fe_mask),
      .arb_ledger_sample_valid  (arb_ledger_sample_valid),
      .arb_ledger_sample_stream (arb_ledger_sample_stream),
      .ledger_arb_sample        (ledger_arb_sample),
      .ledger_arb_free_valid    (ledger_arb_free_valid),
      .ledger_arb_free_tag      (ledger_arb_free_tag),
      .arb_ledger_take          (arb_ledger_take),
      .arb_ledger_take_entry    (arb_ledger_take_entry),
      .arb_ledger_age_valid     (arb_ledger_age_valid),
      .arb_ledger_age_group     (arb_ledger_age_group),
      .arb_blk_issue_valid      (arb_blk_issue_valid),
      .arb_blk_issue            (arb_blk_issue),
      .ledger_blk_alloc_total   (ledger_blk_alloc_total),
      .blk_ledger_wb_valid      (blk_ledger_wb_valid),
      .blk_ledger_wb            (blk_ledger_wb),
      .alloc_ledger_cfg_valid   (alloc_ledger_cfg_valid),
      .alloc_ledger_cfg         (alloc_ledger_cfg),
      .alloc_ledger_update_valid(alloc_ledger_update_valid),
      .alloc_ledger_update      (alloc_ledger_update),
      .fit_ledger_query_valid   (fit_ledger_query_valid),
      .fit_ledger_query_stream  (fit_ledger_query_stream),
      .fit_ledger_query_frame   (fit_ledger_query_frame),
      .ledger_fit_slot          (ledger_fit_slot),
      .regs_ledger_dbg_stream   (regs_ledger_dbg_stream),
      .ledger_regs_dbg          (ledger_regs_dbg),
      .ledger_regs_err          (ledger_regs_err)
  );

  // CONTEXT MEMORY
  mrc_ctx u_ctx (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .ctx_phase          (ctx_phase),
      .blk_ctx_rd_valid   (blk_ctx_rd_valid),
      .blk_ctx_rd_addr    (blk_ctx_rd_addr),
      .ctx_blk_fparam     (ctx_blk_fparam),
      .ctx_blk_fsum       (ctx_blk_fsum),
      .blk_ctx_wr_valid   (blk_ctx_wr_valid),
      .blk_ctx_wr_addr    (blk_ctx_wr_addr),
      .blk_ctx_wr_data    (blk_ctx_wr_data),
      .alloc_ctx_req_valid(alloc_ctx_req_valid),
      .alloc_ctx_req      (alloc_ctx_req),
      .ctx_alloc_rdata    (ctx_alloc_rdata),
      .fit_ctx_req_valid  (fit_ctx_req_valid),
      .fit_ctx_req        (fit_ctx_req),
      .ctx_fit_rdata      (ctx_fit_rdata),
      .regs_ctx_dbg_valid (regs_ctx_dbg_valid),
      .regs_ctx_dbg_bank  (regs_ctx_dbg_bank),
      .regs_ctx_dbg_addr  (regs_ctx_dbg_addr),
      .ctx_regs_dbg_ready (ctx_regs_dbg_ready),
      .ctx_regs_dbg_rvalid(ctx_regs_dbg_rvalid),
      .ctx_regs_dbg_rdata (ctx_regs_dbg_rdata)
  );

  // FRAME-END JOBS
  mrc_fit #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_fit (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .ctx_phase                (ctx_phase),
      .fit_ctx_req_valid        (fit_ctx_req_valid),
      .fit_ctx_req              (fit_ctx_req),
      .ctx_fit_rdata            (ctx_fit_rdata),
      .regs_def_model           (regs_gcfg.def_model),
      .regs_fit_spread          (regs_gcfg.fit_spread),
      .regs_xi2_share           (regs_gcfg.xi2_share),
      .regs_stream_gen          (regs_stream_gen),
      .regs_stream_gen_prev     (regs_stream_gen_prev),
      .regs_stream_frame        (regs_stream_frame),
      .regs_fe_valid            (regs_fe_valid),
      .regs_fe_mask             (regs_fe_mask),
      .regs_fe_commit_mask      (regs_fe_commit_mask),
      .regs_fit_start_valid     (regs_fit_start_valid),
      .regs_fit_start_stream    (regs_fit_start_stream),
      .fit_ledger_query_valid   (fit_ledger_query_valid),
      .fit_ledger_query_stream  (fit_ledger_query_stream),
      .fit_ledger_query_frame   (fit_ledger_query_frame),
      .ledger_fit_slot          (ledger_fit_slot),
      .fit_alloc_job_valid      (fit_alloc_job_valid),
      .fit_alloc_job            (fit_alloc_job),
      .alloc_fit_job_ready      (alloc_fit_job_ready),
      .fit_alloc_result_valid   (fit_alloc_result_valid),
      .fit_alloc_result         (fit_alloc_result),
      .alloc_fit_result_ready   (alloc_fit_result_ready),
      .alloc_fit_job_done_valid (alloc_fit_job_done_valid),
      .alloc_fit_job_done_stream(alloc_fit_job_done_stream),
      .fit_regs_job_busy        (fit_regs_job_busy)
  );

  // STREAM START AND FRAME RECORDS
  mrc_alloc u_alloc (
      .clk                          (clk),
      .rst_n                        (rst_sync_n),
      .ctx_phase                    (ctx_phase),
      .alloc_ctx_req_valid          (alloc_ctx_req_valid),
      .alloc_ctx_req                (alloc_ctx_req),
      .ctx_alloc_rdata              (ctx_alloc_rdata),
      .regs_gcfg                    (regs_gcfg),
      .alloc_regs_shadow_valid      (alloc_regs_shadow_valid),
      .alloc_regs_shadow_stream     (alloc_regs_shadow_stream),
      .regs_alloc_shadow_ready      (regs_alloc_shadow_ready),
      .regs_alloc_shadow_rvalid     (regs_alloc_shadow_rvalid),
      .regs_alloc_shadow_rdata      (regs_alloc_shadow_rdata),
      .fit_alloc_job_valid          (fit_alloc_job_valid),
      .fit_alloc_job                (fit_alloc_job),
      .alloc_fit_job_ready          (alloc_fit_job_ready),
      .fit_alloc_result_valid       (fit_alloc_result_valid),
      .fit_alloc_result             (fit_alloc_result),
      .alloc_fit_result_ready       (alloc_fit_result_ready),
      .alloc_fit_job_done_valid     (alloc_fit_job_done_valid),
      .alloc_fit_job_done_stream    (alloc_fit_job_done_stream),
      .alloc_ledger_cfg_valid       (alloc_ledger_cfg_valid),
      .alloc_ledger_cfg             (alloc_ledger_cfg),
      .alloc_ledger_update_valid    (alloc_ledger_update_valid),
      .alloc_ledger_update          (alloc_ledger_update),
      .alloc_regs_start_done_valid  (alloc_regs_start_done_valid),
      .alloc_regs_start_done_stream (alloc_regs_start_done_stream),
      .alloc_regs_job_done_valid    (alloc_regs_job_done_valid),
      .alloc_regs_job_done_stream   (alloc_regs_job_done_stream),
      .alloc_regs_job_done_frame    (alloc_regs_job_done_frame),
      .alloc_regs_commit_done_valid (alloc_regs_commit_done_valid),
      .alloc_regs_commit_done_stream(alloc_regs_commit_done_stream)
  );

endmodule
