// Ledger entry pool and feedback match of one port.
module mrc_ledger_pool
  import mrc_pkg::*;
#(
    parameter int unsigned DEPTH = LEDGER_DEPTH,
    parameter int unsigned LIFE_GROUPS = ENTRY_AGE_GROUPS
) (
    input logic clk,
    input logic rst_n,

    // Free entry offer
    output logic      free_valid,
    output mrc_tag_t  free_tag,
    input  logic      take,
    input  mrc_take_t take_entry,

    // Entry age and flush
    input logic                   age_valid,     // first request of an age group accepted
    input logic [AGE_GROUP_W-1:0] age_group,
    input logic                   flush_valid,   // flush that took effect in the cycle before
    input logic [   STREAM_W-1:0] flush_stream,

    // Entry write from the block pipeline
    input logic    wb_valid,
    input mrc_wb_t wb,

    // Feedback and its match
    input  logic                   fb_valid,
    input  mrc_fb_t                fb,
    output logic                   match_valid_s2,
    output logic                   match_hit_s2,
    output mrc_fb_t                match_fb_s2,
    output logic                   match_stale_s2,
    output logic    [ ALLOC_W-1:0] match_alloc_s2
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned GROUP_W = 32;
  localparam int unsigned OFFSET_W = $clog2(GROUP_W);
  localparam int unsigned GROUPS = (DEPTH + GROUP_W - 1) / GROUP_W;
  localparam int unsigned GROUP_INDEX_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned LOOKUP_ROWS = 1 << ADDR_W;

  if (DEPTH > (1 << TAG_INDEX_W)) begin : g_depth_check
    $error("mrc_ledger_pool: DEPTH exceeds the tag index range");
  end

  if (LIFE_GROUPS < 1 || LIFE_GROUPS > (1 << AGE_GROUP_W)) begin : g_life_check
    $error("mrc_ledger_pool: LIFE_GROUPS must be 1 to %0d", 1 << AGE_GROUP_W);
  end

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [FRAME_W-1:0] frame;
    logic [BLOCK_W-1:0] block;
    logic [ALLOC_W-1:0] alloc;
  } entry_t;

  // ENTRY STATE
  logic [DEPTH-1:0] entry_live_q;  // taken, neither retired nor dead
  logic [DEPTH-1:0] entry_owed_q;  // taken, writeback still to come
  logic [DEPTH-1:0] entry_stale_q;  // its feedback retires it but does not count
  logic [DEPTH-1:0][TAG_REUSE_W-1:0] entry_reuse_q;
  logic [DEPTH-1:0][AGE_GROUP_W-1:0] entry_age_q;
  logic [DEPTH-1:0][STREAM_W-1:0] entry_stream_q;
  logic [DEPTH-1:0] entry_take;
  logic [DEPTH-1:0] entry_fill;
  logic [DEPTH-1:0] entry_retire;
  logic [DEPTH-1:0] entry_die;
  logic [DEPTH-1:0] entry_flush;
  logic [AGE_GROUP_W-1:0] dying_age;

  // FREE SELECTION
  logic [GROUPS-1:0][GROUP_W-1:0] group_free;
  logic [GROUPS-1:0] group_any;
  logic [GROUPS-1:0][OFFSET_W-1:0] group_offset;
  logic [GROUPS-1:0] group_any_q;
  logic [GROUPS-1:0][OFFSET_W-1:0] group_offset_q;
  logic [GROUPS-1:0] group_first;
  logic [GROUP_INDEX_W-1:0] pick_group;
  logic [OFFSET_W-1:0] pick_offset;
  logic [TAG_INDEX_W-1:0] pick_index;
  logic pick_valid;
  logic take_q;

  // FEEDBACK PIPELINE
  logic fb_valid_q1;
  mrc_fb_t fb_q1;
  logic fb_in_range_s1;
  logic [ADDR_W-1:0] read_addr_s1;
  logic read_s1;
  logic wb_in_range;
  logic [ADDR_W-1:0] write_addr;
  entry_t write_entry;
  logic wb_valid_q;
  logic [TAG_INDEX_W-1:0] wb_index_q;
  logic collide_s1;
  logic written_late_s1;
  logic fb_valid_q2;
  mrc_fb_t fb_q2;
  logic fb_in_range_q2;
  logic written_late_q2;
  entry_t entry_s2;
  logic [TAG_INDEX_W-1:0] index_s2;
  logic [LOOKUP_ROWS-1:0] lookup_live;
  logic [LOOKUP_ROWS-1:0] lookup_owed;
  logic [LOOKUP_ROWS-1:0] lookup_stale;
  logic [LOOKUP_ROWS-1:0][TAG_REUSE_W-1:0] lookup_reuse;
  logic state_hit_s2;
  logic fields_hit_s2;

  // DEATH
  // The entries of the age group LIFE_GROUPS before the one just begun die
  // together. Groups compare modulo 2^AGE_GROUP_W, which is safe because
  // every live entry is younger than LIFE_GROUPS groups.
  assign dying_age = age_group - AGE_GROUP_W'(LIFE_GROUPS);

  // TAKE, FILL, RETIRE, DEATH AND FLUSH DECODE
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry

    assign entry_take[entry]   = take && free_tag.index == TAG_INDEX_W'(entry);
    assign entry_fill[entry]   = wb_valid && wb.tag.index == TAG_INDEX_W'(entry);
    assign entry_retire[entry] = match_hit_s2 && index_s2 == TAG_INDEX_W'(entry);
    assign entry_die[entry]    = age_valid && entry_age_q[entry] == dying_age;
    assign entry_flush[entry]  = flush_valid && entry_stream_q[entry] == flush_stream;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_live_q[entry] <= 1'b0;
      end else if (entry_take[entry] || entry_retire[entry] || entry_die[entry]) begin
        entry_live_q[entry] <= entry_take[entry];
      end
    end

    // An entry that dies before its writeback stays out of the free set until
    // the writeback has landed, so the late write cannot clobber a new owner.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_owed_q[entry] <= 1'b0;
      end else if (entry_take[entry] || entry_fill[entry]) begin
        entry_owed_q[entry] <= entry_take[entry];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_stale_q[entry] <= 1'b0;
      end else if (entry_take[entry]) begin
        entry_stale_q[entry] <= take_entry.stale;
      end else if (entry_flush[entry] || (entry_fill[entry] && wb.kill)) begin
        entry_stale_q[entry] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_reuse_q[entry] <= '0;
      end else if (entry_take[entry]) begin
        entry_reuse_q[entry] <= free_tag.reuse;
      end
    end

    // Age and stream matter only while the entry is live or owed.
    always_ff @(posedge clk) begin
      if (entry_take[entry]) begin
        entry_age_q[entry]    <= take_entry.group;
        entry_stream_q[entry] <= take_entry.stream;
      end
    end

  end

  // LOWEST FREE ENTRY OF EACH 32
  always_comb begin
    group_free = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      group_free[entry/GROUP_W][entry%GROUP_W] = !entry_live_q[entry] && !entry_owed_q[entry];
    end
  end

  for (genvar group = 0; group < GROUPS; group++) begin : g_group

    logic [GROUP_W-1:0] lowest;

    assign lowest = group_free[group] & (~group_free[group] + GROUP_W'(1));
    assign group_any[group] = |group_free[group];

    always_comb begin
      group_offset[group] = '0;
      for (int bit_index = 0; bit_index < GROUP_W; bit_index++) begin
        if (lowest[bit_index]) begin
          group_offset[group] |= OFFSET_W'(bit_index);
        end
      end
    end

  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_any_q <= '0;
    end else begin
      group_any_q <= group_any;
    end
  end

  always_ff @(posedge clk) begin
    group_offset_q <= group_offset;
  end

  // LOWEST NON-EMPTY 32
  assign group_first = group_any_q & (~group_any_q + GROUPS'(1));
  assign pick_valid  = |group_any_q;

  always_comb begin
    pick_group  = '0;
    pick_offset = '0;
    for (int group = 0; group < GROUPS; group++) begin
      if (group_first[group]) begin
        pick_group |= GROUP_INDEX_W'(group);
        pick_offset |= group_offset_q[group];
      end
    end
  end

  assign pick_index = TAG_INDEX_W'({pick_group, pick_offset});

  // OFFER REGISTER
  // The offer is two cycles behind the live bits, so it is withheld for two
  // cycles after a take to avoid offering the entry just taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q     <= 1'b0;
      free_valid <= 1'b0;
    end else begin
      take_q     <= take;
      free_valid <= pick_valid && !take && !take_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_tag <= '0;
    end else if (pick_valid) begin
      free_tag.index <= pick_index;
      free_tag.reuse <= lookup_reuse[pick_index[ADDR_W-1:0]] + TAG_REUSE_W'(1);
    end
  end

  // FEEDBACK INPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_valid_q1 <= 1'b0;
    end else begin
      fb_valid_q1 <= fb_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fb_valid) begin
      fb_q1 <= fb;
    end
  end

  // WRITEBACK AGE
  // An entry is matchable only by feedback accepted after the cycle of its
  // writeback. The writebacks of the acceptance cycle and of the cycle after
  // it are already in the filled bits at the match, so they are tracked here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= wb_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (wb_valid) begin
      wb_index_q <= wb.tag.index;
    end
  end

  assign collide_s1 = wb_valid && wb.tag.index == fb_q1.tag.index;
  assign written_late_s1 = collide_s1 || (wb_valid_q && wb_index_q == fb_q1.tag.index);

  // POOL READ AND WRITE
  // The macro returns an undefined word when one row is read and written at
  // the same edge. Such an entry cannot match, so its read is skipped.
  assign fb_in_range_s1 = 32'(fb_q1.tag.index) < DEPTH;
  assign read_s1 = fb_valid_q1 && fb_in_range_s1 && !collide_s1;
  assign read_addr_s1 = ADDR_W'(fb_q1.tag.index);

  assign wb_in_range = 32'(wb.tag.index) < DEPTH;
  assign write_addr = ADDR_W'(wb.tag.index);
  assign write_entry = '{stream: wb.stream, frame: wb.frame, block: wb.block, alloc: wb.alloc};

  mrc_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(entry_t))
  ) u_pool_ram (
      .clk  (clk),
      .re   (read_s1),
      .raddr(read_addr_s1),
      .rdata(entry_s2),
      .we   (wb_valid && wb_in_range),
      .waddr(write_addr),
      .wdata(write_entry)
  );

  // MATCH STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_valid_q2 <= 1'b0;
    end else begin
      fb_valid_q2 <= fb_valid_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (fb_valid_q1) begin
      fb_q2           <= fb_q1;
      fb_in_range_q2  <= fb_in_range_s1;
      written_late_q2 <= written_late_s1;
    end
  end

  assign index_s2 = fb_q2.tag.index;

  // Entry flags are read in this stage, after any retire of the cycle
  // before, so a duplicate feedback right behind its twin no longer matches.
  // They hold the deaths and flushes up to the acceptance cycle and none
  // later. Rows past the last entry read as dead, so the lookup is defined
  // for any tag.
  assign lookup_live = LOOKUP_ROWS'(entry_live_q);
  assign lookup_owed = LOOKUP_ROWS'(entry_owed_q);
  assign lookup_stale = LOOKUP_ROWS'(entry_stale_q);
  assign lookup_reuse = (LOOKUP_ROWS * TAG_REUSE_W)'(entry_reuse_q);
  assign state_hit_s2 = fb_in_range_q2 && !written_late_q2 && lookup_live[index_s2[ADDR_W-1:0]] &&
      !lookup_owed[index_s2[ADDR_W-1:0]] &&
      lookup_reuse[index_s2[ADDR_W-1:0]] == fb_q2.tag.reuse;
  assign fields_hit_s2 = entry_s2.stream == fb_q2.stream && entry_s2.frame == fb_q2.frame &&
      entry_s2.block == fb_q2.block;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^wb.port;  // port decoded by the parent
  // verilator lint_on UNUSEDSIGNAL

  assign match_valid_s2 = fb_valid_q2;
  assign match_hit_s2   = fb_valid_q2 && state_hit_s2 && fields_hit_s2;
  assign match_fb_s2    = fb_q2;
  assign match_stale_s2 = lookup_stale[index_s2[ADDR_W-1:0]];
  assign match_alloc_s2 = entry_s2.alloc;

endmodule
