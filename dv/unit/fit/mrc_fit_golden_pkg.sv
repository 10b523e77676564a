// Golden model of the model fit and the predictors, from the Model fit section of the specification.
package mrc_fit_golden_pkg;

  typedef struct {
    longint bits;
    longint qp;
    longint mad;
    longint vod;
  } golden_entry_t;

  typedef struct {
    longint sigma;
    longint xi2;
    longint log2_xi1;
    longint fits;
    longint mad_pred;
    longint vod_pred;
    bit fitted;
    bit offset_valid;
    longint offset;
  } golden_result_t;

  localparam longint LIMIT_44 = 64'sd1 << 44;

  // TABLES
  function automatic longint exp2_tab(int m);
    return longint'($floor(32768.0 * (2.0 ** (real'(m) / 256.0)) + 0.5));
  endfunction

  function automatic longint log2_tab(int m);
    return longint'($floor(4096.0 * $ln(1.0 + real'(m) / 256.0) / $ln(2.0) + 0.5));
  endfunction

  // INTEGER HELPERS
  function automatic int msb(longint x);
    for (int i = 62; i >= 0; i--) begin
      if (x[i]) return i;
    end
    return -1;
  endfunction

  function automatic longint norm16(longint x);
    int m = msb(x);
    return (m <= 15) ? (x << (15 - m)) : (x >> (m - 15));
  endfunction

  function automatic void ratio(input longint num, input longint den, output longint q,
                                output longint s);
    q = (norm16(num) * 4096) / norm16(den);
    s = 12 + msb(den) - msb(num);
  endfunction

  // ratio with the quotient rounded to nearest, at most 8191
  function automatic void rratio(input longint num, input longint den, output longint q,
                                 output longint s);
    q = (norm16(num) * 8192 + norm16(den)) / (2 * norm16(den));
    if (q > 8191) q = 8191;
    s = 12 + msb(den) - msb(num);
  endfunction

  // min(scale(x, k), limit) for x >= 0 and limit below 2^62
  function automatic longint scale_min(longint x, longint k, longint limit);
    if (k < 0) return (-k >= 63) ? 0 : ((x >> -k) < limit ? (x >> -k) : limit);
    if (x == 0) return 0;
    if (k >= 62 || msb(x) + k >= 62) return limit;
    return ((x << k) < limit) ? (x << k) : limit;
  endfunction

  // scale_min with a right shift rounded to nearest
  function automatic longint rscale_min(longint x, longint k, longint limit);
    longint rounded;
    if (k >= 0) return scale_min(x, k, limit);
    if (-k >= 63) return 0;
    rounded = (x + (64'sd1 << (-k - 1))) >> -k;
    return (rounded < limit) ? rounded : limit;
  endfunction

  function automatic longint isqrt(longint x);
    longint root = 0;
    longint bit_value = 64'sd1 << 62;
    while (bit_value > x) bit_value >>= 2;
    while (bit_value != 0) begin
      if (x >= root + bit_value) begin
        x -= root + bit_value;
        root = (root >> 1) + bit_value;
      end else begin
        root >>= 1;
      end
      bit_value >>= 2;
    end
    return root;
  endfunction

  function automatic longint rsqrt(longint x);
    return (isqrt(x << 2) + 1) >> 1;
  endfunction

  function automatic longint floor_div(longint x, longint d);
    longint q = x / d;
    if ((x % d != 0) && (x < 0)) q -= 1;
    return q;
  endfunction

  function automatic longint clamp(longint x, longint lo, longint hi);
    return (x < lo) ? lo : ((x > hi) ? hi : x);
  endfunction

  function automatic longint sgn(longint x);
    return (x > 0) ? 1 : ((x < 0) ? -1 : 0);
  endfunction

  function automatic longint log2_value(longint x);
    int e = msb(x);
    longint m = (e < 8) ? ((x << (8 - e)) & 255) : ((x >> (e - 8)) & 255);
    return 4096 * e + log2_tab(int'(m));
  endfunction

  // ENTRY TERMS
  function automatic void terms(input golden_entry_t entry, output longint a, output longint b);
    longint sv = rsqrt(entry.vod << 8);
    longint sm = rsqrt(entry.mad << 8);
    longint t = 64 - entry.qp;
    longint e = floor_div(t, 96);
    longint r = t - 96 * e;
    longint m = (8 * r) / 3;
    longint exp2_value = exp2_tab(int'(m));
    a = (sv * exp2_value) >> (5 - e);
    b = (sm * exp2_value) >> (5 - e);
  endfunction

  // LINEAR STEP
  // Returns 0 when singular or non-physical. A near-singular step holds xi2 and fits xi1
  // alone, and so does a step whose xi2 falls outside 0 to the bound.
  function automatic bit linear_step(input golden_entry_t entries[$], input longint sigma,
                                     input longint held, input longint spread, input longint share,
                                     output longint qx, output longint sx, output longint xi2,
                                     output longint rq, output longint rs, output bit near);
    longint n = entries.size();
    longint sum_z = 0;
    longint sum_s = 0;
    longint sum_zz = 0;
    longint sum_zs = 0;
    longint det;
    longint num;
    longint xi2_max;
    longint rest;
    foreach (entries[i]) begin
      longint a;
      longint b;
      longint w;
      longint z;
      terms(entries[i], a, b);
      w = ((sigma * a) >> 12) + b;
      z = rsqrt(w << 8);
      sum_z += z;
      sum_s += entries[i].bits;
      sum_zz += z * z;
      sum_zs += z * entries[i].bits;
    end
    det  = n * sum_zz - sum_z * sum_z;
    num  = n * sum_zs - sum_z * sum_s;
    qx   = 0;
    sx   = 0;
    xi2  = 0;
    rq   = 0;
    rs   = 0;
    near = 1'b0;
    if (det <= ((n * sum_zz) >> 10)) return 1'b0;
    xi2_max = (floor_div(sum_s, n) * share) >> 4;
    if (xi2_max > (64'sd1 << 23) - 1) xi2_max = (64'sd1 << 23) - 1;
    near = (det <= ((sum_z * sum_z) >> spread));
    if (near) begin
      xi2 = clamp(held, 0, xi2_max);
    end else begin
      longint p;
      longint x;
      if (num <= 0) return 1'b0;
      rratio(num, det, qx, sx);
      p   = rscale_min(qx * sum_z, -sx, LIMIT_44);
      x   = floor_div(sum_s - p + n / 2, n);
      if (n % 2 == 0 && x * n == sum_s - p + n / 2 && x[0]) x -= 1;  // ties to even
      xi2 = clamp(x, 0, xi2_max);
      if (x == xi2) begin
        rratio(det, num, rq, rs);
        return 1'b1;
      end
    end

    // xi1 alone, through the mean of the entries
    rest = sum_s - n * xi2;
    if (rest <= 0) return 1'b0;
    rratio(rest, sum_z, qx, sx);
    rratio(sum_z, rest, rq, rs);
    return 1'b1;
  endfunction

  // PREDICTOR
  function automatic longint predict(longint x[$], longint field_max);
    longint n = x.size();
    longint p = n - 1;
    longint sum_x = 0;
    longint sum_y = 0;
    longint sum_xx = 0;
    longint sum_xy = 0;
    longint dp;
    longint np;
    longint gap;
    longint correction;
    if (n < 3) return x[n-1];
    for (int i = 0; i < p; i++) begin
      sum_x += x[i];
      sum_y += x[i+1];
      sum_xx += x[i] * x[i];
      sum_xy += x[i] * x[i+1];
    end
    dp = p * sum_xx - sum_x * sum_x;
    np = p * sum_xy - sum_x * sum_y;
    if (dp <= ((p * sum_xx) >> 10)) return x[n-1];
    gap = p * x[n-1] - sum_x;
    correction = 0;
    if (np != 0 && gap != 0) begin
      longint qa;
      longint sa;
      ratio(np < 0 ? -np : np, dp, qa, sa);
      correction = sgn(np) * sgn(gap) * scale_min(qa * (gap < 0 ? -gap : gap), -sa, LIMIT_44);
    end
    return clamp(floor_div(sum_y + correction, p), 0, field_max);
  endfunction

  // MODEL OFFSET
  // From the newest entry and the model as the fit leaves it.
  function automatic void model_offset(inout golden_result_t result, input golden_entry_t newest);
    longint a;
    longint b;
    longint z;
    longint x;
    terms(newest, a, b);
    z = rsqrt((((result.sigma * a) >> 12) + b) << 8);
    x = newest.bits - result.xi2;
    result.offset_valid = (z > 0 && x > 0);
    result.offset = 0;
    if (result.offset_valid) begin
      result.offset =
          clamp(log2_value(x) - log2_value(z) + 8 * 4096 - result.log2_xi1, -4 * 4096, 4 * 4096);
    end
  endfunction

  // THREE STEPS
  // spread and share are the fit_spread and xi2_share fields of LOOP_CTRL.
  function automatic golden_result_t fit_model(golden_entry_t entries[$], longint sigma,
                                               longint xi2, longint log2_xi1, longint fits,
                                               longint spread, longint share);
    golden_result_t result;
    longint mad[$];
    longint vod[$];
    longint qx;
    longint sx;
    longint xi2_first;
    longint rq;
    longint rs;
    bit near;
    longint sum_n = 0;
    longint sum_d = 0;
    longint sigma_new;
    longint xi2_final;

    foreach (entries[i]) begin
      mad.push_back(entries[i].mad);
      vod.push_back(entries[i].vod);
    end
    result.sigma = sigma;
    result.xi2 = xi2;
    result.log2_xi1 = log2_xi1;
    result.fits = fits;
    result.fitted = 1'b0;
    result.mad_pred = predict(mad, (64'sd1 << 16) - 1);
    result.vod_pred = predict(vod, (64'sd1 << 24) - 1);

    if (entries.size() < 2) return result;
    if (!linear_step(entries, sigma, xi2, spread, share, qx, sx, xi2_first, rq, rs, near)) begin
      return result;
    end

    if (near) begin
      sigma_new = sigma;
    end else begin
      foreach (entries[i]) begin
        longint a;
        longint b;
        longint d;
        longint u;
        longint t;
        terms(entries[i], a, b);
        d = entries[i].bits - xi2_first;
        u = sgn(d) * rscale_min((d < 0 ? -d : d) * rq, -rs, (64'sd1 << 20) - 1);
        t = (u * u + 128) >> 8;
        sum_n += (t - b) * a;
        sum_d += a * a;
      end
      if (sum_d == 0) begin
        sigma_new = sigma;
      end else if (sum_n <= 0) begin
        return result;
      end else begin
        longint qs;
        longint ss;
        rratio(sum_n, sum_d, qs, ss);
        sigma_new = rscale_min(qs, 12 - ss, 65535);
        if (sigma_new == 0) return result;
      end
    end
    sigma_new = clamp(sigma_new, 1024, 16384);

    if (!linear_step(entries, sigma_new, xi2, spread, share, qx, sx, xi2_final, rq, rs, near)) begin
      return result;
    end
    result.sigma = sigma_new;
    result.xi2 = xi2_final;
    result.log2_xi1 =
        clamp(log2_value(qx) - 4096 * sx + 8 * 4096, -(64'sd1 << 19), (64'sd1 << 19) - 1);
    result.fits = (fits + 1 > 31) ? 31 : fits + 1;
    result.fitted = 1'b1;
    return result;
  endfunction

  // Out of line in Verilator, which would otherwise copy the whole fit into every job.
  function automatic golden_result_t fit(golden_entry_t entries[$], longint sigma, longint xi2,
                                         longint log2_xi1, longint fits, longint spread,
                                         longint share);
    /* verilator no_inline_task */
    golden_result_t result = fit_model(entries, sigma, xi2, log2_xi1, fits, spread, share);
    model_offset(result, entries[entries.size()-1]);
    return result;
  endfunction

endpackage
