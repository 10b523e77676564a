import "DPI-C" function longint mdm_lambda(input int factor, input int qp);

// SHARED STEPS
function automatic void control_check(bit condition, string text);
  if (!condition) md_fail(text);
endfunction

// QP and level of a control block follow from its place, so the checks can find them again.
function automatic int control_qp(int stream, int frame, int block);
  return 22 + (stream * 5 + frame * 3 + block * 7) % 19;
endfunction

function automatic int control_level(int stream, int frame, int block);
  return (stream + frame + block) % 5;
endfunction

// A legal block with intra, inter and skip candidates and side bits large enough that the
// lambda term of the winner's cost tells two lambda factors apart.
function automatic md_block_t control_block(int stream, int frame, int block, int count);
  md_block_t b;
  b = md_block(stream, frame, block, control_qp(stream, frame, block), count,
               control_level(stream, frame, block));
  for (int k = 0; k < 8; k++) begin
    b.kind[k] = (k + block) % 3 == 2 ? MD_KIND_SKIP : ((k + frame) % 2 ? MD_KIND_INTER : MD_KIND_INTRA);
    b.side[k] = 16 * (24 + 9 * ((k + stream) % 5));
    b.residual[k] = (k + block) % 4 == 3 ? MD_RES_EDGES : MD_RES_RANDOM;
  end
  b.amplitude = 96;
  return b;
endfunction

// Configurations whose lambda factors, chroma offsets and rounding all differ by salt.
function automatic md_cfg_t control_cfg(int salt, int bank);
  md_cfg_t cfg;
  foreach (cfg.lambda[level]) cfg.lambda[level] = 60 + ((salt * 7 + level * 3) % 11) * 360;
  cfg.cb_offset = (salt * 5) % 25 - 12;
  cfg.cr_offset = 12 - (salt * 3) % 25;
  cfg.bank = bank;
  cfg.intra_round = (40 + salt * 97) % 512;
  cfg.inter_round = (300 + salt * 61) % 512;
  return cfg;
endfunction

function automatic int control_cfg_word(md_cfg_t cfg, int word);
  case (word)
    0: return (cfg.lambda[0] & 'hFFF) | ((cfg.lambda[1] & 'hFFF) << 16);
    1: return (cfg.lambda[2] & 'hFFF) | ((cfg.lambda[3] & 'hFFF) << 16);
    2: return cfg.lambda[4] & 'hFFF;
    3: return (cfg.cb_offset & 'h1F) | ((cfg.cr_offset & 'h1F) << 8) | ((cfg.bank & 1) << 16);
    default: return (cfg.intra_round & 'h1FF) | ((cfg.inter_round & 'h1FF) << 16);
  endcase
endfunction

// A rate set unlike the reset one, so that a block rated from the wrong bank shows.
function automatic md_rate_set_t control_rate_set(int salt);
  md_rate_set_t set;
  set.cbf0 = 3 + salt % 7;
  set.cbf1 = 40 + salt % 13;
  for (int i = 0; i < 16; i++) begin
    set.last[i] = (30 + 11 * i + salt) % 256;
    set.sig[i] = (9 + 5 * i + 3 * salt) % 256;
    set.zero[i] = (2 + 3 * i + salt) % 64;
    set.mag[i] = (24 + 9 * i + 7 * salt) % 256;
  end
  return set;
endfunction

// Words of a rate set in register order: CBF, then LAST, SIG, ZERO and MAG, four words each.
function automatic int control_set_word(md_rate_set_t set, int word);
  if (word == 0) return (set.cbf0 & 'hFF) | ((set.cbf1 & 'hFF) << 8);
  case ((word - 1) / 4)
    0: return md_table_word(set.last, (word - 1) % 4);
    1: return md_table_word(set.sig, (word - 1) % 4);
    2: return md_table_word(set.zero, (word - 1) % 4);
    default: return md_table_word(set.mag, (word - 1) % 4);
  endcase
endfunction

function automatic int control_set_offset(int word);
  return word == 0 ? MD_OFFSET_CBF : MD_OFFSET_LAST + 4 * (word - 1);
endfunction

// APB
task automatic control_expect_read(input int addr, input int expected, input string what);
  int data;
  md_apb_read(addr, data);
  control_check(data == expected, $sformatf("%s: read 0x%04h gave 0x%08h, expected 0x%08h", what,
                                            addr, data, expected));
endtask

task automatic control_expect_write(input int addr, input int data, input bit refused,
                                    input string what, input int strb = 'hF);
  md_apb_t result;
  md_apb_access(1'b1, addr, data, strb, result);
  control_check(!result.aborted && result.slverr == refused,
                $sformatf("%s: write 0x%08h to 0x%04h strb 0x%h %s, expected %s", what, data,
                          addr, strb, result.slverr ? "refused" : "accepted",
                          refused ? "refused" : "accepted"));
endtask

task automatic control_expect_slverr(input bit write, input int addr, input bit refused,
                                     input string what);
  md_apb_t result;
  md_apb_access(write, addr, 'h5A5A_A5A5, 'hF, result);
  control_check(result.slverr == refused && (write || result.rdata == 0 || !refused),
                $sformatf("%s: %s 0x%04h gave pslverr %0d rdata 0x%08h", what,
                          write ? "write" : "read", addr, result.slverr, result.rdata));
endtask

// Posts the five shadow words and then STREAM_CTRL with a commit. The first access waits for
// access_at, and the id of the STREAM_CTRL write is returned.
function automatic int control_post_commit(int stream, int port, md_cfg_t cfg,
                                           longint access_at = -1);
  for (int word = 0; word < 5; word++) begin
    void'(md_apb_post(1'b1, md_stream_reg(stream, MD_OFFSET_LAMBDA01 + 4 * word),
                      control_cfg_word(cfg, word), 'hF, word == 0 ? access_at : -1));
  end
  return md_apb_post(1'b1, md_stream_reg(stream, MD_OFFSET_CTRL),
                     MD_CTRL_ENABLE | (port << 4) | MD_CTRL_COMMIT);
endfunction

task automatic control_expect_active(input int stream, input md_cfg_t cfg, input string what);
  for (int word = 0; word < 5; word++) begin
    control_expect_read(md_stream_reg(stream, MD_OFFSET_ACTIVE + 4 * word),
                        control_cfg_word(cfg, word),
                        $sformatf("%s: ACTIVE word %0d of stream %0d", what, word, stream));
  end
endtask

task automatic control_expect_ctrl(input int stream, input bit enable, input int port,
                                   input bit commit, input string what);
  control_expect_read(md_stream_reg(stream, MD_OFFSET_CTRL),
                      (enable ? MD_CTRL_ENABLE : 0) | (port << 4) | (commit ? MD_CTRL_COMMIT : 0),
                      $sformatf("%s: STREAM_CTRL of stream %0d", what, stream));
endtask

// DECISIONS
// The decision of a block, by its header. Block indices are unique in every test, so exactly
// one must be found.
function automatic bit control_decision(input int stream, input int frame, input int block,
                                        input string what, output md_dec_t found);
  int hits;
  hits = 0;
  foreach (records[i]) begin
    if (records[i].stream == stream && records[i].frame == frame && records[i].block == block) begin
      found = records[i];
      hits++;
    end
  end
  if (hits != 1) begin
    md_fail($sformatf("%s: %0d decisions for stream %0d frame %0d block %0d, expected one", what,
                      hits, stream, frame, block));
  end
  return hits == 1;
endfunction

function automatic void control_expect_status(int stream, int frame, int block, int status,
                                              string what);
  md_dec_t d;
  if (!control_decision(stream, frame, block, what, d)) return;
  control_check(d.status == status,
                $sformatf("%s: stream %0d frame %0d block %0d has status %0d, expected %0d", what,
                          stream, frame, block, d.status, status));
endfunction

function automatic bit control_lambda_fits(md_dec_t d, int qp, int factor);
  longint lambda;
  lambda = mdm_lambda(factor, qp);
  return d.cost - d.distortion == ((lambda * d.rate + 2048) >>> 12);
endfunction

// The winner's cost less its distortion shows the lambda factor the block was decided with. A
// block whose two candidate factors give the same lambda term tells nothing, so it fails too.
function automatic void control_expect_factor(int stream, int frame, int block, md_cfg_t used,
                                              md_cfg_t other, string what);
  md_dec_t d;
  int qp;
  int level;
  bit fits_used;
  bit fits_other;
  if (!control_decision(stream, frame, block, what, d)) return;
  if (d.status != MD_STATUS_OK) begin
    md_fail($sformatf("%s: stream %0d frame %0d block %0d has status %0d, expected OK", what,
                      stream, frame, block, d.status));
    return;
  end
  qp = control_qp(stream, frame, block);
  level = control_level(stream, frame, block);
  fits_used = control_lambda_fits(d, qp, used.lambda[level]);
  fits_other = control_lambda_fits(d, qp, other.lambda[level]);
  if (fits_used && fits_other) begin
    md_fail($sformatf("%s: stream %0d frame %0d block %0d cannot tell factor %0d from %0d", what,
                      stream, frame, block, used.lambda[level], other.lambda[level]));
  end else if (!fits_used) begin
    md_fail($sformatf("%s: stream %0d frame %0d block %0d was decided with %s, expected factor %0d (cost %0d distortion %0d rate %0d)",
                      what, stream, frame, block,
                      fits_other ? $sformatf("factor %0d", other.lambda[level]) : "neither factor",
                      used.lambda[level], d.cost, d.distortion, d.rate));
  end
endfunction

function automatic void control_expect_meeting(string what, longint first, longint second);
  if (first < 0 || first != second) begin
    md_fail($sformatf("%s: not placed as planned (@%0d and @%0d)", what, first, second));
  end else begin
    md_note($sformatf("placed @%0d: %s", first, what));
  end
endfunction

// APB RULES
task automatic control_test_apb_rules();
  int unlisted[] = '{'h0008, 'h000C, 'h0034, 'h0040, 'h0FFC,
                     'h1018, 'h101C, 'h1020, 'h1038, 'h103C, 'h1FD8, 'h1FFC, 'h2004, 'h2008,
                     'h200C, 'h2050, 'h207C, 'h2084, 'h20D0, 'h21FC, 'h2200, 'h2300, 'h3000,
                     'h8000, 'hFFFC};
  md_rate_set_t reset_set;
  int data;
  int word_addr;

  md_record(1'b1);
  reset_set = md_default_rate_set();

  // ID AND ADDRESS BITS 1:0
  for (int low = 0; low < 4; low++) control_expect_read(MD_REG_ID + low, 'h4D44_0100, "MD_ID");
  control_expect_write(MD_REG_ID, 'hFFFF_FFFF, 1'b0, "MD_ID is read-only");
  control_expect_read(MD_REG_ID, 'h4D44_0100, "MD_ID after a write");

  // TABLE RESET VALUES
  for (int bank = 0; bank < 2; bank++) begin
    for (int set = 0; set < 2; set++) begin
      for (int word = 0; word < 17; word++) begin
        control_expect_read(md_table_reg(bank, set, control_set_offset(word)),
                            control_set_word(reset_set, word),
                            $sformatf("reset value of bank %0d set %0d", bank, set));
      end
    end
  end

  // UNLISTED ADDRESSES
  foreach (unlisted[k]) begin
    control_expect_slverr(1'b0, unlisted[k], 1'b1, "unlisted read");
    control_expect_slverr(1'b1, unlisted[k], 1'b1, "unlisted write");
  end
  control_expect_slverr(1'b0, 'h0020 + 4 * NUM_PORTS, 1'b1, "DROP_COUNT of a port beyond the build");
  control_expect_read(md_table_reg(0, 0, MD_OFFSET_CBF), control_set_word(reset_set, 0),
                      "CBF word after a write to the word beside it");
  control_expect_read(md_table_reg(0, 0, MD_OFFSET_LAST), control_set_word(reset_set, 1),
                      "LAST word after a write to an unlisted table word");
  for (int word = 0; word < 5; word++) begin
    control_expect_read(md_stream_reg(63, MD_OFFSET_LAMBDA01 + 4 * word),
                        control_cfg_word(md_default_cfg(), word),
                        "stream 63 shadow after unlisted writes in its block");
  end

  // BYTE STROBES ON TABLE WORDS
  word_addr = md_table_reg(1, 0, MD_OFFSET_LAST + 4);
  control_expect_write(word_addr, 'h1122_3344, 1'b0, "whole table word");
  control_expect_read(word_addr, 'h1122_3344, "whole table word");
  control_expect_write(word_addr, 'hAABB_CCDD, 1'b0, "table bytes 0 and 2", 'h5);
  control_expect_read(word_addr, 'h11BB_33DD, "table bytes 0 and 2");
  control_expect_write(word_addr, 'h0000_0000, 1'b0, "table word without strobes", 'h0);
  control_expect_read(word_addr, 'h11BB_33DD, "table word without strobes");
  control_expect_write(word_addr, 'h9900_0000, 1'b0, "table byte 3", 'h8);
  control_expect_read(word_addr, 'h99BB_33DD, "table byte 3");
  word_addr = md_table_reg(0, 1, MD_OFFSET_CBF);
  control_expect_write(word_addr, 'hFFFF_FFFF, 1'b0, "CBF word with every bit");
  control_expect_read(word_addr, 'h0000_FFFF, "CBF word with every bit");
  control_expect_write(word_addr, 'h1234_5678, 1'b0, "CBF byte 1", 'h2);
  control_expect_read(word_addr, 'h0000_56FF, "CBF byte 1");
  control_expect_write(word_addr, 'h1234_5678, 1'b0, "CBF bytes 2 and 3 only", 'hC);
  control_expect_read(word_addr, 'h0000_56FF, "CBF bytes 2 and 3 only");
  word_addr = md_table_reg(0, 1, MD_OFFSET_MAG + 12);
  control_expect_write(word_addr, 'h0102_0304, 1'b0, "chroma MAG word 3", 'h3);
  control_expect_read(word_addr, ((16 + 14 * 15) << 24) | ((16 + 14 * 14) << 16) | 'h0304,
                      "chroma MAG word 3");

  // UNUSED BITS AND WHOLE-WORD WRITES
  control_expect_write(md_stream_reg(2, MD_OFFSET_LAMBDA01), -1, 1'b0, "LAMBDA01 ones");
  control_expect_read(md_stream_reg(2, MD_OFFSET_LAMBDA01), 'h0FFF_0FFF, "LAMBDA01 ones");
  control_expect_write(md_stream_reg(2, MD_OFFSET_LAMBDA23), -1, 1'b0, "LAMBDA23 ones");
  control_expect_read(md_stream_reg(2, MD_OFFSET_LAMBDA23), 'h0FFF_0FFF, "LAMBDA23 ones");
  control_expect_write(md_stream_reg(2, MD_OFFSET_LAMBDA4), -1, 1'b0, "LAMBDA4 ones");
  control_expect_read(md_stream_reg(2, MD_OFFSET_LAMBDA4), 'h0000_0FFF, "LAMBDA4 ones");
  control_expect_write(md_stream_reg(2, MD_OFFSET_ROUNDING), -1, 1'b0, "ROUNDING ones");
  control_expect_read(md_stream_reg(2, MD_OFFSET_ROUNDING), 'h01FF_01FF, "ROUNDING ones");
  control_expect_write(md_stream_reg(2, MD_OFFSET_CHROMA), -1, 1'b0, "CHROMA ones, offsets -1");
  control_expect_read(md_stream_reg(2, MD_OFFSET_CHROMA), 'h0001_1F1F, "CHROMA ones");
  control_expect_write(md_stream_reg(2, MD_OFFSET_LAMBDA01), 'h0ABC_0123, 1'b0,
                       "LAMBDA01 with one strobe", 'h1);
  control_expect_read(md_stream_reg(2, MD_OFFSET_LAMBDA01), 'h0ABC_0123,
                      "LAMBDA01 is written whole whatever the strobes");
  control_expect_write(md_stream_reg(2, MD_OFFSET_CTRL), 'hFFFF_FEFE & ~'h0CC, 1'b0,
                       "STREAM_CTRL ones but enable and commit");
  control_expect_ctrl(2, 1'b0, 3, 1'b0, "STREAM_CTRL unused bits");
  control_expect_write(MD_REG_ERR_ENABLE_LO, 'hA5A5_5A5A, 1'b0, "ERR_ENABLE_LO");
  control_expect_read(MD_REG_ERR_ENABLE_LO, 'hA5A5_5A5A, "ERR_ENABLE_LO");
  control_expect_write(MD_REG_ERR_ENABLE_HI, 'h0F0F_F0F0, 1'b0, "ERR_ENABLE_HI");
  control_expect_read(MD_REG_ERR_ENABLE_HI, 'h0F0F_F0F0, "ERR_ENABLE_HI");
  control_expect_write(MD_REG_ERR_STATUS_LO, -1, 1'b0, "ERR_STATUS_LO clear with no bit set");
  control_expect_read(MD_REG_ERR_STATUS_LO, 0, "ERR_STATUS_LO");
  control_expect_write(MD_REG_ERR_ENABLE_LO, 0, 1'b0, "ERR_ENABLE_LO");
  control_expect_write(MD_REG_ERR_ENABLE_HI, 0, 1'b0, "ERR_ENABLE_HI");
  control_check(md_host_irq === 1'b0, "md_host_irq high with no status bit set");

  // READ-ONLY REGISTERS
  md_stream_setup(2, 1, control_cfg(3, 0));
  control_expect_read(MD_REG_BANK_STATUS, 'h1, "BANK_STATUS with stream 2 on bank 0");
  control_expect_write(MD_REG_BANK_STATUS, 'h2, 1'b0, "BANK_STATUS is read-only");
  control_expect_read(MD_REG_BANK_STATUS, 'h1, "BANK_STATUS after a write");
  for (int word = 0; word < 5; word++) begin
    control_expect_write(md_stream_reg(2, MD_OFFSET_ACTIVE + 4 * word), 0, 1'b0,
                         "ACTIVE word is read-only");
  end
  control_expect_active(2, control_cfg(3, 0), "ACTIVE after writes");
  control_expect_write(md_drop_reg(1), 'h77, 1'b0, "DROP_COUNT clear");
  control_expect_read(md_drop_reg(1), 0, "DROP_COUNT after a write");

  // PORT CHANGES
  control_expect_write(md_stream_reg(2, MD_OFFSET_CTRL), MD_CTRL_ENABLE | (2 << 4), 1'b1,
                       "port change while enabled");
  control_expect_ctrl(2, 1'b1, 1, 1'b0, "after a refused port change");
  control_expect_write(md_stream_reg(2, MD_OFFSET_CTRL), 3 << 4, 1'b1,
                       "disable with a port change while enabled");
  control_expect_ctrl(2, 1'b1, 1, 1'b0, "after a refused disable with a port change");
  md_write_shadow(2, control_cfg(4, 1));
  control_expect_write(md_stream_reg(2, MD_OFFSET_CTRL), MD_CTRL_COMMIT | (3 << 4), 1'b1,
                       "disable and commit with a port change while enabled");
  control_expect_ctrl(2, 1'b1, 1, 1'b0, "after a refused commit");
  control_expect_active(2, control_cfg(3, 0), "ACTIVE after a refused commit");
  control_expect_write(md_stream_reg(2, MD_OFFSET_CTRL), MD_CTRL_ENABLE | (1 << 4), 1'b0,
                       "same port while enabled");
  control_expect_write(md_stream_reg(2, MD_OFFSET_CTRL), 1 << 4, 1'b0, "disable");
  control_expect_ctrl(2, 1'b0, 1, 1'b0, "after disable");
  control_expect_write(md_stream_reg(2, MD_OFFSET_CTRL), 2 << 4, 1'b0, "port change while disabled");
  control_expect_write(md_stream_reg(2, MD_OFFSET_CTRL), MD_CTRL_ENABLE | (3 << 4), 1'b0,
                       "port change with enable while disabled");
  control_expect_ctrl(2, 1'b1, 3, 1'b0, "after enable on port 3");
  control_expect_active(2, control_cfg(3, 0), "ACTIVE before any commit");
  md_note("a port of NUM_PORTS or more cannot be written in the 4-port build, so that refusal is not exercised");

  // CHROMA OFFSETS
  control_expect_write(md_stream_reg(2, MD_OFFSET_CHROMA), control_cfg_word(control_cfg(5, 0), 3),
                       1'b0, "CHROMA in range");
  for (int offset = -16; offset < 16; offset++) begin
    bit bad;
    int previous;
    int value;
    bad = offset < -12 || offset > 12;
    md_apb_read(md_stream_reg(2, MD_OFFSET_CHROMA), previous);
    value = (offset & 'h1F) | (((offset + 7) % 13 & 'h1F) << 8) | ((offset & 1) << 16);
    control_expect_write(md_stream_reg(2, MD_OFFSET_CHROMA), value, bad,
                         $sformatf("Cb offset %0d", offset));
    control_expect_read(md_stream_reg(2, MD_OFFSET_CHROMA), bad ? previous : value,
                        $sformatf("CHROMA after Cb offset %0d", offset));
    md_apb_read(md_stream_reg(2, MD_OFFSET_CHROMA), previous);
    value = (((offset + 5) % 13) & 'h1F) | ((offset & 'h1F) << 8) | ((~offset & 1) << 16);
    control_expect_write(md_stream_reg(2, MD_OFFSET_CHROMA), value, bad,
                         $sformatf("Cr offset %0d", offset));
    control_expect_read(md_stream_reg(2, MD_OFFSET_CHROMA), bad ? previous : value,
                        $sformatf("CHROMA after Cr offset %0d", offset));
  end
  control_expect_active(2, control_cfg(3, 0), "ACTIVE after shadow CHROMA writes");

  // BANK STATUS AND TABLE REFUSAL
  md_stream_ctrl(2, 1'b0, 3, 1'b1);
  md_apb_read(md_stream_reg(2, MD_OFFSET_CHROMA), data);
  control_expect_read(md_stream_reg(2, MD_OFFSET_ACTIVE + 12), data, "ACTIVE_CHROMA after commit while disabled");
  md_stream_ctrl(2, 1'b1, 3);
  control_expect_read(MD_REG_BANK_STATUS, 1 << ((data >> 16) & 1), "BANK_STATUS");
  control_expect_write(md_table_reg((data >> 16) & 1, 0, MD_OFFSET_SIG), 'h0101_0101, 1'b1,
                       "table write to a bank in use");
  control_expect_write(md_table_reg(~(data >> 16) & 1, 0, MD_OFFSET_SIG), 'h0101_0101, 1'b0,
                       "table write to the free bank");
  control_expect_read(md_table_reg((data >> 16) & 1, 0, MD_OFFSET_SIG),
                      control_set_word(reset_set, 5), "table word of the bank in use");
  control_expect_read(md_table_reg(~(data >> 16) & 1, 0, MD_OFFSET_SIG), 'h0101_0101,
                      "table word of the free bank");
  md_stream_ctrl(2, 1'b0, 3);
  control_expect_read(MD_REG_BANK_STATUS, 0, "BANK_STATUS with every stream disabled");
  md_wait_idle();
  control_check(decisions_checked == 0, "a decision came with no block sent");
endtask

// ERRORS
typedef struct {
  int port;
  md_block_t b;
  int status;
  string what;
} control_case_t;

function automatic void control_add(ref control_case_t cases[$], input int port,
                                    input md_block_t b, input int status, input string what);
  control_case_t c;
  c.port = port;
  c.b = b;
  c.status = status;
  c.what = what;
  cases.push_back(c);
endfunction

// A block of the given header fields, sent as beats beats with last on the final one.
function automatic md_block_t control_bad_block(int stream, int block, int qp, int level,
                                               int count, int beats);
  md_block_t b;
  b = control_block(stream, 0, block, 1);
  b.qp = qp;
  b.level = level;
  b.count = count;
  md_last_at(b, beats - 1);
  return b;
endfunction

task automatic control_expect_irq(input longint at, input bit level, input string what);
  if (md_cycle() > at) begin
    md_fail($sformatf("%s: cycle %0d already passed", what, at));
    return;
  end
  md_wait_until(at);
  control_check(md_host_irq === level, $sformatf("%s: md_host_irq %b in cycle %0d, expected %0d",
                                                 what, md_host_irq, at, level));
endtask

// Writes a register and returns the completion cycle.
task automatic control_write_done(input int addr, input int data, output longint done,
                                  input longint access_at = -1);
  md_apb_t result;
  md_apb_wait(md_apb_post(1'b1, addr, data, 'hF, access_at), result);
  control_check(!result.slverr, $sformatf("write 0x%08h to 0x%04h refused", data, addr));
  if (access_at >= 0) control_expect_meeting($sformatf("write to 0x%04h", addr),
                                             result.first_cycle, access_at);
  done = result.done_cycle;
endtask

task automatic control_test_errors();
  control_case_t cases[$];
  md_block_t b;
  md_dec_t d;
  md_apb_t result;
  longint done;
  longint t;
  int number;
  int data;
  int error_lo;
  int error_hi;

  md_record(1'b1);
  md_stream_default(3, 0);
  md_stream_default(40, 1);
  md_stream_default(33, 2);
  md_stream_default(63, 3);
  number = 0;

  // HEADER STATUS
  control_add(cases, 0, control_bad_block(20, number++, 30, 0, 1, 12), MD_STATUS_DISABLED,
              "disabled stream");
  control_add(cases, 1, control_bad_block(20, number++, 60, 7, 0, 1), MD_STATUS_DISABLED,
              "disabled stream before every other check");
  control_add(cases, 0, control_bad_block(62, number++, 30, 0, 1, 1), MD_STATUS_DISABLED,
              "disabled stream, one beat");
  control_add(cases, 1, control_bad_block(3, number++, 30, 1, 1, 12), MD_STATUS_WRONG_PORT,
              "wrong port");
  control_add(cases, 2, control_bad_block(3, number++, 55, 6, 12, 12), MD_STATUS_WRONG_PORT,
              "wrong port before count, QP and level");
  control_add(cases, 3, control_bad_block(40, number++, 30, 0, 0, 1), MD_STATUS_WRONG_PORT,
              "wrong port before count");
  control_add(cases, 0, control_bad_block(3, number++, 30, 0, 0, 1), MD_STATUS_BAD_COUNT,
              "count 0, one beat");
  control_add(cases, 0, control_bad_block(3, number++, 30, 0, 0, 12), MD_STATUS_BAD_COUNT,
              "count 0, twelve beats");
  for (int count = 9; count < 16; count++) begin
    control_add(cases, 0, control_bad_block(3, number++, 20 + count, count % 5, count,
                                            count == 9 ? 108 : 1 + 5 * (count - 9)),
                MD_STATUS_BAD_COUNT, $sformatf("count %0d", count));
  end
  control_add(cases, 0, control_bad_block(3, number++, 60, 5, 0, 12), MD_STATUS_BAD_COUNT,
              "count before QP and level");
  control_add(cases, 0, control_bad_block(3, number++, 52, 0, 10, 12), MD_STATUS_BAD_COUNT,
              "count before QP");
  for (int qp = 52; qp < 64; qp++) begin
    control_add(cases, 1, control_bad_block(40, number++, qp, qp % 5, 1 + qp % 8, 12),
                MD_STATUS_BAD_QP, $sformatf("QP %0d", qp));
  end
  control_add(cases, 1, control_bad_block(40, number++, 63, 7, 2, 24), MD_STATUS_BAD_QP,
              "QP before level");
  b = control_bad_block(40, number++, 52, 0, 2, 17);
  b.kind[1] = MD_KIND_UNUSED;
  control_add(cases, 1, b, MD_STATUS_BAD_QP, "QP before framing");
  for (int level = 5; level < 8; level++) begin
    control_add(cases, 2, control_bad_block(33, number++, 30 + level, level, 1, 12),
                MD_STATUS_BAD_LEVEL, $sformatf("level %0d", level));
  end
  b = control_bad_block(33, number++, 40, 7, 2, 17);
  b.kind[0] = MD_KIND_UNUSED;
  control_add(cases, 2, b, MD_STATUS_BAD_LEVEL, "level before framing");
  b = control_bad_block(33, number++, 40, 5, 2, 24);
  md_cut_block(b, 9);
  control_add(cases, 2, b, MD_STATUS_BAD_LEVEL, "level of a block closed early");
  control_add(cases, 2, control_block(33, 0, number++, 2), MD_STATUS_OK,
              "block opened by an early first beat after a bad header");

  // FRAMING
  b = control_block(3, 0, number++, 2);
  md_cut_block(b, 15);
  control_add(cases, 0, b, MD_STATUS_FORMAT, "closed early by a first beat");
  control_add(cases, 0, control_block(3, 0, number++, 1), MD_STATUS_OK,
              "block opened by an early first beat");
  b = control_block(40, 0, number++, 2);
  md_last_at(b, 17);
  control_add(cases, 1, b, MD_STATUS_FORMAT, "last on beat 17 of 24");
  b = control_block(40, 0, number++, 1);
  md_last_at(b, 19);
  control_add(cases, 1, b, MD_STATUS_FORMAT, "last on beat 19 of 12");
  b = control_block(40, 0, number++, 2);
  md_last_at(b, 29);
  control_add(cases, 1, b, MD_STATUS_FORMAT, "last on beat 29 of 24");
  b = control_block(40, 0, number++, 1);
  md_cut_block(b, 14);
  control_add(cases, 1, b, MD_STATUS_FORMAT, "closed early by a first beat after its beats");
  control_add(cases, 1, control_block(40, 0, number++, 3), MD_STATUS_OK,
              "block opened by an early first beat");
  b = control_block(33, 0, number++, 3);
  b.kind[1] = MD_KIND_UNUSED;
  control_add(cases, 2, b, MD_STATUS_FORMAT, "candidate 1 of kind 3");
  b = control_block(33, 0, number++, 1);
  b.kind[0] = MD_KIND_UNUSED;
  control_add(cases, 2, b, MD_STATUS_FORMAT, "candidate 0 of kind 3");
  b = control_block(33, 0, number++, 2);
  md_cut_block(b, 24);
  control_add(cases, 2, b, MD_STATUS_FORMAT, "every beat but no last");
  control_add(cases, 2, control_block(33, 0, number++, 2), MD_STATUS_OK,
              "block opened by an early first beat");
  b = control_block(33, 0, number++, 1);
  md_last_at(b, 0);
  control_add(cases, 2, b, MD_STATUS_FORMAT, "first and last on one beat");
  control_add(cases, 3, control_block(63, 0, number++, 2), MD_STATUS_OK, "legal block");
  control_add(cases, 3, control_block(63, 0, number++, 8), MD_STATUS_OK, "legal block");

  foreach (cases[k]) md_send(cases[k].port, cases[k].b);
  md_wait_idle();
  foreach (cases[k]) begin
    control_expect_status(cases[k].b.stream, cases[k].b.frame, cases[k].b.block, cases[k].status,
                          cases[k].what);
  end
  md_note("a stream index beyond the build cannot be sent at 64 streams, so that case is not exercised");

  // ERROR BITS
  error_lo = (1 << 3) | (1 << 20);
  error_hi = (1 << (33 - 32)) | (1 << (40 - 32)) | (1 << (62 - 32));
  control_expect_read(MD_REG_ERR_STATUS_LO, error_lo, "ERR_STATUS_LO after the cases");
  control_expect_read(MD_REG_ERR_STATUS_HI, error_hi, "ERR_STATUS_HI after the cases");
  control_check(md_host_irq === 1'b0, "md_host_irq high with no enable set");
  for (int p = 0; p < NUM_PORTS; p++) control_expect_read(md_drop_reg(p), 0, "DROP_COUNT before strays");

  // INTERRUPT
  control_write_done(MD_REG_ERR_ENABLE_HI, 1 << 1, done);
  control_expect_irq(done + 1, 1'b0, "enable of stream 33 not yet seen");
  control_expect_irq(done + 2, 1'b1, "enable of stream 33 with its bit set");
  control_write_done(MD_REG_ERR_STATUS_HI, 1 << 1, done);
  control_expect_irq(done + 1, 1'b1, "bit of stream 33 cleared, not yet seen");
  control_expect_irq(done + 2, 1'b0, "bit of stream 33 cleared");
  error_hi &= ~(1 << 1);
  control_expect_read(MD_REG_ERR_STATUS_HI, error_hi, "ERR_STATUS_HI after clearing stream 33");
  control_write_done(MD_REG_ERR_ENABLE_LO, 1 << 3, done);
  control_expect_irq(done + 2, 1'b1, "enable of stream 3 with its bit set");
  control_write_done(MD_REG_ERR_STATUS_LO, 1 << 3, done);
  control_expect_irq(done + 2, 1'b0, "bit of stream 3 cleared, stream 20 not enabled");
  error_lo &= ~(1 << 3);
  control_expect_read(MD_REG_ERR_STATUS_LO, error_lo, "ERR_STATUS_LO after clearing stream 3");
  control_write_done(MD_REG_ERR_ENABLE_HI, ~error_hi, done);
  control_expect_irq(done + 2, 1'b0, "enables only of streams whose bits are clear");

  // NEW ERROR WITH ITS ENABLE SET
  t = md_cycle() + 10;
  b = control_bad_block(3, number++, 30, 0, 0, 1);
  b.at_cycle = t;
  md_send(0, b);
  control_expect_irq(t + 2, 1'b0, "bad block of stream 3 closed, bit not yet seen");
  control_expect_irq(t + 3, 1'b1, "bad block of stream 3 closed");
  md_wait_idle();
  control_expect_status(3, 0, number - 1, MD_STATUS_BAD_COUNT, "single-beat block for the interrupt");
  if (control_decision(3, 0, number - 1, "single-beat block for the interrupt", d))
    control_expect_meeting("bad block of stream 3", d.close_cycle, t);
  control_write_done(MD_REG_ERR_STATUS_LO, 1 << 3, done);
  control_expect_irq(done + 2, 1'b0, "bit of stream 3 cleared again");

  // CLEAR IN THE CYCLE THE BIT IS SET
  t = md_cycle() + 10;
  b = control_bad_block(3, number++, 61, 0, 1, 1);
  b.at_cycle = t;
  md_send(0, b);
  control_write_done(MD_REG_ERR_STATUS_LO, 1 << 3, done, t);
  control_expect_irq(t + 3, 1'b1, "clear in the cycle the bit is set leaves it");
  control_expect_irq(t + 6, 1'b1, "clear in the cycle the bit is set leaves it");
  md_wait_idle();
  if (control_decision(3, 0, number - 1, "clear meeting", d))
    control_expect_meeting("bad block of stream 3 and its clear", d.close_cycle + 1, done);
  control_expect_read(MD_REG_ERR_STATUS_LO, error_lo | (1 << 3), "bit kept by a clear in its cycle");

  control_write_done(MD_REG_ERR_STATUS_LO, 1 << 3, done);
  control_expect_irq(done + 2, 1'b0, "bit of stream 3 cleared");
  t = md_cycle() + 10;
  b = control_bad_block(3, number++, 30, 6, 1, 1);
  b.at_cycle = t;
  md_send(0, b);
  control_write_done(MD_REG_ERR_STATUS_LO, 1 << 3, done, t + 1);
  control_expect_irq(t + 3, 1'b1, "bit set for one cycle");
  control_expect_irq(t + 4, 1'b0, "bit cleared the cycle after it was set");
  md_wait_idle();
  control_expect_read(MD_REG_ERR_STATUS_LO, error_lo, "bit cleared the cycle after it was set");

  // EARLY FIRST BEAT THAT IS ALSO LAST
  // The one-beat block opened in cycle c sets its bit at the end of c + 2, so a clear completing
  // then leaves it set.
  control_write_done(MD_REG_ERR_STATUS_LO, -1, done);
  control_write_done(MD_REG_ERR_ENABLE_LO, 1 << 20, done);
  t = md_cycle() + 10;
  b = control_block(3, 0, number++, 2);
  md_cut_block(b, 10);
  b.at_cycle = t;
  md_send(0, b);
  md_send(0, control_bad_block(20, number++, 30, 0, 1, 1));
  control_write_done(MD_REG_ERR_STATUS_LO, 1 << 20, done, t + 11);
  control_expect_irq(t + 13, 1'b0, "bit of the one-beat block not yet seen");
  control_expect_irq(t + 14, 1'b1, "bit of the one-beat block set at the end of c + 2");
  md_wait_idle();
  control_expect_status(3, 0, number - 2, MD_STATUS_FORMAT, "block closed by a first and last beat");
  control_expect_status(20, 0, number - 1, MD_STATUS_DISABLED, "one-beat block opened early");
  if (control_decision(20, 0, number - 1, "one-beat block opened early", d))
    control_expect_meeting("one-beat block closing the block before it", d.first_cycle, t + 10);
  control_expect_read(MD_REG_ERR_STATUS_LO, (1 << 3) | (1 << 20),
                      "clear at c + 2 of the one-beat block's bit");
  control_write_done(MD_REG_ERR_STATUS_LO, -1, done);
  control_expect_irq(done + 2, 1'b0, "every bit of ERR_STATUS_LO cleared");
  error_lo = 0;
  control_write_done(MD_REG_ERR_ENABLE_LO, 0, done);
  control_write_done(MD_REG_ERR_ENABLE_HI, 0, done);

  // DROPPED BEATS
  md_send(2, control_block(33, 0, number++, 1));
  md_send_stray(2, 5);
  md_send_stray(2, 3, 1'b1);
  md_send_stray(3, 1, 1'b1);
  md_send(3, control_block(63, 0, number++, 1));
  md_send_stray(3, 2);
  md_wait_idle();
  control_expect_status(33, 0, number - 2, MD_STATUS_OK, "block before strays");
  control_expect_status(63, 0, number - 1, MD_STATUS_OK, "block between strays");
  control_expect_read(md_drop_reg(0), 0, "DROP_COUNT of port 0");
  control_expect_read(md_drop_reg(1), 0, "DROP_COUNT of port 1");
  control_expect_read(md_drop_reg(2), 8, "DROP_COUNT of port 2");
  control_expect_read(md_drop_reg(3), 3, "DROP_COUNT of port 3");
  control_expect_write(md_drop_reg(2), 'hDEAD, 1'b0, "DROP_COUNT clear");
  control_expect_read(md_drop_reg(2), 0, "DROP_COUNT of port 2 after its clear");
  control_expect_read(md_drop_reg(3), 3, "DROP_COUNT of port 3 after port 2's clear");

  // CLEAR AND DROP IN ONE CYCLE
  // A drop accepted in cycle t counts at the end of t + 1, after a clear completing then. A
  // stray beat a few cycles earlier makes sure the clear has something to clear.
  for (int offset = 0; offset < 3; offset++) begin
    t = md_cycle() + 10;
    md_send_stray(2, 1, 1'b0, t - 5);
    md_send_stray(2, 1, 1'b0, t);
    md_apb_wait(md_apb_post(1'b1, md_drop_reg(2), 0, 'hF, t + offset - 1), result);
    control_expect_meeting($sformatf("stray beat and DROP_COUNT clear completing %0d cycles later", offset),
                           result.done_cycle, t + offset);
    md_wait_idle();
    control_expect_read(md_drop_reg(2), offset < 2 ? 1 : 0,
                        $sformatf("DROP_COUNT cleared %0d cycles after a stray beat", offset));
  end
  md_wait_idle();
endtask

// EARLY FIRST BEAT THAT IS ALSO LAST, BOTH BLOCKS FORMAT
// A two-beat block of stream 0 opens in cycle t on port 0, and in cycle c = t + 2 a first and
// last beat of the second stream closes it and a one-beat block at once. A write to
// ERR_STATUS_LO completes in c + offset and the register is read in c + 6. The one-beat block
// sets its bit at the end of c + 2, so a clear completing in c + 1 or c + 2 leaves both
// streams' bits set. The model predicts the read as well, and every read is compared with it.
task automatic control_early_last_case(input longint t, input int second_stream,
                                       input int clear, input int offset, inout int number);
  md_block_t b;
  md_dec_t d;
  md_apb_t write_result;
  md_apb_t read_result;
  int write_id;
  int read_id;
  int expected;
  longint c;
  string what;

  c = t + 2;
  what = $sformatf("streams 0 and %0d, clear 0x%0h completing in c + %0d", second_stream, clear,
                   offset);
  control_check(md_cycle() < t - 4, $sformatf("%s: cycle %0d already passed", what, t));

  b = md_block(0, 0, number, 20, 2, 0);
  md_cut_block(b, 2);
  b.at_cycle = t;
  md_send(0, b);
  b = md_block(second_stream, 0, number + 1, 20, 2, 0);
  md_last_at(b, 0);
  md_send(0, b);
  write_id = md_apb_post(1'b1, MD_REG_ERR_STATUS_LO, clear, 'hF, c + offset - 1);
  read_id = md_apb_post(1'b0, MD_REG_ERR_STATUS_LO, 0, 'hF, c + 6);
  md_apb_wait(write_id, write_result);
  md_apb_wait(read_id, read_result);
  md_wait_idle();

  // placement
  if (control_decision(0, 0, number, what, d)) begin
    control_expect_meeting({what, ", first beat of the two-beat block"}, d.first_cycle, t);
    control_expect_meeting({what, ", two-beat block closed"}, d.close_cycle, c);
  end
  if (control_decision(second_stream, 0, number + 1, what, d)) begin
    control_expect_meeting({what, ", first and last beat"}, d.first_cycle, c);
  end
  control_expect_meeting({what, ", clear completion"}, write_result.done_cycle, c + offset);
  control_expect_meeting({what, ", read"}, read_result.first_cycle, c + 6);

  // statuses and error bits
  control_expect_status(0, 0, number, MD_STATUS_FORMAT, {what, ", two-beat block"});
  control_expect_status(second_stream, 0, number + 1, MD_STATUS_FORMAT, {what, ", one-beat block"});
  expected = 1 | (1 << second_stream);
  control_check(!read_result.aborted && read_result.rdata == expected,
                $sformatf("%s: ERR_STATUS_LO read 0x%08h in cycle c + 6, expected 0x%08h", what,
                          read_result.rdata, expected));
  number += 2;
endtask

task automatic control_test_early_last();
  longint done;
  int number;

  md_record(1'b1);
  md_stream_default(0, 0);
  number = 0;

  // same stream, at the cycles of the rule
  control_early_last_case(16, 0, 'h1, 2, number);

  // same stream, clear one cycle earlier
  control_write_done(MD_REG_ERR_STATUS_LO, -1, done);
  md_wait_idle();
  control_early_last_case(md_cycle() + 12, 0, 'h1, 1, number);

  // one-beat block of another stream
  md_stream_default(1, 0);
  control_write_done(MD_REG_ERR_STATUS_LO, -1, done);
  md_wait_idle();
  control_early_last_case(md_cycle() + 12, 1, 'h2, 2, number);
  control_write_done(MD_REG_ERR_STATUS_LO, -1, done);
  md_wait_idle();
  control_early_last_case(md_cycle() + 12, 1, 'h3, 1, number);
endtask

// SAME-CYCLE MEETINGS
// Places the block's first beat in cycle t on an idle port and a write completing in cycle
// t + offset, and fails unless both land where planned.
task automatic control_meet(input int port, input md_block_t b, input int addr, input int data,
                            input int offset, input string what);
  longint t;
  md_apb_t result;
  md_dec_t d;
  md_wait_idle();
  t = md_cycle() + 12;
  b.at_cycle = t;
  md_send(port, b);
  md_apb_wait(md_apb_post(1'b1, addr, data, 'hF, t + offset - 1), result);
  md_wait_idle();
  control_check(!result.slverr, $sformatf("%s: write refused", what));
  if (control_decision(b.stream, b.frame, b.block, what, d)) begin
    control_expect_meeting({what, ", first beat"}, d.first_cycle, t);
    control_expect_meeting({what, ", write completion"}, result.done_cycle, t + offset);
  end
endtask

function automatic int control_ctrl_word(bit enable, int port, bit commit = 1'b0);
  return (enable ? MD_CTRL_ENABLE : 0) | (port << 4) | (commit ? MD_CTRL_COMMIT : 0);
endfunction

// One block, sent alone, with the port idle before and after.
task automatic control_send_alone(int port, md_block_t b);
  md_wait_idle();
  md_send(port, b);
  md_wait_idle();
endtask

task automatic control_test_meetings();
  md_cfg_t a;
  md_cfg_t b;
  md_cfg_t c;
  md_cfg_t changed;
  int ctrl;

  md_record(1'b1);
  a = control_cfg(1, 0);
  b = control_cfg(2, 0);
  c = control_cfg(3, 0);

  // ENABLE
  control_meet(0, control_block(10, 0, 0, 1), md_stream_reg(10, MD_OFFSET_CTRL),
               control_ctrl_word(1, 0), 0, "enable of stream 10 completing with the first beat");
  control_expect_status(10, 0, 0, MD_STATUS_OK, "enable completing with the first beat");
  control_meet(0, control_block(11, 0, 0, 1), md_stream_reg(11, MD_OFFSET_CTRL),
               control_ctrl_word(1, 0), 1, "enable of stream 11 a cycle after the first beat");
  control_expect_status(11, 0, 0, MD_STATUS_DISABLED, "enable a cycle after the first beat");
  control_send_alone(0, control_block(11, 0, 1, 1));
  control_expect_status(11, 0, 1, MD_STATUS_OK, "block after the late enable");

  // DISABLE
  control_meet(0, control_block(10, 0, 1, 2), md_stream_reg(10, MD_OFFSET_CTRL),
               control_ctrl_word(0, 0), 0, "disable of stream 10 completing with the first beat");
  control_expect_status(10, 0, 1, MD_STATUS_DISABLED, "disable completing with the first beat");
  control_meet(0, control_block(11, 0, 2, 2), md_stream_reg(11, MD_OFFSET_CTRL),
               control_ctrl_word(0, 0), 1, "disable of stream 11 a cycle after the first beat");
  control_expect_status(11, 0, 2, MD_STATUS_OK, "disable a cycle after the first beat");
  control_send_alone(0, control_block(11, 0, 3, 1));
  control_expect_status(11, 0, 3, MD_STATUS_DISABLED, "block after the late disable");

  // PORT WITH ENABLE
  control_meet(2, control_block(17, 0, 0, 1), md_stream_reg(17, MD_OFFSET_CTRL),
               control_ctrl_word(1, 2), 0, "enable of stream 17 on port 2 with the first beat");
  control_expect_status(17, 0, 0, MD_STATUS_OK, "enable on a new port with the first beat");
  control_meet(2, control_block(18, 0, 0, 1), md_stream_reg(18, MD_OFFSET_CTRL),
               control_ctrl_word(1, 2), 1, "enable of stream 18 on port 2 a cycle late");
  control_expect_status(18, 0, 0, MD_STATUS_DISABLED, "enable on a new port a cycle late");
  control_meet(0, control_block(18, 0, 1, 1), md_stream_reg(18, MD_OFFSET_CTRL),
               control_ctrl_word(1, 2), 0, "stream 18 on its old port");
  control_expect_status(18, 0, 1, MD_STATUS_WRONG_PORT, "block on the old port after a port change");

  // COMMIT WITH THE FIRST BEAT OF A FRAME
  md_stream_setup(12, 1, a);
  control_send_alone(1, control_block(12, 0, 0, 2));
  md_write_shadow(12, b);
  control_meet(1, control_block(12, 1, 0, 3), md_stream_reg(12, MD_OFFSET_CTRL),
               control_ctrl_word(1, 1, 1), 0, "commit of stream 12 with the first beat of frame 1");
  control_send_alone(1, control_block(12, 1, 1, 2));
  control_expect_factor(12, 0, 0, a, b, "stream 12 before its commit");
  control_expect_factor(12, 1, 0, b, a, "commit completing with the first beat of a frame");
  control_expect_factor(12, 1, 1, b, a, "stream 12 after its commit");
  control_expect_ctrl(12, 1'b1, 1, 1'b0, "commit applied by the meeting block");
  control_expect_active(12, b, "commit applied by the meeting block");

  // COMMIT A CYCLE LATE
  md_stream_setup(13, 1, a);
  control_send_alone(1, control_block(13, 0, 0, 2));
  md_write_shadow(13, b);
  control_meet(1, control_block(13, 1, 0, 3), md_stream_reg(13, MD_OFFSET_CTRL),
               control_ctrl_word(1, 1, 1), 1, "commit of stream 13 a cycle after the first beat of frame 1");
  control_expect_ctrl(13, 1'b1, 1, 1'b1, "commit a cycle late stays pending");
  control_expect_active(13, a, "commit a cycle late stays pending");
  control_send_alone(1, control_block(13, 1, 1, 2));
  control_send_alone(1, control_block(13, 2, 0, 2));
  control_expect_factor(13, 1, 0, a, b, "commit a cycle after the first beat of a frame");
  control_expect_factor(13, 1, 1, a, b, "rest of the frame after a late commit");
  control_expect_factor(13, 2, 0, b, a, "next frame after a late commit");
  control_expect_ctrl(13, 1'b1, 1, 1'b0, "late commit applied by the next frame");
  control_expect_active(13, b, "late commit applied by the next frame");

  // COMMIT IN THE CYCLE A BLOCK APPLIES AN EARLIER ONE
  md_stream_setup(14, 2, a);
  control_send_alone(2, control_block(14, 0, 0, 2));
  md_write_shadow(14, b);
  md_stream_ctrl(14, 1'b1, 2, 1'b1);
  control_meet(2, control_block(14, 1, 0, 2), md_stream_reg(14, MD_OFFSET_CTRL),
               control_ctrl_word(1, 2, 1), 1, "second commit of stream 14 as frame 1 applies the first");
  control_expect_ctrl(14, 1'b1, 2, 1'b1, "second commit stays pending");
  control_expect_active(14, b, "first commit applied");
  md_write_shadow(14, c);
  control_send_alone(2, control_block(14, 1, 1, 2));
  control_send_alone(2, control_block(14, 2, 0, 2));
  control_expect_factor(14, 1, 0, b, a, "block applying the first commit");
  control_expect_factor(14, 1, 1, b, c, "rest of the frame with the second commit pending");
  control_expect_factor(14, 2, 0, c, b, "second commit applied by the next frame");
  control_expect_ctrl(14, 1'b1, 2, 1'b0, "second commit applied");
  control_expect_active(14, c, "second commit applied");

  // SHADOW WRITE IN THE CYCLE AFTER THE COPY
  // The blocks checked against the changed word are of level 0 or 1.
  changed = b;
  changed.lambda[0] = 3001;
  changed.lambda[1] = 2003;
  md_stream_setup(15, 2, a);
  control_send_alone(2, control_block(15, 0, 0, 2));
  md_write_shadow(15, b);
  md_stream_ctrl(15, 1'b1, 2, 1'b1);
  control_meet(2, control_block(15, 1, 0, 2), md_stream_reg(15, MD_OFFSET_LAMBDA01),
               control_cfg_word(changed, 0), 1, "shadow write of stream 15 a cycle after its copy");
  control_expect_active(15, b, "shadow write a cycle after the copy");
  control_expect_read(md_stream_reg(15, MD_OFFSET_LAMBDA01), control_cfg_word(changed, 0),
                      "shadow written a cycle after the copy");
  control_expect_ctrl(15, 1'b1, 2, 1'b0, "shadow write a cycle after the copy");
  control_send_alone(2, control_block(15, 2, 3, 2));
  control_expect_factor(15, 1, 0, b, changed, "copy without the shadow write of the next cycle");
  control_expect_factor(15, 2, 3, b, changed, "next frame with no commit pending");

  // SHADOW WRITE IN THE CYCLE OF THE COPY
  md_stream_setup(16, 3, a);
  control_send_alone(3, control_block(16, 0, 0, 2));
  md_write_shadow(16, b);
  md_stream_ctrl(16, 1'b1, 3, 1'b1);
  control_meet(3, control_block(16, 1, 3, 2), md_stream_reg(16, MD_OFFSET_LAMBDA01),
               control_cfg_word(changed, 0), 0, "shadow write of stream 16 in the cycle of its copy");
  control_expect_active(16, changed, "shadow write in the cycle of the copy");
  control_expect_factor(16, 1, 3, changed, b, "copy with the shadow write of its cycle");

  // DISABLE IN THE CYCLE AFTER A BLOCK APPLIES THE COMMIT
  md_stream_setup(19, 3, a);
  control_send_alone(3, control_block(19, 0, 0, 2));
  md_write_shadow(19, b);
  md_stream_ctrl(19, 1'b1, 3, 1'b1);
  control_meet(3, control_block(19, 1, 0, 2), md_stream_reg(19, MD_OFFSET_CTRL),
               control_ctrl_word(0, 3), 1, "disable of stream 19 a cycle after frame 1 applies its commit");
  control_expect_factor(19, 1, 0, b, a, "block applying the commit before a disable");
  control_expect_ctrl(19, 1'b0, 3, 1'b0, "disable after the block's commit");
  control_expect_active(19, b, "disable after the block's commit");

  // DISABLE WITH THE FIRST BEAT, COMMIT PENDING
  md_stream_setup(21, 3, a);
  control_send_alone(3, control_block(21, 0, 0, 2));
  md_write_shadow(21, b);
  md_stream_ctrl(21, 1'b1, 3, 1'b1);
  control_meet(3, control_block(21, 1, 0, 2), md_stream_reg(21, MD_OFFSET_CTRL),
               control_ctrl_word(0, 3), 0, "disable of stream 21 with the first beat of frame 1");
  control_expect_status(21, 1, 0, MD_STATUS_DISABLED, "disable with the first beat");
  control_expect_ctrl(21, 1'b0, 3, 1'b0, "disable with a commit pending");
  control_expect_active(21, b, "disable with a commit pending applies it");
endtask


// COMMITS AT FRAME BOUNDARIES
typedef struct {
  int id;
  int stream;
  int word;  // ACTIVE word, or -1 for STREAM_CTRL
  longint planned;  // first access cycle asked for a read at a frame boundary, else -1
  longint boundary;  // first beat of the frame that the read is placed against
} control_read_t;

function automatic void control_post_read(ref control_read_t reads[$], input int stream,
                                          input int word, input longint access_at,
                                          input longint boundary = -1);
  control_read_t r;
  r.stream = stream;
  r.word = word;
  r.planned = boundary >= 0 ? access_at : -1;
  r.boundary = boundary;
  r.id = md_apb_post(1'b0, md_stream_reg(stream, word < 0 ? MD_OFFSET_CTRL : MD_OFFSET_ACTIVE + 4 * word),
                     0, 'hF, access_at);
  reads.push_back(r);
endfunction

task automatic control_test_commit_frames();
  int streams[8] = '{4, 12, 1, 9, 2, 10, 3, 11};  // port s % 4, two a port
  md_cfg_t old_cfg[64];
  md_cfg_t new_cfg[64];
  int commit_frame[64];
  int commit_id[64];
  longint commit_done[64];
  control_read_t reads[$];
  md_apb_t result;
  md_dec_t d;
  md_dec_t first_of_frame;
  md_dec_t last_of_frame;
  md_dec_t applying;
  md_block_t b;
  longint start;
  longint applied;
  int expected;
  int s;

  md_record(1'b1);
  md_table_load(1, 0, control_rate_set(1));
  md_table_load(1, 1, control_rate_set(2));
  foreach (streams[i]) begin
    s = streams[i];
    old_cfg[s] = control_cfg(s, 0);
    new_cfg[s] = control_cfg(s + 20, s % 2);
    commit_frame[s] = (s % 4) < 2 ? 1 : 2;
    md_stream_setup(s, s % 4, old_cfg[s]);
  end

  // TRAFFIC
  // Slot n of port p starts at start + 50 n + 12 p, and frame f of a port holds slots 8 f to
  // 8 f + 7, block k of its stream j in slot 8 f + 2 k + j.
  start = md_cycle() + 50;
  for (int f = 0; f < 4; f++) begin
    for (int k = 0; k < 4; k++) begin
      for (int j = 0; j < 2; j++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          s = streams[2 * p + j];
          b = control_block(s, f, k, 1 + (k + j + f) % 3);
          b.at_cycle = start + 50 * (8 * f + 2 * k + j) + 12 * p;
          md_send(p, b);
        end
      end
    end
  end

  // COMMITS AND READS
  // Accesses go out in the order posted, so they are posted in time order. Commits complete in
  // the middle of frame 1 (ports 0 and 1) or frame 2 (ports 2 and 3), and the reads at the
  // boundary fall one and two cycles after the first beat of the next frame.
  for (int group = 0; group < 2; group++) begin
    longint frame_start;
    frame_start = start + 400 * (group + 1);
    for (int i = 4 * group; i < 4 * group + 4; i++) begin
      s = streams[i];
      commit_id[s] = control_post_commit(s, s % 4, new_cfg[s], i == 4 * group ? frame_start + 110 : -1);
    end
    for (int i = 4 * group; i < 4 * group + 4; i++) begin
      control_post_read(reads, streams[i], 0, i == 4 * group ? frame_start + 250 : -1);
      control_post_read(reads, streams[i], -1, -1);
    end
    for (int j = 0; j < 2; j++) begin
      for (int p = 2 * group; p < 2 * group + 2; p++) begin
        longint boundary;
        s = streams[2 * p + j];
        boundary = frame_start + 400 + 50 * j + 12 * p;
        control_post_read(reads, s, j == 0 ? 0 : -1, boundary + 1 + p % 2, boundary);
      end
    end
    for (int i = 4 * group; i < 4 * group + 4; i++) begin
      for (int word = -1; word < 5; word++) begin
        control_post_read(reads, streams[i], word,
                          i == 4 * group && word == -1 ? frame_start + 480 : -1);
      end
    end
  end
  md_wait_idle();

  // COMMIT PLACEMENT
  foreach (streams[i]) begin
    s = streams[i];
    md_apb_wait(commit_id[s], result);
    commit_done[s] = result.done_cycle;
    if (!control_decision(s, commit_frame[s], 0, "commit placement", first_of_frame)) continue;
    if (!control_decision(s, commit_frame[s], 3, "commit placement", last_of_frame)) continue;
    if (!control_decision(s, commit_frame[s] + 1, 0, "commit placement", applying)) continue;
    control_check(result.done_cycle > first_of_frame.first_cycle &&
                  result.done_cycle < last_of_frame.first_cycle,
                  $sformatf("commit of stream %0d completed @%0d, outside frame %0d (@%0d to @%0d)",
                            s, result.done_cycle, commit_frame[s], first_of_frame.first_cycle,
                            last_of_frame.first_cycle));
  end

  // CONFIGURATION OF EVERY BLOCK
  foreach (streams[i]) begin
    s = streams[i];
    for (int f = 0; f < 4; f++) begin
      for (int k = 0; k < 4; k++) begin
        if (f > commit_frame[s])
          control_expect_factor(s, f, k, new_cfg[s], old_cfg[s], "block after the commit's frame boundary");
        else
          control_expect_factor(s, f, k, old_cfg[s], new_cfg[s], "block before the commit's frame boundary");
      end
    end
  end

  // READS AGAINST THE BOUNDARY
  // The block that applies the commit completes it at the end of the cycle after its first beat,
  // and a read returns the state at the start of its first access cycle.
  foreach (reads[i]) begin
    s = reads[i].stream;
    md_apb_wait(reads[i].id, result);
    if (!control_decision(s, commit_frame[s] + 1, 0, "read placement", applying)) continue;
    applied = applying.first_cycle + 2;
    if (reads[i].planned >= 0) begin
      control_expect_meeting($sformatf("first block of frame %0d of stream %0d", commit_frame[s] + 1,
                                       s), applying.first_cycle, reads[i].boundary);
      control_expect_meeting($sformatf("read of stream %0d, %0d cycles after that block", s,
                                       reads[i].planned - reads[i].boundary),
                             result.first_cycle, reads[i].planned);
    end
    if (reads[i].word < 0) begin
      expected = control_ctrl_word(1, s % 4,
                                   result.first_cycle > commit_done[s] && result.first_cycle < applied);
    end else begin
      expected = control_cfg_word(result.first_cycle < applied ? old_cfg[s] : new_cfg[s],
                                  reads[i].word);
    end
    control_check(result.rdata == expected,
                  $sformatf("read of stream %0d %s @%0d: 0x%08h, expected 0x%08h (commit @%0d, applied @%0d)",
                            s, reads[i].word < 0 ? "STREAM_CTRL" : $sformatf("ACTIVE word %0d", reads[i].word),
                            result.first_cycle, result.rdata, expected, commit_done[s], applied));
  end

  control_test_stray_commit();
endtask

// A wrong-port block and bad headers of stream 5 with a new frame index, while its commit is
// pending, leave the commit pending and the frame whole. A FORMAT block with a good header
// applies it and sets the frame index.
task automatic control_test_stray_commit();
  md_cfg_t a;
  md_cfg_t b;
  md_cfg_t c;
  md_block_t blk;
  md_apb_t ignored;

  a = control_cfg(5, 0);
  b = control_cfg(25, 1);
  c = control_cfg(27, 0);
  md_stream_setup(5, 0, a);
  control_send_alone(0, control_block(5, 10, 0, 2));
  control_send_alone(0, control_block(5, 10, 1, 3));
  md_apb_wait(control_post_commit(5, 0, b), ignored);
  control_expect_ctrl(5, 1'b1, 0, 1'b1, "commit of stream 5 pending");

  control_send_alone(2, control_block(5, 0, 50, 2));
  blk = control_block(5, 11, 51, 1);
  blk.qp = 60;
  control_send_alone(0, blk);
  blk = control_block(5, 11, 52, 1);
  blk.count = 0;
  md_last_at(blk, 11);
  control_send_alone(0, blk);
  blk = control_block(5, 12, 53, 1);
  blk.level = 6;
  control_send_alone(0, blk);
  blk = control_block(5, 0, 54, 1);
  blk.qp = 60;
  control_send_alone(3, blk);
  control_expect_status(5, 0, 50, MD_STATUS_WRONG_PORT, "stray block of stream 5 on port 2");
  control_expect_status(5, 11, 51, MD_STATUS_BAD_QP, "stream 5 block with QP 60");
  control_expect_status(5, 11, 52, MD_STATUS_BAD_COUNT, "stream 5 block with count 0");
  control_expect_status(5, 12, 53, MD_STATUS_BAD_LEVEL, "stream 5 block with level 6");
  control_expect_status(5, 0, 54, MD_STATUS_WRONG_PORT, "stray block of stream 5 on port 3");
  control_expect_ctrl(5, 1'b1, 0, 1'b1, "commit still pending after stray and bad blocks");
  control_expect_active(5, a, "commit still pending after stray and bad blocks");

  control_send_alone(0, control_block(5, 10, 2, 2));
  control_expect_factor(5, 10, 0, a, b, "stream 5 before its commit");
  control_expect_factor(5, 10, 1, a, b, "stream 5 before its commit");
  control_expect_factor(5, 10, 2, a, b, "frame 10 of stream 5 after stray and bad blocks");
  control_expect_ctrl(5, 1'b1, 0, 1'b1, "commit still pending within frame 10");

  blk = control_block(5, 11, 0, 2);
  md_last_at(blk, 15);
  control_send_alone(0, blk);
  control_expect_status(5, 11, 0, MD_STATUS_FORMAT, "malformed block of frame 11 with a good header");
  control_expect_ctrl(5, 1'b1, 0, 1'b0, "commit applied by a FORMAT block");
  control_expect_active(5, b, "commit applied by a FORMAT block");

  md_apb_wait(control_post_commit(5, 0, c), ignored);
  control_send_alone(0, control_block(5, 11, 1, 2));
  control_expect_factor(5, 11, 1, b, c, "frame 11 continued after its FORMAT block");
  control_expect_ctrl(5, 1'b1, 0, 1'b1, "second commit pending within frame 11");
  control_send_alone(0, control_block(5, 12, 0, 2));
  control_expect_factor(5, 12, 0, c, b, "frame 12 applies the second commit");
  control_expect_active(5, c, "second commit applied");
endtask


// BANK DRAIN
// Stream 3 alone moves between the banks by commit, and the old bank's table is written, or
// BANK_STATUS read, in an access placed d cycles after the cycle c + 16, c being the closing
// beat of the old frame's last block. That block has eight candidates, and the first block of
// the new frame follows it at once, so its last candidate is still in the lanes when the commit
// applies.
task automatic control_test_bank_drain();
  int offsets[10] = '{-3, -2, -1, 0, 1, 2, 0, 1, 0, 1};
  bit status_read[10] = '{0, 0, 0, 0, 0, 0, 1, 1, 0, 0};
  bit closed_early[10] = '{0, 0, 0, 0, 0, 0, 0, 0, 1, 1};
  md_cfg_t old_cfg;
  md_cfg_t new_cfg;
  md_block_t previous;
  md_block_t next;
  md_apb_t result;
  md_dec_t closing;
  md_dec_t opening;
  longint t0;
  longint closing_cycle;
  longint access;
  int bank;
  int addr;
  int word_before;
  int value;
  int expected;

  md_record(1'b1);
  bank = 0;
  old_cfg = control_cfg(30, bank);
  md_stream_setup(3, 1, old_cfg);
  control_send_alone(1, control_block(3, 0, 0, 2));

  foreach (offsets[i]) begin
    string what;
    what = $sformatf("%s at c + 16 %s %0d, bank %0d, %s",
                     status_read[i] ? "BANK_STATUS read" : "table write", offsets[i] < 0 ? "-" : "+",
                     offsets[i] < 0 ? -offsets[i] : offsets[i], bank,
                     closed_early[i] ? "closed by an early first beat" : "closed by last");
    new_cfg = control_cfg(31 + i, 1 - bank);
    addr = md_table_reg(bank, i % 2, i % 2 ? MD_OFFSET_SIG : MD_OFFSET_MAG);
    md_apb_read(addr, word_before);
    value = {8'(250 - i), 8'(201 + 3 * i), 8'(177), 8'(239 - 2 * i)};
    control_expect_read(MD_REG_BANK_STATUS, 1 << bank, {what, ": stream 3 alone on its bank"});
    control_expect_write(md_table_reg(1 - bank, 0, MD_OFFSET_ZERO + 4 * (i % 4)), value ^ 'h3C3C_3C3C,
                         1'b0, {what, ": new bank before the commit"});
    md_apb_wait(control_post_commit(3, 1, new_cfg), result);
    control_expect_ctrl(3, 1'b1, 1, 1'b1, {what, ": commit pending"});
    control_expect_read(MD_REG_BANK_STATUS, 'h3, {what, ": new bank held by the pending commit"});
    control_expect_write(md_table_reg(1 - bank, 1, MD_OFFSET_ZERO), value, 1'b1,
                         {what, ": new bank with the commit pending"});

    t0 = md_cycle() + 20;
    previous = control_block(3, i, 1, 8);
    previous.at_cycle = t0;
    if (closed_early[i]) md_cut_block(previous, 90);
    closing_cycle = t0 + (closed_early[i] ? 90 : 95);
    next = control_block(3, i + 1, 0, 2);
    md_send(1, previous);
    md_send(1, next);
    access = closing_cycle + 16 + offsets[i];
    md_apb_wait(md_apb_post(~status_read[i], status_read[i] ? MD_REG_BANK_STATUS : addr, value, 'hF,
                            access), result);
    md_wait_idle();

    if (control_decision(3, i, 1, what, closing) && control_decision(3, i + 1, 0, what, opening)) begin
      control_expect_meeting({what, ": closing beat"}, closing.close_cycle, closing_cycle);
      control_expect_meeting({what, ": first beat of the next frame"}, opening.first_cycle,
                             closing_cycle + (closed_early[i] ? 0 : 1));
      control_expect_meeting({what, ": access"}, result.first_cycle, access);
    end
    if (status_read[i]) begin
      expected = (offsets[i] <= 0 ? 1 << bank : 0) | (1 << (1 - bank));
      control_check(result.rdata == expected, $sformatf("%s: BANK_STATUS 0x%0h, expected 0x%0h",
                                                        what, result.rdata, expected));
    end else begin
      control_check(result.slverr == (offsets[i] <= 0),
                    $sformatf("%s: %s", what, result.slverr ? "refused" : "accepted"));
      control_expect_read(addr, offsets[i] <= 0 ? word_before : value, what);
    end
    if (closed_early[i]) control_expect_status(3, i, 1, MD_STATUS_FORMAT, what);
    else control_expect_factor(3, i, 1, old_cfg, new_cfg, {what, ": last block of the old frame"});
    control_expect_factor(3, i + 1, 0, new_cfg, old_cfg, {what, ": first block of the new frame"});
    control_expect_active(3, new_cfg, what);
    old_cfg = new_cfg;
    bank = 1 - bank;
  end
endtask


// STUCK BANK
task automatic control_expect_both_refused(input string what);
  md_rate_set_t reset_set;
  reset_set = md_default_rate_set();
  control_expect_read(MD_REG_BANK_STATUS, 'h3, {what, ": BANK_STATUS"});
  control_expect_write(md_table_reg(0, 0, MD_OFFSET_CBF), 'h0000_3F01, 1'b1, {what, ": bank 0 luma"});
  control_expect_write(md_table_reg(0, 1, MD_OFFSET_MAG + 8), 'h0102_0304, 1'b1, {what, ": bank 0 chroma"});
  control_expect_write(md_table_reg(1, 0, MD_OFFSET_LAST), 'h0506_0708, 1'b1, {what, ": bank 1 luma"});
  control_expect_write(md_table_reg(1, 1, MD_OFFSET_ZERO + 4), 'h090A_0B0C, 1'b1, {what, ": bank 1 chroma"});
  control_expect_read(md_table_reg(0, 0, MD_OFFSET_CBF), control_set_word(reset_set, 0), what);
  control_expect_read(md_table_reg(0, 1, MD_OFFSET_MAG + 8), control_set_word(reset_set, 15), what);
  control_expect_read(md_table_reg(1, 0, MD_OFFSET_LAST), control_set_word(reset_set, 1), what);
  control_expect_read(md_table_reg(1, 1, MD_OFFSET_ZERO + 4), control_set_word(reset_set, 10), what);
endtask

task automatic control_test_stuck_bank();
  int by_port[4][$];
  md_cfg_t stuck_old;
  md_cfg_t stuck_new;
  md_rate_set_t fresh[2];
  md_block_t b;
  longint start;
  md_apb_t ignored;
  int s;
  int n;

  md_record(1'b1);
  stuck_old = control_cfg(40, 0);
  stuck_new = control_cfg(41, 1);
  fresh[0] = control_rate_set(5);
  fresh[1] = control_rate_set(6);
  for (s = 0; s < 14; s++) begin
    if (s == 7) continue;
    md_stream_setup(s, s % 4, control_cfg(50 + s, 1));
    by_port[s % 4].push_back(s);
  end
  md_stream_setup(7, 3, stuck_old);
  for (int k = 0; k < 3; k++) md_send(3, control_block(7, 0, k, 1 + k));
  md_wait_idle();

  // STREAM 7 STOPS WITH ITS COMMIT PENDING
  md_apb_wait(control_post_commit(7, 3, stuck_new), ignored);
  control_expect_ctrl(7, 1'b1, 3, 1'b1, "commit of stream 7 pending");
  start = md_cycle() + 20;
  for (n = 0; n < 50; n++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      s = by_port[p][n % by_port[p].size()];
      b = control_block(s, n / 8, n, 1 + n % 3);
      b.at_cycle = start + 40 * n + 10 * p;
      md_send(p, b);
    end
  end
  md_wait_cycles(100);
  control_expect_both_refused("both banks held by stream 7");
  md_wait_cycles(800);
  control_expect_both_refused("both banks still held 800 cycles later");
  control_expect_ctrl(7, 1'b1, 3, 1'b1, "commit of stream 7 still pending");
  control_expect_active(7, stuck_old, "stream 7 still on bank 0");

  // DISABLE FREES BANK 0
  control_expect_write(md_stream_reg(7, MD_OFFSET_CTRL), control_ctrl_word(0, 3), 1'b0,
                       "disable of stream 7");
  control_expect_ctrl(7, 1'b0, 3, 1'b0, "disable of stream 7 applies its commit");
  control_expect_active(7, stuck_new, "disable of stream 7 applies its commit");
  control_expect_read(MD_REG_BANK_STATUS, 'h2, "BANK_STATUS after the disable");
  for (int set = 0; set < 2; set++) begin
    for (int word = 0; word < 17; word++) begin
      control_expect_write(md_table_reg(0, set, control_set_offset(word)),
                           control_set_word(fresh[set], word), 1'b0,
                           $sformatf("bank 0 set %0d after the disable", set));
    end
  end
  for (int set = 0; set < 2; set++) begin
    for (int word = 0; word < 17; word++) begin
      control_expect_read(md_table_reg(0, set, control_set_offset(word)),
                          control_set_word(fresh[set], word),
                          $sformatf("bank 0 set %0d after the disable", set));
    end
  end
  control_expect_write(md_table_reg(1, 0, MD_OFFSET_LAST), 'h0506_0708, 1'b1,
                       "bank 1 still in use after the disable");
  control_check(md_cycle() < start + 40 * 49, "the checks outlasted the traffic of the other streams");
  md_wait_idle();

  // STREAM 7 BACK ON THE REWRITTEN BANK
  md_stream_setup(7, 3, stuck_old);
  for (int k = 0; k < 3; k++) md_send(3, control_block(7, 1, k, 2 + k));
  md_wait_idle();
  for (int k = 0; k < 3; k++) begin
    control_expect_factor(7, 0, k, stuck_old, stuck_new, "stream 7 before it stopped");
    control_expect_factor(7, 1, k, stuck_old, stuck_new, "stream 7 on the rewritten bank 0");
  end
  foreach (records[i]) begin
    control_check(records[i].status == MD_STATUS_OK,
                  $sformatf("stream %0d frame %0d block %0d: status %0d", records[i].stream,
                            records[i].frame, records[i].block, records[i].status));
  end
  control_check(records.size() == 3 + 4 * 50 + 3, $sformatf("%0d decisions recorded", records.size()));
endtask


// ISOLATION
// Stream 5's events go in the idle part of a slot, so every other stream's beats are offered
// in the same cycles with and without them.
typedef struct {
  int slot;
  int port;
  md_block_t b;
  int stray;  // beats without first instead of b, the last of them with last when odd
} control_event_t;

function automatic void control_add_event(ref control_event_t events[$], input int slot,
                                          input int port, input md_block_t b, input int stray = 0);
  control_event_t e;
  e.slot = slot;
  e.port = port;
  e.b = b;
  e.stray = stray;
  events.push_back(e);
endfunction

function automatic longint control_slot_cycle(longint start, int slot, int port);
  return start + 64 * slot + 5 * port;
endfunction

function automatic md_block_t control_header(int stream, int frame, int block, int qp, int level,
                                            int count, int beats);
  md_block_t b;
  b = control_block(stream, frame, block, 1);
  b.qp = qp;
  b.level = level;
  b.count = count;
  md_last_at(b, beats - 1);
  return b;
endfunction

task automatic control_isolation_run(input bit with_events, output md_dec_t kept[$],
                                     output int error_lo, output int error_hi, output int drops[4],
                                     output longint start);
  int by_port[4][$];
  control_event_t events[$];
  md_block_t b;
  md_block_t cut;
  int s;

  md_reset();
  md_clear_records();
  md_record(1'b1);
  md_table_load(1, 0, control_rate_set(7));
  md_table_load(1, 1, control_rate_set(8));
  for (s = 0; s < 16; s++) begin
    md_stream_setup(s, s % 4, control_cfg(s == 5 ? 65 : 60 + s, s == 5 ? 0 : s % 2));
    if (s != 5) by_port[s % 4].push_back(s);
  end
  start = md_cycle() + 40;

  // STREAM 5
  if (with_events) begin
    control_add_event(events, 2, 1, control_block(5, 0, 1000, 1));
    control_add_event(events, 4, 1, control_block(5, 1, 1001, 1));
    control_add_event(events, 5, 0, control_block(5, 7, 1020, 1));
    control_add_event(events, 6, 2, control_header(5, 8, 1021, 60, 0, 1, 12));
    control_add_event(events, 7, 1, control_header(5, 4, 1030, 58, 0, 1, 12));
    control_add_event(events, 8, 1, control_header(5, 4, 1031, 30, 0, 0, 1));
    control_add_event(events, 9, 1, control_header(5, 4, 1032, 30, 7, 1, 12));
    cut = control_block(5, 1, 1002, 2);
    md_cut_block(cut, 6);
    control_add_event(events, 10, 1, cut);
    control_add_event(events, 10, 1, control_block(5, 1, 1003, 1));
    b = control_block(5, 1, 1004, 1);
    md_last_at(b, 5);
    control_add_event(events, 11, 1, b);
    b = control_block(5, 1, 1005, 1);
    b.kind[0] = MD_KIND_UNUSED;
    control_add_event(events, 12, 1, b);
    control_add_event(events, 13, 1, b, 3);
    control_add_event(events, 14, 1, b, 2);
    control_add_event(events, 16, 1, control_block(5, 2, 1006, 1));
    cut = control_block(5, 9, 1022, 2);
    md_cut_block(cut, 5);
    control_add_event(events, 17, 0, cut);
    control_add_event(events, 17, 0, control_block(5, 9, 1023, 1));
    control_add_event(events, 19, 1, control_block(5, 2, 1007, 1));
    control_add_event(events, 21, 1, control_block(5, 3, 1008, 1));
    void'(control_post_commit(5, 1, control_cfg(66, 1), control_slot_cycle(start, 3, 0)));
    void'(control_post_commit(5, 1, control_cfg(67, 0), control_slot_cycle(start, 15, 0)));
    void'(md_apb_post(1'b1, md_stream_reg(5, MD_OFFSET_CTRL), control_ctrl_word(0, 1), 'hF,
                      control_slot_cycle(start, 18, 0)));
    void'(md_apb_post(1'b1, md_stream_reg(5, MD_OFFSET_CTRL), control_ctrl_word(1, 1), 'hF,
                      control_slot_cycle(start, 20, 0)));
  end

  // TRAFFIC
  // A slot is 64 cycles. The other streams' blocks of at most 36 beats open it, and stream 5's
  // events start 41 cycles in and end before the next slot.
  for (int n = 0; n < 36; n++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      s = by_port[p][n % by_port[p].size()];
      b = control_block(s, n / 12, n, 1 + (n + p) % 3);
      b.at_cycle = control_slot_cycle(start, n, p);
      md_send(p, b);
      foreach (events[k]) begin
        if (events[k].slot != n || events[k].port != p) continue;
        if (events[k].stray > 0) begin
          md_send_stray(p, events[k].stray, events[k].stray % 2, control_slot_cycle(start, n, p) + 41);
        end else begin
          b = events[k].b;
          b.at_cycle = control_slot_cycle(start, n, p) + 41;
          md_send(p, b);
        end
      end
    end
  end
  md_wait_idle();

  kept = records;
  md_apb_read(MD_REG_ERR_STATUS_LO, error_lo);
  md_apb_read(MD_REG_ERR_STATUS_HI, error_hi);
  for (int p = 0; p < NUM_PORTS; p++) md_apb_read(md_drop_reg(p), drops[p]);
endtask

task automatic control_test_isolation();
  md_dec_t clean[$];
  md_dec_t busy[$];
  md_dec_t clean_others[$];
  md_dec_t busy_others[$];
  int error_lo[2];
  int error_hi[2];
  int drops[2][4];
  longint start[2];
  int expected_status[int];
  md_dec_t d;

  control_isolation_run(1'b0, clean, error_lo[0], error_hi[0], drops[0], start[0]);
  control_isolation_run(1'b1, busy, error_lo[1], error_hi[1], drops[1], start[1]);

  // OTHER STREAMS
  foreach (clean[i]) if (clean[i].stream != 5) clean_others.push_back(clean[i]);
  foreach (busy[i]) if (busy[i].stream != 5) busy_others.push_back(busy[i]);
  control_check(clean_others.size() == 4 * 36 && clean.size() == 4 * 36,
                $sformatf("clean run: %0d decisions, %0d of other streams", clean.size(),
                          clean_others.size()));
  void'(md_compare_records(clean_others, busy_others, "other streams with and without stream 5's events"));
  for (int i = 0; i < clean_others.size() && i < busy_others.size(); i++) begin
    if (clean_others[i].port != busy_others[i].port) continue;
    control_check(clean_others[i].first_cycle - start[0] == busy_others[i].first_cycle - start[1] &&
                  clean_others[i].close_cycle - start[0] == busy_others[i].close_cycle - start[1],
                  $sformatf("stream %0d block %0d accepted @%0d to @%0d of the clean run's slot, @%0d to @%0d with events",
                            clean_others[i].stream, clean_others[i].block,
                            clean_others[i].first_cycle - start[0], clean_others[i].close_cycle - start[0],
                            busy_others[i].first_cycle - start[1], busy_others[i].close_cycle - start[1]));
  end
  control_check(error_lo[0] == 0 && error_hi[0] == 0,
                $sformatf("clean run: ERR_STATUS 0x%08h_%08h", error_hi[0], error_lo[0]));
  control_check(error_lo[1] == (1 << 5) && error_hi[1] == 0,
                $sformatf("run with events: ERR_STATUS 0x%08h_%08h, only stream 5 expected",
                          error_hi[1], error_lo[1]));
  for (int p = 0; p < NUM_PORTS; p++) begin
    control_check(drops[0][p] == 0 && drops[1][p] == (p == 1 ? 5 : 0),
                  $sformatf("DROP_COUNT of port %0d: %0d clean, %0d with events", p, drops[0][p],
                            drops[1][p]));
  end

  // STREAM 5
  expected_status[1000] = MD_STATUS_OK;
  expected_status[1001] = MD_STATUS_OK;
  expected_status[1002] = MD_STATUS_FORMAT;
  expected_status[1003] = MD_STATUS_OK;
  expected_status[1004] = MD_STATUS_FORMAT;
  expected_status[1005] = MD_STATUS_FORMAT;
  expected_status[1006] = MD_STATUS_OK;
  expected_status[1007] = MD_STATUS_DISABLED;
  expected_status[1008] = MD_STATUS_OK;
  expected_status[1020] = MD_STATUS_WRONG_PORT;
  expected_status[1021] = MD_STATUS_WRONG_PORT;
  expected_status[1022] = MD_STATUS_WRONG_PORT;
  expected_status[1023] = MD_STATUS_WRONG_PORT;
  expected_status[1030] = MD_STATUS_BAD_QP;
  expected_status[1031] = MD_STATUS_BAD_COUNT;
  expected_status[1032] = MD_STATUS_BAD_LEVEL;
  foreach (busy[i]) begin
    if (busy[i].stream != 5) continue;
    if (!expected_status.exists(busy[i].block)) begin
      md_fail($sformatf("stream 5 block %0d not sent", busy[i].block));
      continue;
    end
    control_check(busy[i].status == expected_status[busy[i].block],
                  $sformatf("stream 5 block %0d: status %0d, expected %0d", busy[i].block,
                            busy[i].status, expected_status[busy[i].block]));
    expected_status.delete(busy[i].block);
  end
  foreach (expected_status[block]) md_fail($sformatf("stream 5 block %0d has no decision", block));
  records = busy;
  control_expect_factor(5, 0, 1000, control_cfg(65, 0), control_cfg(66, 1), "stream 5 before its commit");
  control_expect_factor(5, 1, 1001, control_cfg(66, 1), control_cfg(65, 0), "stream 5 moved to bank 1");
  control_expect_factor(5, 1, 1003, control_cfg(66, 1), control_cfg(65, 0), "stream 5 on bank 1");
  control_expect_factor(5, 2, 1006, control_cfg(67, 0), control_cfg(66, 1), "stream 5 back on bank 0");
  control_expect_factor(5, 3, 1008, control_cfg(67, 0), control_cfg(66, 1), "stream 5 enabled again");
endtask


// TEST SELECTION
task automatic md_control_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "md_apb_rules": fork control_test_apb_rules(); join
    "md_errors": fork control_test_errors(); join
    "md_early_last": fork control_test_early_last(); join
    "md_meetings": fork control_test_meetings(); join
    "md_commit_frames": fork control_test_commit_frames(); join
    "md_bank_drain": fork control_test_bank_drain(); join
    "md_stuck_bank": fork control_test_stuck_bank(); join
    "md_isolation": fork control_test_isolation(); join
    default: found = 1'b0;
  endcase
endtask
