// Transforms, quantization, dequantization and the shared tables
#include <string.h>

#include "kul_dpi.h"
#include "kul_model.h"

const uint8_t kul_zigzag4x4[16] = {0, 1, 4, 8, 5, 2, 3, 6, 9, 12, 13, 10, 7, 11, 14, 15};

const uint8_t kul_zigzag8x8[64] = {
  0,  1,  8,  16, 9,  2,  3,  10, 17, 24, 32, 25, 18, 11, 4,  5,
  12, 19, 26, 33, 40, 48, 41, 34, 27, 20, 13, 6,  7,  14, 21, 28,
  35, 42, 49, 56, 57, 50, 43, 36, 29, 22, 15, 23, 30, 37, 44, 51,
  58, 59, 52, 45, 38, 31, 39, 46, 53, 60, 61, 54, 47, 55, 62, 63};

// Position of 4x4 block luma4x4BlkIdx in units of 4 samples
const uint8_t kul_blk4x4_x[16] = {0, 1, 0, 1, 2, 3, 2, 3, 0, 1, 0, 1, 2, 3, 2, 3};
const uint8_t kul_blk4x4_y[16] = {0, 0, 1, 1, 0, 0, 1, 1, 2, 2, 3, 3, 2, 2, 3, 3};

static const uint8_t lambda_table[52] = {
  1,  1,  1,  1,  1,  1,  1,  1,  1,  1,  1,  1,  1,  1,  1,  1,  1,  2,
  2,  2,  2,  3,  3,  3,  4,  4,  5,  5,  6,  7,  7,  8,  9,  10, 12, 13,
  15, 17, 19, 21, 23, 26, 30, 33, 37, 42, 47, 53, 59, 66, 74, 83};

int kul_lambda(int qp) { return lambda_table[kul_clip3(0, 51, qp)]; }

static const uint8_t qpc_table[22] = {29, 30, 31, 32, 32, 33, 34, 34, 35, 35, 36,
                                      36, 37, 37, 37, 38, 38, 38, 39, 39, 39, 39};

int kul_qpc(int qp, int offset) {
  int index = kul_clip3(0, 51, qp + offset);
  return index < 30 ? index : qpc_table[index - 30];
}

// Quantization multipliers and dequantization scales by QP % 6 and position class
static const int mf4[6][3] = {{13107, 5243, 8066}, {11916, 4660, 7490}, {10082, 4194, 6554},
                              {9362, 3647, 5825},  {8192, 3355, 5243},  {7282, 2893, 4559}};

static const int mf8[6][6] = {{13107, 11428, 20972, 12222, 16777, 15481},
                              {11916, 10826, 19174, 11058, 14980, 14290},
                              {10082, 8943, 15978, 9675, 12710, 11985},
                              {9362, 8228, 14913, 8931, 11984, 11259},
                              {8192, 7346, 13159, 7740, 10486, 9777},
                              {7282, 6428, 11570, 6830, 9118, 8640}};

static const int v4[6][3] = {{10, 16, 13}, {11, 18, 14}, {13, 20, 16},
                             {14, 23, 18}, {16, 25, 20}, {18, 29, 23}};

static const int v8[6][6] = {{20, 18, 32, 19, 25, 24}, {22, 19, 35, 21, 28, 26},
                             {26, 23, 42, 24, 33, 31}, {28, 25, 45, 26, 35, 33},
                             {32, 28, 51, 30, 40, 38}, {36, 32, 58, 34, 46, 43}};

static int class4(int i, int j) {
  if ((i & 1) == 0 && (j & 1) == 0) return 0;
  if ((i & 1) == 1 && (j & 1) == 1) return 1;
  return 2;
}

static int class8(int i, int j) {
  if ((i & 3) == 0 && (j & 3) == 0) return 0;
  if ((i & 1) == 1 && (j & 1) == 1) return 1;
  if ((i & 3) == 2 && (j & 3) == 2) return 2;
  if (((i & 3) == 0 && (j & 1) == 1) || ((i & 1) == 1 && (j & 3) == 0)) return 3;
  if (((i & 3) == 0 && (j & 3) == 2) || ((i & 3) == 2 && (j & 3) == 0)) return 4;
  return 5;
}

// Forward transforms

void kul_fwd4x4_blk(const int *in, int *out) {
  int tmp[16];
  for (int i = 0; i < 4; i++) {
    const int *x = in + 4 * i;
    int s03 = x[0] + x[3], s12 = x[1] + x[2], d03 = x[0] - x[3], d12 = x[1] - x[2];
    tmp[4 * i + 0] = s03 + s12;
    tmp[4 * i + 1] = 2 * d03 + d12;
    tmp[4 * i + 2] = s03 - s12;
    tmp[4 * i + 3] = d03 - 2 * d12;
  }
  for (int j = 0; j < 4; j++) {
    int x0 = tmp[j], x1 = tmp[4 + j], x2 = tmp[8 + j], x3 = tmp[12 + j];
    int s03 = x0 + x3, s12 = x1 + x2, d03 = x0 - x3, d12 = x1 - x2;
    out[j] = s03 + s12;
    out[4 + j] = 2 * d03 + d12;
    out[8 + j] = s03 - s12;
    out[12 + j] = d03 - 2 * d12;
  }
}

static void fwd8_1d(const int *x, int *y, int stride) {
  int x0 = x[0], x1 = x[stride], x2 = x[2 * stride], x3 = x[3 * stride];
  int x4 = x[4 * stride], x5 = x[5 * stride], x6 = x[6 * stride], x7 = x[7 * stride];
  int s07 = x0 + x7, s16 = x1 + x6, s25 = x2 + x5, s34 = x3 + x4;
  int a0 = s07 + s34, a1 = s16 + s25, a2 = s07 - s34, a3 = s16 - s25;
  int d07 = x0 - x7, d16 = x1 - x6, d25 = x2 - x5, d34 = x3 - x4;
  int a4 = d16 + d25 + (d07 + (d07 >> 1));
  int a5 = d07 - d34 - (d25 + (d25 >> 1));
  int a6 = d07 + d34 - (d16 + (d16 >> 1));
  int a7 = d16 - d25 + (d34 + (d34 >> 1));
  y[0] = a0 + a1;
  y[stride] = a4 + (a7 >> 2);
  y[2 * stride] = a2 + (a3 >> 1);
  y[3 * stride] = a5 + (a6 >> 2);
  y[4 * stride] = a0 - a1;
  y[5 * stride] = a6 - (a5 >> 2);
  y[6 * stride] = (a2 >> 1) - a3;
  y[7 * stride] = (a4 >> 2) - a7;
}

void kul_fwd8x8_blk(const int *in, int *out) {
  int tmp[64];
  for (int i = 0; i < 8; i++) fwd8_1d(in + 8 * i, tmp + 8 * i, 1);
  for (int j = 0; j < 8; j++) fwd8_1d(tmp + j, out + j, 8);
}

// Quantization

static int quant_one(int w, int mf, int f, int qbits) {
  long long mag = (long long)kul_abs(w) * mf + f;
  int level = (int)(mag >> qbits);
  return w < 0 ? -level : level;
}

void kul_quant4x4_blk(const int *coef, int qp, int intra, int *level) {
  int qbits = 15 + qp / 6;
  int f = intra ? (1 << qbits) / 3 : (1 << qbits) / 6;
  for (int k = 0; k < 16; k++)
    level[k] = quant_one(coef[k], mf4[qp % 6][class4(k >> 2, k & 3)], f, qbits);
}

void kul_quant8x8_blk(const int *coef, int qp, int intra, int *level) {
  int qbits = 16 + qp / 6;
  int f = intra ? (1 << qbits) / 3 : (1 << qbits) / 6;
  for (int k = 0; k < 64; k++)
    level[k] = quant_one(coef[k], mf8[qp % 6][class8(k >> 3, k & 7)], f, qbits);
}

void kul_luma_dc_quant_blk(const int *dc, int qp, int intra, int *level) {
  static const int h[4][4] = {{1, 1, 1, 1}, {1, 1, -1, -1}, {1, -1, -1, 1}, {1, -1, 1, -1}};
  int tmp[16];
  int qbits = 15 + qp / 6;
  int f = intra ? (1 << qbits) / 3 : (1 << qbits) / 6;
  for (int i = 0; i < 4; i++)
    for (int j = 0; j < 4; j++) {
      int s = 0;
      for (int k = 0; k < 4; k++) s += h[i][k] * dc[4 * k + j];
      tmp[4 * i + j] = s;
    }
  for (int i = 0; i < 4; i++)
    for (int j = 0; j < 4; j++) {
      int s = 0;
      for (int k = 0; k < 4; k++) s += tmp[4 * i + k] * h[k][j];
      level[4 * i + j] = quant_one((s + 1) >> 1, mf4[qp % 6][0], 2 * f, qbits + 1);
    }
}

void kul_chroma_dc_quant_blk(const int *dc, int qpc, int intra, int *level) {
  int qbits = 15 + qpc / 6;
  int f = intra ? (1 << qbits) / 3 : (1 << qbits) / 6;
  int y[4];
  y[0] = dc[0] + dc[1] + dc[2] + dc[3];
  y[1] = dc[0] - dc[1] + dc[2] - dc[3];
  y[2] = dc[0] + dc[1] - dc[2] - dc[3];
  y[3] = dc[0] - dc[1] - dc[2] + dc[3];
  for (int k = 0; k < 4; k++) level[k] = quant_one(y[k], mf4[qpc % 6][0], 2 * f, qbits + 1);
}

// Dequantization and inverse transforms (8.5)

void kul_luma_dc_dequant_blk(const int *level, int qp, int *dc) {
  static const int h[4][4] = {{1, 1, 1, 1}, {1, 1, -1, -1}, {1, -1, -1, 1}, {1, -1, 1, -1}};
  int tmp[16];
  int scale = 16 * v4[qp % 6][0];
  for (int i = 0; i < 4; i++)
    for (int j = 0; j < 4; j++) {
      int s = 0;
      for (int k = 0; k < 4; k++) s += h[i][k] * level[4 * k + j];
      tmp[4 * i + j] = s;
    }
  for (int i = 0; i < 4; i++)
    for (int j = 0; j < 4; j++) {
      int f = 0;
      for (int k = 0; k < 4; k++) f += tmp[4 * i + k] * h[k][j];
      if (qp >= 36)
        dc[4 * i + j] = f * scale * (1 << (qp / 6 - 6));
      else
        dc[4 * i + j] = (f * scale + (1 << (5 - qp / 6))) >> (6 - qp / 6);
    }
}

void kul_chroma_dc_dequant_blk(const int *level, int qpc, int *dc) {
  int scale = 16 * v4[qpc % 6][0];
  int f[4];
  f[0] = level[0] + level[1] + level[2] + level[3];
  f[1] = level[0] - level[1] + level[2] - level[3];
  f[2] = level[0] + level[1] - level[2] - level[3];
  f[3] = level[0] - level[1] - level[2] + level[3];
  for (int k = 0; k < 4; k++) dc[k] = (f[k] * scale * (1 << (qpc / 6))) >> 5;
}

static void inv4_1d(const int *d, int *out, int stride) {
  int d0 = d[0], d1 = d[stride], d2 = d[2 * stride], d3 = d[3 * stride];
  int e0 = d0 + d2, e1 = d0 - d2, e2 = (d1 >> 1) - d3, e3 = d1 + (d3 >> 1);
  out[0] = e0 + e3;
  out[stride] = e1 + e2;
  out[2 * stride] = e1 - e2;
  out[3 * stride] = e0 - e3;
}

void kul_residual4x4(const int *level, int qp, int use_dc, int dc, int *res) {
  int d[16], tmp[16], h[16];
  for (int k = 0; k < 16; k++) {
    int scale = 16 * v4[qp % 6][class4(k >> 2, k & 3)];
    if (qp >= 24)
      d[k] = level[k] * scale * (1 << (qp / 6 - 4));
    else
      d[k] = (level[k] * scale + (1 << (3 - qp / 6))) >> (4 - qp / 6);
  }
  if (use_dc) d[0] = dc;
  for (int i = 0; i < 4; i++) inv4_1d(d + 4 * i, tmp + 4 * i, 1);
  for (int j = 0; j < 4; j++) inv4_1d(tmp + j, h + j, 4);
  for (int k = 0; k < 16; k++) res[k] = (h[k] + 32) >> 6;
}

static void inv8_1d(const int *d, int *g, int stride) {
  int d0 = d[0], d1 = d[stride], d2 = d[2 * stride], d3 = d[3 * stride];
  int d4 = d[4 * stride], d5 = d[5 * stride], d6 = d[6 * stride], d7 = d[7 * stride];
  int e0 = d0 + d4;
  int e1 = -d3 + d5 - d7 - (d7 >> 1);
  int e2 = d0 - d4;
  int e3 = d1 + d7 - d3 - (d3 >> 1);
  int e4 = (d2 >> 1) - d6;
  int e5 = -d1 + d7 + d5 + (d5 >> 1);
  int e6 = d2 + (d6 >> 1);
  int e7 = d3 + d5 + d1 + (d1 >> 1);
  int f0 = e0 + e6;
  int f1 = e1 + (e7 >> 2);
  int f2 = e2 + e4;
  int f3 = e3 + (e5 >> 2);
  int f4 = e2 - e4;
  int f5 = (e3 >> 2) - e5;
  int f6 = e0 - e6;
  int f7 = e7 - (e1 >> 2);
  g[0] = f0 + f7;
  g[stride] = f2 + f5;
  g[2 * stride] = f4 + f3;
  g[3 * stride] = f6 + f1;
  g[4 * stride] = f6 - f1;
  g[5 * stride] = f4 - f3;
  g[6 * stride] = f2 - f5;
  g[7 * stride] = f0 - f7;
}

void kul_residual8x8(const int *level, int qp, int *res) {
  int d[64], tmp[64], m[64];
  for (int k = 0; k < 64; k++) {
    int scale = 16 * v8[qp % 6][class8(k >> 3, k & 7)];
    if (qp >= 36)
      d[k] = level[k] * scale * (1 << (qp / 6 - 6));
    else
      d[k] = (level[k] * scale + (1 << (5 - qp / 6))) >> (6 - qp / 6);
  }
  for (int i = 0; i < 8; i++) inv8_1d(d + 8 * i, tmp + 8 * i, 1);
  for (int j = 0; j < 8; j++) inv8_1d(tmp + j, m + j, 8);
  for (int k = 0; k < 64; k++) res[k] = (m[k] + 32) >> 6;
}

// DPI wrappers

void kul_scan4x4(const int raster[16], int scan[16]) {
  for (int k = 0; k < 16; k++) scan[k] = raster[kul_zigzag4x4[k]];
}

void kul_scan8x8(const int raster[64], int scan[64]) {
  for (int k = 0; k < 64; k++) scan[k] = raster[kul_zigzag8x8[k]];
}

void kul_fwd4x4(const int residual[16], int coef[16]) { kul_fwd4x4_blk(residual, coef); }
void kul_fwd8x8(const int residual[64], int coef[64]) { kul_fwd8x8_blk(residual, coef); }

void kul_quant4x4(const int coef[16], int qp, int intra, int level[16]) {
  kul_quant4x4_blk(coef, qp, intra, level);
}

void kul_quant8x8(const int coef[64], int qp, int intra, int level[64]) {
  kul_quant8x8_blk(coef, qp, intra, level);
}

void kul_luma_dc_quant(const int dc[16], int qp, int intra, int level[16]) {
  kul_luma_dc_quant_blk(dc, qp, intra, level);
}

void kul_chroma_dc_quant(const int dc[4], int qpc, int intra, int level[4]) {
  kul_chroma_dc_quant_blk(dc, qpc, intra, level);
}

int kul_chroma_qp(int qp, int offset) { return kul_qpc(qp, offset); }

void kul_luma_dc_dequant(const int level[16], int qp, int dc[16]) {
  kul_luma_dc_dequant_blk(level, qp, dc);
}

void kul_chroma_dc_dequant(const int level[4], int qpc, int dc[4]) {
  kul_chroma_dc_dequant_blk(level, qpc, dc);
}

void kul_recon4x4(const int pred[16], const int level[16], int qp, int use_dc, int dc,
                  int recon[16]) {
  int res[16];
  kul_residual4x4(level, qp, use_dc, dc, res);
  for (int k = 0; k < 16; k++) recon[k] = kul_clip1(pred[k] + res[k]);
}

void kul_recon8x8(const int pred[64], const int level[64], int qp, int recon[64]) {
  int res[64];
  kul_residual8x8(level, qp, res);
  for (int k = 0; k < 64; k++) recon[k] = kul_clip1(pred[k] + res[k]);
}
