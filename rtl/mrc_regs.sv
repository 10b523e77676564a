// APB register file, shadow configuration RAM, error bits and interrupt.
module mrc_regs
  import mrc_pkg::*;
  import mrc_regs_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = DEF_NUM_STREAMS
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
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

    // Frame end
    input  logic                   pipe_mrc_fe_valid,
    output logic                   mrc_pipe_fe_ready,
    input  logic [NUM_STREAMS-1:0] pipe_mrc_fe_mask,

    // Configuration and stream state to all units
    output mrc_gcfg_t                                        regs_gcfg,
    output logic              [     TIME_W-1:0]              regs_timestamp,
    output mrc_stream_state_e [NUM_STREAMS-1:0]              regs_stream_state,
    output logic              [NUM_STREAMS-1:0][  GEN_W-1:0] regs_stream_gen,
    output logic              [NUM_STREAMS-1:0][  GEN_W-1:0] regs_stream_gen_prev,
    output logic              [NUM_STREAMS-1:0][ PORT_W-1:0] regs_stream_port,
    output logic              [NUM_STREAMS-1:0][FRAME_W-1:0] regs_stream_frame,
    output logic                                             regs_fe_valid,
    output logic              [NUM_STREAMS-1:0]              regs_fe_mask,
    output logic              [NUM_STREAMS-1:0]              regs_fe_commit_mask,
    output logic                                             regs_fit_start_valid,
    output logic              [   STREAM_W-1:0]              regs_fit_start_stream,

    // Unit status
    input logic [NUM_STREAMS-1:0] arb_regs_busy,
    input logic [NUM_STREAMS-1:0] fit_regs_job_busy,
    input logic                   alloc_regs_start_done_valid,
    input logic [   STREAM_W-1:0] alloc_regs_start_done_stream,
    input logic                   alloc_regs_job_done_valid,
    input logic [   STREAM_W-1:0] alloc_regs_job_done_stream,
    input logic [    FRAME_W-1:0] alloc_regs_job_done_frame,
    input logic                   alloc_regs_commit_done_valid,
    input logic [   STREAM_W-1:0] alloc_regs_commit_done_stream,

    // Error events
    input mrc_err_vec_t arb_regs_err,
    input mrc_err_vec_t blk_regs_err,
    input mrc_err_vec_t ledger_regs_err,

    // Shadow read port
    input  logic                     alloc_regs_shadow_valid,
    input  logic      [STREAM_W-1:0] alloc_regs_shadow_stream,
    output logic                     regs_alloc_shadow_ready,
    output logic                     regs_alloc_shadow_rvalid,
    output mrc_scfg_t                regs_alloc_shadow_rdata,

    // Ledger debug
    output logic            [STREAM_W-1:0] regs_ledger_dbg_stream,
    input  mrc_ledger_dbg_t                ledger_regs_dbg,

    // Context debug
    output logic                       regs_ctx_dbg_valid,
    output mrc_bank_e                  regs_ctx_dbg_bank,
    output logic      [CTX_ADDR_W-1:0] regs_ctx_dbg_addr,
    input  logic                       ctx_regs_dbg_ready,
    input  logic                       ctx_regs_dbg_rvalid,
    input  logic      [    WORD_W-1:0] ctx_regs_dbg_rdata,

    output logic mrc_host_irq
);

  localparam int unsigned INDEX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam string SHADOW_MACRO = (NUM_STREAMS * WORD_W > 4096) ? "fakeram7_64x256" : "flops";
  localparam logic [31:0] ID_VALUE = 32'h4D52_4301;

  // ACCESS
  typedef struct packed {
    reg_sel_e sel;
    logic [3:0] index;  // table entry, level, data word, shadow word or ledger field
    logic [INDEX_W-1:0] stream;
  } access_t;

  typedef enum logic [2:0] {
    APB_IDLE,
    APB_LOCAL,
    APB_LEDGER_WAIT,
    APB_LEDGER_DATA,
    APB_SHADOW_READ,
    APB_SHADOW_DATA,
    APB_COMPLETE
  } apb_state_e;


  // ADDRESS DECODE
  function automatic access_t decode(input logic [15:2] address);
    access_t result;
    logic [6:0] global_word;
    logic [4:0] stream_word;
    logic [4:0] level_word;
    result = '{sel: SEL_UNMAPPED, index: '0, stream: '0};
    global_word = address[8:2];
    stream_word = address[6:2];
    level_word = 5'(global_word - 7'd40);

    if (address[15:13] == 3'b001) begin
      if (32'(address[12:7]) < NUM_STREAMS) begin
        result.stream = INDEX_W'(address[12:7]);
        if (stream_word <= 5'h08) begin
          result.sel   = SEL_SHADOW;
          result.index = stream_word[3:0];
        end else begin
          case (stream_word)
            5'h10:   result.sel = SEL_CTRL;
            5'h11:   result.sel = SEL_STATUS;
            5'h12:   result.sel = SEL_JOB_FRAME;
            5'h13:   result.sel = SEL_JOB_TIME;
            5'h14:   result.sel = SEL_LEDGER;
            5'h15:   result.sel = SEL_ERROR;
            5'h16:   result.sel = SEL_ERROR_ENABLE;
            5'h18, 5'h19, 5'h1A, 5'h1B: begin
              result.sel   = SEL_LEDGER;
              result.index = 4'(stream_word[1:0]) + 4'd1;
            end
            default: result.sel = SEL_UNMAPPED;
          endcase
        end
      end
    end else if (address[15:9] == '0) begin
      if (global_word >= 7'd16 && global_word <= 7'd30) begin
        result.sel   = SEL_THRESH;
        result.index = 4'(global_word - 7'd16);
      end else if (global_word >= 7'd32 && global_word <= 7'd37) begin
        result.sel   = SEL_INITQP;
        result.index = 4'(global_word - 7'd32);
      end else if (global_word >= 7'd40 && global_word <= 7'd59) begin
        result.index = 4'(level_word[4:2]);
        case (level_word[1:0])
          2'd0: result.sel = SEL_SIGMA;
          2'd1: result.sel = SEL_XI2;
          2'd2: result.sel = SEL_LOG2_XI1;
          default: result.sel = SEL_UNMAPPED;
        endcase
      end else if (global_word >= 7'd72 && global_word <= 7'd79) begin
        result.sel   = SEL_CTX_DATA;
        result.index = 4'(global_word - 7'd72);
      end else begin
        case (global_word)
          7'd0: result.sel = SEL_ID;
          7'd2: result.sel = SEL_TIMESTAMP;
          7'd4: result.sel = SEL_IRQ_LO;
          7'd5: result.sel = SEL_IRQ_HI;
          7'd6: result.sel = SEL_GUARD;
          7'd7: result.sel = SEL_FB_TIMEOUT;
          7'd8: result.sel = SEL_MAD_MAX;
          7'd9: result.sel = SEL_VOD_MAX;
          7'd10: result.sel = SEL_P0_MAX;
          7'd11: result.sel = SEL_BLOCK_CAP;
          7'd12: result.sel = SEL_FALLBACK_QP;
          7'd13: result.sel = SEL_LOOP_CTRL;
          7'd64: result.sel = SEL_CTX_ADDR;
          7'd65: result.sel = SEL_CTX_STATUS;
          default: result.sel = SEL_UNMAPPED;
        endcase
      end
    end
    return result;
  endfunction

  // SHADOW WORD FIELDS
  function automatic logic [31:0] shadow_field(input mrc_scfg_t cfg, input logic [3:0] index);
    logic [31:0] result;
    result = '0;
    case (index)
      4'd0: begin
        result[1:0]   = cfg.port;
        result[3:2]   = cfg.res_class;
        result[6:4]   = cfg.gop_log2;
        result[13:8]  = cfg.qp_min;
        result[21:16] = cfg.qp_max;
        result[27:24] = cfg.buf_step;
      end
      4'd1: begin
        result[17:0]  = cfg.blocks;
        result[29:24] = cfg.hgops;
      end
      4'd2: result = cfg.bits_per_frame;
      4'd3: result = cfg.buf_size;
      4'd4: result = cfg.buf_init;
      4'd5: result = cfg.buf_high;
      4'd6: result = cfg.buf_low;
      4'd7: result = {cfg.weight[3], cfg.weight[2], cfg.weight[1], cfg.weight[0]};
      4'd8: result[15:0] = {cfg.weight[5], cfg.weight[4]};
      default: ;
    endcase
    return result;
  endfunction

  function automatic mrc_scfg_t shadow_update(input mrc_scfg_t cfg, input logic [3:0] index,
                                              input logic [31:0] value);
    mrc_scfg_t result;
    result = cfg;
    case (index)
      4'd0: begin
        result.port      = value[1:0];
        result.res_class = value[3:2];
        result.gop_log2  = value[6:4];
        result.qp_min    = value[13:8];
        result.qp_max    = value[21:16];
        result.buf_step  = value[27:24];
      end
      4'd1: begin
        result.blocks = value[17:0];
        result.hgops  = value[29:24];
      end
      4'd2: result.bits_per_frame = value;
      4'd3: result.buf_size = value;
      4'd4: result.buf_init = value;
      4'd5: result.buf_high = value;
      4'd6: result.buf_low = value;
      4'd7: result.weight[3:0] = value;
      4'd8: result.weight[5:4] = value[15:0];
      default: ;
    endcase
    return result;
  endfunction

  // TIMESTAMP
  logic [TIME_W-1:0] timestamp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timestamp_q <= '0;
    end else begin
      timestamp_q <= timestamp_q + TIME_W'(1);
    end
  end

  // APB ACCESS STATE
  apb_state_e apb_state_q;
  apb_state_e apb_state;  // with an access phase held through reset
  access_t access_q;
  logic access_write_q;
  logic [31:0] wdata_q;
  logic [3:0] wstrb_q;
  logic [31:0] prdata_q;
  logic pready_q;
  logic pslverr_q;
  logic shadow_ready_q;
  logic [WORD_W-1:0] shadow_wdata_q;

  logic write_fire;
  access_t apb_decode;
  logic [31:0] local_rdata;
  logic [31:0] ledger_rdata;
  logic [31:0] shadow_rdata;
  logic [31:0] shadow_merged;
  logic shadow_refused;

  assign write_fire = (apb_state_q == APB_COMPLETE) && access_write_q && !pslverr_q;
  assign apb_decode = decode(apb_paddr[15:2]);

  // SHADOW RAM
  // The mrc_alloc read always wins the port. The cycle of an APB shadow write
  // is reserved a cycle ahead by dropping the ready towards mrc_alloc.
  logic alloc_fire;
  logic apb_shadow_read;
  logic shadow_write;
  logic shadow_ce;
  logic [INDEX_W-1:0] shadow_addr;
  logic [WORD_W-1:0] shadow_word;
  logic shadow_rvalid_q;

  assign alloc_fire = alloc_regs_shadow_valid && shadow_ready_q;
  assign apb_shadow_read = (apb_state == APB_SHADOW_READ) && !alloc_fire;
  assign shadow_write = write_fire && (access_q.sel == SEL_SHADOW);
  assign shadow_ce = alloc_fire || apb_shadow_read || shadow_write;
  assign shadow_addr = alloc_fire ? INDEX_W'(alloc_regs_shadow_stream) : access_q.stream;

  mrc_ram_sp #(
      .DEPTH(NUM_STREAMS),
      .WIDTH(WORD_W),
      .MACRO(SHADOW_MACRO)
  ) u_shadow_ram (
      .clk  (clk),
      .ce   (shadow_ce),
      .we   (shadow_write),
      .addr (shadow_addr),
      .wdata(shadow_wdata_q),
      .rdata(shadow_word)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_rvalid_q <= 1'b0;
    end else begin
      shadow_rvalid_q <= alloc_fire;
    end
  end

  assign regs_alloc_shadow_ready = shadow_ready_q;
  assign regs_alloc_shadow_rvalid = shadow_rvalid_q;
  assign regs_alloc_shadow_rdata = shadow_word[$bits(mrc_scfg_t)-1:0];

  assign shadow_rdata = shadow_field(shadow_word[$bits(mrc_scfg_t)-1:0], access_q.index);
  assign shadow_merged = byte_merge(shadow_rdata, wdata_q, wstrb_q);
  // STREAM CONTROL
  logic [NUM_STREAMS-1:0] stream_enable;
  logic [NUM_STREAMS-1:0] stream_commit_pending;
  logic [NUM_STREAMS-1:0] stream_commit_pending_next;
  mrc_stream_state_e [NUM_STREAMS-1:0] stream_state_next;
  logic [NUM_STREAMS-1:0] stream_fe_ignored;
  logic ctrl_write;
  logic port_write;
  logic [CYCLES_W-1:0] guard_cycles_next;

  assign ctrl_write = write_fire && (access_q.sel == SEL_CTRL);
  assign port_write = shadow_write && (access_q.index == 4'd0) && wstrb_q[0];

  mrc_stream_ctl #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_stream_ctl (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .regs_ctl_now                    (timestamp_q[CYCLES_W-1:0]),
      .regs_ctl_guard_cycles           (regs_gcfg.guard_cycles),
      .regs_ctl_guard_cycles_next      (guard_cycles_next),
      .regs_ctl_ctrl_write_valid       (ctrl_write),
      .regs_ctl_ctrl_write_stream      (STREAM_W'(access_q.stream)),
      .regs_ctl_ctrl_write_enable_valid(wstrb_q[0]),
      .regs_ctl_ctrl_write_enable      (wdata_q[0]),
      .regs_ctl_ctrl_write_flush       (wstrb_q[0] && wdata_q[1]),
      .regs_ctl_ctrl_write_commit      (wstrb_q[0] && wdata_q[2]),
      .regs_ctl_port_write_valid       (port_write),
      .regs_ctl_port_write_stream      (STREAM_W'(access_q.stream)),
      .regs_ctl_port_write_port        (wdata_q[PORT_W-1:0]),
      .pipe_mrc_fe_valid               (pipe_mrc_fe_valid),
      .mrc_pipe_fe_ready               (mrc_pipe_fe_ready),
      .pipe_mrc_fe_mask                (pipe_mrc_fe_mask),
      .arb_regs_busy                   (arb_regs_busy),
      .fit_regs_job_busy               (fit_regs_job_busy),
      .alloc_regs_start_done_valid     (alloc_regs_start_done_valid),
      .alloc_regs_start_done_stream    (alloc_regs_start_done_stream),
      .alloc_regs_commit_done_valid    (alloc_regs_commit_done_valid),
      .alloc_regs_commit_done_stream   (alloc_regs_commit_done_stream),
      .regs_stream_state               (regs_stream_state),
      .regs_stream_gen                 (regs_stream_gen),
      .regs_stream_gen_prev            (regs_stream_gen_prev),
      .regs_stream_port                (regs_stream_port),
      .regs_stream_frame               (regs_stream_frame),
      .regs_fe_valid                   (regs_fe_valid),
      .regs_fe_mask                    (regs_fe_mask),
      .regs_fe_commit_mask             (regs_fe_commit_mask),
      .regs_fit_start_valid            (regs_fit_start_valid),
      .regs_fit_start_stream           (regs_fit_start_stream),
      .ctl_regs_enable                 (stream_enable),
      .ctl_regs_commit_pending         (stream_commit_pending),
      .ctl_regs_commit_pending_next    (stream_commit_pending_next),
      .ctl_regs_state_next             (stream_state_next),
      .ctl_regs_fe_ignored             (stream_fe_ignored)
  );

  // Shadow writes are refused on the state of the acceptance cycle, which is
  // the next state of the cycle that decides them.
  assign shadow_refused = (stream_state_next[access_q.stream] == STREAM_STARTING) ||
      stream_commit_pending_next[access_q.stream];

  // GLOBAL REGISTERS
  logic [31:0] global_rdata;

  mrc_regs_global #(
      .access_t(access_t)
  ) u_global (
      .clk              (clk),
      .rst_n            (rst_n),
      .write_fire       (write_fire),
      .access_q         (access_q),
      .wdata_q          (wdata_q),
      .wstrb_q          (wstrb_q),
      .global_rdata     (global_rdata),
      .regs_gcfg        (regs_gcfg),
      .guard_cycles_next(guard_cycles_next)
  );

  assign regs_timestamp = timestamp_q;

  // CONTEXT DEBUG WINDOW
  logic [31:0] ctx_rdata;

  mrc_regs_ctx_dbg #(
      .access_t(access_t)
  ) u_ctx_dbg (
      .clk                (clk),
      .rst_n              (rst_n),
      .write_fire         (write_fire),
      .access_q           (access_q),
      .wdata_q            (wdata_q),
      .wstrb_q            (wstrb_q),
      .ctx_rdata          (ctx_rdata),
      .regs_ctx_dbg_valid (regs_ctx_dbg_valid),
      .regs_ctx_dbg_bank  (regs_ctx_dbg_bank),
      .regs_ctx_dbg_addr  (regs_ctx_dbg_addr),
      .ctx_regs_dbg_ready (ctx_regs_dbg_ready),
      .ctx_regs_dbg_rvalid(ctx_regs_dbg_rvalid),
      .ctx_regs_dbg_rdata (ctx_regs_dbg_rdata)
  );

  // STATUS, ERROR BITS AND INTERRUPT
  logic [31:0] status_rdata;

  mrc_regs_status #(
      .NUM_STREAMS(NUM_STREAMS),
      .access_t   (access_t)
  ) u_status (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .write_fire                (write_fire),
      .access_q                  (access_q),
      .wdata_q                   (wdata_q),
      .wstrb_q                   (wstrb_q),
      .timestamp_q               (timestamp_q),
      .status_rdata              (status_rdata),
      .alloc_regs_job_done_valid (alloc_regs_job_done_valid),
      .alloc_regs_job_done_stream(alloc_regs_job_done_stream),
      .alloc_regs_job_done_frame (alloc_regs_job_done_frame),
      .arb_regs_err              (arb_regs_err),
      .blk_regs_err              (blk_regs_err),
      .ledger_regs_err           (ledger_regs_err),
      .stream_fe_ignored         (stream_fe_ignored),
      .mrc_host_irq              (mrc_host_irq)
  );

  // READ DATA
  always_comb begin
    local_rdata = '0;
    case (access_q.sel)

      SEL_ID: local_rdata = ID_VALUE;
      // The read returns TIMESTAMP of its acceptance cycle, one after this one.
      SEL_TIMESTAMP: local_rdata = timestamp_q + TIME_W'(1);
      SEL_IRQ_LO, SEL_IRQ_HI, SEL_JOB_FRAME, SEL_JOB_TIME, SEL_ERROR, SEL_ERROR_ENABLE:
      local_rdata = status_rdata;
      SEL_GUARD, SEL_FB_TIMEOUT, SEL_MAD_MAX, SEL_VOD_MAX, SEL_P0_MAX, SEL_BLOCK_CAP,
          SEL_FALLBACK_QP, SEL_LOOP_CTRL, SEL_THRESH, SEL_INITQP, SEL_SIGMA, SEL_XI2,
          SEL_LOG2_XI1:
      local_rdata = global_rdata;
      SEL_CTX_ADDR, SEL_CTX_STATUS, SEL_CTX_DATA: local_rdata = ctx_rdata;
      SEL_CTRL: begin
        local_rdata[0] = stream_enable[access_q.stream];
        local_rdata[2] = stream_commit_pending[access_q.stream];
      end
      SEL_STATUS: begin
        local_rdata[1:0]   = regs_stream_state[access_q.stream];
        local_rdata[6:4]   = regs_stream_gen[access_q.stream];
        local_rdata[31:16] = regs_stream_frame[access_q.stream];
      end
      default: ;
    endcase
  end

  always_comb begin
    case (access_q.index)
      4'd0: ledger_rdata = ledger_regs_dbg.fullness;
      4'd1: ledger_rdata = ledger_regs_dbg.alloc;
      4'd2: ledger_rdata = ledger_regs_dbg.committed;
      4'd3: ledger_rdata = 32'(ledger_regs_dbg.outstanding);
      default: ledger_rdata = ledger_regs_dbg.inflight;
    endcase
  end

  assign regs_ledger_dbg_stream = STREAM_W'(access_q.stream);

  // APB SEQUENCE
  // Every access takes one setup and one wait cycle. Ledger reads wait one
  // more for the debug port, and shadow accesses one more for the RAM.
  function automatic apb_state_e first_state(input reg_sel_e sel, input logic write);
    apb_state_e result;
    if (sel == SEL_SHADOW) begin
      result = APB_SHADOW_READ;
    end else if (sel == SEL_LEDGER && !write) begin
      result = APB_LEDGER_WAIT;
    end else begin
      result = APB_LOCAL;
    end
    return result;
  endfunction

  // An access phase seen in idle was held through a reset, and its setup
  // cycle loaded the access flops, which have no reset. It goes on from its
  // first access state, as if its access phase began in this cycle.
  always_comb begin
    apb_state = apb_state_q;
    if ((apb_state_q == APB_IDLE) && apb_psel && apb_penable) begin
      apb_state = first_state(access_q.sel, access_write_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_state_q <= APB_IDLE;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      shadow_ready_q <= 1'b0;
    end else begin
      case (apb_state)
        APB_IDLE: begin
          shadow_ready_q <= 1'b1;
          if (apb_psel && !apb_penable) begin
            apb_state_q <= first_state(apb_decode.sel, apb_pwrite);
          end
        end
        APB_LOCAL: begin
          pready_q <= 1'b1;
          pslverr_q <= (access_q.sel == SEL_UNMAPPED);
          apb_state_q <= APB_COMPLETE;
        end
        APB_LEDGER_WAIT: apb_state_q <= APB_LEDGER_DATA;
        APB_LEDGER_DATA: begin
          pready_q <= 1'b1;
          apb_state_q <= APB_COMPLETE;
        end
        APB_SHADOW_READ: begin
          if (apb_shadow_read) begin
            apb_state_q <= APB_SHADOW_DATA;
          end
        end
        APB_SHADOW_DATA: begin
          pready_q <= 1'b1;
          if (access_write_q) begin
            pslverr_q <= shadow_refused;
            shadow_ready_q <= shadow_refused;
          end
          apb_state_q <= APB_COMPLETE;
        end
        default: begin
          pready_q <= 1'b0;
          pslverr_q <= 1'b0;
          shadow_ready_q <= 1'b1;
          apb_state_q <= APB_IDLE;
        end
      endcase
    end
  end

  // APB DATA
  always_ff @(posedge clk) begin
    if ((apb_state_q == APB_IDLE) && apb_psel && !apb_penable) begin
      access_q <= apb_decode;
      access_write_q <= apb_pwrite;
      wdata_q <= apb_pwdata;
      wstrb_q <= apb_pstrb;
    end

    if ((apb_state_q == APB_SHADOW_DATA) && access_write_q) begin
      shadow_wdata_q <=
          WORD_W'(shadow_update(shadow_word[$bits(mrc_scfg_t)-1:0], access_q.index, shadow_merged));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata_q <= '0;
    end else if (apb_state == APB_LOCAL) begin
      prdata_q <= access_write_q ? '0 : local_rdata;
    end else if (apb_state == APB_LEDGER_DATA) begin
      prdata_q <= ledger_rdata;
    end else if (apb_state == APB_SHADOW_DATA) begin
      prdata_q <= access_write_q ? '0 : shadow_rdata;
    end
  end

  assign apb_prdata  = prdata_q;
  assign apb_pready  = pready_q;
  assign apb_pslverr = pslverr_q;

  // UNUSED BITS
  logic unused_bits;
  assign unused_bits = ^{apb_pprot, apb_paddr[1:0], alloc_regs_shadow_stream, shadow_word[WORD_W-1:$bits(
      mrc_scfg_t
  )]};

endmodule
