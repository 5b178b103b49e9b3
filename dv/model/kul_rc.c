// Rate control equations shared by the encoder and the testbenches
#include "kul_dpi.h"
#include "kul_model.h"

int kul_rc_pic_qp(int qp_pic_prev, int bits_prev, int target_prev, int qp_min, int qp_max) {
  int shift = kul_max(0, kul_bitlen(target_prev) - 4);
  long long gap = ((long long)bits_prev - target_prev) >> shift;
  return kul_clip3(qp_min, qp_max, qp_pic_prev + (int)(gap < -2 ? -2 : gap > 4 ? 4 : gap));
}

int kul_rc_mb_qp(int qp_pic, int committed_bits, int mb, int t_mb, int target, int qp_min,
                 int qp_max, int qp_step) {
  if (mb < KUL_RC_LAG) return qp_pic;
  long long diff = (long long)committed_bits - (long long)(mb - KUL_RC_LAG + 1) * t_mb;
  diff >>= kul_max(0, kul_bitlen(target) - 4);
  if (diff < -qp_step) diff = -qp_step;
  if (diff > qp_step) diff = qp_step;
  return kul_clip3(qp_min, qp_max, qp_pic + (int)diff);
}

// Filler bytes that bring the fullness after a picture back to aim, 0 when it is at or below
long long kul_rc_filler_bytes(long long fullness, long long rise, long long aim) {
  long long excess = fullness + rise - aim;
  if (excess <= 0) return 0;
  long long bytes = (excess + 7) >> 3;
  return bytes > 6 ? bytes : 6;
}

// Bits that the underflow guard reserves at the last macroblock besides the committed ones
long long kul_rc_reserve(int mbs, long long extra_slices) {
  return 3300LL * kul_min(mbs, KUL_RC_LAG) + 1024 + 256 * extra_slices;
}

// Fullness that the filler brings the CPB back to
long long kul_rc_aim(long long cpb_size, long long bitrate, long long fb_q, long long reserve) {
  long long top = cpb_size - 1 - (bitrate >> 16);
  long long share = fb_q + reserve;
  long long want = share + ((share + 1) >> 1);
  long long climb = (cpb_size >> 1) + (fb_q >> 1);
  if (want > climb) want = climb;
  if (want < fb_q + 48) want = fb_q + 48;
  if (want > top) want = top;
  return want > (cpb_size >> 1) ? want : cpb_size >> 1;
}

// Slices that reach bits can close, at more than 8 * SLICE_MAX / 9 bits each
static long long close_bound(long long reach, int slice_max) {
  return (9 * reach) >> (kul_bitlen(slice_max) + 2);
}

// Early closes, also bounded by the macroblocks of the picture
static long long early_closes(long long closes, int mbs) {
  return closes < (mbs - 1) / KUL_RC_LAG ? closes : (mbs - 1) / KUL_RC_LAG;
}

// Bits of the slice headers that the underflow guard can count beyond res at the last
// macroblock of a picture that has committed at most allowed bits, with a nonzero SLICE_MAX
long long kul_rc_slice_allowance(long long allowed, int mbs, int slice_max) {
  if (slice_max <= 0) return 0;
  long long closes = close_bound(allowed, slice_max);
  long long restarts = mbs - 1;
  if (slice_max >= KUL_RC_RESTART_BOUND_MIN && closes < restarts) restarts = closes;
  return 256 * (2 + early_closes(closes, mbs) + restarts);
}

// Picture target from its share T1, capped a quarter below what the underflow guard lets
// it commit, so that a picture may end above its target without reaching the guard
long long kul_rc_target(long long share_target, long long fullness, long long reserve,
                        long long fb_q, int mbs, int slice_max) {
  long long two_thirds = 2 * (fullness > 0 ? fullness : 0) / 3;
  long long allowed = two_thirds - reserve - kul_rc_slice_allowance(two_thirds, mbs, slice_max);
  long long cap = allowed - ((allowed > 0 ? allowed : 0) >> KUL_RC_CAP_MARGIN_SHIFT);
  long long target = share_target < cap ? share_target : cap;
  return target > (fb_q >> 2) ? target : fb_q >> 2;
}

// Slices of a picture beyond the first that the underflow guard allows headers for
long long kul_rc_extra_slices(int row_slices, int mb_rows, int slice_max, int restarts, int mb,
                              int mbs, long long reach) {
  if (row_slices) return mb_rows - 1;
  if (slice_max <= 0) return 0;
  return restarts + 2 + ((mbs - mb - 1) >> 7) + early_closes(close_bound(reach, slice_max), mbs);
}

// Underflow guard before macroblock mb is issued: 1 when it and every later one are forced
int kul_rc_force(long long committed, int mb, int mbs, int mb_rows, int row_slices,
                 int slice_max, int restarts, long long fullness) {
  long long reach = committed + 3300LL * kul_min(mb + 1, KUL_RC_LAG) + 16LL * (mbs - mb - 1);
  long long need =
      reach + 1024 +
      256 * kul_rc_extra_slices(row_slices, mb_rows, slice_max, restarts, mb, mbs, reach);
  return 3 * need > 2 * fullness;
}

// Budget forcing: QP has run out and the picture's target is spent
int kul_rc_budget_force(int qp, int qp_max, long long committed, int mb, long long t_mb,
                        long long target) {
  return mb >= KUL_RC_LAG && qp == qp_max && committed + KUL_RC_LAG * t_mb >= target - 256;
}

// Worst picture forced from its first macroblock, for the CPB_SIZE check of an IDR command
int kul_rc_idr_refused(long long cpb_size, int mbs, int mb_rows, int row_slices, int slice_max) {
  long long extra = row_slices ? mb_rows - 1 : slice_max > 0 ? mbs >> 7 : 0;
  return 3 * (16LL * mbs + 1024 + 256 * extra) > 2 * (cpb_size >> 1);
}
