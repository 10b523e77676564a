// SHARED STEPS
function automatic void random_check(bit condition, string text);
  if (!condition) md_fail(text);
endfunction

// Counts of what a test injected and saw, printed at its end.
int random_seen[string];

function automatic void random_count(string what);
  if (random_seen.exists(what)) random_seen[what]++;
  else random_seen[what] = 1;
endfunction

function automatic int random_times(string what);
  return random_seen.exists(what) ? random_seen[what] : 0;
endfunction

// Fails unless each name was counted at least once, so that a seed that skips a whole kind of
// event shows instead of passing.
function automatic void random_expect_seen(string names[$]);
  foreach (names[i]) begin
    random_check(random_times(names[i]) > 0, $sformatf("%s never happened", names[i]));
  end
endfunction

function automatic void random_report();
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (credit_empty_cycles[p] > 0)
      random_seen[$sformatf("cycles with no credit free on port %0d", p)] = credit_empty_cycles[p];
  end
  $display("---- events of %s ----", test_name);
  foreach (random_seen[what]) $display("%s: %0d", what, random_seen[what]);
endfunction

// VALUE DRAWS
// Each field takes the ends of its range often, because those are the values a datapath gets
// wrong.
function automatic int random_factor();
  case ($urandom_range(7))
    0: return 0;
    1: return 4095;
    2: return 1 + $urandom_range(15);
    default: return $urandom_range(4095);
  endcase
endfunction

function automatic int random_offset();
  case ($urandom_range(5))
    0: return -12;
    1: return 12;
    default: return int'($urandom_range(24)) - 12;
  endcase
endfunction

function automatic int random_rounding();
  case ($urandom_range(5))
    0: return 0;
    1: return 511;
    default: return $urandom_range(511);
  endcase
endfunction

function automatic int random_entry();
  case ($urandom_range(5))
    0: return 0;
    1: return 255;
    default: return $urandom_range(255);
  endcase
endfunction

function automatic int random_side();
  case ($urandom_range(7))
    0: return 0;
    1: return 'hFFFF;
    2: return $urandom_range('hFFFF);
    default: return $urandom_range(16 * 64);
  endcase
endfunction

function automatic md_cfg_t random_any_cfg(int bank);
  md_cfg_t cfg;
  foreach (cfg.lambda[level]) cfg.lambda[level] = random_factor();
  cfg.cb_offset = random_offset();
  cfg.cr_offset = random_offset();
  cfg.bank = bank;
  cfg.intra_round = random_rounding();
  cfg.inter_round = random_rounding();
  return cfg;
endfunction

// A rate set that is all zeros, all 255, the reset one, or random entries.
function automatic md_rate_set_t random_rate_set();
  md_rate_set_t set;
  int mode;
  mode = $urandom_range(7);
  if (mode == 0) return md_default_rate_set();
  set.cbf0 = mode == 1 ? 0 : (mode == 2 ? 255 : random_entry());
  set.cbf1 = mode == 1 ? 0 : (mode == 2 ? 255 : random_entry());
  for (int i = 0; i < 16; i++) begin
    set.last[i] = mode == 1 ? 0 : (mode == 2 ? 255 : random_entry());
    set.sig[i] = mode == 1 ? 0 : (mode == 2 ? 255 : random_entry());
    set.zero[i] = mode == 1 ? 0 : (mode == 2 ? 255 : random_entry());
    set.mag[i] = mode == 1 ? 0 : (mode == 2 ? 255 : random_entry());
  end
  return set;
endfunction

// REGISTER WORDS
function automatic int random_cfg_word(md_cfg_t cfg, int word);
  case (word)
    0: return (cfg.lambda[0] & 'hFFF) | ((cfg.lambda[1] & 'hFFF) << 16);
    1: return (cfg.lambda[2] & 'hFFF) | ((cfg.lambda[3] & 'hFFF) << 16);
    2: return cfg.lambda[4] & 'hFFF;
    3: return (cfg.cb_offset & 'h1F) | ((cfg.cr_offset & 'h1F) << 8) | ((cfg.bank & 1) << 16);
    default: return (cfg.intra_round & 'h1FF) | ((cfg.inter_round & 'h1FF) << 16);
  endcase
endfunction

// Bits of each shadow word that hold no field.
function automatic int random_unused_bits(int word);
  case (word)
    0, 1: return 'hF000_F000;
    2: return 'hFFFF_F000;
    3: return 'hFFFE_E0E0;
    default: return 'hFE00_FE00;
  endcase
endfunction

function automatic int random_ctrl_addr(int stream);
  return md_stream_reg(stream, MD_OFFSET_CTRL);
endfunction

function automatic int random_ctrl_word(bit enable, int port, bit commit);
  return (enable ? MD_CTRL_ENABLE : 0) | ((port & 3) << 4) | (commit ? MD_CTRL_COMMIT : 0);
endfunction

// Word 0 of a set is the CBF word, then LAST, SIG, ZERO and MAG, four words each.
function automatic int random_set_offset(int word);
  return word == 0 ? MD_OFFSET_CBF : MD_OFFSET_LAST + 4 * (word - 1);
endfunction

function automatic int random_set_word(md_rate_set_t set, int word);
  if (word == 0) return (set.cbf0 & 'hFF) | ((set.cbf1 & 'hFF) << 8);
  case ((word - 1) / 4)
    0: return md_table_word(set.last, (word - 1) % 4);
    1: return md_table_word(set.sig, (word - 1) % 4);
    2: return md_table_word(set.zero, (word - 1) % 4);
    default: return md_table_word(set.mag, (word - 1) % 4);
  endcase
endfunction

// APB
// Writes a register and fails unless it is refused exactly when refused is set. The completion
// cycle is returned, or -1 when a reset cut the access short.
task automatic random_write(input int addr, input int data, input int strb, input bit refused,
                            input string what, output longint done);
  md_apb_t result;
  md_apb_access(1'b1, addr, data, strb, result);
  done = result.aborted ? -1 : result.done_cycle;
  if (result.aborted) return;
  random_check(result.slverr == refused,
               $sformatf("%s: write 0x%08h to 0x%04h %s, expected %s", what, data, addr,
                         result.slverr ? "refused" : "accepted", refused ? "refused" : "accepted"));
endtask

// Registers other than the rate tables are written whole, so their strobes are drawn at random.
task automatic random_put(input int addr, input int data, input bit refused, input string what);
  longint done;
  bit rate_table;
  rate_table = addr >= MD_TABLE_BASE && addr < MD_TABLE_BASE + 'h200;
  random_write(addr, data, rate_table || $urandom_range(1) ? 'hF : $urandom_range(14), refused, what,
               done);
endtask

task automatic random_load_set(input int bank, input int set, input md_rate_set_t table_set,
                               input string what);
  for (int word = 0; word < 17; word++) begin
    random_put(md_table_reg(bank, set, random_set_offset(word)), random_set_word(table_set, word),
               1'b0, what);
  end
endtask

task automatic random_expect_read(input int addr, input int expected, input string what);
  int data;
  md_apb_read(addr, data);
  random_check(data == expected, $sformatf("%s: read 0x%04h gave 0x%08h, expected 0x%08h", what,
                                           addr, data, expected));
endtask

// BLOCKS
// Block indices step by an odd number, so that they are unique over a test and soon use every
// bit of the header field.
int random_blocks_made;

function automatic int random_block_index();
  random_blocks_made++;
  return (random_blocks_made * 104729 + tb_seed) % (1 << MD_BLOCK_W);
endfunction

function automatic int random_pattern();
  int draw;
  draw = $urandom_range(99);
  if (draw < 50) return MD_RES_RANDOM;
  if (draw < 60) return MD_RES_FLAT;
  if (draw < 70) return MD_RES_EDGES;
  if (draw < 78) return MD_RES_SPARSE;
  if (draw < 83) return MD_RES_FULL_POS;
  if (draw < 88) return MD_RES_FULL_NEG;
  if (draw < 94) return MD_RES_FULL_MIX;
  return MD_RES_ZERO;
endfunction

// A legal block of random kinds, side bits, patterns and amplitude, with the next block index.
function automatic md_block_t random_block(int stream, int frame, int qp, int level, int count);
  md_block_t b;
  int amplitudes[6] = '{2, 8, 32, 96, 200, 256};
  b = md_block(stream, frame, random_block_index(), qp, count, level);
  b.amplitude = amplitudes[$urandom_range(5)];
  for (int k = 0; k < 8; k++) begin
    b.kind[k] = $urandom_range(2);
    b.side[k] = random_side();
    b.residual[k] = random_pattern();
  end
  return b;
endfunction

// MIXED TRAFFIC STATE
// The port processes draw blocks from this view of the streams, and only the control process
// changes enable or port. It locks a stream first and waits until no first beat of the stream
// is still to be accepted, so that the status of every block is known when it is queued.
int random_port_of[NUM_STREAMS];
bit random_on[NUM_STREAMS];
bit random_locked[NUM_STREAMS];
bit random_unsure[NUM_STREAMS];  // a write to enable or port is on its way, so only the model judges
int random_frame[NUM_STREAMS];
int random_bank;  // bank of every shadow and active configuration outside a bank move
bit random_stop;
bit random_monitor_stop;
int random_running;
int random_expected[int];  // status of each block queued in the episode, by block index, or -1
int random_queued;
bit random_inside[NUM_PORTS];
longint random_drops[NUM_PORTS][$];  // cycles of the beats dropped in the episode
longint random_drop_clear[NUM_PORTS];  // completion of the newest DROP_COUNT clear
longint random_error_clear[NUM_STREAMS];  // completion of the newest clear of each bit

// While the control process writes the configuration of a stream, or clears DROP_COUNT or
// ERR_STATUS, the ports favour blocks and beats that meet the write, none of which changes a
// status the generator predicts.
int random_focus_stream = -1;
int random_focus_drops = -1;
bit random_focus_errors;
int random_hazard_stream = -1;  // blocks of one or two beats of this stream, back to back
int random_hazard_first = -1;  // block index that opens the first run

// The status the specification gives a header, from the state the generator set up.
function automatic int random_header_status(int port, int stream, int count, int qp, int level);
  if (!random_on[stream]) return MD_STATUS_DISABLED;
  if (random_port_of[stream] != port) return MD_STATUS_WRONG_PORT;
  if (count == 0 || count > 8) return MD_STATUS_BAD_COUNT;
  if (qp > 51) return MD_STATUS_BAD_QP;
  if (level > 4) return MD_STATUS_BAD_LEVEL;
  return MD_STATUS_OK;
endfunction

function automatic bit random_well_formed(md_block_t b);
  if (b.last_at == -2 || md_block_beats(b) != 12 * b.count) return 1'b0;
  for (int k = 0; k < b.count && k < 8; k++) if (b.kind[k] == MD_KIND_UNUSED) return 1'b0;
  return 1'b1;
endfunction

function automatic void random_send(int port, md_block_t b);
  int status;
  status = random_header_status(port, b.stream, b.count, b.qp, b.level);
  if (status == MD_STATUS_OK && !random_well_formed(b)) status = MD_STATUS_FORMAT;
  random_expected[b.block] = random_unsure[b.stream] ? -1 : status;
  random_queued++;
  md_send(port, b);
endfunction

// An unlocked stream, enabled or not as asked, and bound to the port (same set), to another port
// (same clear) or to any (port -1). Returns -1 when there is none.
function automatic int random_pick_stream(bit on, int port, bit same = 1'b1);
  int choices[$];
  for (int s = 0; s < NUM_STREAMS; s++) begin
    if (random_locked[s] || random_unsure[s] || random_on[s] != on) continue;
    if (port >= 0 && ((random_port_of[s] == port) != same)) continue;
    choices.push_back(s);
  end
  if (choices.size() == 0) return -1;
  return choices[$urandom_range(choices.size() - 1)];
endfunction

// A first beat of the stream is queued or still to be accepted. With judged set, only those of
// blocks whose status the generator has predicted count.
function automatic bit random_in_flight(int stream, bit judged = 1'b0);
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (port_busy[p] && port_beat[p] == 0 && random_waits(port_block[p], stream, judged))
      return 1'b1;
    for (int k = 0; k < port_queue[p].size(); k++) begin
      if (random_waits(port_queue[p][k], stream, judged)) return 1'b1;
    end
  end
  return 1'b0;
endfunction

function automatic bit random_waits(md_block_t b, int stream, bit judged);
  if (b.no_first || b.stream != stream) return 1'b0;
  return !judged || !random_expected.exists(b.block) || random_expected[b.block] >= 0;
endfunction

task automatic random_lock(int stream);
  random_locked[stream] = 1'b1;
  while (random_in_flight(stream)) @(negedge clk);
endtask

// Frame index of the next block of an enabled stream on its port: mostly the current frame,
// sometimes the next, now and then one that differs in a single bit, or any.
function automatic int random_next_frame(int stream);
  int draw;
  draw = $urandom_range(99);
  if (draw < 25) random_frame[stream] = (random_frame[stream] + 1) % 65536;
  else if (draw < 28) random_frame[stream] = random_frame[stream] ^ (1 << $urandom_range(15));
  else if (draw < 30) random_frame[stream] = $urandom_range(65535);
  return random_frame[stream];
endfunction

// MIXED TRAFFIC: BLOCK CHOICE
localparam int RANDOM_LEGAL = 0;
localparam int RANDOM_HEADER = 1;
localparam int RANDOM_LAST_WRONG = 2;
localparam int RANDOM_UNUSED_KIND = 3;
localparam int RANDOM_ONE_BEAT = 4;

// A header that fails one or more checks, on a disabled stream, a stream of another port or one
// of the port's own. Its beats are not those of its count.
function automatic bit random_make_header_fault(input int port, output md_block_t b);
  int stream;
  int count;
  int qp;
  int level;
  int draw;
  bit bad_count;
  bit bad_qp;
  bit bad_level;
  draw = $urandom_range(9);
  if (draw < 3) stream = random_pick_stream(1'b0, -1);
  else if (draw < 6) stream = random_pick_stream(1'b1, port, 1'b0);
  else stream = random_pick_stream(1'b1, port);
  if (stream < 0) return 1'b0;
  bad_count = $urandom_range(2) == 0;
  bad_qp = $urandom_range(2) == 0;
  bad_level = $urandom_range(2) == 0;
  if (draw >= 6 && !bad_count && !bad_qp && !bad_level) begin
    case ($urandom_range(2))
      0: bad_count = 1'b1;
      1: bad_qp = 1'b1;
      default: bad_level = 1'b1;
    endcase
  end
  count = bad_count ? ($urandom_range(3) == 0 ? 0 : 9 + $urandom_range(6)) : 1 + $urandom_range(7);
  qp = bad_qp ? 52 + $urandom_range(11) : $urandom_range(51);
  level = bad_level ? 5 + $urandom_range(2) : $urandom_range(4);
  b = random_block(stream, $urandom_range(65535), qp, level, count);
  case ($urandom_range(4))
    0: md_last_at(b, 0);
    1: md_last_at(b, $urandom_range(30));
    2: if (count > 0 && count <= 8) md_last_at(b, 12 * count - 1);
    3: md_last_at(b, 96 + $urandom_range(150));
    default: md_last_at(b, $urandom_range(96));
  endcase
  if (bad_count) random_count("header with a bad count");
  if (bad_qp) random_count("header with a bad QP");
  if (bad_level) random_count("header with a bad level");
  if (draw < 3) random_count("header of a disabled stream");
  else if (draw < 6) random_count("header of a stream of another port");
  return 1'b1;
endfunction

// A block closed by last, of the kind asked. Falls back to a header fault when the port has no
// stream of its own, and returns 0 when every stream it could use is locked.
function automatic bit random_make(input int port, input int kind, output md_block_t b);
  int stream;
  int count;
  int where;
  stream = random_pick_stream(1'b1, port);
  if (kind == RANDOM_HEADER || stream < 0) return random_make_header_fault(port, b);
  count = 1 + $urandom_range(7);
  b = random_block(stream, random_next_frame(stream), $urandom_range(51), $urandom_range(4), count);
  case (kind)
    RANDOM_LAST_WRONG: begin
      // Candidate and beat counters that wrap would take a last 96 or 192 beats late for the
      // final one.
      case ($urandom_range(3))
        0: where = 12 * count - 1 + 96 * (1 + $urandom_range(1));
        1: where = 12 * count + $urandom_range(200);
        default: begin
          where = $urandom_range(12 * count + 14);
          if (where >= 12 * count - 1) where++;
        end
      endcase
      md_last_at(b, where);
      if (where < 12 * count) random_count("last before the final beat");
      else if (where < 96) random_count("last after the final beat");
      else random_count("last after beat 96");
    end
    RANDOM_UNUSED_KIND: begin
      b.kind[$urandom_range(count - 1)] = MD_KIND_UNUSED;
      random_count("candidate of the unused kind");
    end
    RANDOM_ONE_BEAT: begin
      md_last_at(b, 0);
      random_count("one-beat block with a legal header");
    end
    default: random_count("legal block");
  endcase
  return 1'b1;
endfunction

// Queues the port's next blocks, or stray beats.
function automatic void random_next_on_port(int port);
  md_block_t b;
  md_block_t follower;
  int draw;
  int kind;
  int cut;
  int count;
  int stream;
  bit open;

  // BLOCKS MEETING AN ENABLE OR DISABLE
  stream = -1;
  for (int s = 0; s < NUM_STREAMS; s++) if (random_unsure[s]) stream = s;
  if (stream >= 0 && $urandom_range(1)) begin
    b = random_block(stream, random_frame[stream], $urandom_range(51), $urandom_range(4),
                     1 + $urandom_range(7));
    if ($urandom_range(3) == 0) md_last_at(b, 0);
    random_send(port, b);
    random_count("block sent while its stream's enable changes");
    return;
  end

  // BLOCKS BACK TO BACK ON ONE STREAM
  // A block accepted in the cycle after another of its stream must see that block's frame update
  // and commit, which complete only at the end of that cycle.
  stream = random_hazard_stream;
  if (stream >= 0 && random_on[stream] && !random_unsure[stream] && !random_locked[stream]) begin
    if (random_port_of[stream] == port) begin
      count = 2 + $urandom_range(6);
      open = 1'b0;
      for (int k = 0; k < count; k++) begin
        b = random_block(stream, (random_frame[stream] + $urandom_range(2)) % 65536,
                         $urandom_range(51), $urandom_range(4), 1);
        if (random_hazard_first < 0) random_hazard_first = b.block;
        open = k < count - 1 && $urandom_range(3) == 0;
        if (open) md_cut_block(b, 1);
        else if ($urandom_range(4) != 0) md_last_at(b, 0);
        random_send(port, b);
      end
      random_frame[stream] = (random_frame[stream] + $urandom_range(2)) % 65536;
      random_count("run of short blocks of one stream");
      return;
    end else if ($urandom_range(2) == 0) begin
      b = random_block(stream, (random_frame[stream] + $urandom_range(3)) % 65536,
                       $urandom_range(51), $urandom_range(4), 1);
      md_last_at(b, 0);
      random_send(port, b);
      random_count("other port's block in a run of one stream");
      return;
    end
  end

  // BLOCKS MEETING A REGISTER WRITE
  // Blocks of the stream on other ports, and blocks of its own port whose header fails, carry a
  // frame index of their own, which must neither begin a frame nor apply a commit.
  stream = random_focus_stream;
  if (stream >= 0 && random_on[stream] && !random_unsure[stream] && !random_locked[stream] &&
      $urandom_range(4) < 3) begin
    if (random_port_of[stream] == port) begin
      if ($urandom_range(1)) random_frame[stream] = (random_frame[stream] + 1) % 65536;
      b = random_block(stream, random_frame[stream], $urandom_range(51), $urandom_range(4),
                       1 + $urandom_range(3));
      if ($urandom_range(3) == 0) begin
        b.frame = (random_frame[stream] + 1 + $urandom_range(3)) % 65536;
        b.qp = 52 + $urandom_range(11);
        random_count("bad header of a stream meeting its configuration write");
      end else if ($urandom_range(4) == 0) begin
        b.kind[$urandom_range(b.count - 1)] = MD_KIND_UNUSED;
        random_count("malformed block meeting a configuration write");
      end else begin
        random_count("block meeting a configuration write");
      end
    end else begin
      b = random_block(stream, (random_frame[stream] + 1 + $urandom_range(3)) % 65536,
                       $urandom_range(51), $urandom_range(4), 1 + $urandom_range(3));
      random_count("other port's block meeting a configuration write");
    end
    if ($urandom_range(4) == 0) md_last_at(b, 0);
    random_send(port, b);
    return;
  end
  if (random_focus_drops == port && $urandom_range(4) < 3) begin
    md_send_stray(port, 1 + $urandom_range(1), $urandom_range(1));
    random_count("stray beats meeting a DROP_COUNT clear");
    return;
  end
  if (random_focus_errors && $urandom_range(4) < 2) begin
    if (!random_make_header_fault(port, b)) return;
    md_last_at(b, 0);
    random_send(port, b);
    random_count("header fault meeting an ERR_STATUS clear");
    return;
  end

  draw = $urandom_range(999);
  if (draw < 25) begin
    md_send_stray(port, 1 + $urandom_range(3), $urandom_range(1));
    random_count("stray beats");
    return;
  end

  // BURSTS OF ONE-BEAT BLOCKS
  // Blocks of one beat with last, or closed by the next block's first beat, back to back.
  if (draw < 33) begin
    count = 8 + $urandom_range(40);
    open = 1'b0;
    for (int k = 0; k < count; k++) begin
      if (!random_make(port, $urandom_range(1) ? RANDOM_ONE_BEAT : RANDOM_HEADER, b)) break;
      open = k < count - 1 && $urandom_range(2) == 0;
      if (open) md_cut_block(b, 1);
      else md_last_at(b, 0);
      random_send(port, b);
    end
    if (open) md_send_stray(port, 1, 1'b1);
    random_count("burst of one-beat blocks");
    return;
  end

  // EARLY FIRST BEATS
  if (draw < 100) begin
    if (!random_make(port, $urandom_range(3) == 0 ? RANDOM_HEADER : RANDOM_LEGAL, b)) return;
    cut = md_block_beats(b);
    if (b.count >= 1 && b.count <= 8) cut = 12 * b.count;
    case ($urandom_range(7))
      0: ;
      1: cut += 1 + $urandom_range(150);
      default: cut = 1 + $urandom_range(cut - 1 > 0 ? cut - 1 : 0);
    endcase
    md_cut_block(b, cut);
    if (!random_make(port, $urandom_range(4), follower)) return;
    if ($urandom_range(3) == 0) begin
      md_last_at(follower, 0);
      random_count("early first beat that is also a last beat");
    end else begin
      random_count("early first beat");
    end
    if (cut == 12 * b.count) random_count("block of every beat and no last");
    if (cut > 96) random_count("block cut after beat 96");
    random_send(port, b);
    random_send(port, follower);
    return;
  end

  if (draw < 220) kind = RANDOM_HEADER;
  else if (draw < 260) kind = RANDOM_LAST_WRONG;
  else if (draw < 300) kind = RANDOM_UNUSED_KIND;
  else if (draw < 310) kind = RANDOM_ONE_BEAT;
  else kind = RANDOM_LEGAL;
  if (!random_make(port, kind, b)) return;
  if ($urandom_range(9) == 0) b.gap_before = 1 + $urandom_range(20);
  random_send(port, b);
endfunction

task automatic random_port_process(int port);
  while (!random_stop) begin
    @(negedge clk);
    if (!random_stop && port_queue[port].size() == 0) random_next_on_port(port);
  end
  random_running--;
endtask

// Dropped beats as seen on the pins, for the DROP_COUNT expectation.
task automatic random_drop_monitor();
  mrc_md_beat_t beat;
  while (!random_monitor_stop) begin
    @(negedge clk);
    if (in_reset || !rst_n) continue;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!pipe_md_beat_valid[p] || md_pipe_beat_ready[p] !== 1'b1) continue;
      beat = pipe_md_beat[p];
      if (beat.first || random_inside[p]) random_inside[p] = !beat.last;
      else random_drops[p].push_back(cycle);
    end
  end
endtask

// MIXED TRAFFIC: REGISTER OPERATIONS
task automatic random_op_shadow();
  int stream;
  int word;
  int data;
  int bad;
  bit refused;
  stream = $urandom_range(NUM_STREAMS - 1);
  if ($urandom_range(1)) begin
    stream = random_pick_stream(1'b1, -1);
    if (stream < 0) return;
    random_focus_stream = stream;
    md_wait_cycles($urandom_range(40));
  end
  word = $urandom_range(4);
  data = random_cfg_word(random_any_cfg(random_bank), word);
  refused = 1'b0;
  if (word == 3 && $urandom_range(5) == 0) begin
    bad = $urandom_range(1) ? 13 + $urandom_range(2) : -13 - $urandom_range(3);
    if ($urandom_range(1)) data = (data & ~'h1F) | (bad & 'h1F);
    else data = (data & ~'h1F00) | ((bad & 'h1F) << 8);
    refused = 1'b1;
    random_count("CHROMA offset out of range");
  end
  if ($urandom_range(3) == 0) data |= $urandom & random_unused_bits(word);
  random_put(md_stream_reg(stream, MD_OFFSET_LAMBDA01 + 4 * word), data, refused,
             $sformatf("shadow word %0d of stream %0d", word, stream));
  md_wait_cycles($urandom_range(4));
  random_focus_stream = -1;
  random_count("shadow write");
endtask

// A commit of an enabled stream stays pending until its next frame, and that of a disabled one
// is made at once, where the port may change too.
task automatic random_op_commit();
  int stream;
  stream = $urandom_range(NUM_STREAMS - 1);
  if (random_locked[stream]) return;
  if (random_on[stream]) begin
    random_focus_stream = stream;
    md_wait_cycles($urandom_range(40));
    random_put(md_stream_reg(stream, MD_OFFSET_CTRL),
               random_ctrl_word(1'b1, random_port_of[stream], 1'b1), 1'b0,
               $sformatf("commit of enabled stream %0d", stream));
    md_wait_cycles($urandom_range(4));
    random_focus_stream = -1;
    random_count("commit of an enabled stream");
  end else begin
    random_port_of[stream] = $urandom_range(NUM_PORTS - 1);
    random_put(random_ctrl_addr(stream),
               random_ctrl_word(1'b0, random_port_of[stream], 1'b1), 1'b0,
               $sformatf("commit of disabled stream %0d", stream));
    random_count("commit of a disabled stream");
  end
endtask

task automatic random_op_enable();
  int stream;
  int port;
  md_cfg_t cfg;
  stream = random_pick_stream(1'b0, -1);
  if (stream < 0) return;
  random_lock(stream);
  port = $urandom_range(NUM_PORTS - 1);
  if ($urandom_range(1)) begin
    cfg = random_any_cfg(random_bank);
    for (int word = 0; word < 5; word++) begin
      random_put(md_stream_reg(stream, MD_OFFSET_LAMBDA01 + 4 * word), random_cfg_word(cfg, word),
                 1'b0, $sformatf("shadow of stream %0d before its enable", stream));
    end
  end
  case ($urandom_range(2))
    0: begin
      random_put(random_ctrl_addr(stream), random_ctrl_word(1'b0, port, 1'b1), 1'b0,
                 $sformatf("commit of stream %0d before its enable", stream));
      random_put(random_ctrl_addr(stream), random_ctrl_word(1'b1, port, 1'b0), 1'b0,
                 $sformatf("enable of stream %0d", stream));
    end
    1: begin
      random_put(random_ctrl_addr(stream), random_ctrl_word(1'b1, port, 1'b1), 1'b0,
                 $sformatf("enable of stream %0d with a commit", stream));
      random_count("enable with a commit");
    end
    default: begin
      random_put(random_ctrl_addr(stream), random_ctrl_word(1'b1, port, 1'b0), 1'b0,
                 $sformatf("enable of stream %0d", stream));
    end
  endcase
  // The frame index is often kept, because enabling must clear the stream's own copy of it.
  random_on[stream] = 1'b1;
  random_port_of[stream] = port;
  if ($urandom_range(1)) random_frame[stream] = $urandom_range(65535);
  random_locked[stream] = 1'b0;
  random_count("enable of an idle stream");
endtask

task automatic random_op_disable();
  int stream;
  stream = random_pick_stream(1'b1, -1);
  if (stream < 0) return;
  random_lock(stream);
  random_put(random_ctrl_addr(stream), random_ctrl_word(1'b0, random_port_of[stream],
                                                           $urandom_range(1)), 1'b0,
             $sformatf("disable of stream %0d", stream));
  random_on[stream] = 1'b0;
  random_locked[stream] = 1'b0;
  random_count("disable of a stream");
endtask

// The stream's blocks go on while its enable changes, so some first beats meet the write in its
// completion cycle or the next.
task automatic random_op_toggle_in_traffic();
  int stream;
  int port;
  stream = $urandom_range(NUM_STREAMS - 1);
  if (random_locked[stream]) return;
  random_unsure[stream] = 1'b1;
  while (random_in_flight(stream, 1'b1)) @(negedge clk);
  md_wait_cycles($urandom_range(12));
  if (random_on[stream]) begin
    random_put(random_ctrl_addr(stream), random_ctrl_word(1'b0, random_port_of[stream],
                                                          $urandom_range(1)), 1'b0,
               $sformatf("disable of stream %0d in traffic", stream));
    random_on[stream] = 1'b0;
    random_count("disable in traffic");
  end else begin
    port = $urandom_range(NUM_PORTS - 1);
    random_put(random_ctrl_addr(stream), random_ctrl_word(1'b1, port, $urandom_range(1)), 1'b0,
               $sformatf("enable of stream %0d in traffic", stream));
    random_on[stream] = 1'b1;
    random_port_of[stream] = port;
    random_count("enable in traffic");
  end
  md_wait_cycles($urandom_range(6));
  random_unsure[stream] = 1'b0;
endtask

task automatic random_op_port_refused();
  int stream;
  int port;
  stream = random_pick_stream(1'b1, -1);
  if (stream < 0) return;
  port = (random_port_of[stream] + 1 + $urandom_range(NUM_PORTS - 2)) % NUM_PORTS;
  random_put(random_ctrl_addr(stream), random_ctrl_word($urandom_range(1), port,
                                                           $urandom_range(1)), 1'b1,
             $sformatf("port change of enabled stream %0d", stream));
  random_count("port change refused");
endtask

task automatic random_op_clear_status();
  int half;
  int mask;
  longint done;
  half = $urandom_range(1);
  random_focus_errors = 1'b1;
  md_wait_cycles($urandom_range(30));
  case ($urandom_range(2))
    0: mask = -1;
    1: mask = 1 << $urandom_range(31);
    default: mask = $urandom;
  endcase
  random_write(half ? MD_REG_ERR_STATUS_HI : MD_REG_ERR_STATUS_LO, mask, $urandom_range(15), 1'b0,
               "ERR_STATUS clear", done);
  random_focus_errors = 1'b0;
  if (done < 0) return;
  for (int bit_index = 0; bit_index < 32; bit_index++) begin
    if (mask[bit_index] && 32 * half + bit_index < NUM_STREAMS)
      random_error_clear[32 * half + bit_index] = done;
  end
  random_count("ERR_STATUS clear");
endtask

task automatic random_op_clear_drops();
  int port;
  longint done;
  port = $urandom_range(NUM_PORTS - 1);
  random_focus_drops = port;
  md_wait_cycles($urandom_range(30));
  random_write(md_drop_reg(port), $urandom, $urandom_range(15), 1'b0, "DROP_COUNT clear", done);
  random_focus_drops = -1;
  if (done >= 0) random_drop_clear[port] = done;
  random_count("DROP_COUNT clear");
endtask

task automatic random_op_enables();
  int data;
  case ($urandom_range(3))
    0: data = 0;
    1: data = -1;
    default: data = $urandom;
  endcase
  random_put($urandom_range(1) ? MD_REG_ERR_ENABLE_HI : MD_REG_ERR_ENABLE_LO, data, 1'b0,
             "ERR_ENABLE");
  random_count("ERR_ENABLE write");
endtask

// Reads are judged by the model, unlisted addresses included.
task automatic random_op_read();
  int addr;
  int data;
  case ($urandom_range(9))
    0: addr = MD_REG_BANK_STATUS;
    1: addr = $urandom_range(1) ? MD_REG_ERR_STATUS_LO : MD_REG_ERR_STATUS_HI;
    2: addr = md_drop_reg($urandom_range(NUM_PORTS - 1));
    3: addr = random_ctrl_addr($urandom_range(NUM_STREAMS - 1));
    4: addr = md_stream_reg($urandom_range(NUM_STREAMS - 1), MD_OFFSET_LAMBDA01 + 4 * $urandom_range(4));
    5, 6: addr = md_stream_reg($urandom_range(NUM_STREAMS - 1), MD_OFFSET_ACTIVE + 4 * $urandom_range(4));
    7: addr = md_table_reg($urandom_range(1), $urandom_range(1), random_set_offset($urandom_range(16)));
    8: addr = $urandom_range(1) ? MD_REG_ERR_ENABLE_LO : MD_REG_ERR_ENABLE_HI;
    default: addr = $urandom_range('hFFFF) & ~3;
  endcase
  md_apb_read(addr | $urandom_range(3), data);
  random_count("register read");
endtask

// Address classes of the register map: 0 unlisted, 1 read-only, 2 writable.
function automatic int random_address_class(int addr);
  int offset;
  addr = addr & 'hFFFC;
  if (addr == MD_REG_ID || addr == MD_REG_BANK_STATUS) return 1;
  if (addr >= MD_REG_ERR_STATUS_LO && addr <= MD_REG_ERR_ENABLE_HI) return 2;
  if (addr >= MD_REG_DROP_COUNT && addr < MD_REG_DROP_COUNT + 4 * NUM_PORTS) return 2;
  if (addr >= MD_STREAM_BASE && addr < MD_STREAM_BASE + MD_STREAM_STRIDE * NUM_STREAMS) begin
    offset = addr % MD_STREAM_STRIDE;
    if (offset <= MD_OFFSET_ROUNDING) return 2;
    if (offset >= MD_OFFSET_ACTIVE && offset <= MD_OFFSET_ACTIVE + 16) return 1;
    return 0;
  end
  if (addr >= MD_TABLE_BASE && addr < MD_TABLE_BASE + 'h200) begin
    offset = addr % 'h80;
    return offset == MD_OFFSET_CBF || (offset >= MD_OFFSET_LAST && offset <= MD_OFFSET_MAG + 12) ? 2 : 0;
  end
  return 0;
endfunction

// Writes to unlisted addresses are refused and change nothing, and those to read-only registers
// are ignored without a refusal. Addresses are drawn near the listed ones, where a decoder that
// drops an address bit would alias.
task automatic random_op_unlisted_write();
  int addr;
  int class_of;
  if ($urandom_range(2) == 0) begin
    case ($urandom_range(2))
      0: addr = MD_REG_ID;
      1: addr = MD_REG_BANK_STATUS;
      default: addr = md_stream_reg($urandom_range(NUM_STREAMS - 1), MD_OFFSET_ACTIVE + 4 * $urandom_range(4));
    endcase
    random_put(addr, $urandom, 1'b0, $sformatf("write to read-only 0x%04h", addr));
    random_count("write to a read-only register");
    return;
  end
  for (int tries = 0; tries < 20; tries++) begin
    case ($urandom_range(4))
      0: addr = $urandom_range('h7F);
      1: addr = MD_STREAM_BASE + $urandom_range('hFFF);
      2: addr = MD_TABLE_BASE + $urandom_range('h3FF);
      3: addr = (1 << (12 + $urandom_range(3))) | $urandom_range('h3F);
      default: addr = $urandom_range('hFFFF);
    endcase
    class_of = random_address_class(addr);
    if (class_of != 2) break;
  end
  if (class_of == 2) return;
  random_put(addr, $urandom, class_of == 0,
             $sformatf("write to %s address 0x%04h", class_of == 0 ? "an unlisted" : "a read-only",
                       addr));
  random_count(class_of == 0 ? "write to an unlisted address" : "write to a read-only register");
endtask

// A table write to the bank of the enabled streams must be refused.
task automatic random_op_table_in_use();
  bit any_on;
  any_on = 1'b0;
  for (int s = 0; s < NUM_STREAMS; s++) any_on |= random_on[s];
  if (!any_on) return;
  random_put(md_table_reg(random_bank, $urandom_range(1), random_set_offset($urandom_range(16))),
             $urandom, 1'b1, $sformatf("table write to bank %0d in use", random_bank));
  random_count("table write refused");
endtask

// Every stream is moved to the other bank by commit. Once BANK_STATUS shows the old bank free,
// it is loaded with new tables, which must all be accepted. Enabled streams that keep their
// commit pending are disabled and enabled again, as firmware would do with a stream that stopped,
// every 800 cycles, and every 100 once the episode has stopped its traffic.
task automatic random_op_bank_move();
  int old_bank;
  int data;
  int ctrl;
  longint start;
  longint cycled;
  md_cfg_t cfg;
  string what;
  old_bank = random_bank;
  random_bank = 1 - old_bank;
  what = $sformatf("move from bank %0d", old_bank);
  for (int s = 0; s < NUM_STREAMS; s++) begin
    cfg = random_any_cfg(random_bank);
    random_put(md_stream_reg(s, MD_OFFSET_CHROMA), random_cfg_word(cfg, 3), 1'b0, what);
    random_put(random_ctrl_addr(s), random_ctrl_word(random_on[s], random_port_of[s], 1'b1),
               1'b0, what);
  end

  // The bank is read and written every few cycles, so that the last cycles of the blocks' hold
  // are sampled.
  start = md_cycle();
  cycled = start;
  forever begin
    md_apb_read(MD_REG_BANK_STATUS, data);
    if (!data[old_bank]) break;
    if (md_cycle() - start > 12000) begin
      md_fail($sformatf("%s: bank %0d still in use %0d cycles after the commits", what, old_bank,
                        md_cycle() - start));
      return;
    end
    if (md_cycle() - cycled > (random_stop ? 100 : 800)) begin
      cycled = md_cycle();
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (!random_on[s]) continue;
        md_apb_read(random_ctrl_addr(s), ctrl);
        if (!ctrl[8]) continue;
        random_lock(s);
        random_put(random_ctrl_addr(s), random_ctrl_word(1'b0, random_port_of[s], 1'b0), 1'b0,
                   {what, ": disable of a stream with its commit pending"});
        random_put(random_ctrl_addr(s), random_ctrl_word(1'b1, random_port_of[s], 1'b0), 1'b0,
                   {what, ": enable again"});
        random_locked[s] = 1'b0;
        random_count("stream cycled to free its bank");
      end
    end
    // The model judges these, because only it knows when the blocks release the bank.
    if ($urandom_range(1)) begin
      md_apb_t result;
      md_apb_access(1'b1, md_table_reg(old_bank, $urandom_range(1),
                                       random_set_offset($urandom_range(16))),
                    random_entry() * 'h0101_0101, 'hF, result);
      random_count(result.slverr ? "table write refused while the bank drains" :
                                   "table write accepted while the bank drains");
    end
    md_wait_cycles($urandom_range(3));
  end
  random_count("bank moved by commit");

  for (int set = 0; set < 2; set++) begin
    md_rate_set_t table_set;
    table_set = random_rate_set();
    for (int word = 0; word < 17; word++) begin
      longint done;
      random_write(md_table_reg(old_bank, set, random_set_offset(word)),
                   random_set_word(table_set, word), $urandom_range(3) == 0 ? $urandom_range(15) : 'hF,
                   1'b0, $sformatf("%s: table of the freed bank", what), done);
    end
  end
  random_count("free bank loaded");
endtask

// Commits, shadow writes and reads of one stream go back to back while its port sends it short
// blocks with few frame indices.
task automatic random_op_hazard();
  int stream;
  int word;
  int data;
  int port;
  stream = random_pick_stream(1'b1, -1);
  if (stream < 0) return;
  port = random_port_of[stream];
  random_hazard_first = -1;
  random_hazard_stream = stream;
  for (int wait_cycles = 0; wait_cycles < 2000; wait_cycles++) begin
    if (random_hazard_first >= 0 && port_busy[port] && port_block[port].block == random_hazard_first)
      break;
    @(negedge clk);
  end
  md_wait_cycles($urandom_range(3));
  for (int k = 0; k < 4 + $urandom_range(8); k++) begin
    case ($urandom_range(3))
      0, 1: random_put(random_ctrl_addr(stream), random_ctrl_word(1'b1, random_port_of[stream], 1'b1),
                       1'b0, $sformatf("commit of stream %0d in a run of its blocks", stream));
      2: begin
        word = $urandom_range(4);
        random_put(md_stream_reg(stream, MD_OFFSET_LAMBDA01 + 4 * word),
                   random_cfg_word(random_any_cfg(random_bank), word), 1'b0,
                   $sformatf("shadow of stream %0d in a run of its blocks", stream));
      end
      default: md_apb_read(md_stream_reg(stream, $urandom_range(1) ? MD_OFFSET_CTRL :
                                                 MD_OFFSET_ACTIVE + 4 * $urandom_range(4)), data);
    endcase
  end
  random_hazard_stream = -1;
  md_wait_cycles(2 + $urandom_range(8));
  md_apb_read(random_ctrl_addr(stream), data);
  for (word = 0; word < 5; word++) md_apb_read(md_stream_reg(stream, MD_OFFSET_ACTIVE + 4 * word), data);
  random_count("commits and shadow writes in a run of short blocks");
endtask

task automatic random_control_process();
  int draw;
  while (!random_stop) begin
    md_wait_cycles(4 + $urandom_range(56));
    if (random_stop) break;
    draw = $urandom_range(999);
    if (draw < 150) random_op_shadow();
    else if (draw < 260) random_op_commit();
    else if (draw < 340) random_op_enable();
    else if (draw < 420) random_op_disable();
    else if (draw < 480) random_op_toggle_in_traffic();
    else if (draw < 510) random_op_port_refused();
    else if (draw < 580) random_op_clear_status();
    else if (draw < 630) random_op_clear_drops();
    else if (draw < 670) random_op_enables();
    else if (draw < 700) random_op_table_in_use();
    else if (draw < 720) random_op_bank_move();
    else if (draw < 780) random_op_unlisted_write();
    else if (draw < 840) random_op_hazard();
    else random_op_read();
  end
  random_running--;
endtask

// MIXED TRAFFIC: EPISODES
// Sets up the streams after a reset: both banks get new tables, every stream a configuration on
// one bank, and about two thirds of them are enabled.
task automatic random_episode_setup();
  md_cfg_t cfg;
  for (int bank = 0; bank < 2; bank++) begin
    for (int set = 0; set < 2; set++) random_load_set(bank, set, random_rate_set(), "table load after reset");
  end
  random_bank = $urandom_range(1);
  for (int s = 0; s < NUM_STREAMS; s++) begin
    random_on[s] = 1'b0;
    random_locked[s] = 1'b0;
    random_unsure[s] = 1'b0;
    random_port_of[s] = $urandom_range(NUM_PORTS - 1);
    random_frame[s] = $urandom_range(65535);
    cfg = random_any_cfg(random_bank);
    if ($urandom_range(1)) begin
      for (int word = 0; word < 5; word++) begin
        random_put(md_stream_reg(s, MD_OFFSET_LAMBDA01 + 4 * word), random_cfg_word(cfg, word),
                   1'b0, "shadow after reset");
      end
    end else begin
      random_put(md_stream_reg(s, MD_OFFSET_CHROMA), random_cfg_word(cfg, 3), 1'b0,
                 "shadow after reset");
    end
    random_put(random_ctrl_addr(s), random_ctrl_word(1'b0, random_port_of[s], 1'b1), 1'b0,
               "commit after reset");
  end
  for (int s = 0; s < NUM_STREAMS; s++) begin
    if (s >= NUM_PORTS && $urandom_range(2) == 0) continue;
    if (s < NUM_PORTS) random_port_of[s] = s;
    random_put(random_ctrl_addr(s), random_ctrl_word(1'b1, random_port_of[s], 1'b0), 1'b0,
               "enable after reset");
    random_on[s] = 1'b1;
  end
endtask

// The bits of ERR_STATUS and the DROP_COUNT of each port that the blocks and strays of the
// episode leave, from the close cycles of the decisions and the cycles of the drops.
task automatic random_episode_check(input int episode);
  int hits[int];
  longint set_cycle;
  longint previous_close[NUM_PORTS];
  bit expected_bits[NUM_STREAMS];
  int data;
  int expected;
  int drops;
  string what;
  what = $sformatf("episode %0d", episode);

  for (int p = 0; p < NUM_PORTS; p++) previous_close[p] = -1;
  foreach (records[i]) begin
    md_dec_t d;
    d = records[i];
    if (!random_expected.exists(d.block)) begin
      md_fail($sformatf("%s: decision for block %0d, which was not sent", what, d.block));
      continue;
    end
    hits[d.block] = hits.exists(d.block) ? hits[d.block] + 1 : 1;
    random_check(d.status == random_expected[d.block] || random_expected[d.block] < 0,
                 $sformatf("%s: port %0d stream %0d block %0d has status %0d, expected %0d", what,
                           d.port, d.stream, d.block, d.status, random_expected[d.block]));
    random_count($sformatf("decision of status %0d", d.status));
    if (d.status != MD_STATUS_OK) begin
      set_cycle = d.close_cycle + 1;
      if (d.first_cycle == d.close_cycle && previous_close[d.port] == d.first_cycle) set_cycle++;
      if (set_cycle >= random_error_clear[d.stream]) expected_bits[d.stream] = 1'b1;
    end
    previous_close[d.port] = d.close_cycle;
  end
  random_check(records.size() == random_queued && hits.num() == random_queued,
               $sformatf("%s: %0d decisions for %0d distinct blocks, %0d blocks sent", what,
                         records.size(), hits.num(), random_queued));

  for (int half = 0; half < 2; half++) begin
    expected = 0;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (32 * half + bit_index < NUM_STREAMS && expected_bits[32 * half + bit_index])
        expected |= 1 << bit_index;
    end
    random_expect_read(half ? MD_REG_ERR_STATUS_HI : MD_REG_ERR_STATUS_LO, expected,
                       {what, ": ERR_STATUS from the blocks with a status other than OK"});
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    drops = 0;
    for (int k = 0; k < random_drops[p].size(); k++) begin
      if (random_drops[p][k] + 1 >= random_drop_clear[p]) drops++;
    end
    random_expect_read(md_drop_reg(p), drops, {what, $sformatf(": DROP_COUNT of port %0d", p)});
  end
endtask

// Runs one episode of traffic and register operations for the given cycles. It ends with a
// reset in the middle of the traffic, or quietly with every block decided and checked.
task automatic random_episode(input int episode, input int length, input bit end_in_reset);
  longint done;
  md_clear_records();
  random_expected.delete();
  random_queued = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    random_drops[p].delete();
    random_inside[p] = 1'b0;
    random_write(md_drop_reg(p), 0, 'hF, 1'b0, "DROP_COUNT clear at the start", done);
    random_drop_clear[p] = done;
    md_set_dec_ready(p, $urandom_range(3) == 0 ? 100 : 30 + $urandom_range(70), 1 + $urandom_range(40));
    md_set_beat_gaps(p, $urandom_range(3) == 0 ? 0 : $urandom_range(40));
  end
  for (int half = 0; half < 2; half++) begin
    random_write(half ? MD_REG_ERR_STATUS_HI : MD_REG_ERR_STATUS_LO, -1, 'hF, 1'b0,
                 "ERR_STATUS clear at the start", done);
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (32 * half + bit_index < NUM_STREAMS) random_error_clear[32 * half + bit_index] = done;
    end
  end

  random_focus_stream = -1;
  random_focus_drops = -1;
  random_focus_errors = 1'b0;
  random_hazard_stream = -1;
  random_stop = 1'b0;
  random_monitor_stop = 1'b0;
  random_running = NUM_PORTS + 1;
  fork
    begin
      fork
        random_drop_monitor();
        random_control_process();
      join_none
      for (int p = 0; p < NUM_PORTS; p++) begin
        fork
          automatic int port = p;
          random_port_process(port);
        join_none
      end
      md_wait_cycles(length);
      random_stop = 1'b1;
      if (end_in_reset) begin
        disable fork;
        md_set_reset_noise($urandom_range(1));
        md_reset(1 + $urandom_range(5));
        md_set_reset_noise(1'b0);
        random_count("reset in the middle of traffic");
      end else begin
        while (random_running > 0) @(negedge clk);
        md_wait_idle();
        random_monitor_stop = 1'b1;
        wait fork;
      end
    end
  join

  if (end_in_reset) begin
    foreach (records[i]) begin
      random_check(random_expected.exists(records[i].block) &&
                   (records[i].status == random_expected[records[i].block] ||
                    random_expected[records[i].block] < 0),
                   $sformatf("episode %0d: port %0d block %0d has status %0d before the reset",
                             episode, records[i].port, records[i].block, records[i].status));
    end
    random_episode_setup();
  end else begin
    random_episode_check(episode);
  end
  $display("episode %0d: %0d cycles, %0d blocks queued, %0d decided%s", episode, length,
           random_queued, records.size(), end_in_reset ? ", ended by a reset" : "");
endtask

// DROP_COUNT SATURATION
// A run of 65,540 stray beats of zero residual, which the count must hold at 65,535, then a clear
// and three more.
task automatic random_saturate_drops();
  md_block_t b;
  longint done;
  int port;
  port = $urandom_range(NUM_PORTS - 1);
  md_set_beat_gaps(port, 0);
  random_write(md_drop_reg(port), 0, 'hF, 1'b0, "DROP_COUNT clear before the long run", done);
  b = md_block(0, 0, 0, 0, 1);
  b.no_first = 1'b1;
  b.beats = 65540;
  b.last_at = -2;
  foreach (b.residual[k]) b.residual[k] = MD_RES_ZERO;
  md_send(port, b);
  md_wait_sent(port);
  md_wait_cycles(4);
  random_expect_read(md_drop_reg(port), 65535, $sformatf("DROP_COUNT of port %0d after 65540 drops", port));
  random_write(md_drop_reg(port), 0, 'hF, 1'b0, "DROP_COUNT clear after saturation", done);
  md_send_stray(port, 3, 1'b1);
  md_wait_sent(port);
  md_wait_cycles(4);
  random_expect_read(md_drop_reg(port), 3, $sformatf("DROP_COUNT of port %0d after its clear", port));
  random_count("DROP_COUNT saturated");
endtask

task automatic random_test_mix();
  localparam int EPISODES = 10;
  md_record(1'b1);
  random_episode_setup();
  for (int episode = 0; episode < EPISODES; episode++) begin
    random_episode(episode, 3000 + $urandom_range(4000), episode % 3 == 2);
  end
  for (int p = 0; p < NUM_PORTS; p++) md_set_dec_ready(p, 100);
  md_wait_idle();
  random_saturate_drops();
  random_report();
  random_expect_seen('{"legal block", "header with a bad count", "header with a bad QP",
                       "header with a bad level", "header of a disabled stream",
                       "header of a stream of another port", "early first beat",
                       "last before the final beat", "last after the final beat",
                       "candidate of the unused kind", "stray beats", "shadow write",
                       "commit of an enabled stream", "enable of an idle stream",
                       "disable of a stream", "ERR_STATUS clear", "DROP_COUNT clear",
                       "bank moved by commit", "free bank loaded", "reset in the middle of traffic",
                       "last after beat 96", "block cut after beat 96", "enable in traffic",
                       "disable in traffic", "block sent while its stream's enable changes",
                       "block meeting a configuration write", "burst of one-beat blocks",
                       "write to an unlisted address", "write to a read-only register",
                       "run of short blocks of one stream",
                       "other port's block meeting a configuration write",
                       "DROP_COUNT saturated"});
  for (int status = 0; status <= MD_STATUS_BAD_LEVEL; status++) begin
    random_check(md_status_count(status) > 0, $sformatf("no decision of status %0d was seen", status));
  end
endtask

// RANDOM CONFIGURATIONS AT FULL RATE
// Each round loads both banks with new tables and gives every stream a new configuration, then
// every port sends legal blocks back to back with its decision port ready.
task automatic random_test_config();
  localparam int ROUNDS = 5;
  localparam int BEATS = 9000;  // per port and round
  md_cfg_t cfg[NUM_STREAMS];
  int port_of[NUM_STREAMS];
  int frame[NUM_STREAMS];
  int by_port[NUM_PORTS][$];
  int banks_used;
  int beats;
  int sent;
  int stream;
  int count;
  int data;
  md_block_t b;
  string what;

  md_record(1'b1);
  for (int round = 0; round < ROUNDS; round++) begin
    what = $sformatf("round %0d", round);
    md_clear_records();
    if (round > 0) begin
      for (int s = 0; s < NUM_STREAMS; s++) md_stream_ctrl(s, 1'b0, port_of[s]);
    end
    md_wait_idle(MD_BANK_HOLD + 4);
    random_expect_read(MD_REG_BANK_STATUS, 0, {what, ": BANK_STATUS with every stream disabled"});
    for (int bank = 0; bank < 2; bank++) begin
      for (int set = 0; set < 2; set++) random_load_set(bank, set, random_rate_set(), what);
    end

    banks_used = 0;
    for (int p = 0; p < NUM_PORTS; p++) by_port[p].delete();
    for (int s = 0; s < NUM_STREAMS; s++) begin
      port_of[s] = s < NUM_PORTS ? s : $urandom_range(NUM_PORTS - 1);
      cfg[s] = random_any_cfg($urandom_range(1));
      frame[s] = $urandom_range(65535);
      md_write_shadow(s, cfg[s]);
      md_stream_ctrl(s, 1'b0, port_of[s], 1'b1);
      md_stream_ctrl(s, 1'b1, port_of[s]);
      by_port[port_of[s]].push_back(s);
      banks_used |= 1 << cfg[s].bank;
    end
    random_expect_read(MD_REG_BANK_STATUS, banks_used, {what, ": BANK_STATUS"});
    for (int k = 0; k < 4; k++) begin
      stream = $urandom_range(NUM_STREAMS - 1);
      for (int word = 0; word < 5; word++) begin
        random_expect_read(md_stream_reg(stream, MD_OFFSET_ACTIVE + 4 * word),
                           random_cfg_word(cfg[stream], word),
                           $sformatf("%s: ACTIVE word %0d of stream %0d", what, word, stream));
      end
    end
    md_wait_idle();

    sent = 0;
    md_measure_start(1'b1);
    for (int p = 0; p < NUM_PORTS; p++) begin
      beats = 0;
      while (beats < BEATS) begin
        stream = by_port[p][$urandom_range(by_port[p].size() - 1)];
        count = 1 + $urandom_range(7);
        if ($urandom_range(7) == 0) frame[stream] = (frame[stream] + 1) % 65536;
        b = random_block(stream, frame[stream], $urandom_range(51), $urandom_range(4), count);
        md_send(p, b);
        beats += 12 * count;
        sent++;
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) md_wait_sent(p);
    md_measure_stop();
    md_wait_idle();
    md_expect_full_rate(what);
    random_check(records.size() == sent, $sformatf("%s: %0d decisions, %0d blocks sent", what,
                                                   records.size(), sent));
    foreach (records[i]) begin
      random_check(records[i].status == MD_STATUS_OK,
                   $sformatf("%s: port %0d stream %0d block %0d has status %0d, every block was legal",
                             what, records[i].port, records[i].stream, records[i].block,
                             records[i].status));
    end
  end
  random_check(latency_count[0] > 0, "no decision latency was measured");
endtask

// TEST SELECTION
task automatic md_random_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "md_random_mix": fork random_test_mix(); join
    "md_random_config": fork random_test_config(); join
    default: found = 1'b0;
  endcase
endtask
