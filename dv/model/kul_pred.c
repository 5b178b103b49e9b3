// Intra and inter prediction, costs and motion vector prediction
#include <string.h>

#include "kul_dpi.h"
#include "kul_model.h"

// Intra4x4 and Intra8x8 (8.3.1.2, 8.3.2.2)

static int mode_allowed(int mode, int avail) {
  int up = (avail & KUL_AV_UP) != 0;
  int left = (avail & KUL_AV_LEFT) != 0;
  int corner = (avail & KUL_AV_UL) != 0;
  switch (mode) {
    case 0:
    case 3:
    case 7: return up;
    case 1:
    case 8: return left;
    case 2: return 1;
    default: return up && left && corner;
  }
}

// Reference sample filtering of 8.3.2.2.1, arrays hold the corner at index 0
static void filter8(const int *top_in, const int *left_in, int avail, int *top, int *left) {
  const int *t = top_in + 1;
  const int *l = left_in + 1;
  int up = (avail & KUL_AV_UP) != 0;
  int lf = (avail & KUL_AV_LEFT) != 0;
  int corner = (avail & KUL_AV_UL) != 0;
  memcpy(top, top_in, 17 * sizeof(int));
  memcpy(left, left_in, 9 * sizeof(int));
  if (up) {
    top[1] = corner ? (t[-1] + 2 * t[0] + t[1] + 2) >> 2 : (3 * t[0] + t[1] + 2) >> 2;
    for (int x = 1; x < 15; x++) top[x + 1] = (t[x - 1] + 2 * t[x] + t[x + 1] + 2) >> 2;
    top[16] = (t[14] + 3 * t[15] + 2) >> 2;
  }
  if (corner) {
    int c = t[-1];
    if (!up && lf)
      c = (3 * t[-1] + l[0] + 2) >> 2;
    else if (up && !lf)
      c = (3 * t[-1] + t[0] + 2) >> 2;
    else if (up && lf)
      c = (t[0] + 2 * t[-1] + l[0] + 2) >> 2;
    top[0] = c;
    left[0] = c;
  }
  if (lf) {
    left[1] = corner ? (l[-1] + 2 * l[0] + l[1] + 2) >> 2 : (3 * l[0] + l[1] + 2) >> 2;
    for (int y = 1; y < 7; y++) left[y + 1] = (l[y - 1] + 2 * l[y] + l[y + 1] + 2) >> 2;
    left[8] = (l[6] + 3 * l[7] + 2) >> 2;
  }
}

int kul_intra_nxn(int n, int mode, const int *top_in, const int *left_in, int avail,
                  int *pred) {
  int top_buf[17], left_buf[9];
  int tmp_top[17];

  for (int k = 0; k < n * n; k++) pred[k] = 128;
  if (!mode_allowed(mode, avail)) return 0;

  // Up-right substitution
  memcpy(tmp_top, top_in - 1, (size_t)(2 * n + 1) * sizeof(int));
  if ((avail & KUL_AV_UP) && !(avail & KUL_AV_UR))
    for (int x = n; x < 2 * n; x++) tmp_top[x + 1] = tmp_top[n];

  if (n == 8) {
    filter8(tmp_top, left_in - 1, avail, top_buf, left_buf);
  } else {
    memcpy(top_buf, tmp_top, 9 * sizeof(int));
    memcpy(left_buf, left_in - 1, 5 * sizeof(int));
  }
  const int *t = top_buf + 1;
  const int *l = left_buf + 1;

  for (int y = 0; y < n; y++) {
    for (int x = 0; x < n; x++) {
      int v = 128;
      switch (mode) {
        case 0: v = t[x]; break;
        case 1: v = l[y]; break;
        case 2: {
          int sum = 0;
          int up = (avail & KUL_AV_UP) != 0, lf = (avail & KUL_AV_LEFT) != 0;
          int shift = n == 4 ? 2 : 3;
          if (up && lf) {
            for (int k = 0; k < n; k++) sum += t[k] + l[k];
            v = (sum + n) >> (shift + 1);
          } else if (lf) {
            for (int k = 0; k < n; k++) sum += l[k];
            v = (sum + (n >> 1)) >> shift;
          } else if (up) {
            for (int k = 0; k < n; k++) sum += t[k];
            v = (sum + (n >> 1)) >> shift;
          }
          break;
        }
        case 3:
          if (x == n - 1 && y == n - 1)
            v = (t[2 * n - 2] + 3 * t[2 * n - 1] + 2) >> 2;
          else
            v = (t[x + y] + 2 * t[x + y + 1] + t[x + y + 2] + 2) >> 2;
          break;
        case 4:
          if (x > y)
            v = (t[x - y - 2] + 2 * t[x - y - 1] + t[x - y] + 2) >> 2;
          else if (x < y)
            v = (l[y - x - 2] + 2 * l[y - x - 1] + l[y - x] + 2) >> 2;
          else
            v = (t[0] + 2 * t[-1] + l[0] + 2) >> 2;
          break;
        case 5: {
          int z = 2 * x - y;
          if (z >= 0 && (z & 1) == 0)
            v = (t[x - (y >> 1) - 1] + t[x - (y >> 1)] + 1) >> 1;
          else if (z >= 0)
            v = (t[x - (y >> 1) - 2] + 2 * t[x - (y >> 1) - 1] + t[x - (y >> 1)] + 2) >> 2;
          else if (z == -1)
            v = (l[0] + 2 * l[-1] + t[0] + 2) >> 2;
          else
            v = (l[y - 2 * x - 1] + 2 * l[y - 2 * x - 2] + l[y - 2 * x - 3] + 2) >> 2;
          break;
        }
        case 6: {
          int z = 2 * y - x;
          if (z >= 0 && (z & 1) == 0)
            v = (l[y - (x >> 1) - 1] + l[y - (x >> 1)] + 1) >> 1;
          else if (z >= 0)
            v = (l[y - (x >> 1) - 2] + 2 * l[y - (x >> 1) - 1] + l[y - (x >> 1)] + 2) >> 2;
          else if (z == -1)
            v = (l[0] + 2 * l[-1] + t[0] + 2) >> 2;
          else
            v = (t[x - 2 * y - 1] + 2 * t[x - 2 * y - 2] + t[x - 2 * y - 3] + 2) >> 2;
          break;
        }
        case 7:
          if ((y & 1) == 0)
            v = (t[x + (y >> 1)] + t[x + (y >> 1) + 1] + 1) >> 1;
          else
            v = (t[x + (y >> 1)] + 2 * t[x + (y >> 1) + 1] + t[x + (y >> 1) + 2] + 2) >> 2;
          break;
        case 8: {
          int z = x + 2 * y;
          int limit = 2 * n - 3;
          if (z < limit && (z & 1) == 0)
            v = (l[y + (x >> 1)] + l[y + (x >> 1) + 1] + 1) >> 1;
          else if (z < limit)
            v = (l[y + (x >> 1)] + 2 * l[y + (x >> 1) + 1] + l[y + (x >> 1) + 2] + 2) >> 2;
          else if (z == limit)
            v = (l[n - 2] + 3 * l[n - 1] + 2) >> 2;
          else
            v = l[n - 1];
          break;
        }
        default: break;
      }
      pred[y * n + x] = v;
    }
  }
  return 1;
}

// Intra16x16 (8.3.3)

int kul_intra16(int mode, const int *t, const int *l, int avail, int *pred) {
  int up = (avail & KUL_AV_UP) != 0, lf = (avail & KUL_AV_LEFT) != 0;
  int corner = (avail & KUL_AV_UL) != 0;
  for (int k = 0; k < 256; k++) pred[k] = 128;
  if ((mode == 0 && !up) || (mode == 1 && !lf) || (mode == 3 && !(up && lf && corner)))
    return 0;
  if (mode == 0) {
    for (int k = 0; k < 256; k++) pred[k] = t[k & 15];
  } else if (mode == 1) {
    for (int k = 0; k < 256; k++) pred[k] = l[k >> 4];
  } else if (mode == 2) {
    int sum = 0, v = 128;
    if (up && lf) {
      for (int k = 0; k < 16; k++) sum += t[k] + l[k];
      v = (sum + 16) >> 5;
    } else if (lf) {
      for (int k = 0; k < 16; k++) sum += l[k];
      v = (sum + 8) >> 4;
    } else if (up) {
      for (int k = 0; k < 16; k++) sum += t[k];
      v = (sum + 8) >> 4;
    }
    for (int k = 0; k < 256; k++) pred[k] = v;
  } else {
    int hsum = 0, vsum = 0;
    for (int k = 0; k < 8; k++) {
      hsum += (k + 1) * (t[8 + k] - t[6 - k]);
      vsum += (k + 1) * (l[8 + k] - l[6 - k]);
    }
    int a = 16 * (l[15] + t[15]);
    int b = (5 * hsum + 32) >> 6;
    int c = (5 * vsum + 32) >> 6;
    for (int y = 0; y < 16; y++)
      for (int x = 0; x < 16; x++)
        pred[16 * y + x] = kul_clip1((a + b * (x - 7) + c * (y - 7) + 16) >> 5);
  }
  return 1;
}

// Chroma 4:2:0 (8.3.4), one component of 8x8

int kul_intra_chroma(int mode, const int *t, const int *l, int avail, int *pred) {
  int up = (avail & KUL_AV_UP) != 0, lf = (avail & KUL_AV_LEFT) != 0;
  int corner = (avail & KUL_AV_UL) != 0;
  for (int k = 0; k < 64; k++) pred[k] = 128;
  if ((mode == 1 && !lf) || (mode == 2 && !up) || (mode == 3 && !(up && lf && corner)))
    return 0;
  if (mode == 0) {
    for (int blk = 0; blk < 4; blk++) {
      int xo = (blk & 1) * 4, yo = (blk >> 1) * 4;
      int st = 0, sl = 0, v = 128;
      for (int k = 0; k < 4; k++) {
        st += up ? t[xo + k] : 0;
        sl += lf ? l[yo + k] : 0;
      }
      if ((xo == 0 && yo == 0) || (xo == 4 && yo == 4)) {
        if (up && lf)
          v = (st + sl + 4) >> 3;
        else if (lf)
          v = (sl + 2) >> 2;
        else if (up)
          v = (st + 2) >> 2;
      } else if (xo == 4) {
        if (up)
          v = (st + 2) >> 2;
        else if (lf)
          v = (sl + 2) >> 2;
      } else {
        if (lf)
          v = (sl + 2) >> 2;
        else if (up)
          v = (st + 2) >> 2;
      }
      for (int y = 0; y < 4; y++)
        for (int x = 0; x < 4; x++) pred[8 * (yo + y) + xo + x] = v;
    }
  } else if (mode == 1) {
    for (int k = 0; k < 64; k++) pred[k] = l[k >> 3];
  } else if (mode == 2) {
    for (int k = 0; k < 64; k++) pred[k] = t[k & 7];
  } else {
    int hsum = 0, vsum = 0;
    for (int k = 0; k < 4; k++) {
      hsum += (k + 1) * (t[4 + k] - t[2 - k]);
      vsum += (k + 1) * (l[4 + k] - l[2 - k]);
    }
    int a = 16 * (l[7] + t[7]);
    int b = (34 * hsum + 32) >> 6;
    int c = (34 * vsum + 32) >> 6;
    for (int y = 0; y < 8; y++)
      for (int x = 0; x < 8; x++)
        pred[8 * y + x] = kul_clip1((a + b * (x - 3) + c * (y - 3) + 16) >> 5);
  }
  return 1;
}

// Luma sample interpolation (8.4.2.2.1)

static inline int ref_full(const kul_plane_t *ref, int x, int y) {
  x = kul_clip3(0, ref->width - 1, x);
  y = kul_clip3(0, ref->height - 1, y);
  return ref->pix[y * ref->pitch + x];
}

static inline int tap6(int e, int f, int g, int h, int i, int j) {
  return e - 5 * f + 20 * g + 20 * h - 5 * i + j;
}

// Unscaled half-sample sums: horizontal between x and x + 1, vertical between y and y + 1
static int half_h1(const kul_plane_t *ref, int x, int y) {
  return tap6(ref_full(ref, x - 2, y), ref_full(ref, x - 1, y), ref_full(ref, x, y),
              ref_full(ref, x + 1, y), ref_full(ref, x + 2, y), ref_full(ref, x + 3, y));
}

static int half_v1(const kul_plane_t *ref, int x, int y) {
  return tap6(ref_full(ref, x, y - 2), ref_full(ref, x, y - 1), ref_full(ref, x, y),
              ref_full(ref, x, y + 1), ref_full(ref, x, y + 2), ref_full(ref, x, y + 3));
}

static int half_j(const kul_plane_t *ref, int x, int y) {
  int j1 = tap6(half_h1(ref, x, y - 2), half_h1(ref, x, y - 1), half_h1(ref, x, y),
                half_h1(ref, x, y + 1), half_h1(ref, x, y + 2), half_h1(ref, x, y + 3));
  return kul_clip1((j1 + 512) >> 10);
}

int kul_luma_sample(const kul_plane_t *ref, int x, int y, int xfrac, int yfrac) {
  int g = ref_full(ref, x, y);
  if (xfrac == 0 && yfrac == 0) return g;
  int b = kul_clip1((half_h1(ref, x, y) + 16) >> 5);
  int h = kul_clip1((half_v1(ref, x, y) + 16) >> 5);
  int s = 0, m = 0, j = 0;
  if (yfrac == 3 && xfrac != 0) s = kul_clip1((half_h1(ref, x, y + 1) + 16) >> 5);
  if (xfrac == 3 && yfrac != 0) m = kul_clip1((half_v1(ref, x + 1, y) + 16) >> 5);
  if ((xfrac == 2 && yfrac != 0) || (yfrac == 2 && xfrac != 0)) j = half_j(ref, x, y);
  switch (yfrac * 4 + xfrac) {
    case 1: return (g + b + 1) >> 1;                      // a
    case 2: return b;                                     // b
    case 3: return (b + ref_full(ref, x + 1, y) + 1) >> 1; // c
    case 4: return (g + h + 1) >> 1;                      // d
    case 5: return (b + h + 1) >> 1;                      // e
    case 6: return (b + j + 1) >> 1;                      // f
    case 7: return (b + m + 1) >> 1;                      // g
    case 8: return h;                                     // h
    case 9: return (h + j + 1) >> 1;                      // i
    case 10: return j;                                    // j
    case 11: return (j + m + 1) >> 1;                     // k
    case 12: return (h + ref_full(ref, x, y + 1) + 1) >> 1; // n
    case 13: return (h + s + 1) >> 1;                     // p
    case 14: return (j + s + 1) >> 1;                     // q
    default: return (m + s + 1) >> 1;                     // r
  }
}

void kul_luma_block(const kul_plane_t *ref, int x, int y, int mvx, int mvy, int w, int h,
                    int *pred, int pitch) {
  int xi = x + (mvx >> 2), yi = y + (mvy >> 2);
  int xf = mvx & 3, yf = mvy & 3;
  for (int r = 0; r < h; r++)
    for (int c = 0; c < w; c++) pred[r * pitch + c] = kul_luma_sample(ref, xi + c, yi + r, xf, yf);
}

// Chroma sample interpolation (8.4.2.2.2), one component

void kul_chroma_block(const kul_plane_t *ref, int x, int y, int mvx, int mvy, int w, int h,
                      int *pred, int pitch) {
  int xi = x + (mvx >> 3), yi = y + (mvy >> 3);
  int xf = mvx & 7, yf = mvy & 7;
  for (int r = 0; r < h; r++)
    for (int c = 0; c < w; c++) {
      int a = ref_full(ref, xi + c, yi + r), b = ref_full(ref, xi + c + 1, yi + r);
      int cc = ref_full(ref, xi + c, yi + r + 1), d = ref_full(ref, xi + c + 1, yi + r + 1);
      pred[r * pitch + c] =
          ((8 - xf) * (8 - yf) * a + xf * (8 - yf) * b + (8 - xf) * yf * cc + xf * yf * d + 32) >>
          6;
    }
}

// Costs

int kul_satd4_blk(const int *d) {
  int tmp[16], sum = 0;
  for (int i = 0; i < 4; i++) {
    const int *r = d + 4 * i;
    int s01 = r[0] + r[1], d01 = r[0] - r[1], s23 = r[2] + r[3], d23 = r[2] - r[3];
    tmp[4 * i + 0] = s01 + s23;
    tmp[4 * i + 1] = s01 - s23;
    tmp[4 * i + 2] = d01 - d23;
    tmp[4 * i + 3] = d01 + d23;
  }
  for (int j = 0; j < 4; j++) {
    int s01 = tmp[j] + tmp[4 + j], d01 = tmp[j] - tmp[4 + j];
    int s23 = tmp[8 + j] + tmp[12 + j], d23 = tmp[8 + j] - tmp[12 + j];
    sum += kul_abs(s01 + s23) + kul_abs(s01 - s23) + kul_abs(d01 - d23) + kul_abs(d01 + d23);
  }
  return sum >> 1;
}

static void hadamard8_1d(int *v, int stride) {
  int a[8];
  for (int k = 0; k < 8; k++) a[k] = v[k * stride];
  for (int len = 1; len < 8; len <<= 1)
    for (int i = 0; i < 8; i += 2 * len)
      for (int k = i; k < i + len; k++) {
        int p = a[k], q = a[k + len];
        a[k] = p + q;
        a[k + len] = p - q;
      }
  for (int k = 0; k < 8; k++) v[k * stride] = a[k];
}

int kul_sa8d_blk(const int *d) {
  int tmp[64], sum = 0;
  memcpy(tmp, d, sizeof(tmp));
  for (int i = 0; i < 8; i++) hadamard8_1d(tmp + 8 * i, 1);
  for (int j = 0; j < 8; j++) hadamard8_1d(tmp + j, 8);
  for (int k = 0; k < 64; k++) sum += kul_abs(tmp[k]);
  return (sum + 2) >> 2;
}

// Motion vector prediction (8.4.1.3) and P_Skip (8.4.1.1)

void kul_mvp_calc(int part, int index, const kul_nb_t *nb, int *mvx, int *mvy) {
  kul_nb_t a = nb[0], b = nb[1], c = nb[2];
  if (!c.avail) c = nb[3];
  if (part == 1 && index == 0 && b.ref == 0) {
    *mvx = b.mvx;
    *mvy = b.mvy;
    return;
  }
  if (part == 1 && index == 1 && a.ref == 0) {
    *mvx = a.mvx;
    *mvy = a.mvy;
    return;
  }
  if (part == 2 && index == 0 && a.ref == 0) {
    *mvx = a.mvx;
    *mvy = a.mvy;
    return;
  }
  if (part == 2 && index == 1 && c.ref == 0) {
    *mvx = c.mvx;
    *mvy = c.mvy;
    return;
  }
  if (!b.avail && !c.avail && a.avail) {
    b = a;
    c = a;
  }
  int matches = (a.ref == 0) + (b.ref == 0) + (c.ref == 0);
  if (matches == 1) {
    const kul_nb_t *only = a.ref == 0 ? &a : b.ref == 0 ? &b : &c;
    *mvx = only->mvx;
    *mvy = only->mvy;
    return;
  }
  *mvx = kul_median(a.mvx, b.mvx, c.mvx);
  *mvy = kul_median(a.mvy, b.mvy, c.mvy);
}

void kul_pskip_calc(const kul_nb_t *nb, int *mvx, int *mvy) {
  *mvx = 0;
  *mvy = 0;
  if (!nb[0].avail || !nb[1].avail) return;
  if (nb[0].ref == 0 && nb[0].mvx == 0 && nb[0].mvy == 0) return;
  if (nb[1].ref == 0 && nb[1].mvx == 0 && nb[1].mvy == 0) return;
  kul_mvp_calc(0, 0, nb, mvx, mvy);
}

// DPI wrappers

// nb holds the corner, 2n upper samples and n left samples
static void split_nb(const int *nb, int n, int *top, int *left) {
  top[0] = nb[0];
  left[0] = nb[0];
  for (int k = 0; k < 2 * n; k++) top[k + 1] = nb[1 + k];
  for (int k = 0; k < n; k++) left[k + 1] = nb[1 + 2 * n + k];
}

int kul_intra4x4_pred(int mode, const int nb[13], int avail, int pred[16]) {
  int top[9], left[5];
  split_nb(nb, 4, top, left);
  return kul_intra_nxn(4, mode, top + 1, left + 1, avail, pred);
}

int kul_intra8x8_pred(int mode, const int nb[25], int avail, int pred[64]) {
  int top[17], left[9];
  split_nb(nb, 8, top, left);
  return kul_intra_nxn(8, mode, top + 1, left + 1, avail, pred);
}

int kul_intra16x16_pred(int mode, const int nb[33], int avail, int pred[256]) {
  int top[17], left[17];
  top[0] = left[0] = nb[0];
  for (int k = 0; k < 16; k++) {
    top[k + 1] = nb[1 + k];
    left[k + 1] = nb[17 + k];
  }
  return kul_intra16(mode, top + 1, left + 1, avail, pred);
}

int kul_chroma_pred(int mode, const int nb[17], int avail, int pred[64]) {
  int top[9], left[9];
  top[0] = left[0] = nb[0];
  for (int k = 0; k < 8; k++) {
    top[k + 1] = nb[1 + k];
    left[k + 1] = nb[9 + k];
  }
  return kul_intra_chroma(mode, top + 1, left + 1, avail, pred);
}

static void region_plane(const int *region, int pitch, int w, int h, uint8_t *pix,
                         kul_plane_t *plane) {
  for (int k = 0; k < pitch * pitch; k++) pix[k] = (uint8_t)kul_clip1(region[k]);
  plane->pix = pix;
  plane->width = kul_clip3(1, pitch, w);
  plane->height = kul_clip3(1, pitch, h);
  plane->pitch = pitch;
}

void kul_luma_interp(const int region[16384], int region_w, int region_h, int x, int y,
                     int mvx, int mvy, int w, int h, int pred[256]) {
  static uint8_t pix[16384];
  kul_plane_t plane;
  region_plane(region, 128, region_w, region_h, pix, &plane);
  memset(pred, 0, 256 * sizeof(int));
  kul_luma_block(&plane, x, y, mvx, mvy, kul_clip3(1, 16, w), kul_clip3(1, 16, h), pred, 16);
}

void kul_chroma_interp(const int region[4096], int region_w, int region_h, int x, int y,
                       int mvx, int mvy, int w, int h, int pred[64]) {
  static uint8_t pix[4096];
  kul_plane_t plane;
  region_plane(region, 64, region_w, region_h, pix, &plane);
  memset(pred, 0, 64 * sizeof(int));
  kul_chroma_block(&plane, x, y, mvx, mvy, kul_clip3(1, 8, w), kul_clip3(1, 8, h), pred, 8);
}

int kul_sad(const int a[256], const int b[256], int w, int h) {
  int sum = 0;
  for (int r = 0; r < h && r < 16; r++)
    for (int c = 0; c < w && c < 16; c++) sum += kul_abs(a[16 * r + c] - b[16 * r + c]);
  return sum;
}

int kul_satd4(const int diff[16]) { return kul_satd4_blk(diff); }
int kul_sa8d(const int diff[64]) { return kul_sa8d_blk(diff); }

int kul_mvbits(int mvx, int mvy, int px, int py) {
  return kul_se_len(mvx - px) + kul_se_len(mvy - py);
}

static void unpack_nb(const int *nb, kul_nb_t *out) {
  for (int k = 0; k < 4; k++) {
    out[k].avail = nb[4 * k] != 0;
    out[k].ref = out[k].avail ? nb[4 * k + 1] : -1;
    out[k].mvx = out[k].ref >= 0 ? nb[4 * k + 2] : 0;
    out[k].mvy = out[k].ref >= 0 ? nb[4 * k + 3] : 0;
  }
}

void kul_mvp(int part, int index, const int nb[16], int mvp[2]) {
  kul_nb_t n[4];
  unpack_nb(nb, n);
  kul_mvp_calc(part, index, n, &mvp[0], &mvp[1]);
}

void kul_pskip_mv(const int nb[16], int mv[2]) {
  kul_nb_t n[4];
  unpack_nb(nb, n);
  kul_pskip_calc(n, &mv[0], &mv[1]);
}
