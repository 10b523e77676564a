// Global configuration registers of mrc_regs and their read data.
module mrc_regs_global
  import mrc_pkg::*;
  import mrc_regs_pkg::*;
#(
    parameter type access_t = logic
) (
    input logic clk,
    input logic rst_n,

    // Register access
    input logic write_fire,
    /* verilator lint_off UNUSEDSIGNAL */
    input access_t access_q,  // stream unused
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [31:0] wdata_q,
    input logic [3:0] wstrb_q,
    output logic [31:0] global_rdata,

    output mrc_gcfg_t regs_gcfg,
    output logic [CYCLES_W-1:0] guard_cycles_next  // with this cycle's write
);

  localparam int unsigned GUARD_W = 15;

  // RESET VALUES
  localparam logic [GUARD_W-1:0] GUARD_RESET = GUARD_W'(30000);
  localparam logic [GUARD_W-1:0] FB_TIMEOUT_RESET = GUARD_W'(13000);
  localparam logic [CAP_W-1:0] BLOCK_CAP_RESET = CAP_W'(4);
  localparam logic [QP_W-1:0] FALLBACK_QP_RESET = QP_W'(32);
  localparam logic [QP_W-1:0] QP_STEP_RESET = QP_W'(16);
  localparam logic [3:0] FIT_SPREAD_RESET = 4'd8;
  localparam logic [3:0] XI2_SHARE_RESET = 4'd4;
  localparam logic [3:0] TARGET_SPREAD_RESET = 4'd8;
  localparam logic [2:0][4:0][THRESH_W-1:0] THRESH_RESET = {
    {12'd768, 12'd614, 12'd307, 12'd256, 12'd154},
    {12'd435, 12'd358, 12'd256, 12'd179, 12'd77},
    {12'd179, 12'd154, 12'd128, 12'd102, 12'd77}
  };
  localparam logic [5:0][QP_W-1:0] INITQP_RESET = {6'd15, 6'd20, 6'd25, 6'd30, 6'd35, 6'd40};
  localparam logic [SIGMA_W-1:0] SIGMA_RESET = SIGMA_W'(16'h1000);
  localparam logic [LOG2_W-1:0] LOG2_XI1_RESET = LOG2_W'(20'h07000);

  // GLOBAL REGISTERS
  logic [GUARD_W-1:0] guard_q;
  logic [GUARD_W-1:0] fb_timeout_q;
  logic [MAD_W-1:0] mad_max_q;
  logic [VOD_W-1:0] vod_max_q;
  logic [P0_W-1:0] p0_max_q;
  logic [CAP_W-1:0] block_cap_q;
  logic [QP_W-1:0] fallback_qp_q;
  logic [QP_W-1:0] qp_step_q;
  logic [3:0] fit_spread_q;
  logic [3:0] xi2_share_q;
  logic [3:0] target_spread_q;
  logic [31:0] loop_ctrl;
  logic [31:0] loop_ctrl_write;
  logic [2:0][4:0][THRESH_W-1:0] thresh_q;
  logic [5:0][QP_W-1:0] initqp_q;
  logic [NUM_LEVELS-1:0][SIGMA_W-1:0] sigma_q;
  logic [NUM_LEVELS-1:0][XI2_W-1:0] xi2_q;
  logic [NUM_LEVELS-1:0][LOG2_W-1:0] log2_xi1_q;

  // LOOP_CTRL FIELDS
  assign loop_ctrl = {12'd0, target_spread_q, xi2_share_q, fit_spread_q, 2'd0, qp_step_q};
  assign loop_ctrl_write = byte_merge(loop_ctrl, wdata_q, wstrb_q);

  logic unused_write;
  assign unused_write = ^{loop_ctrl_write[31:20], loop_ctrl_write[7:6]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_q <= GUARD_RESET;
      fb_timeout_q <= FB_TIMEOUT_RESET;
      mad_max_q <= '1;
      vod_max_q <= '1;
      p0_max_q <= '1;
      block_cap_q <= BLOCK_CAP_RESET;
      fallback_qp_q <= FALLBACK_QP_RESET;
      qp_step_q <= QP_STEP_RESET;
      fit_spread_q <= FIT_SPREAD_RESET;
      xi2_share_q <= XI2_SHARE_RESET;
      target_spread_q <= TARGET_SPREAD_RESET;
      thresh_q <= THRESH_RESET;
      initqp_q <= INITQP_RESET;
      sigma_q <= {NUM_LEVELS{SIGMA_RESET}};
      xi2_q <= '0;
      log2_xi1_q <= {NUM_LEVELS{LOG2_XI1_RESET}};
    end else if (write_fire) begin
      case (access_q.sel)
        SEL_GUARD: guard_q <= GUARD_W'(byte_merge(32'(guard_q), wdata_q, wstrb_q));
        SEL_FB_TIMEOUT: fb_timeout_q <= GUARD_W'(byte_merge(32'(fb_timeout_q), wdata_q, wstrb_q));
        SEL_MAD_MAX: mad_max_q <= MAD_W'(byte_merge(32'(mad_max_q), wdata_q, wstrb_q));
        SEL_VOD_MAX: vod_max_q <= VOD_W'(byte_merge(32'(vod_max_q), wdata_q, wstrb_q));
        SEL_P0_MAX: p0_max_q <= P0_W'(byte_merge(32'(p0_max_q), wdata_q, wstrb_q));
        SEL_BLOCK_CAP: block_cap_q <= CAP_W'(byte_merge(32'(block_cap_q), wdata_q, wstrb_q));
        SEL_FALLBACK_QP: fallback_qp_q <= QP_W'(byte_merge(32'(fallback_qp_q), wdata_q, wstrb_q));
        SEL_LOOP_CTRL: begin
          qp_step_q       <= loop_ctrl_write[5:0];
          fit_spread_q    <= loop_ctrl_write[11:8];
          xi2_share_q     <= loop_ctrl_write[15:12];
          target_spread_q <= loop_ctrl_write[19:16];
        end
        SEL_THRESH: begin
          for (int class_index = 0; class_index < 3; class_index++) begin
            for (int entry = 0; entry < 5; entry++) begin
              if (access_q.index == 4'(5 * class_index + entry)) begin
                thresh_q[class_index][entry] <=
                    THRESH_W'(byte_merge(32'(thresh_q[class_index][entry]), wdata_q, wstrb_q));
              end
            end
          end
        end
        SEL_INITQP: begin
          for (int entry = 0; entry < 6; entry++) begin
            if (access_q.index == 4'(entry)) begin
              initqp_q[entry] <= QP_W'(byte_merge(32'(initqp_q[entry]), wdata_q, wstrb_q));
            end
          end
        end
        SEL_SIGMA, SEL_XI2, SEL_LOG2_XI1: begin
          for (int level = 0; level < NUM_LEVELS; level++) begin
            if (access_q.index == 4'(level)) begin
              if (access_q.sel == SEL_SIGMA) begin
                sigma_q[level] <= SIGMA_W'(byte_merge(32'(sigma_q[level]), wdata_q, wstrb_q));
              end
              if (access_q.sel == SEL_XI2) begin
                xi2_q[level] <= XI2_W'(byte_merge(32'(xi2_q[level]), wdata_q, wstrb_q));
              end
              if (access_q.sel == SEL_LOG2_XI1) begin
                log2_xi1_q[level] <= LOG2_W'(byte_merge(32'(log2_xi1_q[level]), wdata_q, wstrb_q));
              end
            end
          end
        end
        default: ;
      endcase
    end
  end

  assign guard_cycles_next = (write_fire && access_q.sel == SEL_GUARD) ?
      CYCLES_W'(GUARD_W'(byte_merge(32'(guard_q), wdata_q, wstrb_q))) : CYCLES_W'(guard_q);

  always_comb begin
    regs_gcfg.guard_cycles = CYCLES_W'(guard_q);
    regs_gcfg.fb_timeout = CYCLES_W'(fb_timeout_q);
    regs_gcfg.mad_max = mad_max_q;
    regs_gcfg.vod_max = vod_max_q;
    regs_gcfg.p0_max = p0_max_q;
    regs_gcfg.block_cap = block_cap_q;
    regs_gcfg.fallback_qp = fallback_qp_q;
    regs_gcfg.qp_step = qp_step_q;
    regs_gcfg.fit_spread = fit_spread_q;
    regs_gcfg.xi2_share = xi2_share_q;
    regs_gcfg.target_spread = target_spread_q;
    regs_gcfg.initqp_thresh = thresh_q;
    regs_gcfg.initqp_qp = initqp_q;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      regs_gcfg.def_model[level] = {sigma_q[level], xi2_q[level], log2_xi1_q[level]};
    end
  end

  // READ DATA
  always_comb begin
    global_rdata = '0;
    case (access_q.sel)
      SEL_GUARD: global_rdata = 32'(guard_q);
      SEL_FB_TIMEOUT: global_rdata = 32'(fb_timeout_q);
      SEL_MAD_MAX: global_rdata = 32'(mad_max_q);
      SEL_VOD_MAX: global_rdata = 32'(vod_max_q);
      SEL_P0_MAX: global_rdata = 32'(p0_max_q);
      SEL_BLOCK_CAP: global_rdata = 32'(block_cap_q);
      SEL_FALLBACK_QP: global_rdata = 32'(fallback_qp_q);
      SEL_LOOP_CTRL: global_rdata = loop_ctrl;
      SEL_THRESH: begin
        for (int class_index = 0; class_index < 3; class_index++) begin
          for (int entry = 0; entry < 5; entry++) begin
            if (access_q.index == 4'(5 * class_index + entry)) begin
              global_rdata = 32'(thresh_q[class_index][entry]);
            end
          end
        end
      end
      SEL_INITQP: begin
        for (int entry = 0; entry < 6; entry++) begin
          if (access_q.index == 4'(entry)) begin
            global_rdata = 32'(initqp_q[entry]);
          end
        end
      end
      SEL_SIGMA, SEL_XI2, SEL_LOG2_XI1: begin
        for (int level = 0; level < NUM_LEVELS; level++) begin
          if (access_q.index == 4'(level)) begin
            if (access_q.sel == SEL_SIGMA) begin
              global_rdata = 32'(sigma_q[level]);
            end else if (access_q.sel == SEL_XI2) begin
              global_rdata = 32'(xi2_q[level]);
            end else begin
              global_rdata = 32'(log2_xi1_q[level]);
            end
          end
        end
      end
      default: ;
    endcase
  end

endmodule
