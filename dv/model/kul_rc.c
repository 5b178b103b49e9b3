// Rate control equations shared by the encoder and the testbenches
#include "kul_dpi.h"
#include "kul_model.h"

int kul_rc_pic_qp(int avg_qp_prev, int bits_prev, int target_prev, int qp_min, int qp_max) {
  int shift = kul_max(0, kul_bitlen(target_prev) - 3);
  long long gap = ((long long)bits_prev - target_prev) >> shift;
  return kul_clip3(qp_min, qp_max, avg_qp_prev + (int)(gap < -2 ? -2 : gap > 2 ? 2 : gap));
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

int kul_rc_filler_bytes(int fullness, int rise, int cpb_size) {
  long long excess = (long long)fullness + rise - (cpb_size >> 1);
  if (excess <= 0) return 0;
  return 6 + (int)kul_max(0, (int)(((excess + 7) >> 3) - 6));
}
