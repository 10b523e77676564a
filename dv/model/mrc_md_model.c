#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mrc_md_model.h"

// ARITHMETIC CONSTANTS
static const int core_transform[4][4] = {
    {64, 64, 64, 64}, {83, 36, -36, -83}, {64, -64, -64, 64}, {36, -83, 83, -36}};
static const long long quant_scale[6] = {26214, 23302, 20560, 18396, 16384, 14564};
static const long long dequant_scale[6] = {40, 45, 51, 57, 64, 72};
static const long long mantissa[3] = {16384, 20643, 26008};
static const int zigzag[16] = {0, 1, 4, 8, 5, 2, 3, 6, 9, 12, 13, 10, 7, 11, 14, 15};
static const int chroma_qp_table[14] = {29, 30, 31, 32, 33, 33, 34, 34, 35, 35, 36, 36, 37, 37};

// Offsets of the tables inside a rate set
enum { RATE_CBF0 = 0, RATE_CBF1 = 1, RATE_LAST = 2, RATE_SIG = 18, RATE_ZERO = 34, RATE_MAG = 50,
       RATE_SET_SIZE = 66 };

// HELPERS
static long long shift_floor(long long value, int shift) {
  return value >= 0 ? value >> shift : ~((~value) >> shift);
}

static long long clip(long long value, long long low, long long high) {
  return value < low ? low : (value > high ? high : value);
}

static long long clip16(long long value) { return clip(value, -32768, 32767); }

static int floor_div3(int x) { return x >= 0 ? x / 3 : -((2 - x) / 3); }

static int floor_log2(long long value) {
  int result = 0;
  while (value > 1) {
    value >>= 1;
    result++;
  }
  return result;
}

// Value times 2^(x/3), rounded, for x of -12 or more.
static long long third_power(long long value, int x) {
  int e = floor_div3(x);
  int m = x - 3 * e;
  return (value * mantissa[m] * (1LL << (e + 4)) + (1LL << 17)) >> 18;
}

// 4X4 FUNCTIONS
void mdm_forward(const int* residual, int* coef) {
  long long rows[4][4];

  for (int r = 0; r < 4; r++)
    for (int k = 0; k < 4; k++) {
      long long sum = 0;
      for (int c = 0; c < 4; c++) sum += core_transform[k][c] * (long long)residual[4 * r + c];
      rows[r][k] = shift_floor(sum + 1, 1);
    }

  for (int k = 0; k < 4; k++)
    for (int l = 0; l < 4; l++) {
      long long sum = 0;
      for (int r = 0; r < 4; r++) sum += core_transform[k][r] * rows[r][l];
      coef[4 * k + l] = (int)clip16(shift_floor(sum + 128, 8));
    }
}

void mdm_quantize(const int* coef, int qp, int rounding, int skip, int* level) {
  int period = qp / 6;

  for (int i = 0; i < 16; i++) {
    long long magnitude = coef[i] < 0 ? -(long long)coef[i] : coef[i];
    long long value = (magnitude * quant_scale[qp % 6] + ((long long)rounding << (10 + period))) >>
                      (19 + period);
    if (coef[i] < 0) value = -value;
    level[i] = skip ? 0 : (int)clip16(value);
  }
}

void mdm_dequantize(const int* level, int qp, int* dequant) {
  long long scale = 16 * dequant_scale[qp % 6] * (1LL << (qp / 6));

  for (int i = 0; i < 16; i++) dequant[i] = (int)clip16(shift_floor(level[i] * scale + 16, 5));
}

void mdm_inverse(const int* dequant, int* recon) {
  long long columns[4][4];

  for (int r = 0; r < 4; r++)
    for (int l = 0; l < 4; l++) {
      long long sum = 0;
      for (int k = 0; k < 4; k++) sum += core_transform[k][r] * (long long)dequant[4 * k + l];
      columns[r][l] = clip16(shift_floor(sum + 64, 7));
    }

  for (int r = 0; r < 4; r++)
    for (int c = 0; c < 4; c++) {
      long long sum = 0;
      for (int l = 0; l < 4; l++) sum += core_transform[l][c] * columns[r][l];
      recon[4 * r + c] = (int)clip16(shift_floor(sum + 2048, 12));
    }
}

long long mdm_sse(const int* residual, const int* recon) {
  long long sum = 0;
  for (int i = 0; i < 16; i++) {
    long long error = (long long)residual[i] - recon[i];
    sum += error * error;
  }
  return sum;
}

int mdm_block_rate(const int* level, const int* rate_set) {
  int last = -1;
  int rate;

  for (int k = 0; k < 16; k++)
    if (level[zigzag[k]] != 0) last = k;
  if (last < 0) return rate_set[RATE_CBF0];

  rate = rate_set[RATE_CBF1] + rate_set[RATE_LAST + last];
  for (int k = 0; k <= last; k++) {
    int magnitude = abs(level[zigzag[k]]);
    if (magnitude == 0) {
      rate += rate_set[RATE_ZERO + k];
      continue;
    }
    rate += rate_set[RATE_SIG + k] + rate_set[RATE_MAG + (magnitude < 16 ? magnitude : 16) - 1];
    if (magnitude >= 16) rate += 32 * floor_log2(magnitude - 15);
  }
  return rate;
}

int mdm_chroma_qp(int qp, int offset) {
  int index = (int)clip(qp + offset, 0, 57);
  if (index < 30) return index;
  if (index > 43) return index - 6;
  return chroma_qp_table[index - 30];
}

long long mdm_lambda(int factor, int qp) { return third_power(factor, qp - 12); }

long long mdm_weight(long long distortion, int qp_difference) {
  return third_power(distortion, qp_difference);
}

void mdm_lane(const int* residual, int qp, int rounding, int skip, const int* rate_set,
              long long* sse, int* rate, int* cbf, int* zeros) {
  int coef[16], level[16], dequant[16], recon[16];
  int count = 0;

  mdm_forward(residual, coef);
  mdm_quantize(coef, qp, rounding, skip, level);
  mdm_dequantize(level, qp, dequant);
  mdm_inverse(dequant, recon);
  *sse = mdm_sse(residual, recon);

  for (int i = 0; i < 16; i++)
    if (level[i] == 0) count++;
  *zeros = count;
  *cbf = count < 16;
  *rate = skip ? 0 : mdm_block_rate(level, rate_set);
}
