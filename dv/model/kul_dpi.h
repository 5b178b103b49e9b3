// Reference model functions reachable over DPI-C
#ifndef KUL_DPI_H
#define KUL_DPI_H

#ifdef __cplusplus
extern "C" {
#endif

// CAVLC and Exp-Golomb
int kul_cavlc_block(const int level[16], int max_num_coeff, int nc, char bits[1024]);
int kul_total_coeff(const int level[16], int max_num_coeff);
int kul_ue_bits(int value, char bits[64]);
int kul_se_bits(int value, char bits[64]);

// Scans
void kul_scan4x4(const int raster[16], int scan[16]);
void kul_scan8x8(const int raster[64], int scan[64]);

// Forward transforms and quantization
void kul_fwd4x4(const int residual[16], int coef[16]);
void kul_fwd8x8(const int residual[64], int coef[64]);
void kul_quant4x4(const int coef[16], int qp, int intra, int level[16]);
void kul_quant8x8(const int coef[64], int qp, int intra, int level[64]);
void kul_luma_dc_quant(const int dc[16], int qp, int intra, int level[16]);
void kul_chroma_dc_quant(const int dc[4], int qpc, int intra, int level[4]);
int kul_chroma_qp(int qp, int offset);

// Dequantization, inverse transforms and reconstruction
void kul_luma_dc_dequant(const int level[16], int qp, int dc[16]);
void kul_chroma_dc_dequant(const int level[4], int qpc, int dc[4]);
void kul_recon4x4(const int pred[16], const int level[16], int qp, int use_dc, int dc,
                  int recon[16]);
void kul_recon8x8(const int pred[64], const int level[64], int qp, int recon[64]);

// Intra prediction
int kul_intra4x4_pred(int mode, const int nb[13], int avail, int pred[16]);
int kul_intra8x8_pred(int mode, const int nb[25], int avail, int pred[64]);
int kul_intra16x16_pred(int mode, const int nb[33], int avail, int pred[256]);
int kul_chroma_pred(int mode, const int nb[17], int avail, int pred[64]);

// Inter prediction
void kul_luma_interp(const int region[16384], int region_w, int region_h, int x, int y,
                     int mvx, int mvy, int w, int h, int pred[256]);
void kul_chroma_interp(const int region[4096], int region_w, int region_h, int x, int y,
                       int mvx, int mvy, int w, int h, int pred[64]);

// Costs
int kul_sad(const int a[256], const int b[256], int w, int h);
int kul_satd4(const int diff[16]);
int kul_sa8d(const int diff[64]);
int kul_mvbits(int mvx, int mvy, int px, int py);

// Motion vector prediction
void kul_mvp(int part, int index, const int nb[16], int mvp[2]);
void kul_pskip_mv(const int nb[16], int mv[2]);

// Deblocking of one macroblock
void kul_deblock_mb(const int area_in[600], const int rec_cur[12], const int rec_left[12],
                    const int rec_up[12], const int params[6], int area_out[600]);

// Rate control equations
int kul_rc_pic_qp(int qp_pic_prev, int bits_prev, int target_prev, int qp_min, int qp_max);
int kul_rc_mb_qp(int qp_pic, int committed_bits, int mb, int t_mb, int target, int qp_min,
                 int qp_max, int qp_step);
long long kul_rc_filler_bytes(long long fullness, long long rise, long long aim);
long long kul_rc_reserve(int mbs, long long extra_slices);
long long kul_rc_aim(long long cpb_size, long long bitrate, long long fb_q, long long reserve);
long long kul_rc_slice_allowance(long long allowed, int mbs, int slice_max);
long long kul_rc_target(long long share_target, long long fullness, long long reserve,
                        long long fb_q, int mbs, int slice_max);
long long kul_rc_extra_slices(int row_slices, int mb_rows, int slice_max, int restarts, int mb,
                              int mbs, long long reach);
int kul_rc_force(long long committed, int mb, int mbs, int mb_rows, int row_slices,
                 int slice_max, int restarts, long long fullness);
int kul_rc_budget_force(int qp, int qp_max, long long committed, int mb, long long t_mb,
                        long long target);
int kul_rc_idr_refused(long long cpb_size, int mbs, int mb_rows, int row_slices, int slice_max);

// Byte stream
int kul_emulation_prevent(const char rbsp[4096], int length, char out[6144]);

// One macroblock of slice data as the entropy coder writes it
int kul_ec_mb(const int mb[64], const int blocks[512], const int nb[50], char bits[8192]);

// Whole sequence: a case file and its NV12 input into out_dir, as the command-line model.
// options is a mask of the flags below. The result is 0 when every picture was encoded.
enum { KUL_MODEL_STAGES = 1, KUL_MODEL_INTRA = 2 };
int kul_model_encode(const char *case_path, const char *input_path, const char *out_dir,
                     int options);

// Stage traces written by the model with --stages
int kul_trace_load(const char *dir);
int kul_trace_lines(const char *stage);
int kul_trace_has(const char *stage, int pic, int addr);
int kul_trace_int(const char *stage, int pic, int addr, const char *key, int *value);
int kul_trace_list(const char *stage, int pic, int addr, const char *key, int values[32],
                   char known[32]);
int kul_trace_hex(const char *stage, int pic, int addr, const char *key, char data[512],
                  char known[512]);

#ifdef __cplusplus
}
#endif

#endif
