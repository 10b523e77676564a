// Self-checking testbench of the mode-decision lane against the reference model.
`timescale 1ns / 1ps
module mrc_md_lane_tb;

  import mrc_md_pkg::*;

  localparam time CLOCK_PERIOD = 10ns;
  localparam int LATENCY = MD_LANE_LATENCY;
  localparam int SET_WORDS = 66;  // Tcbf0, Tcbf1, Tlast, Tsig, Tzero, Tmag
  localparam int DETAIL_LIMIT = 6;  // failures printed in full
  localparam longint CYCLE_LIMIT = 400000;
  localparam int ROUNDINGS[4] = '{171, 85, 0, 511};

  typedef int block_t[MD_COEFFS];
  typedef int set_words_t[SET_WORDS];

  typedef enum int {
    TABLE_RANDOM,
    TABLE_ZERO,
    TABLE_FULL,
    TABLE_RESET,
    TABLE_SMALL
  } table_style_e;

  typedef struct {
    longint cycle;
    string source;
    block_t residual;
    int qp;
    int rounding;
    int skip;
    int chroma;
    int bank;
    set_words_t rate_set;
    longint sse;
    int rate;
    int cbf;
    int zeros;
  } vector_t;

  // REFERENCE MODEL
  import "DPI-C" function void mdm_lane(
    input int residual[16],
    input int qp,
    input int rounding,
    input int skip,
    input int rate_set[66],
    output longint sse,
    output int rate,
    output int cbf,
    output int zeros
  );
  import "DPI-C" function void mdm_forward(
    input int residual[16],
    output int coef[16]
  );
  import "DPI-C" function void mdm_quantize(
    input int coef[16],
    input int qp,
    input int rounding,
    input int skip,
    output int level[16]
  );
  import "DPI-C" function void mdm_dequantize(
    input int level[16],
    input int qp,
    output int dequant[16]
  );
  import "DPI-C" function void mdm_inverse(
    input int dequant[16],
    output int recon[16]
  );
  import "DPI-C" function longint mdm_sse(
    input int residual[16],
    input int recon[16]
  );
  import "DPI-C" function int mdm_block_rate(
    input int level[16],
    input int rate_set[66]
  );

  logic clk;
  logic rst_n;
  mrc_md_lane_in_t lane_in;
  mrc_md_tables_t tables;
  mrc_md_lane_out_t lane_out;

  mrc_md_lane u_lane (
      .clk             (clk),
      .rst_n           (rst_n),
      .port_lane_in    (lane_in),
      .regs_lane_tables(tables),
      .lane_cost_out   (lane_out)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // CYCLE COUNT AND WATCHDOG
  // Cycle c is the cycle after the c-th rising edge. An input driven in cycle c is taken at the
  // edge that ends it, and its result is due in cycle c + LATENCY.
  longint cycle = 0;

  always @(posedge clk) begin
    cycle++;
    if (cycle > CYCLE_LIMIT) begin
      $error("watchdog: test still running after %0d cycles", CYCLE_LIMIT);
      $error("TEST FAILED");
      $finish;
    end
  end

  // STATE
  int seed;
  string test;
  vector_t pending[$];
  longint last_use[2] = '{-1000, -1000};
  bit churn_enable = 1'b1;
  bit monitor_on = 1'b0;
  int unsigned inputs_sent;
  int unsigned inputs_flushed;  // in flight at a reset
  int unsigned outputs_checked;
  int unsigned mismatches;
  int unsigned unexpected_valids;
  int unsigned missing_valids;
  int unsigned reset_valids;
  int unsigned bench_faults;
  int unsigned table_writes_in_traffic;
  int unsigned failures_printed;

  // corners of the inputs sent, from the model's own steps
  int unsigned seen_skip;
  int unsigned seen_coded;
  int unsigned seen_uncoded;
  int unsigned seen_all_coded;
  int unsigned seen_last15;
  int unsigned seen_escape;  // inputs with a level of magnitude 16 or more
  int unsigned seen_dequant_clip;  // inputs with a dequantized value clipped
  int unsigned seen_high_rate;  // rate of 8192 or more
  int unsigned seen_zero_sse;
  int unsigned seen_qp[52];
  int unsigned seen_rounding[4];
  int unsigned seen_bank_set[2][2];

  // RATE TABLES
  function automatic int entry(int bank, int set, int index);
    mrc_md_rate_set_t words = tables[bank][set];
    if (index == 0) return int'(words.cbf0);
    if (index == 1) return int'(words.cbf1);
    if (index < 18) return int'(words.last[index-2]);
    if (index < 34) return int'(words.sig[index-18]);
    if (index < 50) return int'(words.zero[index-34]);
    return int'(words.mag[index-50]);
  endfunction

  function automatic void put_entry(int bank, int set, int index, int value);
    logic [MD_TABLE_W-1:0] byte_value = MD_TABLE_W'(value);
    if (index == 0) tables[bank][set].cbf0 = byte_value;
    else if (index == 1) tables[bank][set].cbf1 = byte_value;
    else if (index < 18) tables[bank][set].last[index-2] = byte_value;
    else if (index < 34) tables[bank][set].sig[index-18] = byte_value;
    else if (index < 50) tables[bank][set].zero[index-34] = byte_value;
    else tables[bank][set].mag[index-50] = byte_value;
  endfunction

  function automatic void set_words(int bank, int set, output set_words_t words);
    for (int index = 0; index < SET_WORDS; index++) words[index] = entry(bank, set, index);
  endfunction

  function automatic int reset_entry(int index);
    if (index == 0) return 8;
    if (index == 1) return 24;
    if (index < 18) return 16 + 6 * (index - 2);
    if (index < 34) return 20 + 2 * (index - 18);
    if (index < 50) return 8 + (index - 34);
    return 16 + 14 * (index - 50);
  endfunction

  function automatic bit bank_busy(int bank);
    return cycle - last_use[bank] <= longint'(LATENCY);
  endfunction

  function automatic void fill_set(int bank, int set, table_style_e style);
    if (bank_busy(bank)) begin
      bench_faults++;
      $error("bench: bank %0d filled while inputs that use it are in flight", bank);
    end
    for (int index = 0; index < SET_WORDS; index++) begin
      case (style)
        TABLE_ZERO:  put_entry(bank, set, index, 0);
        TABLE_FULL:  put_entry(bank, set, index, 255);
        TABLE_RESET: put_entry(bank, set, index, reset_entry(index));
        TABLE_SMALL: put_entry(bank, set, index, $urandom_range(15));
        default:     put_entry(bank, set, index, $urandom_range(255));
      endcase
    end
  endfunction

  function automatic void fill_bank(int bank, table_style_e style);
    fill_set(bank, 0, style);
    fill_set(bank, 1, style);
  endfunction

  // Rewrites entries of a bank that no input in flight uses. While traffic runs on one bank
  // this rewrites the other bank nearly every cycle.
  function automatic void churn();
    for (int bank = 0; bank < 2; bank++) begin
      if (!churn_enable || bank_busy(bank)) continue;
      if (pending.size() != 0) table_writes_in_traffic++;
      if ($urandom_range(63) == 0) begin
        fill_set(bank, $urandom_range(1), table_style_e'($urandom_range(4)));
      end else begin
        for (int count = $urandom_range(3, 1); count > 0; count--) begin
          put_entry(bank, $urandom_range(1), $urandom_range(SET_WORDS - 1), $urandom_range(255));
        end
      end
    end
  endfunction

  // RESIDUAL BLOCKS
  function automatic int sample(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic void random_block(output block_t block, input int kind);
    int base = sample(-128, 127);
    int row_step = sample(-40, 40);
    int column_step = sample(-40, 40);
    for (int i = 0; i < MD_COEFFS; i++) begin
      case (kind)
        0: block[i] = sample(-256, 255);
        1: block[i] = sample(-4, 4);
        2: block[i] = sample(-32, 31);
        3: block[i] = ($urandom_range(5) == 0) ? sample(-256, 255) : 0;
        4: begin
          block[i] = base + row_step * (i / 4) + column_step * (i % 4) + sample(-3, 3);
          if (block[i] > 255) block[i] = 255;
          if (block[i] < -256) block[i] = -256;
        end
        default: begin
          case ($urandom_range(2))
            0: block[i] = -256;
            1: block[i] = 255;
            default: block[i] = 0;
          endcase
        end
      endcase
    end
  endfunction

  function automatic void any_block(output block_t block);
    random_block(block, $urandom_range(5));
  endfunction

  // DRIVER
  function automatic string block_text(block_t block);
    string text = "";
    foreach (block[i]) text = {text, $sformatf("%0d%s", block[i], (i == 15) ? "" : " ")};
    return text;
  endfunction

  function automatic void note_corners(vector_t vector);
    block_t coef;
    block_t level;
    int nonzero = 0;
    int last = -1;
    bit escape = 1'b0;
    bit clip = 1'b0;
    mdm_forward(vector.residual, coef);
    mdm_quantize(coef, vector.qp, vector.rounding, vector.skip, level);
    for (int k = 0; k < MD_COEFFS; k++) begin
      automatic longint value = longint'(level[MD_ZIGZAG[k]]);
      automatic longint scaled;
      scaled = (value * 16 * longint'(MD_DEQUANT_SCALE[vector.qp%6]) * (longint'(1) << (vector.qp / 6))
                + 16) >>> 5;
      if (value != 0) begin
        nonzero++;
        last = k;
      end
      if (value >= 16 || value <= -16) escape = 1'b1;
      if (scaled > 32767 || scaled < -32768) clip = 1'b1;
    end
    if (escape) seen_escape++;
    if (clip) seen_dequant_clip++;
    if (vector.skip != 0) seen_skip++;
    else if (nonzero == 0) seen_uncoded++;
    else seen_coded++;
    if (vector.skip == 0 && nonzero == MD_COEFFS) seen_all_coded++;
    if (vector.skip == 0 && last == 15) seen_last15++;
    if (vector.rate >= 8192) seen_high_rate++;
    if (vector.sse == 0) seen_zero_sse++;
    seen_qp[vector.qp]++;
    foreach (ROUNDINGS[i]) if (vector.rounding == ROUNDINGS[i]) seen_rounding[i]++;
    seen_bank_set[vector.bank][vector.chroma]++;
  endfunction

  // Drives one cycle: the vector when valid, otherwise an idle cycle with junk in the payload.
  task automatic step(input bit valid, input vector_t vector);
    @(negedge clk);
    if (valid) begin
      vector.cycle = cycle;
      set_words(vector.bank, vector.chroma, vector.rate_set);
      mdm_lane(vector.residual, vector.qp, vector.rounding, vector.skip, vector.rate_set,
               vector.sse, vector.rate, vector.cbf, vector.zeros);
      lane_in.valid = 1'b1;
      foreach (vector.residual[i]) lane_in.residual[i] = MD_SAMPLE_W'(vector.residual[i]);
      lane_in.qp = MD_QP_W'(vector.qp);
      lane_in.rounding = MD_ROUND_W'(vector.rounding);
      lane_in.skip = vector.skip[0];
      lane_in.chroma = vector.chroma[0];
      lane_in.bank = vector.bank[0];
      pending.push_back(vector);
      last_use[vector.bank] = cycle;
      inputs_sent++;
      note_corners(vector);
    end else begin
      logic [191:0] junk = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
      lane_in = junk[$bits(mrc_md_lane_in_t)-1:0];
      lane_in.valid = 1'b0;
    end
    churn();
  endtask

  task automatic send(input block_t residual, input int qp, input int rounding, input int skip,
                      input int chroma, input int bank, input string source);
    vector_t vector;
    vector.residual = residual;
    vector.qp = qp;
    vector.rounding = rounding;
    vector.skip = skip;
    vector.chroma = chroma;
    vector.bank = bank;
    vector.source = source;
    step(1'b1, vector);
  endtask

  task automatic idle(int cycles);
    vector_t vector;
    repeat (cycles) step(1'b0, vector);
  endtask

  task automatic send_random(input int skip_percent, input int bank, input string source);
    block_t residual;
    any_block(residual);
    send(residual, $urandom_range(MD_QP_MAX),
         ($urandom_range(1) == 0) ? ROUNDINGS[$urandom_range(3)] : $urandom_range(511),
         int'($urandom_range(99) < skip_percent), $urandom_range(1), bank, source);
  endtask

  // MONITOR
  function automatic void report_failure(vector_t vector, string differences);
    block_t coef;
    block_t level;
    block_t dequant;
    block_t recon;
    set_words_t words = vector.rate_set;
    mdm_forward(vector.residual, coef);
    mdm_quantize(coef, vector.qp, vector.rounding, vector.skip, level);
    mdm_dequantize(level, vector.qp, dequant);
    mdm_inverse(dequant, recon);
    $error("cycle %0d: %s", cycle, differences);
    $display("  expected sse %0d rate %0d cbf %0d zeros %0d, lane valid %b sse %0d rate %0d cbf %b zeros %0d",
             vector.sse, vector.rate, vector.cbf, vector.zeros, lane_out.valid, lane_out.sse,
             lane_out.rate, lane_out.cbf, lane_out.zeros);
    $display("  input of cycle %0d (%s): qp %0d rounding %0d skip %0d set %s bank %0d",
             vector.cycle, vector.source, vector.qp, vector.rounding, vector.skip,
             (vector.chroma != 0) ? "chroma" : "luma", vector.bank);
    $display("  residual       %s", block_text(vector.residual));
    $display("  model forward  %s", block_text(coef));
    $display("  model levels   %s", block_text(level));
    $display("  model dequant  %s", block_text(dequant));
    $display("  model recon    %s", block_text(recon));
    $display("  model sse %0d, block rate %0d", mdm_sse(vector.residual, recon),
             mdm_block_rate(level, words));
    $display("  rate set cbf0 %0d cbf1 %0d", words[0], words[1]);
    $display("    last %s", block_text(words[2:17]));
    $display("    sig  %s", block_text(words[18:33]));
    $display("    zero %s", block_text(words[34:49]));
    $display("    mag  %s", block_text(words[50:65]));
  endfunction

  function automatic void compare(vector_t vector);
    string differences = "";
    outputs_checked++;
    if ($isunknown({lane_out.sse, lane_out.rate, lane_out.cbf, lane_out.zeros})) begin
      differences = $sformatf("unknown bits in sse %h rate %h cbf %b zeros %h", lane_out.sse,
                              lane_out.rate, lane_out.cbf, lane_out.zeros);
    end else begin
      if (lane_out.sse != MD_SSE_W'(vector.sse)) begin
        differences = {differences, $sformatf(" sse %0d expected %0d,", lane_out.sse, vector.sse)};
      end
      if (lane_out.rate != MD_BLOCK_RATE_W'(vector.rate)) begin
        differences = {
          differences, $sformatf(" rate %0d expected %0d,", lane_out.rate, vector.rate)
        };
      end
      if (lane_out.cbf != vector.cbf[0]) begin
        differences = {differences, $sformatf(" cbf %0d expected %0d,", lane_out.cbf, vector.cbf)};
      end
      if (lane_out.zeros != MD_ZEROS4_W'(vector.zeros)) begin
        differences = {
          differences, $sformatf(" zeros %0d expected %0d,", lane_out.zeros, vector.zeros)
        };
      end
    end
    if (differences != "") begin
      mismatches++;
      if (failures_printed < DETAIL_LIMIT) begin
        failures_printed++;
        report_failure(vector, {"result differs:", differences});
      end
    end
  endfunction

  always @(negedge clk) begin
    if (monitor_on) begin
      if (!rst_n) begin
        if (lane_out.valid !== 1'b0) begin
          reset_valids++;
          if (failures_printed < DETAIL_LIMIT) begin
            failures_printed++;
            $error("cycle %0d: output valid is %b in reset", cycle, lane_out.valid);
          end
        end
      end else if (pending.size() != 0 && pending[0].cycle + longint'(LATENCY) == cycle) begin
        if (lane_out.valid !== 1'b1) begin
          missing_valids++;
          if (failures_printed < DETAIL_LIMIT) begin
            failures_printed++;
            report_failure(pending[0], $sformatf("output valid is %b, expected 1", lane_out.valid));
          end
        end else begin
          compare(pending[0]);
        end
        void'(pending.pop_front());
      end else if (lane_out.valid !== 1'b0) begin
        unexpected_valids++;
        if (failures_printed < DETAIL_LIMIT) begin
          failures_printed++;
          $error("cycle %0d: output valid is %b with no input due (next due in cycle %0d)", cycle,
                 lane_out.valid, (pending.size() != 0) ? pending[0].cycle + longint'(LATENCY) : -1);
        end
      end
      if (rst_n && pending.size() != 0 && pending[0].cycle + longint'(LATENCY) < cycle) begin
        bench_faults++;
        $error("bench: input of cycle %0d passed its due cycle unchecked", pending[0].cycle);
        void'(pending.pop_front());
      end
    end
  end

  // RESET
  // The reset is moved a quarter cycle after the falling edge, away from both the monitor and
  // the rising edge, so that the lane sees it the same way whether its flops reset
  // synchronously or not.
  task automatic apply_reset(int cycles);
    @(negedge clk);
    lane_in.valid = 1'b0;
    #(CLOCK_PERIOD / 4);
    rst_n = 1'b0;
    inputs_flushed += pending.size();
    pending.delete();
    repeat (cycles) @(negedge clk);
    #(CLOCK_PERIOD / 4);
    rst_n = 1'b1;
  endtask

  // TESTS
  // Every QP with each rounding, set and bank. A bank keeps a run of 96 inputs, so the other
  // bank is rewritten under traffic.
  task automatic run_qp_sweep(output int planned);
    block_t residual;
    planned = 0;
    for (int qp = 0; qp <= MD_QP_MAX; qp++) begin
      for (int bank_index = 0; bank_index < 2; bank_index++) begin
        int bank = (qp + bank_index) % 2;
        for (int chroma = 0; chroma < 2; chroma++) begin
          foreach (ROUNDINGS[r]) begin
            for (int index = 0; index < 12; index++) begin
              automatic int kind = index % 6;
              random_block(residual, kind);
              send(residual, qp, ROUNDINGS[r], 0, chroma, bank, $sformatf("qp sweep, kind %0d", kind));
              planned++;
              if ($urandom_range(7) == 0) idle(1);
            end
          end
        end
      end
    end
  endtask

  // Full-scale, impulse and flat blocks at every QP and the four roundings, with the bank and
  // its table style changed at every QP.
  task automatic run_full_scale(output int planned);
    block_t patterns[$];
    string names[$];
    block_t block;

    foreach (block[i]) block[i] = 255;
    patterns.push_back(block);
    names.push_back("all 255");
    foreach (block[i]) block[i] = -256;
    patterns.push_back(block);
    names.push_back("all -256");
    foreach (block[i]) block[i] = 0;
    patterns.push_back(block);
    names.push_back("all zero");
    for (int phase = 0; phase < 2; phase++) begin
      foreach (block[i]) block[i] = ((i / 4 + i % 4 + phase) % 2 != 0) ? -256 : 255;
      patterns.push_back(block);
      names.push_back($sformatf("checkerboard %0d", phase));
      foreach (block[i]) block[i] = ((i / 4 + phase) % 2 != 0) ? -256 : 255;
      patterns.push_back(block);
      names.push_back($sformatf("row stripes %0d", phase));
      foreach (block[i]) block[i] = ((i % 4 + phase) % 2 != 0) ? -256 : 255;
      patterns.push_back(block);
      names.push_back($sformatf("column stripes %0d", phase));
    end
    for (int position = 0; position < MD_COEFFS; position++) begin
      foreach (block[i]) block[i] = (i == position) ? -256 : 255;
      patterns.push_back(block);
      names.push_back($sformatf("-256 at %0d among 255", position));
      foreach (block[i]) block[i] = (i == position) ? -256 : 0;
      patterns.push_back(block);
      names.push_back($sformatf("impulse -256 at %0d", position));
      foreach (block[i]) block[i] = (i == position) ? 255 : 0;
      patterns.push_back(block);
      names.push_back($sformatf("impulse 255 at %0d", position));
      foreach (block[i]) block[i] = (i == position) ? 1 : 0;
      patterns.push_back(block);
      names.push_back($sformatf("impulse 1 at %0d", position));
      foreach (block[i]) block[i] = (i == position) ? -1 : 0;
      patterns.push_back(block);
      names.push_back($sformatf("impulse -1 at %0d", position));
    end
    for (int index = 0; index < 4; index++) begin
      random_block(block, 0);
      patterns.push_back(block);
      names.push_back($sformatf("random %0d", index));
    end

    planned = 0;
    for (int qp = 0; qp <= MD_QP_MAX; qp++) begin
      int bank = qp % 2;
      fill_bank(bank, table_style_e'(qp % 5));
      foreach (ROUNDINGS[r]) begin
        foreach (patterns[p]) begin
          send(patterns[p], qp, ROUNDINGS[r], 0, (p + r) % 2, bank, names[p]);
          planned++;
        end
      end
    end
  endtask

  // Skip inputs among coded ones, alone, in runs and on full-scale blocks.
  task automatic run_skip(output int planned);
    block_t residual;
    planned = 0;
    for (int qp = 0; qp <= MD_QP_MAX; qp++) begin
      int bank = $urandom_range(1);
      for (int index = 0; index < 60; index++) begin
        automatic int skip = (index >= 40 && index < 48) ? 1 : int'($urandom_range(99) < 40);
        any_block(residual);
        if (index % 10 == 9) begin
          foreach (residual[i]) residual[i] = (index % 20 == 9) ? -256 : 255;
        end
        send(residual, qp, ROUNDINGS[index%4], skip, $urandom_range(1), bank, "skip mix");
        planned++;
        if ($urandom_range(5) == 0) idle($urandom_range(3, 1));
      end
    end
  endtask

  // Inputs every cycle, with random gaps and with gaps around the latency.
  task automatic run_timing(output int planned);
    int bank = 0;
    planned = 0;
    for (int index = 0; index < 4000; index++) begin
      if (index % 64 == 0) bank = $urandom_range(1);
      send_random(15, bank, "back to back");
      planned++;
    end
    for (int index = 0; index < 4000; index++) begin
      if (index % 40 == 0) bank = $urandom_range(1);
      send_random(15, bank, "random gaps");
      planned++;
      case ($urandom_range(7))
        0, 1: idle(1);
        2: idle($urandom_range(4, 2));
        3: if ($urandom_range(7) == 0) idle($urandom_range(2 * LATENCY, LATENCY - 1));
        default: ;
      endcase
    end
    for (int gap = 1; gap <= 2 * LATENCY + 1; gap++) begin
      for (int burst = 1; burst <= 2 * LATENCY + 1; burst += 3) begin
        bank = $urandom_range(1);
        for (int index = 0; index < burst; index++) begin
          send_random(15, bank, $sformatf("burst %0d, gap %0d", burst, gap));
          planned++;
        end
        idle(gap);
      end
    end
  endtask

  // Resets with inputs in flight. No result of an input sent before a reset may appear after it.
  task automatic run_reset(output int planned);
    int bank = 0;
    planned = 0;
    for (int round = 0; round < 40; round++) begin
      automatic int length = $urandom_range(60, 1);
      for (int index = 0; index < length; index++) begin
        if (index % 16 == 0) bank = $urandom_range(1);
        send_random(15, bank, $sformatf("before reset %0d", round));
        if ($urandom_range(3) == 0) idle(1);
      end
      apply_reset($urandom_range(4, 1));
      if (round % 2 == 0) idle(LATENCY + 3);
      for (int index = 0; index < 2 * LATENCY; index++) begin
        send_random(15, bank, $sformatf("after reset %0d", round));
        planned++;
      end
      idle($urandom_range(LATENCY + 2));
    end
  endtask

  // Any field values, mixed gaps and bank runs.
  task automatic run_random(output int planned);
    int bank = 0;
    planned = 0;
    for (int index = 0; index < 40000; index++) begin
      if ($urandom_range(31) == 0) bank = $urandom_range(1);
      send_random(10, bank, "random");
      planned++;
      if ($urandom_range(3) == 0) idle($urandom_range(3, 1));
    end
  endtask

  // CORNERS
  // Each test must reach the corners it was written for.
  function automatic void require(string name, int unsigned count, int unsigned minimum);
    if (count < minimum) begin
      bench_faults++;
      $error("corner '%s' reached %0d times, at least %0d needed", name, count, minimum);
    end
  endfunction

  function automatic void check_corners();
    int unsigned fewest_qp = seen_qp[0];
    int unsigned fewest_rounding = seen_rounding[0];
    int unsigned fewest_bank_set = seen_bank_set[0][0];
    foreach (seen_qp[q]) if (seen_qp[q] < fewest_qp) fewest_qp = seen_qp[q];
    foreach (seen_rounding[r]) if (seen_rounding[r] < fewest_rounding) fewest_rounding = seen_rounding[r];
    foreach (seen_bank_set[b, s]) if (seen_bank_set[b][s] < fewest_bank_set) fewest_bank_set = seen_bank_set[b][s];
    $display("corners: skip %0d, coded %0d, uncoded %0d, all 16 coded %0d, last at 15 %0d",
             seen_skip, seen_coded, seen_uncoded, seen_all_coded, seen_last15);
    $display("corners: levels of 16 or more %0d, dequantized clips %0d, rate of 8192 or more %0d",
             seen_escape, seen_dequant_clip, seen_high_rate);
    $display("corners: zero sse %0d, fewest per QP %0d, per rounding %0d, per bank and set %0d",
             seen_zero_sse, fewest_qp, fewest_rounding, fewest_bank_set);
    $display("table rewrites under traffic: %0d", table_writes_in_traffic);
    require("coded", seen_coded, 1);
    require("uncoded", seen_uncoded, 1);
    require("bank and set", fewest_bank_set, 1);
    case (test)
      "qp_sweep": begin
        require("QP", fewest_qp, 192);
        require("rounding", fewest_rounding, 2400);
        require("level of 16 or more", seen_escape, 1);
        require("all 16 coded", seen_all_coded, 1);
        require("table rewrite under traffic", table_writes_in_traffic, 1000);
      end
      "full_scale": begin
        require("QP", fewest_qp, 300);
        require("level of 16 or more", seen_escape, 1);
        require("dequantized clip", seen_dequant_clip, 1);
        require("rate of 8192 or more", seen_high_rate, 1);
        require("all 16 coded", seen_all_coded, 1);
        require("last at 15", seen_last15, 1);
        require("zero sse", seen_zero_sse, 1);
      end
      "skip": begin
        require("skip", seen_skip, 1000);
        require("QP", fewest_qp, 20);
      end
      "timing", "reset", "random": begin
        require("skip", seen_skip, 10);
        require("table rewrite under traffic", table_writes_in_traffic, 100);
      end
      default: ;
    endcase
  endfunction

  initial begin
    int planned;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "qp_sweep";
    void'($urandom(seed));
    rst_n = 1'b0;
    lane_in = '0;
    tables = '0;
    fill_bank(0, TABLE_RESET);
    fill_bank(1, TABLE_RANDOM);
    repeat (4) @(negedge clk);
    monitor_on = 1'b1;
    #(CLOCK_PERIOD / 4);
    rst_n = 1'b1;
    idle(2);

    case (test)
      "qp_sweep": run_qp_sweep(planned);
      "full_scale": run_full_scale(planned);
      "skip": run_skip(planned);
      "timing": run_timing(planned);
      "reset": run_reset(planned);
      "random": run_random(planned);
      default: begin
        planned = 1;
        bench_faults++;
        $error("unknown test %s", test);
      end
    endcase
    idle(LATENCY + 4);

    $display("mrc_md_lane_tb: test %s, seed %0d, %0d inputs, %0d dropped by resets", test, seed,
             inputs_sent, inputs_flushed);
    $display("mrc_md_lane_tb: %0d outputs checked (%0d planned), %0d differed", outputs_checked,
             planned, mismatches);
    $display("mrc_md_lane_tb: %0d valids missing, %0d unexpected, %0d in reset", missing_valids,
             unexpected_valids, reset_valids);
    check_corners();
    if (pending.size() != 0) begin
      bench_faults++;
      $error("%0d inputs never reached their due cycle", pending.size());
    end
    if (outputs_checked + missing_valids != inputs_sent - inputs_flushed) begin
      bench_faults++;
      $error("%0d outputs for %0d inputs", outputs_checked + missing_valids,
             inputs_sent - inputs_flushed);
    end
    if (outputs_checked < planned) begin
      bench_faults++;
      $error("%0d outputs checked, %0d planned", outputs_checked, planned);
    end
    if (mismatches == 0 && missing_valids == 0 && unexpected_valids == 0 && reset_valids == 0 &&
        bench_faults == 0)
      $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
