// Reference model internals shared by the model sources
#ifndef KUL_MODEL_H
#define KUL_MODEL_H

#include <stdint.h>
#include <stddef.h>

#ifdef __cplusplus
extern "C" {
#endif

#define KUL_MAX_MB_BITS 3200
#define KUL_RC_LAG 8
// Smallest SLICE_MAX at which the picture target bounds the restarts by the bits
#define KUL_RC_RESTART_BOUND_MIN 800
// The picture target stays a quarter of the guard's allowance below it
#define KUL_RC_CAP_MARGIN_SHIFT 2

static inline int kul_clip3(int lo, int hi, int v) { return v < lo ? lo : (v > hi ? hi : v); }
static inline int kul_clip1(int v) { return kul_clip3(0, 255, v); }
static inline int kul_abs(int v) { return v < 0 ? -v : v; }
static inline int kul_min(int a, int b) { return a < b ? a : b; }
static inline int kul_max(int a, int b) { return a > b ? a : b; }
static inline int kul_median(int a, int b, int c) {
  return kul_max(kul_min(a, b), kul_min(kul_max(a, b), c));
}

// Bit writer, MSB first
typedef struct {
  uint8_t *buf;
  long cap;
  long nbits;
} kul_bits_t;

void kul_bits_init(kul_bits_t *bw, long cap_bytes);
void kul_bits_free(kul_bits_t *bw);
void kul_bits_reset(kul_bits_t *bw);
void kul_put(kul_bits_t *bw, uint32_t value, int len);
void kul_put_ue(kul_bits_t *bw, uint32_t value);
void kul_put_se(kul_bits_t *bw, int value);
void kul_put_trailing(kul_bits_t *bw);
int kul_ue_len(uint32_t value);
int kul_se_len(int value);
int kul_bitlen(long long value);

// CAVLC of one block, levels in scan order
int kul_cavlc_write(kul_bits_t *bw, const int *level, int max_num_coeff, int nc);
int kul_cavlc_count(const int *level, int max_num_coeff);

// Emulation prevention of one NAL unit payload, returns the output size
long kul_ep_copy(const uint8_t *in, long n, uint8_t *out);

// Tables
extern const uint8_t kul_zigzag4x4[16];
extern const uint8_t kul_zigzag8x8[64];
extern const uint8_t kul_blk4x4_x[16];
extern const uint8_t kul_blk4x4_y[16];
int kul_lambda(int qp);
int kul_qpc(int qp, int offset);

// Transforms and quantization on raster blocks
void kul_fwd4x4_blk(const int *in, int *out);
void kul_fwd8x8_blk(const int *in, int *out);
void kul_quant4x4_blk(const int *coef, int qp, int intra, int *level);
void kul_quant8x8_blk(const int *coef, int qp, int intra, int *level);
void kul_luma_dc_quant_blk(const int *dc, int qp, int intra, int *level);
void kul_chroma_dc_quant_blk(const int *dc, int qpc, int intra, int *level);
void kul_luma_dc_dequant_blk(const int *level, int qp, int *dc);
void kul_chroma_dc_dequant_blk(const int *level, int qpc, int *dc);
void kul_residual4x4(const int *level, int qp, int use_dc, int dc, int *res);
void kul_residual8x8(const int *level, int qp, int *res);

// Costs
int kul_satd4_blk(const int *diff);
int kul_sa8d_blk(const int *diff);

// Intra prediction from a neighbour set. top[-1] and left[-1] are the corner sample, top
// holds 2N samples and left N samples. avail bit 0 left, 1 up, 2 up-right, 3 up-left.
enum { KUL_AV_LEFT = 1, KUL_AV_UP = 2, KUL_AV_UR = 4, KUL_AV_UL = 8 };
int kul_intra_nxn(int n, int mode, const int *top, const int *left, int avail, int *pred);
int kul_intra16(int mode, const int *top, const int *left, int avail, int *pred);
int kul_intra_chroma(int mode, const int *top, const int *left, int avail, int *pred);

// Inter prediction from a plane with clamped coordinates
typedef struct {
  const uint8_t *pix;
  int width;
  int height;
  int pitch;
} kul_plane_t;

int kul_luma_sample(const kul_plane_t *ref, int xint, int yint, int xfrac, int yfrac);
void kul_luma_block(const kul_plane_t *ref, int x, int y, int mvx, int mvy, int w, int h,
                    int *pred, int pitch);
void kul_chroma_block(const kul_plane_t *ref, int x, int y, int mvx, int mvy, int w, int h,
                      int *pred, int pitch);

// Motion vector prediction. Neighbour k (A, B, C, D) is avail, ref, mvx, mvy.
typedef struct {
  int avail;
  int ref;
  int mvx;
  int mvy;
} kul_nb_t;

void kul_mvp_calc(int part, int index, const kul_nb_t *nb, int *mvx, int *mvy);
void kul_pskip_calc(const kul_nb_t *nb, int *mvx, int *mvy);

// Deblocking records
typedef struct {
  int intra;
  int t8;
  int qp;
  int nz;
  int mv[4][2];
} kul_dbf_rec_t;

void kul_deblock_area(int *area, const kul_dbf_rec_t *cur, const kul_dbf_rec_t *left,
                      const kul_dbf_rec_t *up, int avail_left, int avail_up, int alpha_div2,
                      int beta_div2, int chroma_offset);

#ifdef __cplusplus
}
#endif

#endif
