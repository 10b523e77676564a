// Context debug window of mrc_regs: the address register, one read at a time and its data.
module mrc_regs_ctx_dbg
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
    output logic [31:0] ctx_rdata,

    // Context debug port
    output logic                       regs_ctx_dbg_valid,
    output mrc_bank_e                  regs_ctx_dbg_bank,
    output logic      [CTX_ADDR_W-1:0] regs_ctx_dbg_addr,
    input  logic                       ctx_regs_dbg_ready,
    input  logic                       ctx_regs_dbg_rvalid,
    input  logic      [    WORD_W-1:0] ctx_regs_dbg_rdata
);

  localparam int unsigned BANK_W = $bits(mrc_bank_e);
  localparam int unsigned DATA_WORDS = WORD_W / 32;

  // CONTEXT DEBUG WINDOW
  // A write while a read is under way queues one more read of the latest
  // address, so the request payload never changes while it is offered.
  logic [BANK_W-1:0] ctx_bank_q;
  logic [CTX_ADDR_W-1:0] ctx_word_q;
  logic ctx_launch_q;
  logic ctx_valid_q;
  logic ctx_wait_q;
  logic [BANK_W-1:0] ctx_request_bank_q;
  logic [CTX_ADDR_W-1:0] ctx_request_word_q;
  logic [WORD_W-1:0] ctx_data_q;
  logic ctx_addr_write;
  logic ctx_launch;
  logic [31:0] ctx_addr_value;
  logic [31:0] ctx_addr_merged;

  assign ctx_addr_write = write_fire && (access_q.sel == SEL_CTX_ADDR);
  assign ctx_launch = ctx_launch_q && !ctx_valid_q && !ctx_wait_q;
  assign ctx_addr_value = {1'b0, ctx_bank_q, 15'b0, ctx_word_q};
  assign ctx_addr_merged = byte_merge(ctx_addr_value, wdata_q, wstrb_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_bank_q <= '0;
      ctx_word_q <= '0;
      ctx_launch_q <= 1'b0;
      ctx_valid_q <= 1'b0;
      ctx_wait_q <= 1'b0;
      ctx_request_bank_q <= '0;
      ctx_request_word_q <= '0;
      ctx_data_q <= '0;
    end else begin
      if (ctx_addr_write) begin
        ctx_bank_q <= ctx_addr_merged[30:28];
        ctx_word_q <= ctx_addr_merged[CTX_ADDR_W-1:0];
      end

      if (ctx_addr_write) begin
        ctx_launch_q <= 1'b1;
      end else if (ctx_launch) begin
        ctx_launch_q <= 1'b0;
      end

      if (ctx_launch) begin
        ctx_valid_q <= 1'b1;
        ctx_request_bank_q <= ctx_bank_q;
        ctx_request_word_q <= ctx_word_q;
      end else if (ctx_valid_q && ctx_regs_dbg_ready) begin
        ctx_valid_q <= 1'b0;
      end

      if (ctx_valid_q && ctx_regs_dbg_ready) begin
        ctx_wait_q <= 1'b1;
      end else if (ctx_regs_dbg_rvalid) begin
        ctx_wait_q <= 1'b0;
      end

      if (ctx_wait_q && ctx_regs_dbg_rvalid) begin
        ctx_data_q <= ctx_regs_dbg_rdata;
      end
    end
  end

  assign regs_ctx_dbg_valid = ctx_valid_q;
  assign regs_ctx_dbg_bank  = mrc_bank_e'(ctx_request_bank_q);
  assign regs_ctx_dbg_addr  = ctx_request_word_q;

  // READ DATA
  always_comb begin
    ctx_rdata = '0;
    case (access_q.sel)
      SEL_CTX_ADDR: ctx_rdata = ctx_addr_value;
      SEL_CTX_STATUS: ctx_rdata = 32'(ctx_launch_q || ctx_valid_q || ctx_wait_q);
      SEL_CTX_DATA: begin
        for (int word = 0; word < DATA_WORDS; word++) begin
          if (access_q.index == 4'(word)) begin
            ctx_rdata = ctx_data_q[word*32+:32];
          end
        end
      end
      default: ;
    endcase
  end

  // UNUSED BITS
  logic unused_bits;
  assign unused_bits = ^{ctx_addr_merged[31], ctx_addr_merged[27:CTX_ADDR_W]};

endmodule
