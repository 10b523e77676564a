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

function automatic real draw(int stream, int frame, int block, int salt);
  int unsigned h;
  h = mix32(mix32(mix32(mix32(tb_seed, salt), stream), frame), block);
  return real'(h) / 4294967296.0;
endfunction

// Draws of one clock edge, for the reset noise and the response backpressure.
function automatic int unsigned edge_draw(int salt, int index);
  return mix32(mix32(mix32(tb_seed, salt), 32'(total_edges)), index);
endfunction

function automatic int clamp_int(real value, int high);
  if (value <= 0.0) return 0;
  if (value >= real'(high)) return high;
  return int'($floor(value + 0.5));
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
    mad = 16 + int'($floor(385.0 * draw(stream, frame, block, 14)));
    vod = 100 + int'($floor(39901.0 * draw(stream, frame, block, 15)));
    p0 = int'($floor(256.0 * draw(stream, frame, block, 16)));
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
// The drifting plant follows the model's form with slowly drifting sigma, xi1 and xi2 and a 15%
// Gaussian-like noise per block. The steady plant has a negative intercept, so every fit
// bounds xi2, and a uniform noise of 5%.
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
  sigma = 1.0 + 0.15 * $sin(0.3 * f + 0.9 * s);
  xi1 = 128.0 * (1.0 + 0.2 * $sin(0.2 * f + 0.5 * s));
  xi2 = 6.0 * (1.0 + 0.5 * $sin(0.1 * f + s));
  mad_real = real'(item.mad) / 16.0;
  vod_real = real'(item.vod) / 16.0;
  if (stream_plant[s] == PLANT_UNIFORM) return 60 + int'($floor(181.0 * draw(s, f, v, 25)));
  if (stream_plant[s] == PLANT_STEADY) begin
    bits = 120.0 * $sqrt(($sqrt(vod_real) + $sqrt(mad_real)) / q_step) - 30.0;
    return clamp_int(bits * (0.95 + 0.1 * draw(s, f, v, 26)), (1 << BITS_W) - 1);
  end
  bits = xi1 * $sqrt((sigma * $sqrt(vod_real) + $sqrt(mad_real)) / q_step) + xi2;
  noise = (draw(s, f, v, 21) + draw(s, f, v, 22) + draw(s, f, v, 23) + draw(s, f, v, 24) - 2.0)
          * $sqrt(3.0);
  bits = bits * (1.0 + plant_noise * noise);
  return clamp_int(bits, (1 << BITS_W) - 1);
endfunction
