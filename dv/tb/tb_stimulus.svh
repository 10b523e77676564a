// Hash-based draws keep every stream's stimulus and plant noise independent of the order in
// which the testbench asks for them, so a fault on one stream cannot shift another's numbers.
function automatic int unsigned mix32(int unsigned a, int unsigned b);
  int unsigned x;
  x = a ^ (b * 32'h9E3779B9) ^ 32'h7F4A7C15;
  x = x ^ (x >> 16);
  x = x * 32'h7FEB352D;
  x = x ^ (x >> 15);
  x = x * 32'h846CA68B;
  x = x ^ (x >> 16);
  return x;
endfunction

// The hash stays out of line in Verilator. Inlined into every call site of send_request and
// the plant, it took gigabytes of Verilator's memory.
function automatic real seeded_draw(int unsigned seed, int stream, int frame, int block,
                                   int salt);
  /* verilator no_inline_task */
  int unsigned h;
  h = mix32(mix32(mix32(mix32(seed, salt), stream), frame), block);
  return real'(h) / 4294967296.0;
endfunction

function automatic real draw(int stream, int frame, int block, int salt);
  return seeded_draw(tb_seed, stream, frame, block, salt);
endfunction

// Draws of one clock edge, for the reset noise and the response backpressure.
function automatic int unsigned edge_draw(int salt, int index);
  return mix32(mix32(mix32(tb_seed, salt), 32'(total_edges)), index);
endfunction

// Box-Muller on two draws. The first is turned into (0, 1] to keep the logarithm finite.
function automatic real normal_draw(int stream, int frame, int block, int salt);
  real radius;
  radius = $sqrt(-2.0 * $ln(1.0 - draw(stream, frame, block, salt)));
  return radius * $cos(2.0 * 3.141592653589793 * draw(stream, frame, block, salt + 1));
endfunction

function automatic int clamp_int(real value, int high);
  if (value <= 0.0) return 0;
  if (value >= real'(high)) return high;
  return int'($floor(value + 0.5));
endfunction

function automatic real clamp_real(real value, real low, real high);
  if (value < low) return low;
  if (value > high) return high;
  return value;
endfunction

// RANDOM-WALK PLANT
// Each frame's state is a step from the previous frame's, held within its limits, so the walk
// of a stream is laid out for all its frames before its traffic starts.
function automatic void prepare_walk(int s, int frames);
  walk_base[s].delete();
  walk_xi1[s].delete();
  walk_sigma[s].delete();
  walk_xi2[s].delete();
  walk_base[s][0] = 90.0;
  walk_xi1[s][0] = 120.0;
  walk_sigma[s][0] = 1.0;
  walk_xi2[s][0] = 5.0;
  for (int f = 1; f < frames; f++) begin
    walk_base[s][f] = clamp_real(walk_base[s][f - 1] * (1.0 + 0.03 * normal_draw(s, f, 0, 41)),
                                 20.0, 400.0);
    walk_xi1[s][f] = walk_xi1[s][f - 1] * (1.0 + 0.02 * normal_draw(s, f, 0, 43));
    walk_sigma[s][f] = clamp_real(walk_sigma[s][f - 1] * (1.0 + 0.02 * normal_draw(s, f, 0, 45)),
                                  0.5, 2.0);
    walk_xi2[s][f] = walk_xi2[s][f - 1] * (1.0 + 0.02 * normal_draw(s, f, 0, 47));
  end
endfunction

// MAD and VOD codes scatter by 0.7 to 1.3 around the frame's base, and P0 is uniform. This
// and spread_stats stay out of line in Verilator, like seeded_draw, because send_request inlines
// make_stats at every call site.
function automatic void walk_stats(input int unsigned seed, input real base, input int stream,
                                   input int frame, input int block, output int mad,
                                   output int vod, output int p0);
  /* verilator no_inline_task */
  mad = clamp_int(base * (0.7 + 0.6 * seeded_draw(seed, stream, frame, block, 14)), 16'hFFFF);
  vod = clamp_int(1.2 * base * base / 16.0 * (0.7 + 0.6 * seeded_draw(seed, stream, frame, block,
                                                                          15)), 24'hFFFFFF);
  p0 = $rtoi(256.0 * seeded_draw(seed, stream, frame, block, 16));
endfunction

// MAD, VOD and P0 codes uniform over most of their ranges
function automatic void spread_stats(input int unsigned seed, input int stream, input int frame,
                                     input int block, output int mad, output int vod,
                                     output int p0);
  /* verilator no_inline_task */
  mad = 16 + int'($floor(385.0 * seeded_draw(seed, stream, frame, block, 14)));
  vod = 100 + int'($floor(39901.0 * seeded_draw(seed, stream, frame, block, 15)));
  p0 = int'($floor(256.0 * seeded_draw(seed, stream, frame, block, 16)));
endfunction

function automatic void make_stats(input int stream, input int frame, input int block,
                                  output int mad, output int vod, output int p0);
  real texture;
  real drift;
  real spread;
  real mad_real;
  real vod_real;
  int rows;
  int row;
  int still;

  if (stream_pattern[stream] == PATTERN_SPREAD) begin
    spread_stats(tb_seed, stream, frame, block, mad, vod, p0);
    return;
  end

  if (walk_plant) begin
    walk_stats(tb_seed, walk_base[stream][frame], stream, frame, block, mad, vod, p0);
    return;
  end

  still = stream_pattern[stream] == PATTERN_STILL;
  texture = 2.0 + 10.0 * draw(stream, 0, 0, 11);
  drift = still ? 1.0 : 1.0 + 0.25 * $sin(0.7 * frame + stream);
  spread = 0.5 + draw(stream, still ? 0 : frame, block, 12);
  mad_real = texture * drift * spread;

  case (stream_pattern[stream])
    PATTERN_LETTERBOX: begin
      rows = (stream_blocks[stream] + stream_width[stream] - 1) / stream_width[stream];
      row = block / stream_width[stream];
      if (row < stream_bar_rows[stream] || row >= rows - stream_bar_rows[stream]) mad_real = 0.0;
    end
    PATTERN_FADE: begin
      if (frame >= stream_fade_frames[stream]) mad_real = 0.0;
      else mad_real = mad_real * real'(stream_fade_frames[stream] - frame)
                                 / real'(stream_fade_frames[stream]);
    end
    default: ;
  endcase

  vod_real = mad_real * mad_real * (1.0 + 0.6 * draw(stream, still ? 0 : frame, block, 13));
  mad = clamp_int(mad_real * 16.0, 16'hFFFF);
  vod = clamp_int(vod_real * 16.0, 24'hFFFFFF);
  p0 = clamp_int(255.0 * $exp(-mad_real / 6.0), 255);
endfunction

// ENTROPY-CODER PLANT
// Bits follow the model's form with 15% noise per block. Sigma, xi1 and xi2 drift slowly along
// sines with a Gaussian-like noise, or follow the random walk with a normal noise. The steady plant
// has a negative intercept, so every fit bounds xi2, and a uniform noise of 5%.
function automatic int plant_bits(block_item item, int qp);
  real q_step;
  real sigma;
  real xi1;
  real xi2;
  real mad_real;
  real vod_real;
  real bits;
  real noise;
  int s;
  int f;
  int v;

  s = item.stream;
  f = item.frame;
  v = item.block;
  q_step = $pow(2.0, (real'(qp) - 4.0) / 6.0);
  if (walk_plant) begin
    sigma = walk_sigma[s][f];
    xi1 = walk_xi1[s][f];
    xi2 = walk_xi2[s][f];
    noise = normal_draw(s, f, v, 21);
  end else begin
    sigma = 1.0 + 0.15 * $sin(0.3 * f + 0.9 * s);
    xi1 = 128.0 * (1.0 + 0.2 * $sin(0.2 * f + 0.5 * s));
    xi2 = 6.0 * (1.0 + 0.5 * $sin(0.1 * f + s));
    noise = (draw(s, f, v, 21) + draw(s, f, v, 22) + draw(s, f, v, 23) + draw(s, f, v, 24) - 2.0)
            * $sqrt(3.0);
  end
  mad_real = real'(item.mad) / 16.0;
  vod_real = real'(item.vod) / 16.0;
  if (stream_plant[s] == PLANT_UNIFORM) return 60 + int'($floor(181.0 * draw(s, f, v, 25)));
  if (stream_plant[s] == PLANT_STEADY) begin
    bits = 120.0 * $sqrt(($sqrt(vod_real) + $sqrt(mad_real)) / q_step) - 30.0;
    return clamp_int(bits * (0.95 + 0.1 * draw(s, f, v, 26)), (1 << BITS_W) - 1);
  end
  bits = xi1 * $sqrt((sigma * $sqrt(vod_real) + $sqrt(mad_real)) / q_step) + xi2;
  bits = bits * (1.0 + plant_noise * noise);
  return clamp_int(bits, (1 << BITS_W) - 1);
endfunction
