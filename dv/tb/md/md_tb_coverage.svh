// COVER POINTS
localparam int COVER_CREDITS = MD_DEC_DEPTH;
localparam int COVER_BEATS = MD_MAX_CANDIDATES * MD_BEATS_PER_CAND;

typedef logic [2 * MD_COEFFS * MD_SAMPLE_W - 1:0] cover_residual_t;

// A block as accepted on its port, until its decision is taken.
typedef struct {
  int count;
  int qp;
  bit early;  // an early first beat opened it
  bit passed;  // its header passed the checks
  int cb_qpi;  // QP plus the Cb offset it used, before the clip
  int cr_qpi;
  int beats;
  int kind[MD_MAX_CANDIDATES];
  int side[MD_MAX_CANDIDATES];
  cover_residual_t residual[COVER_BEATS];
} cover_block_t;

int cover_status;
int cover_count;
int cover_qp;
int cover_kind;
int cover_plane;
int cover_qpi;
int cover_tie_winner;
int cover_commit_early;
int cover_bank;
int cover_set;
int cover_port;
int cover_offered;
int cover_release_edges;

cover_block_t cover_blocks[NUM_PORTS][$];
bit cover_inside[NUM_PORTS];

covergroup cg_status;
  cp_status: coverpoint cover_status {
    bins ok = {MD_STATUS_OK};
    bins format = {MD_STATUS_FORMAT};
    bins disabled = {MD_STATUS_DISABLED};
    bins wrong_port = {MD_STATUS_WRONG_PORT};
    bins bad_count = {MD_STATUS_BAD_COUNT};
    bins bad_qp = {MD_STATUS_BAD_QP};
    bins bad_level = {MD_STATUS_BAD_LEVEL};
  }
endgroup

covergroup cg_block;
  cp_count: coverpoint cover_count {
    bins one = {1};
    bins four = {4};
    bins eight = {8};
  }
  cp_qp: coverpoint cover_qp {
    bins zero = {0};
    bins max = {51};
  }
  cp_winner_kind: coverpoint cover_kind {
    bins intra = {MD_KIND_INTRA};
    bins inter = {MD_KIND_INTER};
    bins skip = {MD_KIND_SKIP};
  }
endgroup

covergroup cg_candidate;
  cp_kind: coverpoint cover_kind {
    bins intra = {MD_KIND_INTRA};
    bins inter = {MD_KIND_INTER};
    bins skip = {MD_KIND_SKIP};
  }
endgroup

covergroup cg_chroma;
  cp_plane: coverpoint cover_plane {
    bins cb = {0};
    bins cr = {1};
  }
  cp_qpi: coverpoint cover_qpi {
    bins clip_0 = {[-12 : -1]};
    bins below_30 = {[0 : 29]};
    bins table_30_43 = {[30 : 43]};
    bins above_43 = {[44 : 57]};
    bins clip_57 = {[58 : 63]};
  }
  cx_plane_qpi: cross cp_plane, cp_qpi;
endgroup

covergroup cg_tie;
  cp_winner: coverpoint cover_tie_winner {
    bins first = {0};
    bins later = {[1 : MD_MAX_CANDIDATES - 2]};
  }
endgroup

covergroup cg_commit;
  cp_first_beat: coverpoint cover_commit_early {
    bins opening = {0};
    bins early = {1};
  }
endgroup

covergroup cg_bank_refusal;
  cp_bank: coverpoint cover_bank {
    bins bank_0 = {0};
    bins bank_1 = {1};
  }
  cp_set: coverpoint cover_set {
    bins luma = {0};
    bins chroma = {1};
  }
  cx_bank_set: cross cp_bank, cp_set;
endgroup

covergroup cg_credits_zero;
  cp_port: coverpoint cover_port {
    bins port[] = {[0 : NUM_PORTS - 1]};
  }
  cp_beat: coverpoint cover_offered {
    bins idle = {0};
    bins offered = {1};
  }
  cx_port_beat: cross cp_port, cp_beat;
endgroup

cg_status cover_status_group = new();
cg_block cover_block_group = new();
cg_candidate cover_candidate_group = new();
cg_chroma cover_chroma_group = new();
cg_tie cover_tie_group = new();
cg_commit cover_commit_group = new();
cg_bank_refusal cover_refusal_group = new();
cg_credits_zero cover_credits_group = new();

// The engine leaves reset two edges after rst_n rises, so sampling waits for the same two edges.
always @(posedge clk or negedge rst_n) begin
  if (!rst_n) cover_release_edges <= 0;
  else if (cover_release_edges < 2) cover_release_edges <= cover_release_edges + 1;
end

// Equal kind, side bits and residual give equal cost, so a later copy of the winner tied with it.
function automatic bit cover_same_candidate(const ref cover_block_t b, input int first,
                                            input int second);
  if (b.kind[first] != b.kind[second] || b.side[first] != b.side[second]) return 1'b0;
  for (int beat = 0; beat < MD_BEATS_PER_CAND; beat++) begin
    if (b.residual[MD_BEATS_PER_CAND * first + beat] !== b.residual[MD_BEATS_PER_CAND * second + beat])
      return 1'b0;
  end
  return 1'b1;
endfunction

function automatic void cover_decision(const ref cover_block_t b, input mrc_md_dec_t dec);
  int best;
  cover_status = int'(dec.status);
  cover_status_group.sample();
  if (dec.status != MD_STATUS_OK) return;

  best = int'(dec.result.best);
  cover_count = b.count;
  cover_qp = b.qp;
  cover_kind = b.kind[best];
  cover_block_group.sample();
  for (int k = 0; k < b.count; k++) begin
    cover_kind = b.kind[k];
    cover_candidate_group.sample();
  end

  if (b.passed) begin
    cover_plane = 0;
    cover_qpi = b.cb_qpi;
    cover_chroma_group.sample();
    cover_plane = 1;
    cover_qpi = b.cr_qpi;
    cover_chroma_group.sample();
  end

  for (int k = best + 1; k < b.count; k++) begin
    if (cover_same_candidate(b, best, k)) begin
      cover_tie_winner = best;
      cover_tie_group.sample();
      break;
    end
  end
endfunction

// Table word of a listed rate-table address, or -1.
function automatic int cover_table_word(logic [15:0] address);
  int offset;
  if (address[15:12] != 4'h2 || address[11:9] != 3'b000) return -1;
  offset = int'(address[6:0]) & ~3;
  if (offset == 0 || (offset >= 'h10 && offset <= 'h4C)) return offset;
  return -1;
endfunction

// Samples are taken at the edge that completes the transfers, from the values before it.
always @(posedge clk) begin : cover_sample
  mrc_md_beat_t beat;
  cover_block_t b;
  int newest;
  int stream;
  int cand;
  if (!rst_n) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      cover_blocks[p].delete();
      cover_inside[p] = 1'b0;
    end
  end else if (cover_release_edges == 2) begin
    // credits at zero at the start of the cycle
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (cover_blocks[p].size() >= COVER_CREDITS) begin
        cover_port = p;
        cover_offered = int'(pipe_md_beat_valid[p]);
        cover_credits_group.sample();
      end
    end

`ifndef MRC_GATES
    // Header lookups, one cycle after the first beat. The ports do not show the chroma offset
    // or whether a commit applied, so these are read from the register file's answer.
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!u_dut.port_regs_lookup[p].valid || cover_blocks[p].size() == 0) continue;
      newest = cover_blocks[p].size() - 1;
      stream = int'(u_dut.port_regs_lookup[p].stream);
      if (!(u_dut.port_regs_lookup[p].header_ok && u_dut.regs_port_lookup[p].enabled &&
            u_dut.regs_port_lookup[p].bound))
        continue;
      cover_blocks[p][newest].passed = 1'b1;
      cover_blocks[p][newest].cb_qpi = cover_blocks[p][newest].qp +
          int'(u_dut.regs_port_lookup[p].cfg.cb_offset);
      cover_blocks[p][newest].cr_qpi = cover_blocks[p][newest].qp +
          int'(u_dut.regs_port_lookup[p].cfg.cr_offset);
      if (u_dut.u_regs.u_stream.takes_shadow[p][stream]) begin
        cover_commit_early = int'(cover_blocks[p][newest].early);
        cover_commit_group.sample();
      end
    end
`endif

    // decisions
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!(md_pipe_dec_valid[p] && pipe_md_dec_ready[p]) || cover_blocks[p].size() == 0) continue;
      b = cover_blocks[p].pop_front();
      cover_decision(b, md_pipe_dec[p]);
    end

    // beats
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!(pipe_md_beat_valid[p] && md_pipe_beat_ready[p])) continue;
      beat = pipe_md_beat[p];
      if (beat.first) begin
        b = '{default: 0};
        b.count = int'(beat.header.count);
        b.qp = int'(beat.header.qp);
        b.early = cover_inside[p];
        b.kind[0] = int'(beat.kind);
        b.side[0] = int'(beat.side);
        b.residual[0] = cover_residual_t'(beat.residual);
        b.beats = 1;
        cover_blocks[p].push_back(b);
        cover_inside[p] = !beat.last;
      end else if (cover_inside[p]) begin
        newest = cover_blocks[p].size() - 1;
        if (cover_blocks[p][newest].beats < COVER_BEATS) begin
          cand = cover_blocks[p][newest].beats / MD_BEATS_PER_CAND;
          if (cover_blocks[p][newest].beats % MD_BEATS_PER_CAND == 0) begin
            cover_blocks[p][newest].kind[cand] = int'(beat.kind);
            cover_blocks[p][newest].side[cand] = int'(beat.side);
          end
          cover_blocks[p][newest].residual[cover_blocks[p][newest].beats] =
              cover_residual_t'(beat.residual);
        end
        cover_blocks[p][newest].beats++;
        cover_inside[p] = !beat.last;
      end
    end

    // rate-table writes refused
    if (apb_psel && apb_penable && apb_pready && apb_pwrite && apb_pslverr &&
        cover_table_word(apb_paddr) >= 0) begin
      cover_bank = int'(apb_paddr[8]);
      cover_set = int'(apb_paddr[7]);
      cover_refusal_group.sample();
    end
  end
end
