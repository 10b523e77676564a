// Self-checking testbench of the fit terms and the fit engine against the golden model.
`timescale 1ns / 1ps
module mrc_fit_tb;

  import mrc_pkg::*;
  import mrc_fit_golden_pkg::*;

  localparam time CLOCK_PERIOD = 10ns;
  localparam int unsigned FIT_S_W = 24;
  localparam int unsigned FIT_A_W = 27;
  localparam int unsigned FIT_B_W = 23;
  localparam int unsigned JOB_LIMIT = 2000;  // cycles, well above the fit's own time

  logic clk;
  logic rst_n;
  logic terms_valid;
  logic [4:0] terms_addr;
  mrc_hist_t terms_entry;
  logic fill_valid;
  logic [4:0] fill_addr;
  logic [FIT_S_W-1:0] fill_bits;
  logic [FIT_A_W-1:0] fill_a;
  logic [FIT_B_W-1:0] fill_b;
  logic [MAD_W-1:0] fill_mad;
  logic [VOD_W-1:0] fill_vod;
  logic start_valid;
  logic start_half;
  logic [4:0] start_count;
  mrc_model_t start_model;
  logic [4:0] start_fits;
  logic busy;
  logic done_valid;
  logic done_fitted;
  mrc_model_t done_model;
  logic [4:0] done_fits;
  logic [MAD_W-1:0] done_mad_pred;
  logic [VOD_W-1:0] done_vod_pred;
  logic done_offset_valid;
  logic signed [XOFF_W-1:0] done_offset;

  int unsigned errors;
  int unsigned jobs;
  int unsigned fitted_jobs;
  int unsigned kept_jobs;
  int unsigned offset_jobs;
  int unsigned term_errors;
  int unsigned longest_job;
  int seed;

  mrc_fit_terms #(
      .FIT_S_W(FIT_S_W),
      .FIT_A_W(FIT_A_W),
      .FIT_B_W(FIT_B_W)
  ) u_terms (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (terms_valid),
      .in_addr  (terms_addr),
      .in_entry (terms_entry),
      .out_valid(fill_valid),
      .out_addr (fill_addr),
      .out_bits (fill_bits),
      .out_a    (fill_a),
      .out_b    (fill_b),
      .out_mad  (fill_mad),
      .out_vod  (fill_vod)
  );

  mrc_fit_engine #(
      .FIT_S_W(FIT_S_W),
      .FIT_A_W(FIT_A_W),
      .FIT_B_W(FIT_B_W)
  ) u_engine (
      .clk              (clk),
      .rst_n            (rst_n),
      .fill_valid       (fill_valid),
      .fill_addr        (fill_addr),
      .fill_bits        (fill_bits),
      .fill_a           (fill_a),
      .fill_b           (fill_b),
      .fill_mad         (fill_mad),
      .fill_vod         (fill_vod),
      .start_valid      (start_valid),
      .start_half       (start_half),
      .start_count      (start_count),
      .start_model      (start_model),
      .start_fits       (start_fits),
      .busy             (busy),
      .done_valid       (done_valid),
      .done_fitted      (done_fitted),
      .done_model       (done_model),
      .done_fits        (done_fits),
      .done_mad_pred    (done_mad_pred),
      .done_vod_pred    (done_vod_pred),
      .done_offset_valid(done_offset_valid),
      .done_offset      (done_offset)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // TERM CHECK
  // Every buffer write is compared with the golden terms of the entry sent.
  golden_entry_t sent_queue[$];

  always @(negedge clk) begin
    if (rst_n && fill_valid) begin
      golden_entry_t entry;
      longint a;
      longint b;
      entry = sent_queue.pop_front();
      terms(entry, a, b);
      if (fill_a != FIT_A_W'(a) || fill_b != FIT_B_W'(b) || fill_bits != FIT_S_W'(entry.bits) ||
          fill_mad != MAD_W'(entry.mad) || fill_vod != VOD_W'(entry.vod)) begin
        term_errors++;
        errors++;
        if (term_errors < 10) begin
          $error("terms of qp %0d mad %0d vod %0d: A %0d B %0d, expected %0d %0d", entry.qp,
                 entry.mad, entry.vod, fill_a, fill_b, a, b);
        end
      end
    end
  end

  // JOB
  task automatic run_job(golden_entry_t entries[$], longint sigma, longint xi2, longint log2_xi1,
                         longint fits, logic half, int gap);
    golden_result_t expected;
    int cycles;
    foreach (entries[i]) begin
      terms_valid = 1'b1;
      terms_addr = {half, 4'(i)};
      terms_entry = '0;
      terms_entry.valid = 1'b1;
      terms_entry.bits_avg = 24'(entries[i].bits);
      terms_entry.qp_avg = 10'(entries[i].qp);
      terms_entry.mad_avg = MAD_W'(entries[i].mad);
      terms_entry.vod_avg = VOD_W'(entries[i].vod);
      sent_queue.push_back(entries[i]);
      @(negedge clk);
      terms_valid = 1'b0;
      repeat (gap) @(negedge clk);
    end
    repeat (10) @(negedge clk);

    start_valid = 1'b1;
    start_half = half;
    start_count = 5'(entries.size());
    start_model.sigma = SIGMA_W'(sigma);
    start_model.xi2 = XI2_W'(xi2);
    start_model.log2_xi1 = LOG2_W'(log2_xi1);
    start_fits = 5'(fits);
    @(negedge clk);
    start_valid = 1'b0;
    cycles = 1;
    while (!done_valid && cycles < JOB_LIMIT) begin
      @(negedge clk);
      cycles++;
    end
    if (cycles > longest_job) longest_job = cycles;

    expected = fit(entries, sigma, xi2, log2_xi1, fits);
    jobs++;
    if (expected.fitted) fitted_jobs++;
    else kept_jobs++;
    if (expected.offset_valid) offset_jobs++;
    if (!done_valid) begin
      errors++;
      $error("job %0d did not finish in %0d cycles", jobs, JOB_LIMIT);
    end else if (done_fitted != expected.fitted || done_model.sigma != SIGMA_W'(expected.sigma) ||
                 $signed(
            done_model.xi2
        ) != expected.xi2 || $signed(
            done_model.log2_xi1
        ) != expected.log2_xi1 || done_fits != 5'(expected.fits) || done_mad_pred !=
            MAD_W'(expected.mad_pred) || done_vod_pred != VOD_W'(expected.vod_pred)) begin
      errors++;
      if (errors < 20) begin
        $error({"job %0d (n %0d): fitted %0d sigma %0d xi2 %0d log2_xi1 %0d fits %0d mad %0d ",
                "vod %0d, expected %0d %0d %0d %0d %0d %0d %0d"}, jobs, entries.size(), done_fitted,
                 done_model.sigma, $signed(done_model.xi2), $signed(done_model.log2_xi1), done_fits,
                 done_mad_pred, done_vod_pred, expected.fitted, expected.sigma, expected.xi2,
                 expected.log2_xi1, expected.fits, expected.mad_pred, expected.vod_pred);
      end
    end else if (done_offset_valid != expected.offset_valid ||
                 (expected.offset_valid && done_offset != XOFF_W'(expected.offset))) begin
      errors++;
      if (errors < 20) begin
        $error("job %0d (n %0d): offset valid %0d value %0d, expected %0d %0d", jobs,
               entries.size(), done_offset_valid, done_offset, expected.offset_valid,
               expected.offset);
      end
    end
    @(negedge clk);
  endtask

  // STIMULUS
  function automatic real uniform(real low, real high);
    return low + (high - low) * real'($urandom()) / 4294967295.0;
  endfunction

  // Entries that follow the rate model with drifting QP and statistics.
  function automatic void plant_entries(output golden_entry_t entries[$], input int count,
                                        input real noise);
    real sigma = uniform(0.3, 3.0);
    real xi1 = uniform(20.0, 600.0);
    real xi2 = uniform(-20.0, 50.0);
    real qp = uniform(18.0, 44.0);
    real mad = uniform(1.0, 40.0);
    real vod = uniform(5.0, 3000.0);
    entries.delete();
    for (int i = 0; i < count; i++) begin
      golden_entry_t entry;
      real q;
      real bits;
      qp = qp + uniform(-2.0, 2.0);
      if (qp < 1.0) qp = 1.0;
      if (qp > 51.0) qp = 51.0;
      mad = mad * uniform(0.8, 1.25);
      vod = vod * uniform(0.8, 1.25);
      q = 2.0 ** ((qp - 4.0) / 6.0);
      bits = xi1 * $sqrt((sigma * $sqrt(vod) + $sqrt(mad)) / q) + xi2;
      bits = bits * uniform(1.0 - noise, 1.0 + noise);
      if (bits < 0.0) bits = 0.0;
      if (bits > 1.0e6) bits = 1.0e6;
      entry.bits = longint'($floor(bits * 16.0));
      entry.qp   = longint'($floor(qp * 16.0));
      entry.mad  = (mad * 16.0 > 65535.0) ? 65535 : longint'($floor(mad * 16.0));
      entry.vod  = (vod * 16.0 > 16777215.0) ? 16777215 : longint'($floor(vod * 16.0));
      entries.push_back(entry);
    end
  endfunction

  function automatic golden_entry_t random_entry();
    golden_entry_t entry;
    entry.bits = longint'($urandom_range(24'hFFFFFF));
    entry.qp   = longint'($urandom_range(1023));
    entry.mad  = longint'($urandom_range(16'hFFFF));
    entry.vod  = longint'($urandom_range(24'hFFFFFF));
    if ($urandom_range(3) == 0) entry.bits = longint'($urandom_range(4095));
    if ($urandom_range(3) == 0) entry.mad = longint'($urandom_range(63));
    if ($urandom_range(3) == 0) entry.vod = longint'($urandom_range(255));
    if ($urandom_range(7) == 0) entry.qp = longint'($urandom_range(1023, 900));
    return entry;
  endfunction

  initial begin
    golden_entry_t entries[$];
    golden_entry_t entry;
    logic half;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    terms_valid = 1'b0;
    terms_addr = '0;
    terms_entry = '0;
    start_valid = 1'b0;
    start_half = 1'b0;
    start_count = '0;
    start_model = '0;
    start_fits = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    half = 1'b0;

    // one to three entries, then identical entries
    for (int count = 1; count <= 3; count++) begin
      plant_entries(entries, count, 0.1);
      run_job(entries, 4096, 0, 32'h07000, 0, half, 0);
      half = !half;
    end
    entry   = '{bits: 5000, qp: 500, mad: 100, vod: 1000};
    entries = {entry, entry, entry, entry, entry};
    run_job(entries, 4096, 16, 32'h07000, 3, half, 1);
    half = !half;

    // a sigma of 0 that SD = 0 keeps, because every VOD is 0, and the fit goes on
    entries.delete();
    for (int i = 0; i < 6; i++) begin
      entries.push_back('{bits: 4000 + 900 * i, qp: 560 - 32 * i, mad: 400 + 8 * i, vod: 0});
    end
    run_job(entries, 0, 16, 32'h07000, 2, half, 0);
    half = !half;

    // the largest and smallest values of every field
    entry = '{bits: 24'hFFFFFF, qp: 0, mad: 16'hFFFF, vod: 24'hFFFFFF};
    entries = {entry, entry};
    entries.push_back('{bits: 0, qp: 1023, mad: 0, vod: 0});
    run_job(entries, 65535, 0, 0, 31, half, 0);
    half = !half;
    entries.delete();
    for (int i = 0; i < 16; i++)
    entries.push_back(i[0] ? '{24'hFFFFFF, 0, 16'hFFFF, 24'hFFFFFF} : '{0, 1023, 0, 0});
    run_job(entries, 1, -(1 << 23), -(1 << 19), 30, half, 3);
    half = !half;

    // the rate model with noise, at every history length
    for (int index = 0; index < 300; index++) begin
      plant_entries(entries, $urandom_range(16, 2), (index % 3 == 0) ? 0.0 : 0.15);
      run_job(entries, $urandom_range(65535, 1), $urandom_range(800) - 100, $urandom_range(
              40000, 10000), $urandom_range(31), half, $urandom_range(3));
      half = !half;
    end

    // entries with at most one nonzero VOD, which leaves the sigma step one term
    for (int index = 0; index < 400; index++) begin
      automatic int count = $urandom_range(16, 2);
      automatic int lone = $urandom_range(count - 1);
      entries.delete();
      for (int i = 0; i < count; i++) begin
        entry = random_entry();
        entry.mad = longint'($urandom_range(3));
        entry.vod = (i == lone) ? longint'($urandom_range(16, 1)) : 0;
        entry.bits = longint'($urandom_range(2047));
        entries.push_back(entry);
      end
      run_job(entries, $urandom_range(65535, 1), $urandom_range(800) - 100, $urandom_range(
              40000, 10000), $urandom_range(31), half, $urandom_range(1));
      half = !half;
    end

    // any field values
    for (int index = 0; index < 300; index++) begin
      automatic int count = $urandom_range(16, 1);
      entries.delete();
      for (int i = 0; i < count; i++) entries.push_back(random_entry());
      run_job(entries, $urandom_range(65535), int'($urandom()) >>> 8, int'($urandom()) >>> 12,
              $urandom_range(31), half, $urandom_range(1));
      half = !half;
    end

    repeat (4) @(negedge clk);
    $display("mrc_fit_tb: %0d jobs, %0d fitted, %0d kept, %0d with an offset, longest %0d cycles",
             jobs, fitted_jobs, kept_jobs, offset_jobs, longest_job);
    if (fitted_jobs < 100 || kept_jobs < 10 || offset_jobs < 100) begin
      errors++;
      $error("too few fitted (%0d), kept (%0d) or offset (%0d) jobs", fitted_jobs, kept_jobs,
             offset_jobs);
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
