// Rate tables of both banks in flops, written a byte at a time over APB.
module mrc_md_regs_tables
  import mrc_md_pkg::*;
#(
    parameter int unsigned WORD_W = 5  // word index within a set
) (
    input logic clk,
    input logic rst_n,

    // Register access, decoded in the setup cycle
    input  logic              regs_tables_write_valid,  // completes now, not refused
    input  logic              regs_tables_bank,
    input  logic              regs_tables_set,
    input  logic [WORD_W-1:0] regs_tables_word,
    input  logic [      31:0] regs_tables_wdata,
    input  logic [       3:0] regs_tables_wstrb,
    output logic [      31:0] tables_regs_rdata,

    output mrc_md_tables_t regs_lane_tables
);

  localparam int unsigned BYTES_PER_WORD = 4;
  localparam int unsigned WORDS_PER_TABLE = MD_COEFFS / BYTES_PER_WORD;

  // WORD LAYOUT
  localparam logic [WORD_W-1:0] WORD_CBF = WORD_W'(0);
  localparam logic [WORD_W-1:0] WORD_LAST = WORD_W'(4);
  localparam logic [WORD_W-1:0] WORD_SIG = WORD_W'(8);
  localparam logic [WORD_W-1:0] WORD_ZERO = WORD_W'(12);
  localparam logic [WORD_W-1:0] WORD_MAG = WORD_W'(16);

  // RESET VALUES
  function automatic mrc_md_rate_set_t rate_set_reset();
    mrc_md_rate_set_t rate_set;
    rate_set.cbf0 = MD_TABLE_W'(8);
    rate_set.cbf1 = MD_TABLE_W'(24);
    for (int entry = 0; entry < MD_COEFFS; entry++) begin
      rate_set.last[entry] = MD_TABLE_W'(16 + 6 * entry);
      rate_set.sig[entry]  = MD_TABLE_W'(20 + 2 * entry);
      rate_set.zero[entry] = MD_TABLE_W'(8 + entry);
      rate_set.mag[entry]  = MD_TABLE_W'(16 + 14 * entry);
    end
    return rate_set;
  endfunction

  localparam mrc_md_rate_set_t RATE_SET_RESET = rate_set_reset();

  // TABLES
  mrc_md_tables_t tables_q;
  logic [BYTES_PER_WORD-1:0][MD_TABLE_W-1:0] wdata_bytes;

  assign wdata_bytes = regs_tables_wdata;

  for (genvar bank = 0; bank < MD_NUM_BANKS; bank++) begin : g_bank
    for (genvar set = 0; set < MD_NUM_SETS; set++) begin : g_set
      logic set_write;

      assign set_write = regs_tables_write_valid && (regs_tables_bank == 1'(bank)) &&
          (regs_tables_set == 1'(set));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tables_q[bank][set] <= RATE_SET_RESET;
        end else if (set_write) begin
          if ((regs_tables_word == WORD_CBF) && regs_tables_wstrb[0]) begin
            tables_q[bank][set].cbf0 <= wdata_bytes[0];
          end
          if ((regs_tables_word == WORD_CBF) && regs_tables_wstrb[1]) begin
            tables_q[bank][set].cbf1 <= wdata_bytes[1];
          end
          for (int entry = 0; entry < MD_COEFFS; entry++) begin
            if (regs_tables_wstrb[entry%BYTES_PER_WORD]) begin
              if (regs_tables_word == WORD_LAST + WORD_W'(entry / BYTES_PER_WORD)) begin
                tables_q[bank][set].last[entry] <= wdata_bytes[entry%BYTES_PER_WORD];
              end
              if (regs_tables_word == WORD_SIG + WORD_W'(entry / BYTES_PER_WORD)) begin
                tables_q[bank][set].sig[entry] <= wdata_bytes[entry%BYTES_PER_WORD];
              end
              if (regs_tables_word == WORD_ZERO + WORD_W'(entry / BYTES_PER_WORD)) begin
                tables_q[bank][set].zero[entry] <= wdata_bytes[entry%BYTES_PER_WORD];
              end
              if (regs_tables_word == WORD_MAG + WORD_W'(entry / BYTES_PER_WORD)) begin
                tables_q[bank][set].mag[entry] <= wdata_bytes[entry%BYTES_PER_WORD];
              end
            end
          end
        end
      end
    end
  end

  assign regs_lane_tables = tables_q;

  // READ DATA
  mrc_md_rate_set_t read_set;

  assign read_set = tables_q[regs_tables_bank][regs_tables_set];

  always_comb begin
    tables_regs_rdata = '0;
    if (regs_tables_word == WORD_CBF) begin
      tables_regs_rdata[2*MD_TABLE_W-1:0] = {read_set.cbf1, read_set.cbf0};
    end
    for (int word = 0; word < WORDS_PER_TABLE; word++) begin
      if (regs_tables_word == WORD_LAST + WORD_W'(word)) begin
        tables_regs_rdata = read_set.last[BYTES_PER_WORD*word+:BYTES_PER_WORD];
      end
      if (regs_tables_word == WORD_SIG + WORD_W'(word)) begin
        tables_regs_rdata = read_set.sig[BYTES_PER_WORD*word+:BYTES_PER_WORD];
      end
      if (regs_tables_word == WORD_ZERO + WORD_W'(word)) begin
        tables_regs_rdata = read_set.zero[BYTES_PER_WORD*word+:BYTES_PER_WORD];
      end
      if (regs_tables_word == WORD_MAG + WORD_W'(word)) begin
        tables_regs_rdata = read_set.mag[BYTES_PER_WORD*word+:BYTES_PER_WORD];
      end
    end
  end

endmodule
