// Self-checking testbench of the fit terms and the fit engine against the golden model.
`timescale 1ns / 1ps
module mrc_fit_tb;

  import mrc_pkg::*;
  import mrc_fit_golden_pkg::*;
  import mrc_fit_real_pkg::*;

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

  int fit_spread = 8;  // LOOP_CTRL fields at their reset values
  int xi2_share = 4;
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
      .fit_spread       (4'(fit_spread)),
      .xi2_share        (4'(xi2_share)),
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
  task automatic run_job(input golden_entry_t entries[$], input longint sigma, input longint xi2,
                         input longint log2_xi1, input longint fits, input logic half,
                         input int gap, output golden_result_t got);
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
    got.fitted = done_fitted;
    got.sigma = longint'(done_model.sigma);
    got.xi2 = longint'($signed(done_model.xi2));
    got.log2_xi1 = longint'($signed(done_model.log2_xi1));
    got.fits = longint'(done_fits);
    got.mad_pred = longint'(done_mad_pred);
    got.vod_pred = longint'(done_vod_pred);
    got.offset_valid = done_offset_valid;
    got.offset = longint'(done_offset);

    expected = fit(entries, sigma, xi2, log2_xi1, fits, fit_spread, xi2_share);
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
        $error("job %0d (n %0d): %s, expected %s", jobs, entries.size(),
               $sformatf("fitted %0d sigma %0d xi2 %0d log2_xi1 %0d fits %0d mad %0d vod %0d",
                         got.fitted, got.sigma, got.xi2, got.log2_xi1, got.fits, got.mad_pred,
                         got.vod_pred), $sformatf("%0d %0d %0d %0d %0d %0d %0d", expected.fitted,
                                                  expected.sigma, expected.xi2, expected.log2_xi1,
                                                  expected.fits, expected.mad_pred,
                                                  expected.vod_pred));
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

  // FIT TEST
  task automatic run_fit_test();
    golden_entry_t entries[$];
    golden_entry_t entry;
    golden_result_t got;
    logic half;
    half = 1'b0;

    // one to three entries, then identical entries
    for (int count = 1; count <= 3; count++) begin
      plant_entries(entries, count, 0.1);
      run_job(entries, 4096, 0, 32'h07000, 0, half, 0, got);
      half = !half;
    end
    entry   = '{bits: 5000, qp: 500, mad: 100, vod: 1000};
    entries = {entry, entry, entry, entry, entry};
    run_job(entries, 4096, 16, 32'h07000, 3, half, 1, got);
    half = !half;

    // a sigma of 0 that SD = 0 keeps, because every VOD is 0, and the clamp raises to 0.25
    entries.delete();
    for (int i = 0; i < 6; i++) begin
      entries.push_back('{bits: 4000 + 900 * i, qp: 560 - 32 * i, mad: 400 + 8 * i, vod: 0});
    end
    run_job(entries, 0, 16, 32'h07000, 2, half, 0, got);
    half = !half;

    // the largest and smallest values of every field
    entry = '{bits: 24'hFFFFFF, qp: 0, mad: 16'hFFFF, vod: 24'hFFFFFF};
    entries = {entry, entry};
    entries.push_back('{bits: 0, qp: 1023, mad: 0, vod: 0});
    run_job(entries, 65535, 0, 0, 31, half, 0, got);
    half = !half;
    entries.delete();
    for (int i = 0; i < 16; i++)
      entries.push_back(i[0] ? '{24'hFFFFFF, 0, 16'hFFFF, 24'hFFFFFF} : '{0, 1023, 0, 0});
    run_job(entries, 1, -(1 << 23), -(1 << 19), 30, half, 3, got);
    half = !half;

    // the rate model with noise, at every history length
    for (int index = 0; index < 300; index++) begin
      plant_entries(entries, $urandom_range(16, 2), (index % 3 == 0) ? 0.0 : 0.15);
      run_job(entries, $urandom_range(65535, 1), $urandom_range(800) - 100, $urandom_range(
              40000, 10000), $urandom_range(31), half, $urandom_range(3), got);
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
              40000, 10000), $urandom_range(31), half, $urandom_range(1), got);
      half = !half;
    end

    // any field values
    for (int index = 0; index < 300; index++) begin
      automatic int count = $urandom_range(16, 1);
      entries.delete();
      for (int i = 0; i < count; i++) entries.push_back(random_entry());
      run_job(entries, $urandom_range(65535), int'($urandom()) >>> 8, int'($urandom()) >>> 12,
              $urandom_range(31), half, $urandom_range(1), got);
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
  endtask

  // RECOVERY TEST
  // Tolerances of the fitted model against the real-valued solution of the same three steps,
  // and against the true parameters when the fit starts from the true sigma without noise.
  // dv/unit/README.rst gives the reasons for each value.
  localparam real REAL_SIGMA_TOL = 0.005;  // absolute
  localparam real REAL_XI1_TOL = 1.0;  // percent
  localparam real REAL_XI2_TOL = 0.5;  // bits per block
  localparam real TRUE_SIGMA_TOL = 0.005;
  localparam real TRUE_XI1_TOL = 1.0;
  localparam real TRUE_XI2_TOL = 0.5;
  localparam real LOOP_SIGMA_TOL = 0.01;
  localparam real LOOP_XI1_TOL = 2.0;
  localparam real LOOP_XI2_TOL = 1.0;
  localparam int HISTORIES = 200;
  int LOOP_FITS = 40;
  localparam int RING = 16;

  typedef struct {
    real sigma;
    real xi1;
    real xi2;
  } plant_t;

  typedef struct {
    int count;
    real total;  // of magnitudes
    real signed_total;
    real worst;
  } spread_t;

  typedef struct {
    spread_t sigma;
    spread_t xi1;  // percent
    spread_t xi2;
    int fits;
    int kept;
  } deviation_t;

  int recovery_failures;

  function automatic void note(inout spread_t spread, input real value);
    real magnitude = (value < 0.0) ? -value : value;
    spread.count++;
    spread.total += magnitude;
    spread.signed_total += value;
    if (magnitude > spread.worst) spread.worst = magnitude;
  endfunction

  function automatic real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic real mean(spread_t spread);
    return (spread.count == 0) ? 0.0 : spread.total / real'(spread.count);
  endfunction

  function automatic real bias(spread_t spread);
    return (spread.count == 0) ? 0.0 : spread.signed_total / real'(spread.count);
  endfunction

  function automatic void clear(output deviation_t deviation);
    deviation.sigma = '{0, 0.0, 0.0, 0.0};
    deviation.xi1   = '{0, 0.0, 0.0, 0.0};
    deviation.xi2   = '{0, 0.0, 0.0, 0.0};
    deviation.fits  = 0;
    deviation.kept  = 0;
  endfunction

  function automatic real_model_t stored_model(golden_result_t result);
    real_model_t model;
    model.fitted = result.fitted;
    model.sigma = real'(result.sigma) / 4096.0;
    model.xi1 = 2.0 ** (real'(result.log2_xi1) / 4096.0);
    model.xi2 = real'(result.xi2) / 16.0;
    model.held = 1'b0;
    model.borderline = 1'b0;
    return model;
  endfunction

  function automatic real_model_t plant_model(plant_t plant);
    return '{1'b1, plant.sigma, plant.xi1, plant.xi2, 1'b0, 1'b0};
  endfunction

  // Records how far the model lies from the reference, and returns 0 when beyond a tolerance.
  // This, show and model_entry stay out of line in Verilator, to keep the initial block small.
  function automatic bit compare(inout deviation_t deviation, input real_model_t model,
                                 input real_model_t reference, input real sigma_tol,
                                 input real xi1_tol, input real xi2_tol);
    /* verilator no_inline_task */
    real sigma_off = model.sigma - reference.sigma;
    real xi1_off = 100.0 * (model.xi1 / reference.xi1 - 1.0);
    real xi2_off = model.xi2 - reference.xi2;
    note(deviation.sigma, sigma_off);
    note(deviation.xi1, xi1_off);
    note(deviation.xi2, xi2_off);
    return (sigma_off <= sigma_tol && sigma_off >= -sigma_tol && xi1_off <= xi1_tol &&
            xi1_off >= -xi1_tol && xi2_off <= xi2_tol && xi2_off >= -xi2_tol);
  endfunction

  function automatic void show(string name, deviation_t deviation);
    /* verilator no_inline_task */
    $display("  %4d %4d  %7.4f %7.4f %7.4f  %6.2f %6.2f %6.2f  %6.2f %6.2f %6.2f  %s",
             deviation.fits, deviation.kept, mean(deviation.sigma), bias(deviation.sigma),
             deviation.sigma.worst, mean(deviation.xi1), bias(deviation.xi1), deviation.xi1.worst,
             mean(deviation.xi2), bias(deviation.xi2), deviation.xi2.worst, name);
  endfunction

  function automatic void show_header(string name);
    $display("%s", name);
    $write("  fits kept    sigma: mean bias worst   xi1 %%: mean bias worst     ");
    $display("xi2: mean bias worst  deviation of");
  endfunction

  // Worst deviation, in percent, of the model's bits from the bits of the entries.
  function automatic real worst_bits_off(real_model_t model, golden_entry_t entries[$]);
    real worst = 0.0;
    foreach (entries[i]) begin
      real a;
      real b;
      real bits = real'(entries[i].bits) / 16.0;
      real off;
      real_terms(entries[i], a, b);
      off = 100.0 * (model.xi1 * $sqrt(model.sigma * a + b) + model.xi2 - bits) / bits;
      if (off < 0.0) off = -off;
      if (off > worst) worst = off;
    end
    return worst;
  endfunction

  function automatic real gauss();
    return (uniform(0.0, 1.0) + uniform(0.0, 1.0) + uniform(0.0, 1.0) + uniform(0.0, 1.0) - 2.0) *
        $sqrt(3.0);
  endfunction

  function automatic plant_t random_plant();
    plant_t plant;
    plant.sigma = uniform(0.85, 1.15);
    plant.xi1   = uniform(100.0, 160.0);
    plant.xi2   = uniform(3.0, 9.0);
    return plant;
  endfunction

  // A history entry of the plant at a mean QP, with a mean MAD of 2 to 12 and a mean VOD of
  // MAD^2 to 1.6 MAD^2. The bits follow the model of the entry's own field values.
  function automatic golden_entry_t model_entry(plant_t plant, real qp, real noise);
    /* verilator no_inline_task */
    golden_entry_t entry;
    real mad = uniform(2.0, 12.0);
    real vod = mad * mad * uniform(1.0, 1.6);
    real q;
    real bits;
    entry.qp = longint'($floor(qp * 16.0));
    entry.mad = longint'($floor(mad * 16.0));
    entry.vod = longint'($floor(vod * 16.0));
    q = 2.0 ** ((real'(entry.qp) / 16.0 - 4.0) / 6.0);
    bits = plant.xi1 *
        $sqrt((plant.sigma * $sqrt(real'(entry.vod) / 16.0) + $sqrt(real'(entry.mad) / 16.0)) / q) +
        plant.xi2;
    bits = bits * (1.0 + noise * gauss());
    if (bits < 0.0) bits = 0.0;
    entry.bits = longint'($floor(bits * 16.0));
    return entry;
  endfunction

  // QPs spread over 20 to 45, or all within 1 of each other.
  function automatic void model_history(output golden_entry_t entries[$], input plant_t plant,
                                        input int count, input real noise, input bit narrow);
    real base = uniform(20.0, 44.0);
    entries.delete();
    for (int i = 0; i < count; i++) begin
      entries.push_back(model_entry(
                        plant, narrow ? base + uniform(0.0, 1.0) : uniform(20.0, 45.0), noise));
    end
  endfunction

  // What the specification promises of every fit: a kept fit leaves the model and the count as
  // they were, and a stored fit has sigma within 0.25 to 4.0, xi2 within 0 to its bound of
  // xi2_share/16 of the mean bits, and one more fit, saturating at 31.
  function automatic void check_promises(golden_entry_t entries[$], golden_result_t got,
                                         longint sigma, longint xi2, longint log2_xi1,
                                         longint fits);
    longint sum_bits = 0;
    longint xi2_max;
    foreach (entries[i]) sum_bits += entries[i].bits;
    xi2_max = (floor_div(sum_bits, entries.size()) * xi2_share) >> 4;
    if (xi2_max > (64'sd1 << 23) - 1) xi2_max = (64'sd1 << 23) - 1;
    if (!got.fitted && (got.sigma != sigma || got.xi2 != xi2 || got.log2_xi1 != log2_xi1 ||
                        got.fits != fits)) begin
      recovery_failures++;
      $error("kept fit changed the model: sigma %0d xi2 %0d log2_xi1 %0d fits %0d", got.sigma,
             got.xi2, got.log2_xi1, got.fits);
    end
    if (got.fitted && (got.sigma < 1024 || got.sigma > 16384 || got.xi2 < 0 || got.xi2 > xi2_max ||
                       got.fits != ((fits < 31) ? fits + 1 : 31))) begin
      recovery_failures++;
      $error("stored fit out of its bounds: sigma %0d xi2 %0d (bound %0d) fits %0d from %0d",
             got.sigma, got.xi2, xi2_max, got.fits, fits);
    end
  endfunction

  // Noise-free histories of 6 to 16 entries, fitted once from a stale sigma and once from the
  // true sigma. A history whose real-valued fit lies near the near-singular threshold or a
  // bound of xi2 is counted but not asserted, because the fixed-point steps may decide it the
  // other way. The truth is asserted only where no linear step held or bounded xi2.
  task automatic recover_exact(inout logic half);
    golden_entry_t entries[$];
    golden_result_t got;
    deviation_t stale_real;
    deviation_t true_real;
    deviation_t true_plant;
    deviation_t real_plant;
    int borderline = 0;
    int held = 0;
    clear(stale_real);
    clear(true_real);
    clear(true_plant);
    clear(real_plant);
    for (int index = 0; index < HISTORIES; index++) begin
      plant_t plant = random_plant();
      longint stale_sigma = longint'($urandom_range(4710, 3482));
      longint true_sigma = longint'($floor(plant.sigma * 4096.0 + 0.5));
      real_model_t reference;
      model_history(entries, plant, $urandom_range(16, 6), 0.0, 1'b0);

      run_job(entries, stale_sigma, 0, 32'h07000, 0, half, 0, got);
      half = !half;
      reference = real_fit(
          entries,
          '{1'b0, real'(stale_sigma) / 4096.0, 128.0, 0.0, 1'b0, 1'b0},
          fit_spread,
          xi2_share
      );
      stale_real.fits++;
      if (reference.borderline) begin
        borderline++;
      end else if (!got.fitted || !reference.fitted) begin
        recovery_failures++;
        $error("noise-free history %0d from sigma %0d: fitted %0d, real-valued %0d", index,
               stale_sigma, got.fitted, reference.fitted);
      end else if (!compare(
              stale_real, stored_model(got), reference, REAL_SIGMA_TOL, REAL_XI1_TOL, REAL_XI2_TOL
          )) begin
        recovery_failures++;
        $error("noise-free history %0d from sigma %0d: %s", index, stale_sigma,
               $sformatf("sigma %0d xi2 %0d log2_xi1 %0d against real-valued %f %f %f", got.sigma,
                         got.xi2, got.log2_xi1, reference.sigma, reference.xi1, reference.xi2));
      end

      run_job(entries, true_sigma, 0, 32'h07000, 0, half, 0, got);
      half = !half;
      reference = real_fit(
          entries,
          '{1'b0, real'(true_sigma) / 4096.0, 128.0, 0.0, 1'b0, 1'b0},
          fit_spread,
          xi2_share
      );
      true_real.fits++;
      true_plant.fits++;
      real_plant.fits++;
      if (reference.held) held++;
      if (reference.borderline) begin
        borderline++;
      end else if (!got.fitted || !reference.fitted) begin
        recovery_failures++;
        $error("noise-free history %0d from the true sigma: fitted %0d, real-valued %0d", index,
               got.fitted, reference.fitted);
      end else begin
        bit near_real;
        bit near_plant = 1'b1;
        real_model_t stored = stored_model(got);
        near_real =
            compare(true_real, stored, reference, REAL_SIGMA_TOL, REAL_XI1_TOL, REAL_XI2_TOL);
        if (!reference.held) begin
          void'(compare(real_plant, reference, plant_model(plant), 1.0, 1.0, 1.0));
          near_plant = compare(true_plant, stored, plant_model(plant), TRUE_SIGMA_TOL, TRUE_XI1_TOL,
                               TRUE_XI2_TOL);
        end
        if (!near_real || !near_plant) begin
          recovery_failures++;
          $error("noise-free history %0d from the true sigma: %s and true %f %f %f",
                 index, $sformatf("sigma %0d xi2 %0d log2_xi1 %0d against real-valued %f %f %f",
                                  got.sigma, got.xi2, got.log2_xi1, reference.sigma, reference.xi1,
                                  reference.xi2), plant.sigma, plant.xi1, plant.xi2);
        end
      end
    end
    show_header("Noise-free, QP 20 to 45");
    show("stale sigma, against real-valued", stale_real);
    show("true sigma, against real-valued", true_real);
    show("true sigma, against the plant", true_plant);
    show("real-valued from true sigma, plant", real_plant);
    $display(
        "  %0d fits near a threshold left unchecked, %0d from the true sigma held or bounded xi2",
        borderline, held);
  endtask

  // Full rings with noise or a narrow QP spread, from a stale and from the true sigma. Only the
  // promises of the specification are asserted.
  task automatic recover_noisy(inout logic half, input string name, input real noise,
                               input bit narrow);
    golden_entry_t entries[$];
    golden_result_t got;
    deviation_t stale_plant;
    deviation_t true_plant;
    deviation_t real_plant;
    deviation_t rtl_real;
    int held = 0;
    clear(stale_plant);
    clear(true_plant);
    clear(real_plant);
    clear(rtl_real);
    for (int index = 0; index < HISTORIES; index++) begin
      plant_t plant = random_plant();
      longint stale_sigma = longint'($urandom_range(4710, 3482));
      longint true_sigma = longint'($floor(plant.sigma * 4096.0 + 0.5));
      longint start_xi2 = longint'($urandom_range(144, 48));
      longint start_log2 = longint'($urandom_range(29950, 27210));
      longint start_fits = longint'($urandom_range(31));
      real_model_t reference;
      model_history(entries, plant, RING, noise, narrow);
      for (int pass = 0; pass < 2; pass++) begin
        longint sigma = pass ? true_sigma : stale_sigma;
        run_job(entries, sigma, start_xi2, start_log2, start_fits, half, 0, got);
        half = !half;
        check_promises(entries, got, sigma, start_xi2, start_log2, start_fits);
        reference = real_fit(
            entries,
            '{1'b0, real'(sigma) / 4096.0, 128.0, real'(start_xi2) / 16.0, 1'b0, 1'b0},
            fit_spread,
            xi2_share
        );
        if (pass) begin
          true_plant.fits++;
          if (got.fitted)
            void'(compare(true_plant, stored_model(got), plant_model(plant), 1.0, 1.0, 1.0));
          else true_plant.kept++;
        end else begin
          stale_plant.fits++;
          if (got.fitted)
            void'(compare(stale_plant, stored_model(got), plant_model(plant), 1.0, 1.0, 1.0));
          else stale_plant.kept++;
          real_plant.fits++;
          if (reference.held) held++;
          if (reference.fitted)
            void'(compare(real_plant, reference, plant_model(plant), 1.0, 1.0, 1.0));
          else real_plant.kept++;
          rtl_real.fits++;
          if (got.fitted && reference.fitted)
            void'(compare(rtl_real, stored_model(got), reference, 1.0, 1.0, 1.0));
          else if (got.fitted != reference.fitted) rtl_real.kept++;
        end
      end
    end
    show_header(name);
    show("stale sigma, against the plant", stale_plant);
    show("true sigma, against the plant", true_plant);
    show("real-valued from stale, plant", real_plant);
    show("stale sigma, against real-valued", rtl_real);
    $display("  %0d real-valued fits from the stale sigma held or bounded xi2", held);
  endtask

  // Successive fits as the closed loop runs them: one new entry a fit into a ring of 16, each
  // fit starting from the model the last one stored, from the level defaults. The QP walks by
  // up to 2 a frame within 20 to 45, and xi1 grows by the drift over the first 30 fits.
  task automatic run_loop(inout logic half, input string name, input plant_t plant,
                          input real drift, input real noise, output real_model_t last,
                          output plant_t truth);
    golden_entry_t ring[$];
    golden_result_t got;
    real_model_t real_model = '{1'b0, 1.0, 128.0, 0.0, 1'b0, 1'b0};
    longint sigma = 4096;
    longint xi2 = 0;
    longint log2_xi1 = 32'h07000;
    longint fits = 0;
    real qp = uniform(26.0, 38.0);
    real sigma_off_last = 1.0 - plant.sigma;
    int toward = 0;
    int away = 0;
    int valley = 0;
    $display("%s: true sigma %.3f xi1 %.1f%s xi2 %.2f, noise %.0f%%", name, plant.sigma, plant.xi1,
             (drift != 0.0) ? " drifting" : "", plant.xi2, 100.0 * noise);
    $write("   fit  n  qp spread  stored sigma     xi1    xi2   real sigma     xi1    xi2   ");
    $display("true xi1  sigma off  xi1 off  bits off  sigma trend");
    for (int index = 0; index < LOOP_FITS; index++) begin
      real low = 64.0;
      real high = 0.0;
      real_model_t model;
      real sigma_off;
      real xi1_off;
      string trend;
      truth = plant;
      truth.xi1 = plant.xi1 * (1.0 + drift * real'((index < 30) ? index : 30) / 30.0);
      qp = qp + uniform(-2.0, 2.0);
      if (qp < 20.0) qp = 40.0 - qp;
      if (qp > 45.0) qp = 90.0 - qp;
      ring.push_back(model_entry(truth, qp, noise));
      if (ring.size() > RING) void'(ring.pop_front());
      foreach (ring[i]) begin
        if (real'(ring[i].qp) / 16.0 < low) low = real'(ring[i].qp) / 16.0;
        if (real'(ring[i].qp) / 16.0 > high) high = real'(ring[i].qp) / 16.0;
      end

      run_job(ring, sigma, xi2, log2_xi1, fits, half, 0, got);
      half = !half;
      check_promises(ring, got, sigma, xi2, log2_xi1, fits);
      sigma = got.sigma;
      xi2 = got.xi2;
      log2_xi1 = got.log2_xi1;
      fits = got.fits;
      real_model = real_fit(ring, real_model, fit_spread, xi2_share);
      model = stored_model(got);

      // Sigma's trend against the truth, and whether xi1 lies off the other way, which is a
      // move along the valley.
      sigma_off = model.sigma - truth.sigma;
      xi1_off = 100.0 * (model.xi1 / truth.xi1 - 1.0);
      if (magnitude(sigma_off) < magnitude(sigma_off_last) - 0.0005) begin
        trend = "toward";
        toward++;
      end else if (magnitude(sigma_off) > magnitude(sigma_off_last) + 0.0005) begin
        trend = "away";
        away++;
      end else begin
        trend = "held";
      end
      if (sigma_off * xi1_off < 0.0 && magnitude(sigma_off) >= 0.01) begin
        trend = {trend, ", valley"};
        valley++;
      end
      sigma_off_last = sigma_off;
      $write("  %4d %2d %5.1f  %4s %6.3f %7.1f %6.2f  ", index, ring.size(), high - low,
             got.fitted ? "fit" : "kept", model.sigma, model.xi1, model.xi2);
      $write("%4s %6.3f %7.1f %6.2f   ", real_model.fitted ? "fit" : "kept", real_model.sigma,
             real_model.xi1, real_model.xi2);
      $display("%7.1f   %7.3f  %6.1f%%  %6.2f%%  %s", truth.xi1, sigma_off, xi1_off,
               worst_bits_off(model, ring), trend);
      last = model;
    end
    $display("  sigma moved toward the truth in %0d fits and away in %0d, %0d fits on the valley",
             toward, away, valley);
  endtask


  task automatic run_recovery_test();
    logic half = 1'b0;
    recover_exact(half);
    recover_noisy(half, "15% noise, QP 20 to 45", 0.15, 1'b0);
    recover_noisy(half, "Noise-free, QPs within 1", 0.0, 1'b1);
    recover_noisy(half, "15% noise, QPs within 1", 0.15, 1'b1);
    repeat (4) @(negedge clk);
    $display("mrc_fit_tb: %0d jobs, %0d recovery failures", jobs, recovery_failures);
    errors += recovery_failures;
  endtask

  task automatic run_loop_test();
    logic half = 1'b0;
    plant_t plant;
    plant_t truth;
    real_model_t last;
    deviation_t loop_plant;

    // noise-free fixed plants at both ends of the sigma range, then a random one
    clear(loop_plant);
    for (int index = 0; index < 3; index++) begin
      plant = random_plant();
      if (index == 0) plant.sigma = 0.85;
      if (index == 1) plant.sigma = 1.15;
      run_loop(half, $sformatf("Successive fits, fixed plant %0d", index), plant, 0.0, 0.0, last,
               truth);
      loop_plant.fits++;
      if (!compare(
              loop_plant, last, plant_model(truth), LOOP_SIGMA_TOL, LOOP_XI1_TOL, LOOP_XI2_TOL
          )) begin
        recovery_failures++;
        $error("fixed plant %0d did not converge in %0d fits: sigma %f xi1 %f xi2 %f", index,
               LOOP_FITS, last.sigma, last.xi1, last.xi2);
      end
    end
    show_header("Last fit of the noise-free fixed plants");
    show("stored, against the plant", loop_plant);

    // reported only: the drifting plant, and both plants with noise
    plant = random_plant();
    run_loop(half, "Successive fits, xi1 drifting 20%", plant, 0.2, 0.0, last, truth);
    plant = random_plant();
    run_loop(half, "Successive fits, fixed plant", plant, 0.0, 0.15, last, truth);
    plant = random_plant();
    run_loop(half, "Successive fits, xi1 drifting 20%", plant, 0.2, 0.15, last, truth);

    repeat (4) @(negedge clk);
    $display("mrc_fit_tb: %0d jobs, %0d recovery failures", jobs, recovery_failures);
    errors += recovery_failures;
  endtask

  // STEADY TEST
  // A noise-free history fitted over and over from the parameters that generated it, held to the
  // limits of the specification (Model fit, Rounding).
  localparam real STEADY_SIGMA_TOL = 0.04;  // absolute, after every fit
  localparam real STEADY_XI1_TOL = 1.5;  // percent
  localparam real STEADY_XI2_TOL = 0.25;  // bits per block
  localparam real STEADY_MEAN_TOL = 0.004;  // mean sigma deviation over the histories at the end
  localparam real STEADY_PROBE = 0.05;  // sigma offset of the convergence probe
  localparam int STEADY_HISTORIES = 20;
  localparam int STEADY_FITS = 200;
  localparam int STEADY_MARKS = 5;

  // The three steps converge on a history in real arithmetic when a fit from a sigma above the
  // truth lowers it by more than a fit from as far below lowers that one.
  function automatic bit converges(golden_entry_t entries[$], plant_t plant);
    real_model_t above;
    real_model_t below;
    above = real_fit(entries, '{1'b0, plant.sigma + STEADY_PROBE, plant.xi1, plant.xi2, 1'b0, 1'b0},
                     fit_spread, xi2_share);
    below = real_fit(entries, '{1'b0, plant.sigma - STEADY_PROBE, plant.xi1, plant.xi2, 1'b0, 1'b0},
                     fit_spread, xi2_share);
    return above.fitted && below.fitted &&
        (above.sigma - (plant.sigma + STEADY_PROBE) < below.sigma - (plant.sigma - STEADY_PROBE));
  endfunction

  function automatic string with_sign(real value, int places);
    return $sformatf("%s%0s", (value < 0.0) ? "-" : "+",
                     (places == 4) ? $sformatf("%.4f", magnitude(value)) :
                                     $sformatf("%.5f", magnitude(value)));
  endfunction

  task automatic run_steady_test();
    localparam int MARK_FITS[STEADY_MARKS] = '{1, 50, 100, 150, 200};
    logic half = 1'b0;
    golden_entry_t entries[$];
    golden_result_t got;
    deviation_t stored_plant;
    deviation_t real_plant;
    deviation_t stored_real;
    real mark_deviation[STEADY_MARKS] = '{default: 0.0};
    int redrawn = 0;
    int outside = 0;
    int settled_worst = 0;
    real mean_deviation;
    clear(stored_plant);
    clear(real_plant);
    clear(stored_real);
    $write("history  true sigma     xi1    xi2   worst sigma    xi1    xi2   last sigma  settled");
    $display("  real-valued worst sigma    xi1    xi2");
    for (int index = 0; index < STEADY_HISTORIES; index++) begin
      plant_t plant;
      longint sigma;
      longint xi2;
      longint log2_xi1;
      longint fits = 0;
      int settled = 0;
      int mark = 0;
      real_model_t real_model;
      deviation_t history_stored;
      deviation_t history_real;
      forever begin
        plant = random_plant();
        model_history(entries, plant, RING, 0.0, 1'b0);
        if (converges(entries, plant)) break;
        redrawn++;
      end
      sigma = longint'($floor(plant.sigma * 4096.0 + 0.5));
      xi2 = longint'($floor(plant.xi2 * 16.0 + 0.5));
      log2_xi1 = longint'($floor(4096.0 * $ln(plant.xi1) / $ln(2.0) + 0.5));
      real_model = '{1'b0, plant.sigma, plant.xi1, plant.xi2, 1'b0, 1'b0};
      clear(history_stored);
      clear(history_real);

      for (int fit_index = 1; fit_index <= STEADY_FITS; fit_index++) begin
        real_model_t model;
        run_job(entries, sigma, xi2, log2_xi1, fits, half, 0, got);
        half = !half;
        if (!got.fitted) begin
          recovery_failures++;
          $error("steady history %0d: fit %0d was kept", index, fit_index);
        end
        if (got.sigma != sigma) settled = fit_index;
        sigma = got.sigma;
        xi2 = got.xi2;
        log2_xi1 = got.log2_xi1;
        fits = got.fits;
        model = stored_model(got);
        if (!compare(history_stored, model, plant_model(plant), STEADY_SIGMA_TOL, STEADY_XI1_TOL,
                     STEADY_XI2_TOL)) begin
          outside++;
          if (outside <= 10) begin
            $error("steady history %0d, fit %0d: sigma %f xi1 %f xi2 %f against %f %f %f", index,
                   fit_index, model.sigma, model.xi1, model.xi2, plant.sigma, plant.xi1,
                   plant.xi2);
          end
        end
        real_model = real_fit(entries, real_model, fit_spread, xi2_share);
        void'(compare(history_real, real_model, plant_model(plant), 1.0, 1.0, 1.0));
        if (fit_index == STEADY_FITS) begin
          stored_plant.fits++;
          real_plant.fits++;
          stored_real.fits++;
          void'(compare(stored_plant, model, plant_model(plant), 1.0, 1.0, 1.0));
          void'(compare(real_plant, real_model, plant_model(plant), 1.0, 1.0, 1.0));
          void'(compare(stored_real, model, real_model, 1.0, 1.0, 1.0));
        end
        if (mark < STEADY_MARKS && fit_index == MARK_FITS[mark]) begin
          mark_deviation[mark] += model.sigma - plant.sigma;
          mark++;
        end
      end
      if (settled > settled_worst) settled_worst = settled;
      $write("  %4d   %8.4f %7.1f %6.2f   %8.4f %6.2f%% %6.3f   %8s    %4d", index, plant.sigma,
             plant.xi1, plant.xi2, history_stored.sigma.worst, history_stored.xi1.worst,
             history_stored.xi2.worst, with_sign(real'(sigma) / 4096.0 - plant.sigma, 4), settled);
      $display("   %16.4f %6.2f%% %6.3f", history_real.sigma.worst, history_real.xi1.worst,
               history_real.xi2.worst);
    end

    show_header($sformatf("Last of %0d fits, noise-free, QP 20 to 45", STEADY_FITS));
    show("stored, against the plant", stored_plant);
    show("real-valued loop, plant", real_plant);
    show("stored, against real-valued", stored_real);
    $write("  mean sigma deviation after fit");
    for (int mark = 0; mark < STEADY_MARKS; mark++) begin
      $write("  %0d: %s", MARK_FITS[mark],
             with_sign(mark_deviation[mark] / real'(STEADY_HISTORIES), 5));
    end
    $display("");
    $display("  %0d histories redrawn for steps that do not converge, sigma last moved at fit %0d",
             redrawn, settled_worst);
    if (outside > 0) begin
      recovery_failures++;
      $error("%0d fits outside the limits", outside);
    end
    mean_deviation = mark_deviation[STEADY_MARKS-1] / real'(STEADY_HISTORIES);
    if (mean_deviation > STEADY_MEAN_TOL || mean_deviation < -STEADY_MEAN_TOL) begin
      recovery_failures++;
      $error("mean sigma deviation %f after %0d fits, a drift", mean_deviation, STEADY_FITS);
    end
    repeat (4) @(negedge clk);
    $display("mrc_fit_tb: %0d jobs, %0d recovery failures", jobs, recovery_failures);
    errors += recovery_failures;
  endtask

  initial begin
    string test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "fit";
    void'($value$plusargs("loop_fits=%d", LOOP_FITS));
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

    if (test == "fit") run_fit_test();
    else if (test == "recovery") run_recovery_test();
    else if (test == "recovery_loop") run_loop_test();
    else if (test == "steady") run_steady_test();
    else begin
      errors++;
      $error("unknown test %s", test);
    end

    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
