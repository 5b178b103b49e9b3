// Deblocking filter of one macroblock (8.7), frame macroblocks only
#include <string.h>

#include "kul_dpi.h"
#include "kul_model.h"

static const uint8_t alpha_table[52] = {
  0,  0,  0,  0,  0,  0,  0,  0,  0,  0,  0,  0,  0,   0,   0,   0,   4,   4,
  5,  6,  7,  8,  9,  10, 12, 13, 15, 17, 20, 22, 25,  28,  32,  36,  40,  45,
  50, 56, 63, 71, 80, 90, 101, 113, 127, 144, 162, 182, 203, 226, 255, 255};

static const uint8_t beta_table[52] = {
  0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0,  0,  0,  0,  0,  0,  2,  2,  2,  3,  3,  3,  3,  4,  4,  4,
  6, 6, 7, 7, 8, 8, 9, 9, 10, 10, 11, 11, 12, 12, 13, 13, 14, 14, 15, 15, 16, 16, 17, 17, 18, 18};

static const uint8_t tc0_table[52][3] = {
  {0, 0, 0},   {0, 0, 0},   {0, 0, 0},   {0, 0, 0},   {0, 0, 0},    {0, 0, 0},   {0, 0, 0},
  {0, 0, 0},   {0, 0, 0},   {0, 0, 0},   {0, 0, 0},   {0, 0, 0},    {0, 0, 0},   {0, 0, 0},
  {0, 0, 0},   {0, 0, 0},   {0, 0, 0},   {0, 0, 1},   {0, 0, 1},    {0, 0, 1},   {0, 0, 1},
  {0, 1, 1},   {0, 1, 1},   {1, 1, 1},   {1, 1, 1},   {1, 1, 1},    {1, 1, 1},   {1, 1, 2},
  {1, 1, 2},   {1, 1, 2},   {1, 1, 2},   {1, 2, 3},   {1, 2, 3},    {2, 2, 3},   {2, 2, 4},
  {2, 3, 4},   {2, 3, 4},   {3, 3, 5},   {3, 4, 6},   {3, 4, 6},    {4, 5, 7},   {4, 5, 8},
  {4, 6, 9},   {5, 7, 10},  {6, 8, 11},  {6, 8, 13},  {7, 10, 14},  {8, 11, 16}, {9, 12, 18},
  {10, 13, 20}, {11, 15, 23}, {13, 17, 25}};

#define LUMA_AT(r, c) ((r + 4) * 20 + (c + 4))
#define CHROMA_AT(plane, r, c) (400 + 100 * (plane) + (r + 2) * 10 + (c + 2))

// Filter one line of samples across an edge. s points at q0, step moves away from the edge.
static void filter_line(int *area, int q0, int step, int bs, int index_a, int index_b,
                        int chroma) {
  int alpha = alpha_table[index_a];
  int beta = beta_table[index_b];
  int p0 = area[q0 - step], p1 = area[q0 - 2 * step];
  int q0v = area[q0], q1 = area[q0 + step];
  if (!(bs > 0 && kul_abs(p0 - q0v) < alpha && kul_abs(p1 - p0) < beta &&
        kul_abs(q1 - q0v) < beta))
    return;
  int p2 = chroma ? 0 : area[q0 - 3 * step];
  int q2 = chroma ? 0 : area[q0 + 2 * step];
  int ap = kul_abs(p2 - p0), aq = kul_abs(q2 - q0v);

  if (bs < 4) {
    int tc0 = tc0_table[index_a][bs - 1];
    int tc = chroma ? tc0 + 1 : tc0 + (ap < beta) + (aq < beta);
    int delta = kul_clip3(-tc, tc, (((q0v - p0) * 4) + (p1 - q1) + 4) >> 3);
    area[q0 - step] = kul_clip1(p0 + delta);
    area[q0] = kul_clip1(q0v - delta);
    if (!chroma && ap < beta)
      area[q0 - 2 * step] = p1 + kul_clip3(-tc0, tc0, (p2 + ((p0 + q0v + 1) >> 1) - (p1 * 2)) >> 1);
    if (!chroma && aq < beta)
      area[q0 + step] = q1 + kul_clip3(-tc0, tc0, (q2 + ((p0 + q0v + 1) >> 1) - (q1 * 2)) >> 1);
    return;
  }

  int strong = kul_abs(p0 - q0v) < ((alpha >> 2) + 2);
  if (!chroma && ap < beta && strong) {
    int p3 = area[q0 - 4 * step];
    area[q0 - step] = (p2 + 2 * p1 + 2 * p0 + 2 * q0v + q1 + 4) >> 3;
    area[q0 - 2 * step] = (p2 + p1 + p0 + q0v + 2) >> 2;
    area[q0 - 3 * step] = (2 * p3 + 3 * p2 + p1 + p0 + q0v + 4) >> 3;
  } else {
    area[q0 - step] = (2 * p1 + p0 + q1 + 2) >> 2;
  }
  if (!chroma && aq < beta && strong) {
    int q3 = area[q0 + 3 * step];
    area[q0] = (p1 + 2 * p0 + 2 * q0v + 2 * q1 + q2 + 4) >> 3;
    area[q0 + step] = (p0 + q0v + q1 + q2 + 2) >> 2;
    area[q0 + 2 * step] = (2 * q3 + 3 * q2 + q1 + q0v + p0 + 4) >> 3;
  } else {
    area[q0] = (2 * q1 + q0v + p1 + 2) >> 2;
  }
}

static int block_nz(const kul_dbf_rec_t *rec, int bx, int by) {
  if (rec->t8) {
    int x8 = bx & 2, y8 = by & 2;
    int mask = (1 << (4 * y8 + x8)) | (1 << (4 * y8 + x8 + 1)) | (1 << (4 * y8 + x8 + 4)) |
               (1 << (4 * y8 + x8 + 5));
    return (rec->nz & mask) != 0;
  }
  return (rec->nz >> (4 * by + bx)) & 1;
}

// Boundary strength between block (pbx, pby) of p and block (qbx, qby) of q
static int strength(const kul_dbf_rec_t *p, int pbx, int pby, const kul_dbf_rec_t *q, int qbx,
                    int qby, int mb_edge) {
  if (p->intra || q->intra) return mb_edge ? 4 : 3;
  if (block_nz(p, pbx, pby) || block_nz(q, qbx, qby)) return 2;
  const int *mp = p->mv[(pby >> 1) * 2 + (pbx >> 1)];
  const int *mq = q->mv[(qby >> 1) * 2 + (qbx >> 1)];
  if (kul_abs(mp[0] - mq[0]) >= 4 || kul_abs(mp[1] - mq[1]) >= 4) return 1;
  return 0;
}

void kul_deblock_area(int *area, const kul_dbf_rec_t *cur, const kul_dbf_rec_t *left,
                      const kul_dbf_rec_t *up, int avail_left, int avail_up, int alpha_div2,
                      int beta_div2, int chroma_offset) {
  int offset_a = alpha_div2 * 2, offset_b = beta_div2 * 2;

  for (int dir = 0; dir < 2; dir++) {
    const kul_dbf_rec_t *nb = dir == 0 ? left : up;
    int nb_avail = dir == 0 ? avail_left : avail_up;
    for (int edge = 0; edge < 4; edge++) {
      if (edge == 0 && !nb_avail) continue;
      if (edge != 0 && cur->t8 && (edge & 1)) continue;
      const kul_dbf_rec_t *p = edge == 0 ? nb : cur;
      int qp_p = p->qp;
      int qp_av = (qp_p + cur->qp + 1) >> 1;
      int index_a = kul_clip3(0, 51, qp_av + offset_a);
      int index_b = kul_clip3(0, 51, qp_av + offset_b);
      int bs[4];
      for (int k = 0; k < 4; k++) {
        int qbx = dir == 0 ? edge : k, qby = dir == 0 ? k : edge;
        int pbx = dir == 0 ? (edge == 0 ? 3 : edge - 1) : k;
        int pby = dir == 0 ? k : (edge == 0 ? 3 : edge - 1);
        bs[k] = strength(p, pbx, pby, cur, qbx, qby, edge == 0);
      }

      // Luma
      for (int k = 0; k < 16; k++) {
        int q0 = dir == 0 ? LUMA_AT(k, 4 * edge) : LUMA_AT(4 * edge, k);
        filter_line(area, q0, dir == 0 ? 1 : 20, bs[k >> 2], index_a, index_b, 0);
      }

      // Chroma edges sit on luma edges 0 and 2
      if (edge & 1) continue;
      int qpc_av = (kul_qpc(qp_p, chroma_offset) + kul_qpc(cur->qp, chroma_offset) + 1) >> 1;
      int cindex_a = kul_clip3(0, 51, qpc_av + offset_a);
      int cindex_b = kul_clip3(0, 51, qpc_av + offset_b);
      for (int plane = 0; plane < 2; plane++)
        for (int k = 0; k < 8; k++) {
          int q0 = dir == 0 ? CHROMA_AT(plane, k, 2 * edge) : CHROMA_AT(plane, 2 * edge, k);
          filter_line(area, q0, dir == 0 ? 1 : 10, bs[k >> 1], cindex_a, cindex_b, 1);
        }
    }
  }
}

static void unpack_rec(const int *in, kul_dbf_rec_t *rec) {
  rec->intra = in[0] != 0;
  rec->t8 = in[1] != 0;
  rec->qp = in[2];
  rec->nz = in[3];
  for (int k = 0; k < 4; k++) {
    rec->mv[k][0] = in[4 + 2 * k];
    rec->mv[k][1] = in[5 + 2 * k];
  }
}

void kul_deblock_mb(const int area_in[600], const int rec_cur[12], const int rec_left[12],
                    const int rec_up[12], const int params[6], int area_out[600]) {
  kul_dbf_rec_t cur, left, up;
  unpack_rec(rec_cur, &cur);
  unpack_rec(rec_left, &left);
  unpack_rec(rec_up, &up);
  memcpy(area_out, area_in, 600 * sizeof(int));
  if (params[2] == 1) return;
  kul_deblock_area(area_out, &cur, &left, &up, params[0], params[1], params[3], params[4],
                   params[5]);
}
