// Golden model of the Block QP steps of the interface specification.
package mrc_blk_golden_pkg;

  import mrc_pkg::*;

  typedef struct {
    int          qp;
    mrc_status_e status;
    bit          kill;
    bit          err_clamped;
    bit          err_no_record;
    longint      alloc;
    mrc_fsum_t   sum_word;
    bit          write;
    // conditions reached, for the scenario counts
    bit          den_zero;
    bit          num_zero;
    bit          cap_applied;
    bit          bits_nonpositive;
    bit          nm_zero;
    bit          below_xi2;
    bit          block_over;
    bit          block_last;
    bit          first_cprev;
    bit          first_even;
    bit          above_high;
    bit          below_low;
    bit          stat_clamped;
    bit          raw_clamped;
    longint      raw;
  } golden_result_t;

  typedef struct {
    bit [MAD_W-1:0] mad_max;
    bit [VOD_W-1:0] vod_max;
    bit [P0_W-1:0]  p0_max;
    bit [CAP_W-1:0] block_cap;
    bit [QP_W-1:0]  fallback_qp;
  } golden_cfg_t;

  // TABLES
  function automatic longint log2_tab(int unsigned m);
    real value;
    value = 4096.0 * $ln(1.0 + real'(m) / 256.0) / $ln(2.0);
    return longint'($floor(value + 0.5));
  endfunction

  function automatic longint inv1p0(int unsigned p);
    return ((64'd1 << 23) + (256 + p) / 2) / (256 + p);
  endfunction

  function automatic int msb(longint value);
    for (int bit_index = 62; bit_index >= 0; bit_index--) begin
      if (value[bit_index]) return bit_index;
    end
    return -1;
  endfunction

  function automatic longint log2_fixed(longint value);
    int e;
    longint m;
    e = msb(value);
    m = (e < 8) ? ((value << (8 - e)) & 255) : ((value >> (e - 8)) & 255);
    return 4096 * e + log2_tab(int'(m));
  endfunction

  function automatic longint isqrt(longint value);
    longint low;
    longint high;
    longint middle;
    low  = 0;
    high = 1 << 17;
    while (high - low > 1) begin
      middle = (low + high) / 2;
      if (middle * middle <= value) low = middle;
      else high = middle;
    end
    return low;
  endfunction

  function automatic longint norm16(longint value);
    int e;
    e = msb(value);
    return (e <= 15) ? (value << (15 - e)) : (value >> (e - 15));
  endfunction

  // ratio(num, den) applied to R: (R * q) >> s. A zero numerator gives zero.
  function automatic longint scaled_share(longint bits, longint num, longint den);
    longint q;
    int s;
    if (num == 0) return 0;
    q = norm16(num) * 4096 / norm16(den);
    s = 12 + msb(den) - msb(num);
    if (s >= 63) return 0;
    return (bits * q) >>> s;
  endfunction

  function automatic longint clamp(longint value, longint low, longint high);
    longint result;
    result = (value < low) ? low : value;
    return (result > high) ? high : result;
  endfunction

  function automatic longint wrap(longint value, int width);
    return value & ((longint'(1) << width) - 1);
  endfunction

  // BLOCK QP
  function automatic golden_result_t block_qp(mrc_issue_t issue, golden_cfg_t cfg,
                                              mrc_fparam_t fparam, mrc_fsum_t fsum,
                                              longint alloc_total);
    golden_result_t result;
    mrc_req_t req;
    longint mad, vod, p0, v, n, sm, sv, c, nm, t, a, d, r, rem, num, den;
    longint sum_c, bs, bc, b, raw, qp, x, lq, q12, pf, inflight, frame_qp, step;
    bit sums_valid;

    result = '{status: STATUS_OK, sum_word: '0, default: 0};
    req = issue.req;

    if (issue.gate != STATUS_OK) begin
      result.kill   = 1;
      result.status = issue.gate;
    end else if (!fparam.valid || fparam.frame != req.frame) begin
      result.kill = 1;
      result.status = STATUS_NO_RECORD;
      result.err_no_record = 1;
    end
    if (result.kill) begin
      result.qp = cfg.fallback_qp;
      result.alloc = 0;
      return result;
    end

    // 1. clamps
    mad = (req.mad > cfg.mad_max) ? cfg.mad_max : req.mad;
    vod = (req.vod > cfg.vod_max) ? cfg.vod_max : req.vod;
    p0 = (req.p0 > cfg.p0_max) ? cfg.p0_max : req.p0;
    n = fparam.blocks;
    v = req.block;
    result.stat_clamped = req.mad > cfg.mad_max || req.vod > cfg.vod_max || req.p0 > cfg.p0_max;
    if (v >= n) begin
      v = n - 1;
      result.block_over = 1;
    end
    result.block_last = v == n - 1;

    // 2. roots, 3. complexity and numerator
    sm = isqrt(mad << 8);
    sv = isqrt(vod << 8);
    c = ((sv + sm) * inv1p0(int'(p0))) >> 15;
    nm = ((longint'(fparam.model.sigma) * sv) >> 12) + sm;

    // running sums
    sums_valid = fsum.valid && fsum.frame == req.frame;
    a = sums_valid ? longint'(fsum.alloc) : 0;
    sum_c = sums_valid ? longint'(fsum.sum_c) : 0;

    // 4. remaining bits
    t = longint'(fparam.target);
    d = longint'(issue.sample.correction);
    r = t - a - d;
    rem = n - v;

    // 5. share operands
    if (v == 0 && fparam.cprev_valid) begin
      num = c;
      den = c + longint'(fparam.cprev) * (n - 1);
      result.first_cprev = 1;
    end else if (v == 0) begin
      num = 1;
      den = n;
      result.first_even = 1;
    end else begin
      num = c * v;
      den = c * v + sum_c * (n - v - 1);
    end
    if (den == 0) begin
      num = 1;
      den = rem;
      result.den_zero = 1;
    end
    result.num_zero = num == 0;

    // 6, 7. block target
    if (r <= 0) begin
      b = 0;
      result.bits_nonpositive = 1;
    end else begin
      bs = scaled_share(r, num, den);
      if (cfg.block_cap < rem) begin
        bc = scaled_share(r, cfg.block_cap, rem);
        if (bc < bs) result.cap_applied = 1;
      end else begin
        bc = r;
      end
      b = (bs < bc) ? bs : bc;
      if (b > (1 << 20) - 1) b = (1 << 20) - 1;
    end

    // 8. model inversion
    if (nm == 0) begin
      raw = fparam.qp_min;
      result.nm_zero = 1;
    end else if ((b << 4) <= longint'(fparam.model.xi2)) begin
      raw = fparam.qp_max;
      result.below_xi2 = 1;
    end else begin
      x = (b << 4) - longint'(fparam.model.xi2);
      lq = log2_fixed(nm) - 6 * 4096 -
          2 * (log2_fixed(x) - 4 * 4096 - longint'(fparam.model.log2_xi1));
      q12 = 6 * lq + 4 * 4096;
      raw = (q12 + 2048) >>> 12;
      result.raw_clamped = raw < 0 || raw > 63;
      raw = clamp(raw, 0, 63);
    end

    result.raw = raw;

    // 9. clamps
    frame_qp = fparam.frame_qp;
    step = fparam.buf_step;
    qp = clamp(raw, frame_qp - 2, frame_qp + 2);
    inflight = wrap(alloc_total - longint'(issue.sample.fb_alloc_total), FBITS_W);
    pf = longint'(issue.sample.fullness) + inflight;
    if (pf > longint'(fparam.buf_high)) begin
      result.above_high = 1;
      if (qp < frame_qp + step) qp = frame_qp + step;
    end else if (pf < longint'(fparam.buf_low)) begin
      result.below_low = 1;
      if (qp > frame_qp - step) qp = frame_qp - step;
    end
    qp = clamp(qp, fparam.qp_min, fparam.qp_max);

    result.qp = int'(qp);
    result.status = (result.stat_clamped || result.block_over) ? STATUS_CLAMPED : STATUS_OK;
    result.err_clamped = result.status == STATUS_CLAMPED;
    result.alloc = b;

    // 10. update
    result.write = 1;
    result.sum_word.valid = 1'b1;
    result.sum_word.frame = req.frame;
    result.sum_word.alloc = FBITS_W'(wrap(a + b, FBITS_W));
    result.sum_word.sum_c = SUMC_W'(wrap(sum_c + c, SUMC_W));
    result.sum_word.sum_mad = (MAD_W + BLOCK_W)'((sums_valid ? longint'(fsum.sum_mad) : 0) + mad);
    result.sum_word.sum_vod = (VOD_W + BLOCK_W)'((sums_valid ? longint'(fsum.sum_vod) : 0) + vod);
    result.sum_word.sum_p0 = (P0_W + BLOCK_W)'((sums_valid ? longint'(fsum.sum_p0) : 0) + p0);
    result.sum_word.sum_qp = (QP_W + BLOCK_W)'((sums_valid ? longint'(fsum.sum_qp) : 0) + qp);
    result.sum_word.count = BLOCK_W'((sums_valid ? longint'(fsum.count) : 0) + 1);
    return result;
  endfunction

endpackage
