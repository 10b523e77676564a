// APB register file of the mode-decision engine, with its error bits, drop counters and interrupt.
module mrc_md_regs
  import mrc_md_pkg::*;
#(
    parameter int unsigned NUM_PORTS   = MD_DEF_NUM_PORTS,
    parameter int unsigned NUM_STREAMS = MD_DEF_NUM_STREAMS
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

    // Header lookups
    input  mrc_md_lookup_req_t [NUM_PORTS-1:0] port_regs_lookup,
    output mrc_md_lookup_rsp_t [NUM_PORTS-1:0] regs_port_lookup,

    // Port events
    input logic [NUM_PORTS-1:0][MD_NUM_BANKS-1:0] port_regs_claim,
    input logic [NUM_PORTS-1:0]                   port_regs_error_valid,
    input logic [NUM_PORTS-1:0][ MD_STREAM_W-1:0] port_regs_error_stream,
    input logic [NUM_PORTS-1:0]                   port_regs_drop,

    output mrc_md_tables_t regs_lane_tables,

    output logic md_host_irq
);

  localparam logic [31:0] ID_VALUE = 32'h4D44_0100;
  localparam int unsigned PORT_SLOTS = 2 ** MD_PORT_W;
  localparam int unsigned HALF_W = 32;  // streams in one ERR_* word
  localparam int unsigned STREAM_WORD_W = 4;
  localparam int unsigned TABLE_WORD_W = 5;

  // ADDRESS MAP
  localparam logic [3:0] REGION_GLOBAL = 4'h0;
  localparam logic [3:0] REGION_STREAM = 4'h1;
  localparam logic [3:0] REGION_TABLE = 4'h2;
  localparam logic [3:0] GLOBAL_ID = 4'h0;
  localparam logic [3:0] GLOBAL_BANK_STATUS = 4'h1;
  localparam logic [3:0] GLOBAL_ERR_STATUS_LO = 4'h4;
  localparam logic [3:0] GLOBAL_ERR_STATUS_HI = 4'h5;
  localparam logic [3:0] GLOBAL_ERR_ENABLE_LO = 4'h6;
  localparam logic [3:0] GLOBAL_ERR_ENABLE_HI = 4'h7;
  localparam logic [3:0] GLOBAL_DROP_COUNT = 4'h8;  // and one word for each further port
  localparam logic [STREAM_WORD_W-1:0] STREAM_SHADOW_LAST = 4'h5;
  localparam logic [STREAM_WORD_W-1:0] STREAM_ACTIVE_FIRST = 4'h9;
  localparam logic [STREAM_WORD_W-1:0] STREAM_ACTIVE_LAST = 4'hD;
  localparam logic [TABLE_WORD_W-1:0] TABLE_FIRST = 5'd4;  // word 0 holds Tcbf0 and Tcbf1
  localparam logic [TABLE_WORD_W-1:0] TABLE_LAST = 5'd19;

  // ACCESS
  typedef enum logic [2:0] {
    SEL_UNLISTED,
    SEL_ID,
    SEL_BANK_STATUS,
    SEL_ERR_STATUS,
    SEL_ERR_ENABLE,
    SEL_DROP_COUNT,
    SEL_STREAM,
    SEL_TABLE
  } access_sel_e;

  typedef struct packed {
    access_sel_e sel;
    logic high;  // HI word of ERR_STATUS and ERR_ENABLE
    logic [MD_PORT_W-1:0] port;  // of DROP_COUNT
    logic [MD_STREAM_W-1:0] stream;
    logic [STREAM_WORD_W-1:0] stream_word;
    logic bank;
    logic set;
    logic [TABLE_WORD_W-1:0] table_word;
  } access_t;

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_DECIDE,   // first access cycle
    APB_COMPLETE  // second access cycle, PREADY high
  } apb_state_e;

  // ADDRESS DECODE
  function automatic access_t decode(input logic [15:2] address);
    access_t result;
    logic [3:0] global_word;
    result.sel = SEL_UNLISTED;
    result.high = address[2];
    result.port = address[3:2];
    result.stream = address[11:6];
    result.stream_word = address[5:2];
    result.bank = address[8];
    result.set = address[7];
    result.table_word = address[6:2];
    global_word = address[5:2];

    case (address[15:12])
      REGION_GLOBAL: begin
        if (address[11:6] == '0) begin
          case (global_word)
            GLOBAL_ID: result.sel = SEL_ID;
            GLOBAL_BANK_STATUS: result.sel = SEL_BANK_STATUS;
            GLOBAL_ERR_STATUS_LO, GLOBAL_ERR_STATUS_HI: result.sel = SEL_ERR_STATUS;
            GLOBAL_ERR_ENABLE_LO, GLOBAL_ERR_ENABLE_HI: result.sel = SEL_ERR_ENABLE;
            default: begin
              if ((global_word >= GLOBAL_DROP_COUNT) &&
                  (32'(global_word - GLOBAL_DROP_COUNT) < NUM_PORTS)) begin
                result.sel = SEL_DROP_COUNT;
              end
            end
          endcase
        end
      end
      REGION_STREAM: begin
        if ((32'(result.stream) < NUM_STREAMS) && ((result.stream_word <= STREAM_SHADOW_LAST) ||
            ((result.stream_word >= STREAM_ACTIVE_FIRST) &&
             (result.stream_word <= STREAM_ACTIVE_LAST)))) begin
          result.sel = SEL_STREAM;
        end
      end
      REGION_TABLE: begin
        if ((address[11:9] == '0) && ((result.table_word == '0) ||
            ((result.table_word >= TABLE_FIRST) && (result.table_word <= TABLE_LAST)))) begin
          result.sel = SEL_TABLE;
        end
      end
      default: ;
    endcase
    return result;
  endfunction

  // APB ACCESS STATE
  apb_state_e apb_state_q;
  access_t access_q;
  logic access_write_q;
  logic [31:0] wdata_q;
  logic [3:0] wstrb_q;
  logic [31:0] prdata_q;
  logic pready_q;
  logic pslverr_q;

  logic write_fire;
  logic stream_write_fire;
  logic tables_write_fire;
  logic [31:0] read_data;
  logic refused;

  assign write_fire = (apb_state_q == APB_COMPLETE) && access_write_q && !pslverr_q;
  assign stream_write_fire = write_fire && (access_q.sel == SEL_STREAM);
  assign tables_write_fire = write_fire && (access_q.sel == SEL_TABLE);

  // STREAMS AND LOOKUPS
  logic [31:0] stream_rdata;
  logic stream_refused;
  logic [MD_NUM_BANKS-1:0] stream_bank_in_use;

  mrc_md_regs_stream #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_stream (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_stream_write_valid(stream_write_fire),
      .regs_stream_index      (access_q.stream),
      .regs_stream_word       (access_q.stream_word),
      .regs_stream_wdata      (wdata_q),
      .stream_regs_rdata      (stream_rdata),
      .stream_regs_refused    (stream_refused),
      .stream_regs_bank_in_use(stream_bank_in_use),
      .port_regs_lookup       (port_regs_lookup),
      .regs_port_lookup       (regs_port_lookup)
  );

  // RATE TABLES
  logic [31:0] tables_rdata;

  mrc_md_regs_tables #(
      .WORD_W(TABLE_WORD_W)
  ) u_tables (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_tables_write_valid(tables_write_fire),
      .regs_tables_bank       (access_q.bank),
      .regs_tables_set        (access_q.set),
      .regs_tables_word       (access_q.table_word),
      .regs_tables_wdata      (wdata_q),
      .regs_tables_wstrb      (wstrb_q),
      .tables_regs_rdata      (tables_rdata),
      .regs_lane_tables       (regs_lane_tables)
  );

  // BANKS IN USE
  logic [MD_NUM_BANKS-1:0] bank_in_use;

  always_comb begin
    bank_in_use = stream_bank_in_use;
    for (int p = 0; p < NUM_PORTS; p++) begin
      bank_in_use |= port_regs_claim[p];
    end
  end

  // ERROR BITS AND INTERRUPT
  logic [NUM_STREAMS-1:0] err_status_q;
  logic [NUM_STREAMS-1:0] err_enable_q;
  logic [NUM_STREAMS-1:0] err_set;
  logic [NUM_STREAMS-1:0] err_clear;
  logic [2*HALF_W-1:0] err_write_bits;  // the written word at its half
  logic [2*HALF_W-1:0] err_write_half;
  logic [2*HALF_W-1:0] err_status_view;
  logic [2*HALF_W-1:0] err_enable_view;
  logic err_status_write;
  logic err_enable_write;
  logic irq_q;

  assign err_write_bits = access_q.high ? {wdata_q, HALF_W'(0)} : {HALF_W'(0), wdata_q};
  assign err_write_half = access_q.high ? {{HALF_W{1'b1}}, HALF_W'(0)} :
      {HALF_W'(0), {HALF_W{1'b1}}};
  assign err_status_view = (2 * HALF_W)'(err_status_q);
  assign err_enable_view = (2 * HALF_W)'(err_enable_q);
  assign err_status_write = write_fire && (access_q.sel == SEL_ERR_STATUS);
  assign err_enable_write = write_fire && (access_q.sel == SEL_ERR_ENABLE);
  assign err_clear = err_status_write ? NUM_STREAMS'(err_write_bits) : '0;

  always_comb begin
    err_set = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (port_regs_error_valid[p] && (port_regs_error_stream[p] == MD_STREAM_W'(s))) begin
          err_set[s] = 1'b1;
        end
      end
    end
  end

  // A clear and a set of one bit in the same cycle leave it set.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_status_q <= '0;
      err_enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      err_status_q <= (err_status_q & ~err_clear) | err_set;
      if (err_enable_write) begin
        err_enable_q <= NUM_STREAMS'((err_enable_view & ~err_write_half) |
                                     (err_write_bits & err_write_half));
      end
      irq_q <= |(err_status_q & err_enable_q);
    end
  end

  assign md_host_irq = irq_q;

  // DROP COUNTERS
  logic [PORT_SLOTS-1:0][MD_DROP_W-1:0] drop_count_view;

  for (genvar p = 0; p < PORT_SLOTS; p++) begin : g_drop
    if (p < NUM_PORTS) begin : g_present
      logic [MD_DROP_W-1:0] count_q;
      logic clear;
      logic count;

      // The drop of the clearing cycle counts after the clear.
      assign clear = write_fire && (access_q.sel == SEL_DROP_COUNT) &&
          (access_q.port == MD_PORT_W'(p));
      assign count = port_regs_drop[p] && (clear || (count_q != '1));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= '0;
        end else if (clear || count) begin
          count_q <= (clear ? '0 : count_q) + MD_DROP_W'(count);
        end
      end

      assign drop_count_view[p] = count_q;
    end else begin : g_absent
      assign drop_count_view[p] = '0;
    end
  end

  // READ DATA AND REFUSAL
  // Both are decided in the first access cycle on the state at its start.
  always_comb begin
    read_data = '0;
    case (access_q.sel)
      SEL_ID: read_data = ID_VALUE;
      SEL_BANK_STATUS: read_data[MD_NUM_BANKS-1:0] = bank_in_use;
      SEL_ERR_STATUS:
      read_data = access_q.high ? err_status_view[HALF_W+:HALF_W] : err_status_view[HALF_W-1:0];
      SEL_ERR_ENABLE:
      read_data = access_q.high ? err_enable_view[HALF_W+:HALF_W] : err_enable_view[HALF_W-1:0];
      SEL_DROP_COUNT: read_data[MD_DROP_W-1:0] = drop_count_view[access_q.port];
      SEL_STREAM: read_data = stream_rdata;
      SEL_TABLE: read_data = tables_rdata;
      default: ;
    endcase
  end

  always_comb begin
    refused = 1'b0;
    case (access_q.sel)
      SEL_UNLISTED: refused = 1'b1;
      SEL_STREAM: refused = access_write_q && stream_refused;
      SEL_TABLE: refused = access_write_q && bank_in_use[access_q.bank];
      default: ;
    endcase
  end

  // APB SEQUENCE
  // The address is decoded in the setup cycle, the read data and refusal are
  // registered in the first access cycle, and PREADY rises in the second.
  // The access flops have no reset, so that an access phase in the first
  // cycle after reset finds the decode of a setup cycle that fell in reset.
  logic apb_decide;

  assign apb_decide = (apb_state_q == APB_DECIDE) ||
      ((apb_state_q == APB_IDLE) && apb_psel && apb_penable);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_state_q <= APB_IDLE;
      prdata_q <= '0;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
    end else if (apb_decide) begin
      prdata_q <= access_write_q ? '0 : read_data;
      pready_q <= 1'b1;
      pslverr_q <= refused;
      apb_state_q <= APB_COMPLETE;
    end else if (apb_state_q == APB_COMPLETE) begin
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      apb_state_q <= APB_IDLE;
    end else if (apb_psel && !apb_penable) begin
      apb_state_q <= APB_DECIDE;
    end
  end

  always_ff @(posedge clk) begin
    if (apb_psel && !apb_penable) begin
      access_q <= decode(apb_paddr[15:2]);
      access_write_q <= apb_pwrite;
      wdata_q <= apb_pwdata;
      wstrb_q <= apb_pstrb;
    end
  end

  assign apb_prdata  = prdata_q;
  assign apb_pready  = pready_q;
  assign apb_pslverr = pslverr_q;

  // UNUSED BITS
  logic unused_bits;
  assign unused_bits = ^{apb_pprot, apb_paddr[1:0]};

endmodule
