// Reference model imports for the testbenches
`ifndef KUL_DPI_SVH
`define KUL_DPI_SVH

// CAVLC and Exp-Golomb. Levels are in scan order, nc is -1 for chroma DC, and bits come
// back MSB first, one per byte, with the bit count as the result.
import "DPI-C" function int kul_cavlc_block(input int level[16], input int max_num_coeff,
                                            input int nc, output byte bits[1024]);
import "DPI-C" function int kul_total_coeff(input int level[16], input int max_num_coeff);
import "DPI-C" function int kul_ue_bits(input int value, output byte bits[64]);
import "DPI-C" function int kul_se_bits(input int value, output byte bits[64]);

// Scans
import "DPI-C" function void kul_scan4x4(input int raster[16], output int scan[16]);
import "DPI-C" function void kul_scan8x8(input int raster[64], output int scan[64]);

// Forward transforms and quantization. Blocks are raster order, row by row. DC inputs hold
// the DC coefficient of each 4x4 block at its block position, before the Hadamard.
import "DPI-C" function void kul_fwd4x4(input int residual[16], output int coef[16]);
import "DPI-C" function void kul_fwd8x8(input int residual[64], output int coef[64]);
import "DPI-C" function void kul_quant4x4(input int coef[16], input int qp, input int intra,
                                          output int level[16]);
import "DPI-C" function void kul_quant8x8(input int coef[64], input int qp, input int intra,
                                          output int level[64]);
import "DPI-C" function void kul_luma_dc_quant(input int dc[16], input int qp, input int intra,
                                               output int level[16]);
import "DPI-C" function void kul_chroma_dc_quant(input int dc[4], input int qpc, input int intra,
                                                 output int level[4]);
import "DPI-C" function int kul_chroma_qp(input int qp, input int offset);

// Dequantization, inverse transforms and reconstruction. With use_dc set, dc replaces the
// dequantized coefficient 0 (a luma or chroma DC path output).
import "DPI-C" function void kul_luma_dc_dequant(input int level[16], input int qp,
                                                 output int dc[16]);
import "DPI-C" function void kul_chroma_dc_dequant(input int level[4], input int qpc,
                                                   output int dc[4]);
import "DPI-C" function void kul_recon4x4(input int pred[16], input int level[16], input int qp,
                                          input int use_dc, input int dc, output int recon[16]);
import "DPI-C" function void kul_recon8x8(input int pred[64], input int level[64], input int qp,
                                          output int recon[64]);

// Intra prediction. nb holds the upper-left sample, then the upper row (2N samples for
// 4x4 and 8x8, 16 or 8 otherwise), then the left column. avail bit 0 is left, 1 up, 2
// up-right, 3 up-left. The result is 0 when the mode is not allowed.
import "DPI-C" function int kul_intra4x4_pred(input int mode, input int nb[13], input int avail,
                                              output int pred[16]);
import "DPI-C" function int kul_intra8x8_pred(input int mode, input int nb[25], input int avail,
                                              output int pred[64]);
import "DPI-C" function int kul_intra16x16_pred(input int mode, input int nb[33],
                                                input int avail, output int pred[256]);
import "DPI-C" function int kul_chroma_pred(input int mode, input int nb[17], input int avail,
                                            output int pred[64]);

// Inter prediction. The region has a pitch of 128 (luma) or 64 (chroma) samples and
// coordinates outside region_w x region_h are clamped. (x, y) is the block position in the
// region and the output pitch is 16 (luma) or 8 (chroma).
import "DPI-C" function void kul_luma_interp(input int region[16384], input int region_w,
                                             input int region_h, input int x, input int y,
                                             input int mvx, input int mvy, input int w,
                                             input int h, output int pred[256]);
import "DPI-C" function void kul_chroma_interp(input int region[4096], input int region_w,
                                               input int region_h, input int x, input int y,
                                               input int mvx, input int mvy, input int w,
                                               input int h, output int pred[64]);

// Costs. kul_sad works on 16-wide arrays.
import "DPI-C" function int kul_sad(input int a[256], input int b[256], input int w,
                                    input int h);
import "DPI-C" function int kul_satd4(input int diff[16]);
import "DPI-C" function int kul_sa8d(input int diff[64]);
import "DPI-C" function int kul_mvbits(input int mvx, input int mvy, input int px, input int py);

// Motion vector prediction. nb holds A, B, C and D as avail, ref, mvx, mvy. part is 0 to 3
// for 16x16, 16x8, 8x16 and 8x8.
import "DPI-C" function void kul_mvp(input int part, input int index, input int nb[16],
                                     output int mvp[2]);
import "DPI-C" function void kul_pskip_mv(input int nb[16], output int mv[2]);

// Deblocking of one macroblock. The area holds luma rows -4 to 15 by columns -4 to 15
// (20 x 20), then Cb and Cr rows -2 to 7 by columns -2 to 7 (10 x 10 each). A record is
// intra, transform_8x8, deblocking QP, nonzero mask (bit 4 * row + column of the 4x4
// blocks), then the four quadrant vectors as x, y. params are avail_left, avail_up,
// disable, alpha_div2, beta_div2 and chroma_qp_offset.
import "DPI-C" function void kul_deblock_mb(input int area_in[600], input int rec_cur[12],
                                            input int rec_left[12], input int rec_up[12],
                                            input int params[6], output int area_out[600]);

// Rate control equations
import "DPI-C" function int kul_rc_pic_qp(input int qp_pic_prev, input int bits_prev,
                                          input int target_prev, input int qp_min,
                                          input int qp_max);
import "DPI-C" function int kul_rc_mb_qp(input int qp_pic, input int committed_bits,
                                         input int mb, input int t_mb, input int target,
                                         input int qp_min, input int qp_max,
                                         input int qp_step);
import "DPI-C" function longint kul_rc_filler_bytes(input longint fullness, input longint rise,
                                                    input longint aim);
import "DPI-C" function longint kul_rc_reserve(input int mbs, input longint extra_slices);
import "DPI-C" function longint kul_rc_aim(input longint cpb_size, input longint bitrate,
                                           input longint fb_q, input longint reserve);
import "DPI-C" function longint kul_rc_slice_allowance(input longint allowed, input int mbs,
                                                       input int slice_max);
import "DPI-C" function longint kul_rc_target(input longint share_target,
                                              input longint fullness, input longint reserve,
                                              input longint fb_q, input int mbs,
                                              input int slice_max);
import "DPI-C" function longint kul_rc_extra_slices(input int row_slices, input int mb_rows,
                                                    input int slice_max, input int restarts,
                                                    input int mb, input int mbs,
                                                    input longint reach);
import "DPI-C" function int kul_rc_force(input longint committed, input int mb, input int mbs,
                                         input int mb_rows, input int row_slices,
                                         input int slice_max, input int restarts,
                                         input longint fullness);
import "DPI-C" function int kul_rc_budget_force(input int qp, input int qp_max,
                                                input longint committed, input int mb,
                                                input longint t_mb, input longint target);
import "DPI-C" function int kul_rc_idr_refused(input longint cpb_size, input int mbs,
                                               input int mb_rows, input int row_slices,
                                               input int slice_max);

// Byte stream
import "DPI-C" function int kul_emulation_prevent(input byte rbsp[4096], input int length,
                                                  output byte out[6144]);

// One macroblock of slice data: the pending mb_skip_run (P slices) and macroblock_layer(),
// bits MSB first, one per byte, with the count as the result. A P_Skip macroblock gives 0.
// mb: 0 P slice, 1 mb_skip_run, 2 slice bit position mod 8 (I_PCM alignment), 3 mb_type
// (kul_pkg::mb_type_e), 4 transform_8x8, 5 i16_mode, 6 chroma_mode, 7 cbp (chroma in 5:4),
// 8 qp_delta, 9 to 24 prev_intra_flag, 25 to 40 rem_intra_mode, 41 to 48 mvd x, y of
// partitions 0 to 3. blocks: the count, then per block kind, index and 16 levels as on the
// coefficient channel. nb: left available, its 16 luma totals by luma4x4BlkIdx and 8 chroma
// totals (Cb blocks 0 to 3, then Cr), then the same 25 for the upper macroblock. A P_Skip
// neighbour counts 0 and an I_PCM neighbour 16.
import "DPI-C" function int kul_ec_mb(input int mb[64], input int blocks[512], input int nb[50],
                                      output byte bits[8192]);

// Whole sequence as the command-line model: options bit 0 writes the stage traces, bit 1
// codes as the intra-only build (every picture IDR, one slice a macroblock row). The result
// is 0 when every picture was encoded.
import "DPI-C" function int kul_model_encode(input string case_path, input string input_path,
                                             input string out_dir, input int options);

`endif
