// Bit writer, Exp-Golomb, CAVLC residual coding and emulation prevention
#include <stdlib.h>
#include <string.h>

#include "kul_dpi.h"
#include "kul_model.h"

// Bit writer

void kul_bits_init(kul_bits_t *bw, long cap_bytes) {
  bw->buf = (uint8_t *)calloc((size_t)cap_bytes, 1);
  bw->cap = cap_bytes;
  bw->nbits = 0;
}

void kul_bits_free(kul_bits_t *bw) {
  free(bw->buf);
  bw->buf = NULL;
  bw->cap = 0;
  bw->nbits = 0;
}

void kul_bits_reset(kul_bits_t *bw) {
  memset(bw->buf, 0, (size_t)((bw->nbits + 7) >> 3));
  bw->nbits = 0;
}

static void kul_bits_grow(kul_bits_t *bw, long need_bits) {
  long need = (need_bits >> 3) + 8;
  if (need <= bw->cap) return;
  long cap = bw->cap * 2;
  if (cap < need) cap = need * 2;
  bw->buf = (uint8_t *)realloc(bw->buf, (size_t)cap);
  memset(bw->buf + bw->cap, 0, (size_t)(cap - bw->cap));
  bw->cap = cap;
}

void kul_put(kul_bits_t *bw, uint32_t value, int len) {
  kul_bits_grow(bw, bw->nbits + len);
  for (int i = len - 1; i >= 0; i--) {
    if ((value >> i) & 1) bw->buf[bw->nbits >> 3] |= (uint8_t)(0x80 >> (bw->nbits & 7));
    bw->nbits++;
  }
}

int kul_bitlen(long long value) {
  int n = 0;
  while (value > 0) {
    n++;
    value >>= 1;
  }
  return n;
}

int kul_ue_len(uint32_t value) { return 2 * (kul_bitlen((long long)value + 1) - 1) + 1; }

int kul_se_len(int value) {
  return value > 0 ? kul_ue_len((uint32_t)(2 * value - 1)) : kul_ue_len((uint32_t)(-2 * value));
}

void kul_put_ue(kul_bits_t *bw, uint32_t value) {
  int n = kul_bitlen((long long)value + 1);
  kul_put(bw, 0, n - 1);
  kul_put(bw, value + 1, n);
}

void kul_put_se(kul_bits_t *bw, int value) {
  kul_put_ue(bw, value > 0 ? (uint32_t)(2 * value - 1) : (uint32_t)(-2 * value));
}

void kul_put_trailing(kul_bits_t *bw) {
  kul_put(bw, 1, 1);
  while (bw->nbits & 7) kul_put(bw, 0, 1);
}

// Code tables of 9.2, typed as the standard's bit strings

static const char *const coeff_token_code[5][17][4] = {
  // 0 <= nC < 2
  {{"1"},
   {"000101", "01"},
   {"00000111", "000100", "001"},
   {"000000111", "00000110", "0000101", "00011"},
   {"0000000111", "000000110", "00000101", "000011"},
   {"00000000111", "0000000110", "000000101", "0000100"},
   {"0000000001111", "00000000110", "0000000101", "00000100"},
   {"0000000001011", "0000000001110", "00000000101", "000000100"},
   {"0000000001000", "0000000001010", "0000000001101", "0000000100"},
   {"00000000001111", "00000000001110", "0000000001001", "00000000100"},
   {"00000000001011", "00000000001010", "00000000001101", "0000000001100"},
   {"000000000001111", "000000000001110", "00000000001001", "00000000001100"},
   {"000000000001011", "000000000001010", "000000000001101", "00000000001000"},
   {"0000000000001111", "000000000000001", "000000000001001", "000000000001100"},
   {"0000000000001011", "0000000000001110", "0000000000001101", "000000000001000"},
   {"0000000000000111", "0000000000001010", "0000000000001001", "0000000000001100"},
   {"0000000000000100", "0000000000000110", "0000000000000101", "0000000000001000"}},
  // 2 <= nC < 4
  {{"11"},
   {"001011", "10"},
   {"000111", "00111", "011"},
   {"0000111", "001010", "001001", "0101"},
   {"00000111", "000110", "000101", "0100"},
   {"00000100", "0000110", "0000101", "00110"},
   {"000000111", "00000110", "00000101", "001000"},
   {"00000001111", "000000110", "000000101", "000100"},
   {"00000001011", "00000001110", "00000001101", "0000100"},
   {"000000001111", "00000001010", "00000001001", "000000100"},
   {"000000001011", "000000001110", "000000001101", "00000001100"},
   {"000000001000", "000000001010", "000000001001", "00000001000"},
   {"0000000001111", "0000000001110", "0000000001101", "000000001100"},
   {"0000000001011", "0000000001010", "0000000001001", "0000000001100"},
   {"0000000000111", "00000000001011", "0000000000110", "0000000001000"},
   {"00000000001001", "00000000001000", "00000000001010", "0000000000001"},
   {"00000000000111", "00000000000110", "00000000000101", "00000000000100"}},
  // 4 <= nC < 8
  {{"1111"},
   {"001111", "1110"},
   {"001011", "01111", "1101"},
   {"001000", "01100", "01110", "1100"},
   {"0001111", "01010", "01011", "1011"},
   {"0001011", "01000", "01001", "1010"},
   {"0001001", "001110", "001101", "1001"},
   {"0001000", "001010", "001001", "1000"},
   {"00001111", "0001110", "0001101", "01101"},
   {"00001011", "00001110", "0001010", "001100"},
   {"000001111", "00001010", "00001101", "0001100"},
   {"000001011", "000001110", "00001001", "00001100"},
   {"000001000", "000001010", "000001101", "00001000"},
   {"0000001101", "000000111", "000001001", "000001100"},
   {"0000001001", "0000001100", "0000001011", "0000001010"},
   {"0000000101", "0000001000", "0000000111", "0000000110"},
   {"0000000001", "0000000100", "0000000011", "0000000010"}},
  // 8 <= nC is a fixed-length code, built below
  {{NULL}},
  // nC == -1
  {{"01"},
   {"000111", "1"},
   {"000100", "000110", "001"},
   {"000011", "0000011", "0000010", "000101"},
   {"000010", "00000011", "00000010", "0000000"}},
};

static const char *const total_zeros_code[16][16] = {
  {NULL},
  {"1", "011", "010", "0011", "0010", "00011", "00010", "000011", "000010", "0000011",
   "0000010", "00000011", "00000010", "000000011", "000000010", "000000001"},
  {"111", "110", "101", "100", "011", "0101", "0100", "0011", "0010", "00011", "00010",
   "000011", "000010", "000001", "000000"},
  {"0101", "111", "110", "101", "0100", "0011", "100", "011", "0010", "00011", "00010",
   "000001", "00001", "000000"},
  {"00011", "111", "0101", "0100", "110", "101", "100", "0011", "011", "0010", "00010",
   "00001", "00000"},
  {"0101", "0100", "0011", "111", "110", "101", "100", "011", "0010", "00001", "0001",
   "00000"},
  {"000001", "00001", "111", "110", "101", "100", "011", "010", "0001", "001", "000000"},
  {"000001", "00001", "101", "100", "011", "11", "010", "0001", "001", "000000"},
  {"000001", "0001", "00001", "011", "11", "10", "010", "001", "000000"},
  {"000001", "000000", "0001", "11", "10", "001", "01", "00001"},
  {"00001", "00000", "001", "11", "10", "01", "0001"},
  {"0000", "0001", "001", "010", "1", "011"},
  {"0000", "0001", "01", "1", "001"},
  {"000", "001", "1", "01"},
  {"00", "01", "1"},
  {"0", "1"},
};

static const char *const total_zeros_dc_code[4][4] = {
  {NULL},
  {"1", "01", "001", "000"},
  {"1", "01", "00"},
  {"1", "0"},
};

static const char *const run_before_code[8][15] = {
  {NULL},
  {"1", "0"},
  {"1", "01", "00"},
  {"11", "10", "01", "00"},
  {"11", "10", "01", "001", "000"},
  {"11", "10", "011", "010", "001", "000"},
  {"11", "000", "001", "011", "010", "101", "100"},
  {"111", "110", "101", "100", "011", "010", "001", "0001", "00001", "000001", "0000001",
   "00000001", "000000001", "0000000001", "00000000001"},
};

static void put_code(kul_bits_t *bw, const char *code) {
  for (const char *c = code; *c; c++) kul_put(bw, (uint32_t)(*c - '0'), 1);
}

static void put_coeff_token(kul_bits_t *bw, int nc, int total, int ones) {
  if (nc >= 8) {
    if (total == 0)
      kul_put(bw, 3, 6);
    else
      kul_put(bw, (uint32_t)(((total - 1) << 2) | ones), 6);
    return;
  }
  int table = nc < 0 ? 4 : nc < 2 ? 0 : nc < 4 ? 1 : 2;
  put_code(bw, coeff_token_code[table][total][ones]);
}

// level_prefix and level_suffix for one levelCode
static void put_level(kul_bits_t *bw, int level_code, int suffix_length) {
  int base15 = (15 << suffix_length) + (suffix_length == 0 ? 15 : 0);
  if (suffix_length == 0 && level_code < 14) {
    kul_put(bw, 1, level_code + 1);
  } else if (suffix_length == 0 && level_code < 30) {
    kul_put(bw, 1, 15);
    kul_put(bw, (uint32_t)(level_code - 14), 4);
  } else if (suffix_length > 0 && level_code < (15 << suffix_length)) {
    kul_put(bw, 1, (level_code >> suffix_length) + 1);
    kul_put(bw, (uint32_t)(level_code & ((1 << suffix_length) - 1)), suffix_length);
  } else {
    // Escape with level_prefix 15 and above (High profile)
    int prefix = 15;
    int base = base15;
    while (level_code - base >= (1 << (prefix - 3))) {
      prefix++;
      base = base15 + (1 << (prefix - 3)) - 4096;
    }
    kul_put(bw, 1, prefix + 1);
    kul_put(bw, (uint32_t)(level_code - base), prefix - 3);
  }
}

int kul_cavlc_count(const int *level, int max_num_coeff) {
  int total = 0;
  for (int i = 0; i < max_num_coeff; i++) total += level[i] != 0;
  return total;
}

int kul_cavlc_write(kul_bits_t *bw, const int *level, int max_num_coeff, int nc) {
  long start = bw->nbits;
  int values[16];
  int runs[16];
  int total = 0;
  int zeros = 0;

  // Collect levels from the highest frequency down
  for (int i = max_num_coeff - 1; i >= 0; i--) {
    if (level[i] != 0) {
      values[total] = level[i];
      runs[total] = 0;
      total++;
    } else if (total > 0) {
      runs[total - 1]++;
    }
  }
  for (int i = 0; i < total; i++) zeros += runs[i];

  int ones = 0;
  while (ones < total && ones < 3 && kul_abs(values[ones]) == 1) ones++;

  put_coeff_token(bw, nc, total, ones);
  if (total == 0) return (int)(bw->nbits - start);

  // Trailing ones and levels
  for (int i = 0; i < ones; i++) kul_put(bw, values[i] < 0, 1);
  int suffix_length = (total > 10 && ones < 3) ? 1 : 0;
  for (int i = ones; i < total; i++) {
    int value = values[i];
    int level_code = value > 0 ? 2 * value - 2 : -2 * value - 1;
    if (i == ones && ones < 3) level_code -= 2;
    put_level(bw, level_code, suffix_length);
    if (suffix_length == 0) suffix_length = 1;
    if (kul_abs(value) > (3 << (suffix_length - 1)) && suffix_length < 6) suffix_length++;
  }

  // total_zeros and run_before
  if (total < max_num_coeff) {
    if (max_num_coeff == 4)
      put_code(bw, total_zeros_dc_code[total][zeros]);
    else
      put_code(bw, total_zeros_code[total][zeros]);
  }
  int zeros_left = zeros;
  for (int i = 0; i < total - 1 && zeros_left > 0; i++) {
    put_code(bw, run_before_code[zeros_left > 6 ? 7 : zeros_left][runs[i]]);
    zeros_left -= runs[i];
  }
  return (int)(bw->nbits - start);
}

// Emulation prevention

long kul_ep_copy(const uint8_t *in, long n, uint8_t *out) {
  long m = 0;
  int zeros = 0;
  for (long i = 0; i < n; i++) {
    if (zeros >= 2 && in[i] <= 3) {
      out[m++] = 3;
      zeros = 0;
    }
    out[m++] = in[i];
    zeros = in[i] == 0 ? zeros + 1 : 0;
  }
  return m;
}

// DPI wrappers

static int bits_out(const kul_bits_t *bw, char *bits, int cap) {
  int n = (int)bw->nbits;
  for (int i = 0; i < n && i < cap; i++) bits[i] = (char)((bw->buf[i >> 3] >> (7 - (i & 7))) & 1);
  return n;
}

int kul_cavlc_block(const int level[16], int max_num_coeff, int nc, char bits[1024]) {
  kul_bits_t bw;
  kul_bits_init(&bw, 256);
  kul_cavlc_write(&bw, level, max_num_coeff, nc);
  int n = bits_out(&bw, bits, 1024);
  kul_bits_free(&bw);
  return n;
}

int kul_total_coeff(const int level[16], int max_num_coeff) {
  return kul_cavlc_count(level, max_num_coeff);
}

int kul_ue_bits(int value, char bits[64]) {
  kul_bits_t bw;
  kul_bits_init(&bw, 16);
  kul_put_ue(&bw, (uint32_t)value);
  int n = bits_out(&bw, bits, 64);
  kul_bits_free(&bw);
  return n;
}

int kul_se_bits(int value, char bits[64]) {
  kul_bits_t bw;
  kul_bits_init(&bw, 16);
  kul_put_se(&bw, value);
  int n = bits_out(&bw, bits, 64);
  kul_bits_free(&bw);
  return n;
}

int kul_emulation_prevent(const char rbsp[4096], int length, char out[6144]) {
  return (int)kul_ep_copy((const uint8_t *)rbsp, length, (uint8_t *)out);
}
