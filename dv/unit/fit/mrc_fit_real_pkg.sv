// Real-valued solution of the three fit steps, for the recovery test.
package mrc_fit_real_pkg;

  import mrc_fit_golden_pkg::golden_entry_t;

  typedef struct {
    bit fitted;
    real sigma;
    real xi1;  // bits per block per unit of sqrt(NM/Q)
    real xi2;  // bits per block
    bit held;  // a linear step held xi2 or bounded it
    bit borderline;  // a linear step lay near one of its thresholds
  } real_model_t;

  localparam real SIGMA_LOW = 0.25;
  localparam real SIGMA_HIGH = 4.0;
  localparam real SPREAD_MARGIN = 0.02;  // relative, of the near-singular threshold
  localparam real XI2_MARGIN = 0.5;  // bits per block from a bound of xi2
  localparam real XI2_CAP = real'((1 << 23) - 1) / 16.0;

  // ENTRY TERMS
  // sqrt(VOD)/Q and sqrt(MAD)/Q of the entry's mean values, with Q = 2^((QP - 4) / 6).
  function automatic void real_terms(input golden_entry_t entry, output real a, output real b);
    real q = 2.0 ** ((real'(entry.qp) / 16.0 - 4.0) / 6.0);
    a = $sqrt(real'(entry.vod) / 16.0) / q;
    b = $sqrt(real'(entry.mad) / 16.0) / q;
  endfunction

  // LINEAR STEP
  // Least squares of S on Z = sqrt(sigma * A + B), equations 48 and 49, with xi2 held or
  // bounded as the specification's integer step does. Returns 0 when the step is singular or
  // xi1 is not positive.
  function automatic bit real_linear(
      input golden_entry_t entries[$], input real sigma, input real held, input int spread,
      input int share, output real xi1, output real xi2, output bit near, inout real_model_t flags);
    real n = real'(entries.size());
    real sum_z = 0.0;
    real sum_s = 0.0;
    real sum_zz = 0.0;
    real sum_zs = 0.0;
    real det;
    real num;
    real xi2_max;
    real threshold;
    xi1  = 0.0;
    xi2  = 0.0;
    near = 1'b0;
    foreach (entries[i]) begin
      real a;
      real b;
      real z;
      real s = real'(entries[i].bits) / 16.0;
      real_terms(entries[i], a, b);
      z = $sqrt(sigma * a + b);
      sum_z += z;
      sum_s += s;
      sum_zz += z * z;
      sum_zs += z * s;
    end
    det = n * sum_zz - sum_z * sum_z;
    num = n * sum_zs - sum_z * sum_s;
    if (det <= n * sum_zz / 1024.0) return 1'b0;
    xi2_max = sum_s / n * real'(share) / 16.0;
    if (xi2_max > XI2_CAP) xi2_max = XI2_CAP;
    threshold = sum_z * sum_z / (2.0 ** spread);
    near = (det <= threshold);
    if (det > threshold * (1.0 - SPREAD_MARGIN) && det < threshold * (1.0 + SPREAD_MARGIN)) begin
      flags.borderline = 1'b1;
    end
    if (near) begin
      xi2 = (held < 0.0) ? 0.0 : ((held > xi2_max) ? xi2_max : held);
      flags.held = 1'b1;
    end else begin
      real x;
      if (num <= 0.0) return 1'b0;
      xi1 = num / det;
      x   = (sum_s - xi1 * sum_z) / n;
      if ((x > -XI2_MARGIN && x < XI2_MARGIN) ||
          (x > xi2_max - XI2_MARGIN && x < xi2_max + XI2_MARGIN)) begin
        flags.borderline = 1'b1;
      end
      if (x >= 0.0 && x <= xi2_max) begin
        xi2 = x;
        return 1'b1;
      end
      xi2 = (x < 0.0) ? 0.0 : xi2_max;
      flags.held = 1'b1;
    end

    // xi1 alone, through the mean of the entries
    if (sum_s - n * xi2 <= 0.0) return 1'b0;
    xi1 = (sum_s - n * xi2) / sum_z;
    return 1'b1;
  endfunction

  // SIGMA STEP
  // Least squares of ((S - xi2) / xi1)^2 - B on A, equation 52.
  function automatic bit real_sigma(input golden_entry_t entries[$], input real xi1, input real xi2,
                                    input real sigma_start, output real sigma);
    real sum_n = 0.0;
    real sum_d = 0.0;
    sigma = sigma_start;
    foreach (entries[i]) begin
      real a;
      real b;
      real u = (real'(entries[i].bits) / 16.0 - xi2) / xi1;
      real_terms(entries[i], a, b);
      sum_n += (u * u - b) * a;
      sum_d += a * a;
    end
    if (sum_d == 0.0) return 1'b1;
    if (sum_n <= 0.0) return 1'b0;
    sigma = sum_n / sum_d;
    return sigma >= 1.0 / 4096.0;
  endfunction

  // THREE STEPS
  // A fit that is singular or non-physical keeps the starting model. spread and share are the
  // fit_spread and xi2_share fields of LOOP_CTRL.
  function automatic real_model_t real_fit(golden_entry_t entries[$], real_model_t start,
                                           int spread, int share);
    /* verilator no_inline_task */
    real_model_t result = start;
    real xi1;
    real xi2;
    real sigma;
    bit near;
    result.fitted = 1'b0;
    result.held = 1'b0;
    result.borderline = 1'b0;
    if (entries.size() < 2) return result;
    if (!real_linear(entries, start.sigma, start.xi2, spread, share, xi1, xi2, near, result)) begin
      return result;
    end
    sigma = start.sigma;
    if (!near && !real_sigma(entries, xi1, xi2, start.sigma, sigma)) return result;
    if (sigma < SIGMA_LOW) sigma = SIGMA_LOW;
    if (sigma > SIGMA_HIGH) sigma = SIGMA_HIGH;
    if (!real_linear(entries, sigma, start.xi2, spread, share, xi1, xi2, near, result)) begin
      return result;
    end
    result.fitted = 1'b1;
    result.sigma = sigma;
    result.xi1 = xi1;
    result.xi2 = xi2;
    return result;
  endfunction

endpackage
