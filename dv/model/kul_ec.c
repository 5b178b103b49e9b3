// Macroblock layer syntax and its DPI entry for the entropy coder testbenches
#include <string.h>

#include "kul_dpi.h"
#include "kul_enc.h"

// coded_block_pattern by codeNum for chroma format 1 (intra, inter)
static const uint8_t cbp_by_code[48][2] = {
  {47, 0},  {31, 16}, {15, 1},  {0, 2},   {23, 4},  {27, 8},  {29, 32}, {30, 3},
  {7, 5},   {11, 10}, {13, 12}, {14, 15}, {39, 47}, {43, 7},  {45, 11}, {46, 13},
  {16, 14}, {3, 6},   {5, 9},   {10, 31}, {12, 35}, {19, 37}, {21, 42}, {26, 44},
  {28, 33}, {35, 34}, {37, 36}, {42, 40}, {44, 39}, {1, 43},  {2, 45},  {4, 46},
  {8, 17},  {17, 18}, {18, 20}, {20, 24}, {24, 19}, {6, 21},  {9, 26},  {22, 28},
  {25, 23}, {32, 27}, {33, 29}, {34, 30}, {36, 22}, {40, 25}, {38, 38}, {41, 41}};

static int cbp_code(int cbp, int intra) {
  for (int code = 0; code < 48; code++)
    if (cbp_by_code[code][intra ? 0 : 1] == cbp) return code;
  return 0;
}

static int blk_index(int bx, int by) {
  return 8 * (by >> 1) + 4 * (bx >> 1) + 2 * (by & 1) + (bx & 1);
}

static int nc_of(int avail_a, int na, int avail_b, int nb) {
  if (avail_a && avail_b) return (na + nb + 1) >> 1;
  if (avail_a) return na;
  if (avail_b) return nb;
  return 0;
}

// nC of a luma block from the totals already coded in this macroblock and the neighbours
static int nc_luma(const kul_ec_nb_t *nb, const int *cur, int blk) {
  int bx = kul_blk4x4_x[blk], by = kul_blk4x4_y[blk];
  int avail_a = bx > 0 || nb->avail_left, avail_b = by > 0 || nb->avail_up;
  int na = 0, nbv = 0;
  if (bx > 0)
    na = cur[blk_index(bx - 1, by)];
  else if (avail_a)
    na = nb->left_tc[blk_index(3, by)];
  if (by > 0)
    nbv = cur[blk_index(bx, by - 1)];
  else if (avail_b)
    nbv = nb->up_tc[blk_index(bx, 3)];
  return nc_of(avail_a, na, avail_b, nbv);
}

static int nc_chroma(const kul_ec_nb_t *nb, const int cur[2][4], int comp, int blk) {
  int bx = blk & 1, by = blk >> 1;
  int avail_a = bx > 0 || nb->avail_left, avail_b = by > 0 || nb->avail_up;
  int na = 0, nbv = 0;
  if (bx > 0)
    na = cur[comp][blk - 1];
  else if (avail_a)
    na = nb->left_ctc[comp][2 * by + 1];
  if (by > 0)
    nbv = cur[comp][blk - 2];
  else if (avail_b)
    nbv = nb->up_ctc[comp][2 + bx];
  return nc_of(avail_a, na, avail_b, nbv);
}

int kul_syntax_write(const kul_syntax_t *syn, const kul_ec_nb_t *nb, kul_bits_t *bw) {
  long start = bw->nbits;
  int offset = syn->p_pic ? 5 : 0;
  int type = syn->type;
  int cbp_luma = syn->cbp & 15, cbp_chroma = syn->cbp >> 4;
  int part_count = type == KUL_MB_P16X16 ? 1 : type == KUL_MB_P8X8 ? 4 : 2;

  if (type == KUL_MB_PSKIP) return 0;

  if (type == KUL_MB_IPCM) {
    kul_put_ue(bw, (uint32_t)(offset + 25));
    while (bw->nbits & 7) kul_put(bw, 0, 1);
    for (int k = 0; k < syn->nblk; k++)
      for (int i = 0; i < 16; i++) kul_put(bw, (uint32_t)syn->blk[k].level[i] & 0xff, 8);
    return (int)(bw->nbits - start);
  }

  // mb_type and prediction
  if (type == KUL_MB_I16X16) {
    kul_put_ue(bw, (uint32_t)(offset + 1 + syn->i16_mode + 4 * cbp_chroma + (cbp_luma ? 12 : 0)));
    kul_put_ue(bw, (uint32_t)syn->chroma_mode);
  } else if (type == KUL_MB_I4X4 || type == KUL_MB_I8X8) {
    kul_put_ue(bw, (uint32_t)offset);
    kul_put(bw, type == KUL_MB_I8X8, 1);
    for (int blk = 0; blk < (type == KUL_MB_I4X4 ? 16 : 4); blk++) {
      kul_put(bw, syn->prev_flag[blk] != 0, 1);
      if (!syn->prev_flag[blk]) kul_put(bw, (uint32_t)syn->rem_mode[blk], 3);
    }
    kul_put_ue(bw, (uint32_t)syn->chroma_mode);
  } else {
    kul_put_ue(bw, (uint32_t)(type - KUL_MB_P16X16));
    if (type == KUL_MB_P8X8)
      for (int k = 0; k < 4; k++) kul_put_ue(bw, 0);
    for (int i = 0; i < part_count; i++) {
      kul_put_se(bw, syn->mvd[i][0]);
      kul_put_se(bw, syn->mvd[i][1]);
    }
  }

  // Pattern, transform size and QP
  if (type != KUL_MB_I16X16) {
    int intra = type == KUL_MB_I4X4 || type == KUL_MB_I8X8;
    kul_put_ue(bw, (uint32_t)cbp_code(syn->cbp, intra));
    if (!intra && cbp_luma) kul_put(bw, (uint32_t)syn->t8, 1);
  }
  if (syn->cbp == 0 && type != KUL_MB_I16X16) return (int)(bw->nbits - start);
  kul_put_se(bw, syn->qp_delta);

  // Residual, each block's total recorded for the blocks after it
  int cur[16], cur_c[2][4];
  memset(cur, 0, sizeof(cur));
  memset(cur_c, 0, sizeof(cur_c));
  for (int k = 0; k < syn->nblk; k++) {
    const kul_blk_t *b = &syn->blk[k];
    switch (b->kind) {
      case KUL_BLK_LUMA_DC:
        kul_cavlc_write(bw, b->level, 16, nc_luma(nb, cur, 0));
        break;
      case KUL_BLK_LUMA_AC:
      case KUL_BLK_LUMA4X4: {
        int count = b->kind == KUL_BLK_LUMA_AC ? 15 : 16;
        kul_cavlc_write(bw, b->level, count, nc_luma(nb, cur, b->index & 15));
        cur[b->index & 15] = kul_cavlc_count(b->level, count);
        break;
      }
      case KUL_BLK_CHROMA_DC:
        kul_cavlc_write(bw, b->level, 4, -1);
        break;
      case KUL_BLK_CHROMA_AC: {
        int comp = (b->index >> 2) & 1, blk = b->index & 3;
        kul_cavlc_write(bw, b->level, 15, nc_chroma(nb, (const int(*)[4])cur_c, comp, blk));
        cur_c[comp][blk] = kul_cavlc_count(b->level, 15);
        break;
      }
      default:
        break;
    }
  }
  return (int)(bw->nbits - start);
}

// DPI entry: one macroblock as kul_ec codes it, with the pending mb_skip_run in front
int kul_ec_mb(const int mb[64], const int blocks[512], const int nb[50], char bits[8192]) {
  kul_syntax_t syn;
  kul_ec_nb_t state;
  kul_bits_t bw;

  memset(&syn, 0, sizeof(syn));
  syn.p_pic = mb[0];
  syn.type = mb[3];
  syn.t8 = mb[4];
  syn.i16_mode = mb[5];
  syn.chroma_mode = mb[6];
  syn.cbp = mb[7];
  syn.qp_delta = mb[8];
  for (int k = 0; k < 16; k++) {
    syn.prev_flag[k] = mb[9 + k];
    syn.rem_mode[k] = mb[25 + k];
  }
  for (int i = 0; i < 4; i++) {
    syn.mvd[i][0] = mb[41 + 2 * i];
    syn.mvd[i][1] = mb[42 + 2 * i];
  }
  syn.nblk = kul_clip3(0, KUL_MAX_BLOCKS, blocks[0]);
  for (int k = 0; k < syn.nblk; k++) {
    const int *b = blocks + 1 + 18 * k;
    syn.blk[k].kind = b[0];
    syn.blk[k].index = b[1];
    memcpy(syn.blk[k].level, b + 2, sizeof(syn.blk[k].level));
  }

  memset(&state, 0, sizeof(state));
  state.avail_left = nb[0];
  state.avail_up = nb[25];
  for (int k = 0; k < 16; k++) {
    state.left_tc[k] = nb[1 + k];
    state.up_tc[k] = nb[26 + k];
  }
  for (int k = 0; k < 8; k++) {
    state.left_ctc[k >> 2][k & 3] = nb[17 + k];
    state.up_ctc[k >> 2][k & 3] = nb[42 + k];
  }

  // The phase bits only place the I_PCM alignment and are not returned
  int phase = mb[2] & 7;
  kul_bits_init(&bw, 2048);
  kul_put(&bw, 0, phase);
  if (syn.type != KUL_MB_PSKIP) {
    if (syn.p_pic) kul_put_ue(&bw, (uint32_t)mb[1]);
    kul_syntax_write(&syn, &state, &bw);
  }
  int count = (int)bw.nbits - phase;
  for (int i = 0; i < count && i < 8192; i++) {
    long at = phase + i;
    bits[i] = (char)((bw.buf[at >> 3] >> (7 - (at & 7))) & 1);
  }
  kul_bits_free(&bw);
  return count;
}
