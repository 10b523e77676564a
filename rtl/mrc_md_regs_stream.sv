// Per-stream control, shadow and active configuration, and the header lookups of the ports.
module mrc_md_regs_stream
  import mrc_md_pkg::*;
#(
    parameter int unsigned NUM_PORTS   = MD_DEF_NUM_PORTS,
    parameter int unsigned NUM_STREAMS = MD_DEF_NUM_STREAMS
) (
    input logic clk,
    input logic rst_n,

    // Register access, decoded in the setup cycle
    input  logic                    regs_stream_write_valid,  // completes now, not refused
    input  logic [ MD_STREAM_W-1:0] regs_stream_index,
    input  logic [             3:0] regs_stream_word,         // byte offset / 4
    input  logic [            31:0] regs_stream_wdata,
    output logic [            31:0] stream_regs_rdata,
    output logic                    stream_regs_refused,      // if the access is a write
    output logic [MD_NUM_BANKS-1:0] stream_regs_bank_in_use,  // by configuration alone

    // Header lookups
    input  mrc_md_lookup_req_t [NUM_PORTS-1:0] port_regs_lookup,
    output mrc_md_lookup_rsp_t [NUM_PORTS-1:0] regs_port_lookup
);

  localparam int unsigned STREAM_SLOTS = 2 ** MD_STREAM_W;
  localparam int unsigned PORT_SLOTS = 2 ** MD_PORT_W;

  // REGISTER LAYOUT
  // Word 0 is STREAM_CTRL, words 1 to 5 the shadow configuration and 9 to 13
  // the active one, so bit 3 picks the copy and bits 2:0 the field.
  localparam logic [3:0] WORD_CTRL = 4'd0;
  localparam int unsigned WORD_ACTIVE_BIT = 3;
  localparam int unsigned FIELD_W = 3;
  localparam logic [FIELD_W-1:0] FIELD_LAMBDA01 = 3'd1;
  localparam logic [FIELD_W-1:0] FIELD_LAMBDA23 = 3'd2;
  localparam logic [FIELD_W-1:0] FIELD_LAMBDA4 = 3'd3;
  localparam logic [FIELD_W-1:0] FIELD_CHROMA = 3'd4;
  localparam logic [FIELD_W-1:0] FIELD_ROUNDING = 3'd5;

  localparam int unsigned CTRL_ENABLE_BIT = 0;
  localparam int unsigned CTRL_PORT_LSB = 4;
  localparam int unsigned CTRL_COMMIT_BIT = 8;
  localparam int unsigned HIGH_LSB = 16;  // second field of LAMBDA01, LAMBDA23 and ROUNDING
  localparam int unsigned CR_LSB = 8;
  localparam int unsigned BANK_BIT = 16;
  localparam logic signed [MD_QP_OFFSET_W-1:0] OFFSET_MIN = MD_QP_OFFSET_W'(-12);
  localparam logic signed [MD_QP_OFFSET_W-1:0] OFFSET_MAX = MD_QP_OFFSET_W'(12);

  // RESET CONFIGURATION
  localparam logic [MD_LAMBDA_F_W-1:0] LAMBDA_RESET = MD_LAMBDA_F_W'(146);
  localparam mrc_md_cfg_t CFG_RESET = '{
      lambda_factor: {MD_NUM_LEVELS{LAMBDA_RESET}},
      cb_offset: '0,
      cr_offset: '0,
      bank: 1'b0,
      intra_round: MD_ROUND_W'(171),
      inter_round: MD_ROUND_W'(85)
  };

  // CONFIGURATION WORDS
  function automatic logic [31:0] cfg_word(input mrc_md_cfg_t cfg, input logic [FIELD_W-1:0] field);
    logic [31:0] word;
    word = '0;
    case (field)
      FIELD_LAMBDA01: begin
        word[MD_LAMBDA_F_W-1:0] = cfg.lambda_factor[0];
        word[HIGH_LSB+:MD_LAMBDA_F_W] = cfg.lambda_factor[1];
      end
      FIELD_LAMBDA23: begin
        word[MD_LAMBDA_F_W-1:0] = cfg.lambda_factor[2];
        word[HIGH_LSB+:MD_LAMBDA_F_W] = cfg.lambda_factor[3];
      end
      FIELD_LAMBDA4: word[MD_LAMBDA_F_W-1:0] = cfg.lambda_factor[4];
      FIELD_CHROMA: begin
        word[MD_QP_OFFSET_W-1:0] = cfg.cb_offset;
        word[CR_LSB+:MD_QP_OFFSET_W] = cfg.cr_offset;
        word[BANK_BIT] = cfg.bank;
      end
      FIELD_ROUNDING: begin
        word[MD_ROUND_W-1:0] = cfg.intra_round;
        word[HIGH_LSB+:MD_ROUND_W] = cfg.inter_round;
      end
      default: ;
    endcase
    return word;
  endfunction

  function automatic mrc_md_cfg_t cfg_update(
      input mrc_md_cfg_t cfg, input logic [FIELD_W-1:0] field, input logic [31:0] word);
    mrc_md_cfg_t result;
    result = cfg;
    case (field)
      FIELD_LAMBDA01: begin
        result.lambda_factor[0] = word[MD_LAMBDA_F_W-1:0];
        result.lambda_factor[1] = word[HIGH_LSB+:MD_LAMBDA_F_W];
      end
      FIELD_LAMBDA23: begin
        result.lambda_factor[2] = word[MD_LAMBDA_F_W-1:0];
        result.lambda_factor[3] = word[HIGH_LSB+:MD_LAMBDA_F_W];
      end
      FIELD_LAMBDA4: result.lambda_factor[4] = word[MD_LAMBDA_F_W-1:0];
      FIELD_CHROMA: begin
        result.cb_offset = word[MD_QP_OFFSET_W-1:0];
        result.cr_offset = word[CR_LSB+:MD_QP_OFFSET_W];
        result.bank = word[BANK_BIT];
      end
      FIELD_ROUNDING: begin
        result.intra_round = word[MD_ROUND_W-1:0];
        result.inter_round = word[HIGH_LSB+:MD_ROUND_W];
      end
      default: ;
    endcase
    return result;
  endfunction

  function automatic logic offset_legal(input logic signed [MD_QP_OFFSET_W-1:0] offset);
    return (offset >= OFFSET_MIN) && (offset <= OFFSET_MAX);
  endfunction

  // STREAM STATE
  logic [NUM_STREAMS-1:0] enable_q;
  logic [NUM_STREAMS-1:0][MD_PORT_W-1:0] port_q;
  logic [NUM_STREAMS-1:0] pending_q;  // commit requested, waiting for a new frame
  logic [NUM_STREAMS-1:0] frame_valid_q;
  logic [NUM_STREAMS-1:0][MD_FRAME_W-1:0] frame_q;  // frame of the last block that passed
  mrc_md_cfg_t [NUM_STREAMS-1:0] shadow_q;
  mrc_md_cfg_t [NUM_STREAMS-1:0] active_q;

  // Every view below is padded to the full index range, so that a stream or
  // port number outside a reduced build selects a constant entry.
  logic [STREAM_SLOTS-1:0] slot_present;
  logic [STREAM_SLOTS-1:0] slot_enable;
  logic [STREAM_SLOTS-1:0][MD_PORT_W-1:0] slot_port;
  logic [STREAM_SLOTS-1:0] slot_pending;
  mrc_md_cfg_t [STREAM_SLOTS-1:0] slot_shadow;
  mrc_md_cfg_t [STREAM_SLOTS-1:0] slot_active;
  mrc_md_lookup_req_t [PORT_SLOTS-1:0] slot_request;

  for (genvar s = 0; s < STREAM_SLOTS; s++) begin : g_slot
    if (s < NUM_STREAMS) begin : g_present
      assign slot_present[s] = 1'b1;
      assign slot_enable[s] = enable_q[s];
      assign slot_port[s] = port_q[s];
      assign slot_pending[s] = pending_q[s];
      assign slot_shadow[s] = shadow_q[s];
      assign slot_active[s] = active_q[s];
    end else begin : g_absent
      assign slot_present[s] = 1'b0;
      assign slot_enable[s] = 1'b0;
      assign slot_port[s] = '0;
      assign slot_pending[s] = 1'b0;
      assign slot_shadow[s] = CFG_RESET;
      assign slot_active[s] = CFG_RESET;
    end
  end

  for (genvar p = 0; p < PORT_SLOTS; p++) begin : g_port_slot
    if (p < NUM_PORTS) begin : g_present
      assign slot_request[p] = port_regs_lookup[p];
    end else begin : g_absent
      assign slot_request[p] = '0;
    end
  end

  // NEW FRAMES
  // Each port compares its frame with every stream's last one in parallel
  // with the stream select, which keeps the compare off the answer's path.
  logic [PORT_SLOTS-1:0][STREAM_SLOTS-1:0] takes_shadow;  // a pending commit would apply

  for (genvar p = 0; p < PORT_SLOTS; p++) begin : g_port_frame
    for (genvar s = 0; s < STREAM_SLOTS; s++) begin : g_stream_frame
      if ((p < NUM_PORTS) && (s < NUM_STREAMS)) begin : g_present
        assign takes_shadow[p][s] = pending_q[s] &&
            (!frame_valid_q[s] || (frame_q[s] != port_regs_lookup[p].frame));
      end else begin : g_absent
        assign takes_shadow[p][s] = 1'b0;
      end
    end
  end

  // LOOKUP ANSWERS
  // The answer is combinational from the state, which already holds every
  // write that completed in the cycle the first beat was accepted.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_lookup
    logic [MD_STREAM_W-1:0] stream;

    assign stream = port_regs_lookup[p].stream;
    assign regs_port_lookup[p].enabled = slot_enable[stream];
    assign regs_port_lookup[p].bound = slot_present[stream] && (slot_port[stream] == MD_PORT_W'(p));
    assign regs_port_lookup[p].cfg = takes_shadow[p][stream] ? slot_shadow[stream] :
        slot_active[stream];
  end

  // WRITTEN CONTROL FIELDS
  logic write_enable;
  logic write_commit;
  logic [MD_PORT_W-1:0] write_port;
  logic [FIELD_W-1:0] access_field;
  logic access_active;

  assign write_enable = regs_stream_wdata[CTRL_ENABLE_BIT];
  assign write_commit = regs_stream_wdata[CTRL_COMMIT_BIT];
  assign write_port = regs_stream_wdata[CTRL_PORT_LSB+:MD_PORT_W];
  assign access_field = regs_stream_word[FIELD_W-1:0];
  assign access_active = regs_stream_word[WORD_ACTIVE_BIT];

  // PER-STREAM UPDATE
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    mrc_md_lookup_req_t request;
    logic lookup_hit;
    logic lookup_copy;
    logic write_hit;
    logic ctrl_write;
    logic shadow_write;
    logic ctrl_copy;
    logic enabling;
    logic pending_d;

    // Only the bound port can pass for this stream, so it listens to that one.
    assign request = slot_request[port_q[s]];
    assign lookup_hit = enable_q[s] && request.valid && request.header_ok &&
        (request.stream == MD_STREAM_W'(s));
    assign lookup_copy = lookup_hit && takes_shadow[port_q[s]][s];

    assign write_hit = regs_stream_write_valid && (regs_stream_index == MD_STREAM_W'(s));
    assign ctrl_write = write_hit && (regs_stream_word == WORD_CTRL);
    assign shadow_write = write_hit && !access_active && (regs_stream_word != WORD_CTRL);

    // A write that leaves the stream disabled makes the copy at once, for its
    // own commit bit or for the pending request. A pending request implies an
    // enabled stream, so a lookup copy in the same cycle copies the same value.
    assign ctrl_copy = ctrl_write && !write_enable && (pending_q[s] || write_commit);
    assign enabling = ctrl_write && write_enable && !enable_q[s];

    // A commit written in the cycle a lookup applies the old one stays pending.
    always_comb begin
      pending_d = pending_q[s] && !lookup_copy;
      if (ctrl_write) begin
        pending_d = write_enable && (write_commit || pending_d);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        enable_q[s] <= 1'b0;
        port_q[s] <= '0;
        pending_q[s] <= 1'b0;
        frame_valid_q[s] <= 1'b0;
        shadow_q[s] <= CFG_RESET;
        active_q[s] <= CFG_RESET;
      end else begin
        pending_q[s] <= pending_d;

        if (ctrl_write) begin
          enable_q[s] <= write_enable;
          port_q[s]   <= write_port;
        end

        if (lookup_hit || enabling) begin
          frame_valid_q[s] <= lookup_hit;
        end

        // The copy takes the shadow of the start of the cycle, so a shadow
        // write completing in the same cycle is not part of it.
        if (lookup_copy || ctrl_copy) begin
          active_q[s] <= shadow_q[s];
        end

        if (shadow_write) begin
          shadow_q[s] <= cfg_update(shadow_q[s], access_field, regs_stream_wdata);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (lookup_hit) begin
        frame_q[s] <= request.frame;
      end
    end
  end

  // READ DATA AND REFUSAL
  logic [31:0] ctrl_rdata;

  always_comb begin
    ctrl_rdata = '0;
    ctrl_rdata[CTRL_ENABLE_BIT] = slot_enable[regs_stream_index];
    ctrl_rdata[CTRL_PORT_LSB+:MD_PORT_W] = slot_port[regs_stream_index];
    ctrl_rdata[CTRL_COMMIT_BIT] = slot_pending[regs_stream_index];
  end

  always_comb begin
    if (regs_stream_word == WORD_CTRL) begin
      stream_regs_rdata = ctrl_rdata;
    end else if (access_active) begin
      stream_regs_rdata = cfg_word(slot_active[regs_stream_index], access_field);
    end else begin
      stream_regs_rdata = cfg_word(slot_shadow[regs_stream_index], access_field);
    end
  end

  always_comb begin
    stream_regs_refused = 1'b0;
    if (regs_stream_word == WORD_CTRL) begin
      stream_regs_refused = (32'(write_port) >= NUM_PORTS) ||
          (slot_enable[regs_stream_index] && (write_port != slot_port[regs_stream_index]));
    end else if (!access_active && (access_field == FIELD_CHROMA)) begin
      stream_regs_refused = !offset_legal(regs_stream_wdata[MD_QP_OFFSET_W-1:0]) ||
          !offset_legal(regs_stream_wdata[CR_LSB+:MD_QP_OFFSET_W]);
    end
  end

  // BANKS IN USE BY CONFIGURATION
  always_comb begin
    stream_regs_bank_in_use = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (enable_q[s]) begin
        stream_regs_bank_in_use[active_q[s].bank] = 1'b1;
      end
      if (pending_q[s]) begin
        stream_regs_bank_in_use[shadow_q[s].bank] = 1'b1;
      end
    end
  end

endmodule
