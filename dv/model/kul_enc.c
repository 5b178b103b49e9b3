// Picture, slice and byte stream level of the reference encoder
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kul_dpi.h"
#include "kul_enc.h"
#include "kul_stage.h"

// Byte buffer for one access unit

typedef struct {
  uint8_t *data;
  long size;
  long cap;
} kul_bytes_t;

static void bytes_put(kul_bytes_t *b, const uint8_t *data, long n) {
  if (b->size + n > b->cap) {
    b->cap = (b->size + n) * 2 + 4096;
    b->data = (uint8_t *)realloc(b->data, (size_t)b->cap);
  }
  memcpy(b->data + b->size, data, (size_t)n);
  b->size += n;
}

// Start code, emulation prevention and the NAL unit into the access unit
static long nal_emit(kul_bytes_t *au, const kul_bits_t *rbsp) {
  static const uint8_t start_code[4] = {0, 0, 0, 1};
  long n = (rbsp->nbits + 7) >> 3;
  uint8_t *out = (uint8_t *)malloc((size_t)(n * 3 / 2 + 8));
  long m = kul_ep_copy(rbsp->buf, n, out);
  bytes_put(au, start_code, 4);
  bytes_put(au, out, m);
  free(out);
  return m + 4;
}

static long ep_size(const kul_bits_t *rbsp) {
  long n = (rbsp->nbits + 7) >> 3;
  uint8_t *out = (uint8_t *)malloc((size_t)(n * 3 / 2 + 8));
  long m = kul_ep_copy(rbsp->buf, n, out);
  free(out);
  return m;
}

static void append_from(kul_bits_t *dst, const kul_bits_t *src, long from) {
  for (long i = from; i < src->nbits; i++)
    kul_put(dst, (src->buf[i >> 3] >> (7 - (i & 7))) & 1, 1);
}

static void copy_bits(kul_bits_t *dst, const kul_bits_t *src) {
  kul_bits_reset(dst);
  append_from(dst, src, 0);
}

// Parameter sets and SEI

static void write_sps(const kul_enc_t *enc, kul_bits_t *bw) {
  const kul_case_t *cfg = &enc->cfg;
  kul_put(bw, 0x67, 8);
  kul_put(bw, 100, 8);
  kul_put(bw, 0, 8);
  kul_put(bw, 51, 8);
  kul_put_ue(bw, 0);
  kul_put_ue(bw, 1);
  kul_put_ue(bw, 0);
  kul_put_ue(bw, 0);
  kul_put(bw, 0, 1);
  kul_put(bw, 0, 1);
  kul_put_ue(bw, 0);
  kul_put_ue(bw, 2);
  kul_put_ue(bw, 1);
  kul_put(bw, 0, 1);
  kul_put_ue(bw, (uint32_t)(enc->mb_w - 1));
  kul_put_ue(bw, (uint32_t)(enc->mb_h - 1));
  kul_put(bw, 1, 1);
  kul_put(bw, 1, 1);
  int crop = enc->cw != cfg->width || enc->ch != cfg->height;
  kul_put(bw, (uint32_t)crop, 1);
  if (crop) {
    kul_put_ue(bw, 0);
    kul_put_ue(bw, (uint32_t)((enc->cw - cfg->width) / 2));
    kul_put_ue(bw, 0);
    kul_put_ue(bw, (uint32_t)((enc->ch - cfg->height) / 2));
  }

  // VUI
  kul_put(bw, 1, 1);
  kul_put(bw, 0, 4);
  kul_put(bw, 1, 1);
  kul_put(bw, (uint32_t)cfg->fps_den, 32);
  kul_put(bw, (uint32_t)(2 * cfg->fps_num), 32);
  kul_put(bw, 1, 1);
  kul_put(bw, (uint32_t)cfg->rc, 1);
  if (cfg->rc) {
    kul_put_ue(bw, 0);
    kul_put(bw, 0, 4);
    kul_put(bw, 0, 4);
    kul_put_ue(bw, (uint32_t)(cfg->bitrate / 64 - 1));
    kul_put_ue(bw, (uint32_t)(cfg->cpb_size / 16 - 1));
    kul_put(bw, 1, 1);
    kul_put(bw, 23, 5);
    kul_put(bw, 23, 5);
    kul_put(bw, 23, 5);
    kul_put(bw, 24, 5);
  }
  kul_put(bw, 0, 1);
  if (cfg->rc) kul_put(bw, 0, 1);
  kul_put(bw, 0, 1);
  kul_put(bw, 0, 1);
  kul_put_trailing(bw);
}

static void write_pps(const kul_enc_t *enc, kul_bits_t *bw) {
  kul_put(bw, 0x68, 8);
  kul_put_ue(bw, 0);
  kul_put_ue(bw, 0);
  kul_put(bw, 0, 1);
  kul_put(bw, 0, 1);
  kul_put_ue(bw, 0);
  kul_put_ue(bw, 0);
  kul_put_ue(bw, 0);
  kul_put(bw, 0, 1);
  kul_put(bw, 0, 2);
  kul_put_se(bw, 0);
  kul_put_se(bw, 0);
  kul_put_se(bw, enc->cfg.chroma_qp_offset);
  kul_put(bw, 1, 1);
  kul_put(bw, 0, 1);
  kul_put(bw, 0, 1);
  kul_put(bw, 1, 1);
  kul_put(bw, 0, 1);
  kul_put_se(bw, enc->cfg.chroma_qp_offset);
  kul_put_trailing(bw);
}

static void write_sei(kul_bits_t *bw, int idr, long initial_delay, long removal_count) {
  kul_put(bw, 0x06, 8);
  if (idr) {
    kul_put(bw, 0, 8);
    kul_put(bw, 7, 8);
    kul_put_ue(bw, 0);
    kul_put(bw, (uint32_t)initial_delay, 24);
    kul_put(bw, 0, 24);
    kul_put(bw, 1, 1);
    while (bw->nbits & 7) kul_put(bw, 0, 1);
  }
  kul_put(bw, 1, 8);
  kul_put(bw, 6, 8);
  kul_put(bw, (uint32_t)((2 * removal_count) & 0xffffff), 24);
  kul_put(bw, 0, 24);
  kul_put_trailing(bw);
}

// Encoder run

static int idr_cpb_slices(const kul_enc_t *enc);

// Macroblock types, intra modes and neighbour configurations of one picture
typedef struct {
  int types[9];
  int i4_modes[9];
  int i8_modes[9];
  int i16_modes[4];
  int chroma_modes[4];
  int coded_intra;
  int pcm_from_intra;
  int forced;
  int forced_after_intra;
  int restart_by_intra;
  int slice_start_by_intra;
  int skip_b_intra;
  int c_intra_d;
  int skip_moved;
  int mvp_moved;
  int i4_left_inter_up0;
  int mode_moved;
  int est_mode_moved;
  int inter_by_intra[4];
  int intra_by_inter[4];
} kul_counts_t;

typedef struct {
  kul_enc_t enc;
  int frame_num;
  int idr_pic_id;
  long pics_since_idr;
  // Rate control sequence state
  long long fb_q;
  long long fb_r;
  long long recip;
  long long tick_q;
  long long tick_r;
  long long reserve;
  long long aim;
  long long fullness;
  long long acc;
  long long ticks;
  long long ticks_r;
  long long first_excess;
  long long initial_delay;
  long long prev_bits;
  long long prev_target;
  int prev_qp_pic;
  long long idr_bits;
  long long idr_target;
  int idr_qp_pic;
  int seq_start;
  int prev_was_idr;
  // A claim that the rate control rests on failed, so the run stops after the picture
  int claim_failed;
  // Current slice
  kul_bits_t slice;
  int slice_first;
  int slice_qp;
  int skip_run;
  int *commit_bits;
  FILE *trace;
  FILE *refused;
  kul_stage_out_t stages;
  // Events of the current picture
  int forcing;
  int first_forced;
  int forced_mbs;
  int slices;
  int early_closes;
  int restarts;
  int early_after_skip;
  int restarts_after_skip;
  // Cut points of a picture that a stop ends, written when set
  FILE *stops;
  // Coverage counts of the current picture
  FILE *counts;
  kul_counts_t count;
} kul_run_t;

static void counts_add(kul_run_t *run, const kul_mb_t *mb, const kul_probe_t *probe,
                       int restarted) {
  const kul_enc_t *enc = &run->enc;
  kul_counts_t *c = &run->count;
  const kul_token_t *t = &mb->token;
  int type = mb->type, intra = type >= KUL_MB_I4X4;

  c->types[type]++;
  if (t->forced) {
    c->forced++;
    c->forced_after_intra += c->coded_intra > 0;
  } else if (intra) {
    c->coded_intra++;
    if (type == KUL_MB_IPCM && mb->md.intra) c->pcm_from_intra++;
    if (type == KUL_MB_I4X4)
      for (int k = 0; k < 16; k++) c->i4_modes[mb->i4_modes[k]]++;
    if (type == KUL_MB_I8X8)
      for (int k = 0; k < 4; k++) c->i8_modes[mb->i8_modes[k]]++;
    if (type == KUL_MB_I16X16) c->i16_modes[mb->i16_mode]++;
    if (type != KUL_MB_IPCM) c->chroma_modes[mb->chroma_mode]++;
  }
  int left_intra = t->x > 0 && enc->fin[t->addr - 1].type >= KUL_MB_I4X4;
  if (restarted && (intra || left_intra)) c->restart_by_intra++;
  if (t->addr == t->slice_first && t->addr > 0 && (intra || left_intra)) c->slice_start_by_intra++;

  c->skip_b_intra += probe->skip_b_intra;
  c->c_intra_d += probe->c_intra_d;
  c->skip_moved += probe->skip_moved;
  c->mvp_moved += probe->mvp_moved;
  c->i4_left_inter_up0 += probe->i4_left_inter_up0;
  c->mode_moved += probe->mode_moved;
  c->est_mode_moved += probe->est_mode_moved;
  for (int k = 0; k < 4; k++) {
    c->inter_by_intra[k] += probe->inter_by_intra[k];
    c->intra_by_inter[k] += probe->intra_by_inter[k];
  }
}

// Neighbour configurations of one macroblock for its trace line, as the keys of counts.txt
static void put_probe(FILE *f, const kul_probe_t *probe) {
  const char *sep = " nb=";
  const struct {
    const char *name;
    int set;
  } flags[] = {{"skip_b_intra", probe->skip_b_intra},
               {"c_intra_d", probe->c_intra_d},
               {"skip_moved", probe->skip_moved},
               {"mvp_moved", probe->mvp_moved},
               {"i4_left_inter_up0", probe->i4_left_inter_up0},
               {"mode_moved", probe->mode_moved > 0}};
  for (size_t k = 0; k < sizeof(flags) / sizeof(flags[0]); k++) {
    if (!flags[k].set) continue;
    fprintf(f, "%s%s", sep, flags[k].name);
    sep = ",";
  }
}

static void put_counts(FILE *f, const char *key, const int *values, int n) {
  fprintf(f, " %s=", key);
  for (int k = 0; k < n; k++) fprintf(f, k ? "/%d" : "%d", values[k]);
}

static void counts_write(kul_run_t *run, int pic, int idr) {
  const kul_counts_t *c = &run->count;
  FILE *f = run->counts;
  if (!f) return;
  fprintf(f, "pic=%d type=%s%s mbs=%d", pic, idr ? "I" : "P", run->stops ? " stopped=1" : "",
          run->enc.mbs);
  put_counts(f, "mb_types", c->types, 9);
  put_counts(f, "i4_modes", c->i4_modes, 9);
  put_counts(f, "i8_modes", c->i8_modes, 9);
  put_counts(f, "i16_modes", c->i16_modes, 4);
  put_counts(f, "chroma_modes", c->chroma_modes, 4);
  fprintf(f, " coded_intra=%d pcm_from_intra=%d forced=%d forced_after_intra=%d", c->coded_intra,
          c->pcm_from_intra, c->forced, c->forced_after_intra);
  fprintf(f, " restart_by_intra=%d slice_start_by_intra=%d", c->restart_by_intra,
          c->slice_start_by_intra);
  fprintf(f, " skip_b_intra=%d c_intra_d=%d skip_moved=%d mvp_moved=%d", c->skip_b_intra,
          c->c_intra_d, c->skip_moved, c->mvp_moved);
  fprintf(f, " i4_left_inter_up0=%d mode_moved=%d est_mode_moved=%d", c->i4_left_inter_up0,
          c->mode_moved, c->est_mode_moved);
  put_counts(f, "inter_by_intra", c->inter_by_intra, 4);
  put_counts(f, "intra_by_inter", c->intra_by_inter, 4);
  fputc('\n', f);
}

static const char *const type_names[9] = {"MbPSkip",  "MbP16x16", "MbP16x8",
                                          "MbP8x16",  "MbP8x8",   "MbI4x4",
                                          "MbI8x8",   "MbI16x16", "MbIPcm"};

static void slice_open(kul_run_t *run, int first, int qp) {
  kul_enc_t *enc = &run->enc;
  kul_bits_t *bw = &run->slice;
  kul_bits_reset(bw);
  run->slices++;
  run->slice_first = first;
  run->slice_qp = qp;
  run->skip_run = 0;
  kul_put(bw, enc->p_pic ? 0x61 : 0x65, 8);
  kul_put_ue(bw, (uint32_t)first);
  kul_put_ue(bw, enc->p_pic ? 0 : 2);
  kul_put_ue(bw, 0);
  kul_put(bw, (uint32_t)run->frame_num, 4);
  if (!enc->p_pic) kul_put_ue(bw, (uint32_t)run->idr_pic_id);
  if (enc->p_pic) {
    kul_put(bw, 0, 1);
    kul_put(bw, 0, 1);
  }
  if (!enc->p_pic) {
    kul_put(bw, 0, 1);
    kul_put(bw, 0, 1);
  } else {
    kul_put(bw, 0, 1);
  }
  kul_put_se(bw, qp - 26);
  kul_put_ue(bw, (uint32_t)enc->cfg.deblock_disable);
  if (enc->cfg.deblock_disable != 1) {
    kul_put_se(bw, enc->cfg.alpha_div2);
    kul_put_se(bw, enc->cfg.beta_div2);
  }
}

// A final skip run is committed with the last skipped macroblock of the slice
static void slice_close(kul_run_t *run, kul_bytes_t *au, int last) {
  if (run->skip_run > 0) {
    kul_put_ue(&run->slice, (uint32_t)run->skip_run);
    run->commit_bits[last] += kul_ue_len((uint32_t)run->skip_run);
  }
  kul_put_trailing(&run->slice);
  nal_emit(au, &run->slice);
}

static void fail_claim(kul_run_t *run, int pic, const char *format, ...) {
  va_list args;
  va_start(args, format);
  fprintf(stderr, "kul_model: picture %d ", pic);
  vfprintf(stderr, format, args);
  fputc('\n', stderr);
  va_end(args);
  run->claim_failed = 1;
}

// Slice closed before m, early or by a restart, with its final mb_skip_run committed
static void check_slice_end(kul_run_t *run, int pic, int m, int early) {
  int slice_max = run->enc.cfg.slice_max;
  long long bits = 0;
  for (int k = run->slice_first; k < m; k++) bits += run->commit_bits[k];
  if (early && m - run->slice_first < KUL_RC_LAG)
    fail_claim(run, pic, "slice %d to %d closed early with fewer than %d macroblocks",
               run->slice_first, m - 1, KUL_RC_LAG);
  if (slice_max >= KUL_RC_RESTART_BOUND_MIN && 9 * bits <= 8LL * slice_max)
    fail_claim(run, pic, "slice %d to %d %s with %lld macroblock bits, at most 8 * %d / 9",
               run->slice_first, m - 1, early ? "closed early" : "restarted", bits,
               slice_max);
}

// Macroblock bits as they would enter the slice: pending mb_skip_run and the layer
static void mb_bits(kul_run_t *run, const kul_mb_t *mb, kul_bits_t *out, long *from) {
  kul_enc_t *enc = &run->enc;
  long phase = run->slice.nbits & 7;
  kul_bits_reset(out);
  kul_put(out, 0, (int)phase);
  if (mb->type != KUL_MB_PSKIP) {
    if (enc->p_pic) kul_put_ue(out, (uint32_t)run->skip_run);
    kul_mb_write(enc, mb, out);
  }
  *from = phase;
}

// Slice size with macroblock bits appended, closed as it would be
static long slice_size_with(kul_run_t *run, const kul_mb_t *mb, const kul_bits_t *bits,
                            long from) {
  kul_bits_t trial;
  kul_bits_init(&trial, (run->slice.nbits >> 3) + 1024);
  copy_bits(&trial, &run->slice);
  append_from(&trial, bits, from);
  int pending = mb->type == KUL_MB_PSKIP ? run->skip_run + 1 : 0;
  if (pending > 0) kul_put_ue(&trial, (uint32_t)pending);
  kul_put_trailing(&trial);
  long raw = trial.nbits >> 3;
  long size = raw;
  if (raw + raw / 2 + 2 > run->enc.cfg.slice_max) size = ep_size(&trial);
  kul_bits_free(&trial);
  return size;
}

// The access unit as a stop after macroblock last leaves it: the open slice is closed
// with its pending mb_skip_run and trailing bits, a slice with no macroblock is not
// written, and there is no filler. Only the size and the last bytes are kept, because
// everything before them is a prefix of the uncut picture.
static void stop_point(kul_run_t *run, const kul_bytes_t *au, int pic, int last, int type) {
  kul_bytes_t cut = {NULL, 0, 0};
  if (au->size > 0) bytes_put(&cut, au->data, au->size);
  if (last >= 0 && last >= run->slice_first) {
    kul_bits_t closed;
    kul_bits_init(&closed, (run->slice.nbits >> 3) + 64);
    copy_bits(&closed, &run->slice);
    if (run->skip_run > 0) kul_put_ue(&closed, (uint32_t)run->skip_run);
    kul_put_trailing(&closed);
    nal_emit(&cut, &closed);
    kul_bits_free(&closed);
  }
  fprintf(run->stops, "%d %d %ld ", pic, last, cut.size);
  // An empty cut has "-" for its tail, so that every line keeps five fields
  if (cut.size == 0) fputc('-', run->stops);
  for (long i = cut.size > 16 ? cut.size - 16 : 0; i < cut.size; i++)
    fprintf(run->stops, "%02x", cut.data[i]);
  fprintf(run->stops, " %s\n", type < 0 ? "-" : type_names[type]);
  free(cut.data);
}

static void encode_picture(kul_run_t *run, int pic, int idr, kul_bytes_t *au, long long *bits_out,
                           long long *filler_out, int *avg_qp_out, int *underflow_out) {
  kul_enc_t *enc = &run->enc;
  const kul_case_t *cfg = &enc->cfg;
  int n_mbs = enc->mbs;
  kul_bits_t bw, mbw;
  kul_bits_init(&bw, 256);
  kul_bits_init(&mbw, 1024);

  enc->p_pic = !idr;
  kul_stage_picture_start(&run->stages, enc, pic);

  // An IDR picture counts its removal delay from the previous buffering period, and only the
  // first picture of a sequence carries 0
  long removal_count = run->seq_start ? 0 : run->pics_since_idr;
  if (idr) {
    run->frame_num = 0;
    run->pics_since_idr = 0;
  }

  memset(&run->count, 0, sizeof(run->count));
  run->forcing = 0;
  run->first_forced = -1;
  run->forced_mbs = 0;
  run->slices = 0;
  run->early_closes = 0;
  run->restarts = 0;
  run->early_after_skip = 0;
  run->restarts_after_skip = 0;

  // Rate control picture setup
  long long target = 0, t_mb = 0;
  int floor_lifted = 0;
  int qp_pic = cfg->qp;
  if (cfg->rc) {
    if (run->seq_start) {
      run->fb_q = cfg->bitrate * cfg->fps_den / cfg->fps_num;
      run->fb_r = cfg->bitrate * cfg->fps_den % cfg->fps_num;
      run->recip = ((1LL << 24) + n_mbs - 1) / n_mbs;
      run->tick_q = 90000 * run->fb_r / cfg->fps_num;
      run->tick_r = 90000 * run->fb_r % cfg->fps_num;
      run->reserve = kul_rc_reserve(n_mbs, idr_cpb_slices(enc));
      run->aim = kul_rc_aim(cfg->cpb_size, cfg->bitrate, run->fb_q, run->reserve);
      run->fullness = cfg->cpb_size >> 1;
      run->acc = 0;
      run->ticks = 0;
      run->ticks_r = 0;
      run->first_excess = 0;
    } else {
      run->fullness += run->fb_q;
      run->acc += run->fb_r;
      run->ticks += run->tick_q;
      run->ticks_r += run->tick_r;
      if (run->ticks_r >= cfg->fps_num) {
        run->ticks += 1;
        run->ticks_r -= cfg->fps_num;
      }
      if (run->acc >= cfg->fps_num) {
        run->fullness += 1;
        run->acc -= cfg->fps_num;
        run->ticks -= 90000;
      }
    }

    // Buffering period. The delay is rounded up, because a delay rounded down removes the
    // picture before the HRD has received the bits that its target assumes.
    if (idr) {
      long long filled = 90000LL * (run->fullness > 0 ? run->fullness : 0) + run->first_excess +
                         run->ticks + (run->ticks_r != 0);
      long long delay = (filled + cfg->bitrate - 1) / cfg->bitrate;
      run->initial_delay = delay > 0xffffff ? 0xffffff : delay;
      if (run->seq_start)
        run->first_excess = cfg->bitrate * run->initial_delay - 90000LL * run->fullness;
    }

    long long t0 = run->fb_q + ((run->fullness - run->aim) >> 2);
    if (t0 < (run->fb_q >> 2)) t0 = run->fb_q >> 2;
    long long share = idr && (run->seq_start || !run->prev_was_idr) ? t0 << 1 : t0;
    target = kul_rc_target(share, run->fullness, run->reserve, run->fb_q, n_mbs,
                           cfg->row_slices ? 0 : cfg->slice_max);
    t_mb = (target * run->recip) >> 24;

    // The floor lifts the target when the cap alone is below it
    floor_lifted = kul_rc_target(share, run->fullness, run->reserve, 0, n_mbs,
                                 cfg->row_slices ? 0 : cfg->slice_max) < (run->fb_q >> 2);

    // An IDR picture inside the sequence starts from the last IDR picture's outcome
    if (!run->seq_start && idr)
      qp_pic = kul_rc_pic_qp(run->idr_qp_pic, (int)run->idr_bits, (int)run->idr_target,
                             cfg->qp_min, cfg->qp_max);
    else if (!run->seq_start)
      qp_pic = kul_rc_pic_qp(run->prev_qp_pic, (int)run->prev_bits, (int)run->prev_target,
                             cfg->qp_min, cfg->qp_max);
  } else {
    run->recip = ((1LL << 24) + n_mbs - 1) / n_mbs;
  }

  // Parameter sets and SEI
  if (idr) {
    kul_bits_reset(&bw);
    write_sps(enc, &bw);
    nal_emit(au, &bw);
    kul_bits_reset(&bw);
    write_pps(enc, &bw);
    nal_emit(au, &bw);
  }
  if (cfg->rc) {
    kul_bits_reset(&bw);
    write_sei(&bw, idr, (long)run->initial_delay, removal_count);
    nal_emit(au, &bw);
  }

  if (run->stops) stop_point(run, au, pic, -1, -1);

  // Macroblocks. The bits trace line of a macroblock is held back until the next one,
  // because a slice that closes after it can still add its final mb_skip_run.
  long long qp_sum = 0;
  int qp_prev = 0;
  kul_bits_t held;
  long held_from = 0;
  int held_addr = -1, held_start = 0, held_qp = 0;
  kul_bits_init(&held, 1024);
  for (int m = 0; m < n_mbs; m++) {
    int qp = cfg->qp;
    if (cfg->rc) {
      long long sum = 0;
      if (m >= KUL_RC_LAG)
        for (int k = 0; k <= m - KUL_RC_LAG; k++) sum += run->commit_bits[k];
      qp = kul_rc_mb_qp(qp_pic, (int)sum, m, (int)t_mb, (int)target, cfg->qp_min, cfg->qp_max,
                        cfg->qp_step);

      // Underflow guard and budget forcing, sticky to the end of the picture
      int guard = !run->forcing && kul_rc_force(sum, m, n_mbs, enc->mb_h, cfg->row_slices,
                                                cfg->slice_max, run->restarts, run->fullness);
      // A picture on its target passes the guard at its last macroblock, unless the floor
      // lifted the target above the cap
      if (guard && m == n_mbs - 1 && sum <= target && !floor_lifted)
        fail_claim(run, pic, "underflow guard forces the last macroblock at %lld bits of the "
                   "target %lld", sum, target);
      if (guard ||
          (!run->forcing && kul_rc_budget_force(qp, cfg->qp_max, sum, m, t_mb, target))) {
        run->forcing = 1;
        run->first_forced = m;
      }
    }
    qp_sum += qp;
    run->forced_mbs += run->forcing;

    // Slice start at issue
    if (m == 0) {
      slice_open(run, 0, qp);
    } else if (cfg->row_slices && m % enc->mb_w == 0) {
      slice_close(run, au, m - 1);
      slice_open(run, m, qp);
    } else if (cfg->slice_max > 0 && m - KUL_RC_LAG >= run->slice_first) {
      long long k = m - KUL_RC_LAG - run->slice_first + 1, s = 0;
      for (int j = run->slice_first; j <= m - KUL_RC_LAG; j++) s += run->commit_bits[j];
      if (s * (k + KUL_RC_LAG) > 8LL * cfg->slice_max * k) {
        if (run->skip_run > 0) kul_put_ue(&held, (uint32_t)run->skip_run);
        run->early_after_skip += run->skip_run > 0;
        slice_close(run, au, m - 1);
        check_slice_end(run, pic, m, 1);
        slice_open(run, m, qp);
        run->early_closes++;
      }
    }

    kul_token_t token = {m, m % enc->mb_w, m / enc->mb_w, run->slice_first, qp, run->forcing};
    int restarted = 0;
    kul_mb_t mb;
    long from;
    mb.qp_pred = m == run->slice_first ? run->slice_qp : qp_prev;
    kul_mb_encode(enc, &token, &mb);
    mb_bits(run, &mb, &mbw, &from);

    // Exact slice size check, restart as the first macroblock of a new slice
    if (cfg->slice_max > 0 && m > run->slice_first &&
        slice_size_with(run, &mb, &mbw, from) > cfg->slice_max) {
      run->restarts_after_skip += run->skip_run > 0;
      restarted = run->skip_run > 0 ? 2 : 1;
      slice_close(run, au, m - 1);
      check_slice_end(run, pic, m, 0);
      slice_open(run, m, qp);
      run->restarts++;
      token.slice_first = m;
      mb.qp_pred = qp;
      kul_mb_encode(enc, &token, &mb);
      mb_bits(run, &mb, &mbw, &from);
    }

    if (held_addr >= 0)
      kul_stage_bits(&run->stages, pic, held_addr, &held, held_from, held_start, held_qp,
                     run->commit_bits[held_addr]);

    // Commit. A skipped macroblock that ends its slice at the picture or row end carries
    // the final mb_skip_run; a slice closed by the size rules adds it in slice_close.
    run->skip_run = mb.type == KUL_MB_PSKIP ? run->skip_run + 1 : 0;
    if (mb.type == KUL_MB_PSKIP &&
        (m == n_mbs - 1 || (cfg->row_slices && (m + 1) % enc->mb_w == 0))) {
      kul_put_ue(&mbw, (uint32_t)run->skip_run);
      run->skip_run = 0;
    }
    kul_stage_mb(&run->stages, enc, pic, &mb);
    append_from(&run->slice, &mbw, from);
    run->commit_bits[m] = (int)(mbw.nbits - from);
    if (run->stops) stop_point(run, au, pic, m, mb.type);
    if (run->stages.enabled) copy_bits(&held, &mbw);
    held_from = from;
    held_addr = m;
    held_start = m == run->slice_first;
    held_qp = run->slice_qp;
    kul_probe_t probe;
    if (run->counts || run->trace) kul_mb_probe(enc, &mb, &probe);
    if (run->counts) counts_add(run, &mb, &probe, restarted);
    kul_mb_final(&mb, &enc->fin[m]);
    qp_prev = mb.qp_final;
    enc->ime_est[m] = mb.ime;
    enc->fme_est[m] = mb.fme;
    enc->md_est[m] = mb.md;
    enc->ipe_est[m] = mb.ipe;
    if (run->trace) {
      const kul_final_t *f = &enc->fin[m];
      fprintf(run->trace,
              "pic=%d mb=%d slice=%d type=%s qp=%d qp_dbf=%d t8=%d cbp=%d "
              "mv=%d,%d;%d,%d;%d,%d;%d,%d bits=%d%s%s",
              pic, m, run->slice_first, type_names[mb.type], f->qp, f->qp_dbf, f->t8,
              mb.type == KUL_MB_IPCM || mb.type == KUL_MB_PSKIP ? 0 : mb.cbp, f->mv[0][0],
              f->mv[0][1], f->mv[1][0], f->mv[1][1], f->mv[2][0], f->mv[2][1], f->mv[3][0],
              f->mv[3][1], run->commit_bits[m], token.forced ? " forced=1" : "",
              restarted == 2 ? " restart=skip" : (restarted ? " restart=1" : ""));
      put_probe(run->trace, &probe);
      fputc('\n', run->trace);
    }
  }
  slice_close(run, au, n_mbs - 1);
  if (run->early_closes > (n_mbs - 1) / KUL_RC_LAG)
    fail_claim(run, pic, "has %d early closes, more than %d", run->early_closes,
               (n_mbs - 1) / KUL_RC_LAG);
  counts_write(run, pic, idr);
  kul_stage_bits(&run->stages, pic, held_addr, &held, held_from, held_start, held_qp,
                 run->commit_bits[held_addr]);
  kul_bits_free(&held);

  // Buffer model after the picture
  long long bits = 8LL * au->size;
  long long filler = 0;
  int underflow = 0;
  int avg_qp = (int)((qp_sum * run->recip) >> 24);
  if (cfg->rc) {
    run->fullness -= bits;
    underflow = run->fullness < 0;
    long long rise = run->fb_q + (run->acc + run->fb_r >= cfg->fps_num ? 1 : 0);
    filler = kul_rc_filler_bytes(run->fullness, rise, run->aim);

    // The aim stays 47 bits above the rise, so the filler always fits what the picture left
    if (filler > 0 && 8 * filler > run->fullness)
      fail_claim(run, pic, "filler of %lld bytes exceeds the fullness %lld", filler,
                 run->fullness);
    if (filler > 0) {
      run->fullness -= 8 * filler;
      uint8_t *nal = (uint8_t *)malloc((size_t)filler);
      memset(nal, 0xff, (size_t)filler);
      nal[0] = 0;
      nal[1] = 0;
      nal[2] = 0;
      nal[3] = 1;
      nal[4] = 0x0c;
      nal[filler - 1] = 0x80;
      bytes_put(au, nal, filler);
      free(nal);
    }
    run->prev_bits = bits;
    run->prev_target = target;
    run->prev_qp_pic = qp_pic;
    if (idr) {
      run->idr_bits = bits;
      run->idr_target = target;
      run->idr_qp_pic = qp_pic;
    }
  }
  fprintf(stderr,
          "kul_model: picture %d (%s) %d slices, %d early closes (%d after a skip run), "
          "%d restarts (%d after a skip run)",
          pic, idr ? "I" : "P", run->slices, run->early_closes, run->early_after_skip,
          run->restarts, run->restarts_after_skip);
  if (run->first_forced >= 0)
    fprintf(stderr, ", %d macroblocks forced from %d", run->forced_mbs, run->first_forced);
  fputc('\n', stderr);
  if (underflow)
    fprintf(stderr, "kul_model: picture %d underflows the CPB (fullness %lld)\n", pic,
            run->fullness);

  *bits_out = bits;
  *filler_out = filler;
  *avg_qp_out = avg_qp;
  *underflow_out = underflow;

  run->seq_start = 0;
  run->prev_was_idr = idr;
  run->frame_num = (run->frame_num + 1) & 15;
  run->pics_since_idr++;
  if (idr) run->idr_pic_id = (run->idr_pic_id + 1) & 0xffff;
  kul_bits_free(&bw);
  kul_bits_free(&mbw);
}

// Deblocking of the whole picture into out

static void dbf_record(const kul_final_t *f, kul_dbf_rec_t *r) {
  r->intra = f->type >= KUL_MB_I4X4;
  r->t8 = f->t8;
  r->qp = f->qp_dbf;
  r->nz = f->nz;
  memcpy(r->mv, f->mv, sizeof(r->mv));
}

static void deblock_picture(kul_enc_t *enc, uint8_t *out[3]) {
  int cw = enc->cw, ch = enc->ch, cw2 = cw / 2;
  memcpy(out[0], enc->rec[0], (size_t)(cw * ch));
  memcpy(out[1], enc->rec[1], (size_t)(cw2 * ch / 2));
  memcpy(out[2], enc->rec[2], (size_t)(cw2 * ch / 2));
  if (enc->cfg.deblock_disable == 1) return;
  int area[600];
  for (int m = 0; m < enc->mbs; m++) {
    int x = m % enc->mb_w, y = m / enc->mb_w;
    kul_dbf_rec_t cur, left, up;
    dbf_record(&enc->fin[m], &cur);
    memset(&left, 0, sizeof(left));
    memset(&up, 0, sizeof(up));
    if (x > 0) dbf_record(&enc->fin[m - 1], &left);
    if (y > 0) dbf_record(&enc->fin[m - enc->mb_w], &up);
    memset(area, 0, sizeof(area));
    for (int r = -4; r < 16; r++)
      for (int c = -4; c < 16; c++) {
        int px = 16 * x + c, py = 16 * y + r;
        if (px >= 0 && py >= 0 && (r >= 0 || c >= 0)) area[(r + 4) * 20 + c + 4] = out[0][py * cw + px];
      }
    for (int comp = 0; comp < 2; comp++)
      for (int r = -2; r < 8; r++)
        for (int c = -2; c < 8; c++) {
          int px = 8 * x + c, py = 8 * y + r;
          if (px >= 0 && py >= 0 && (r >= 0 || c >= 0))
            area[400 + 100 * comp + (r + 2) * 10 + c + 2] = out[1 + comp][py * cw2 + px];
        }
    kul_deblock_area(area, &cur, &left, &up, x > 0, y > 0, enc->cfg.alpha_div2,
                     enc->cfg.beta_div2, enc->cfg.chroma_qp_offset);
    for (int r = -4; r < 16; r++)
      for (int c = -4; c < 16; c++) {
        int px = 16 * x + c, py = 16 * y + r;
        if (px >= 0 && py >= 0 && (r >= 0 || c >= 0)) out[0][py * cw + px] = (uint8_t)area[(r + 4) * 20 + c + 4];
      }
    for (int comp = 0; comp < 2; comp++)
      for (int r = -2; r < 8; r++)
        for (int c = -2; c < 8; c++) {
          int px = 8 * x + c, py = 8 * y + r;
          if (px >= 0 && py >= 0 && (r >= 0 || c >= 0))
            out[1 + comp][py * cw2 + px] = (uint8_t)area[400 + 100 * comp + (r + 2) * 10 + c + 2];
        }
  }
}

static void pad_reference(kul_enc_t *enc) {
  int pad = enc->pad, pitch = enc->pad_pitch;
  for (int y = -pad; y < enc->ch + pad; y++) {
    int sy = kul_clip3(0, enc->ch - 1, y);
    uint8_t *row = enc->ref_pad + (y + pad) * pitch;
    for (int x = -pad; x < enc->cw + pad; x++)
      row[x + pad] = enc->ref[0][sy * enc->cw + kul_clip3(0, enc->cw - 1, x)];
  }
}

// Case file

static void case_defaults(kul_case_t *cfg) {
  memset(cfg, 0, sizeof(*cfg));
  cfg->qp = 26;
  cfg->bitrate = 1000000;
  cfg->cpb_size = 1000000;
  cfg->fps_num = 30;
  cfg->fps_den = 1;
  cfg->qp_max = 51;
  cfg->qp_step = 4;
  cfg->abort_picture = -1;
}

static int case_read(const char *path, kul_case_t *cfg) {
  FILE *f = fopen(path, "r");
  char line[1024];
  if (!f) return -1;
  case_defaults(cfg);
  while (fgets(line, sizeof(line), f)) {
    char *hash = strchr(line, '#');
    char key[128];
    long long value;
    if (hash) *hash = 0;
    if (sscanf(line, "%127s %lld", key, &value) != 2) continue;
    if (!strcmp(key, "width")) cfg->width = (int)value;
    else if (!strcmp(key, "height")) cfg->height = (int)value;
    else if (!strcmp(key, "frames")) cfg->frames = (int)value;
    else if (!strcmp(key, "qp")) cfg->qp = (int)value;
    else if (!strcmp(key, "idr_period")) cfg->idr_period = (int)value;
    else if (!strcmp(key, "rc")) cfg->rc = (int)value;
    else if (!strcmp(key, "bitrate")) cfg->bitrate = value;
    else if (!strcmp(key, "cpb_size")) cfg->cpb_size = value;
    else if (!strcmp(key, "fps_num")) cfg->fps_num = (int)value;
    else if (!strcmp(key, "fps_den")) cfg->fps_den = (int)value;
    else if (!strcmp(key, "qp_min")) cfg->qp_min = (int)value;
    else if (!strcmp(key, "qp_max")) cfg->qp_max = (int)value;
    else if (!strcmp(key, "qp_step")) cfg->qp_step = (int)value;
    else if (!strcmp(key, "deblock_disable")) cfg->deblock_disable = (int)value;
    else if (!strcmp(key, "alpha_div2")) cfg->alpha_div2 = (int)value;
    else if (!strcmp(key, "beta_div2")) cfg->beta_div2 = (int)value;
    else if (!strcmp(key, "chroma_qp_offset")) cfg->chroma_qp_offset = (int)value;
    else if (!strcmp(key, "slice_max")) cfg->slice_max = (int)value;
    else if (!strcmp(key, "row_slices")) cfg->row_slices = (int)value;
    else if (!strcmp(key, "intra_only")) cfg->intra_only = (int)value;
    else if (!strcmp(key, "refuse_cpb_size")) cfg->refuse_cpb_size = value;
    else if (!strcmp(key, "abort_picture")) cfg->abort_picture = (int)value;
    else if (!strcmp(key, "restart_cpb_size")) cfg->restart_cpb_size = value;
    else if (!strcmp(key, "error_picture")) cfg->error_picture = (int)value;
    else if (!strcmp(key, "stream_error_picture")) cfg->stream_error_picture = (int)value;
    else if (!strcmp(key, "idle_abort")) cfg->idle_abort = (int)value;
  }
  fclose(f);
  return 0;
}

static FILE *open_out(const char *dir, const char *name, const char *mode) {
  char path[4096];
  snprintf(path, sizeof(path), "%s/%s", dir, name);
  FILE *f = fopen(path, mode);
  if (!f) fprintf(stderr, "kul_model: cannot write %s\n", path);
  return f;
}

// Command checks of the register interface that the case settings can fail. A refused
// command is reported and the pictures are still encoded, because only the testbench can
// act on a refusal.
static void refusal(kul_run_t *run, const char *what) {
  fprintf(stderr, "kul_model: command refused, %s\n", what);
  if (run->refused) fprintf(run->refused, "%s\n", what);
}

static int idr_cpb_refused(const kul_enc_t *enc, long long cpb_size) {
  return kul_rc_idr_refused(cpb_size, enc->mbs, enc->mb_h, enc->cfg.row_slices,
                            enc->cfg.slice_max);
}

// The CPB must hold one picture's bits, the 47 bits that keep the aim above them and the
// 1 + BITRATE / 90000 bits by which the HRD can run ahead of the fullness. The register
// check takes BITRATE >> 16 for the last term, which needs no divide and is never smaller.
static long long idr_rate_margin(const kul_case_t *cfg) {
  return 48 + (cfg->bitrate >> 16);
}

static int idr_rate_refused(const kul_case_t *cfg, long long cpb_size) {
  return (cpb_size - idr_rate_margin(cfg)) * cfg->fps_num < cfg->bitrate * cfg->fps_den;
}

// A CPB beyond 2^24 - 1 ticks of 90 kHz at the rate cannot be filled within the 24 bits of
// initial_cpb_removal_delay
static int idr_delay_refused(const kul_case_t *cfg, long long cpb_size) {
  return 90000 * cpb_size > 16777215LL * cfg->bitrate;
}

// Slices beyond the first of a picture forced from its first macroblock
static int idr_cpb_slices(const kul_enc_t *enc) {
  if (enc->cfg.row_slices) return enc->mb_h - 1;
  return enc->cfg.slice_max > 0 ? enc->mbs >> 7 : 0;
}

static int check_commands(kul_run_t *run) {
  const kul_case_t *cfg = &run->enc.cfg;
  char text[256];
  if (cfg->slice_max > 0 && cfg->slice_max < 640) {
    snprintf(text, sizeof(text), "INVALID_CMD: SLICE_MAX %d below 640", cfg->slice_max);
    refusal(run, text);
  }
  if (cfg->intra_only && cfg->slice_max != 0)
    refusal(run, "INVALID_CMD: SLICE_MAX nonzero in the intra build");
  if (cfg->intra_only && (cfg->width < 32 || cfg->width % 4 != 0)) {
    snprintf(text, sizeof(text), "INVALID_CMD: width %d in the intra build", cfg->width);
    refusal(run, text);
  }
  if (cfg->rc && idr_cpb_refused(&run->enc, cfg->cpb_size)) {
    snprintf(text, sizeof(text),
             "INVALID_CMD: IDR with CPB_SIZE %lld, 3 * (16 * %d + 1024 + 256 * %d) > 2 * %lld",
             cfg->cpb_size, run->enc.mbs, idr_cpb_slices(&run->enc), cfg->cpb_size >> 1);
    refusal(run, text);
  }
  if (cfg->rc && idr_rate_refused(cfg, cfg->cpb_size)) {
    snprintf(text, sizeof(text), "INVALID_CMD: IDR with CPB_SIZE %lld, (%lld - %lld) * %d < %lld * %d",
             cfg->cpb_size, cfg->cpb_size, idr_rate_margin(cfg), cfg->fps_num, cfg->bitrate,
             cfg->fps_den);
    refusal(run, text);
  }
  if (cfg->rc && idr_delay_refused(cfg, cfg->cpb_size)) {
    snprintf(text, sizeof(text), "INVALID_CMD: IDR with CPB_SIZE %lld, 90000 * %lld > 16777215 * %lld",
             cfg->cpb_size, cfg->cpb_size, cfg->bitrate);
    refusal(run, text);
  }

  // The extra IDR command that the testbench pushes to see it refused
  if (cfg->refuse_cpb_size > 0) {
    if (!cfg->rc || !(idr_cpb_refused(&run->enc, cfg->refuse_cpb_size) ||
                      idr_rate_refused(cfg, cfg->refuse_cpb_size) ||
                      idr_delay_refused(cfg, cfg->refuse_cpb_size))) {
      fprintf(stderr, "kul_model: refuse_cpb_size %lld would be accepted\n",
              cfg->refuse_cpb_size);
      return -1;
    }
    if (idr_cpb_refused(&run->enc, cfg->refuse_cpb_size))
      fprintf(stderr,
              "kul_model: extra IDR with CPB_SIZE %lld is refused, "
              "3 * (16 * %d + 1024 + 256 * %d) > 2 * %lld\n",
              cfg->refuse_cpb_size, run->enc.mbs, idr_cpb_slices(&run->enc),
              cfg->refuse_cpb_size >> 1);
    else if (idr_rate_refused(cfg, cfg->refuse_cpb_size))
      fprintf(stderr, "kul_model: extra IDR with CPB_SIZE %lld is refused, (%lld - %lld) * %d < %lld * %d\n",
              cfg->refuse_cpb_size, cfg->refuse_cpb_size, idr_rate_margin(cfg), cfg->fps_num,
              cfg->bitrate, cfg->fps_den);
    else
      fprintf(stderr, "kul_model: extra IDR with CPB_SIZE %lld is refused, 90000 * %lld > 16777215 * %lld\n",
              cfg->refuse_cpb_size, cfg->refuse_cpb_size, cfg->bitrate);
  }
  return 0;
}

int kul_model_encode(const char *case_path, const char *input_path, const char *out_dir,
                     int options) {
  kul_run_t *run = (kul_run_t *)calloc(1, sizeof(kul_run_t));
  kul_enc_t *enc = &run->enc;
  kul_case_t *cfg = &enc->cfg;
  int stages = options & KUL_MODEL_STAGES;
  if (case_read(case_path, cfg) != 0) {
    fprintf(stderr, "kul_model: cannot read case %s\n", case_path);
    return 1;
  }

  // The intra build codes every picture as IDR with one slice a macroblock row
  if (options & KUL_MODEL_INTRA) cfg->intra_only = 1;
  if (cfg->intra_only) {
    cfg->idr_period = 1;
    cfg->row_slices = 1;
  }
  if (cfg->width < 2 || cfg->height < 2 || (cfg->width & 1) || (cfg->height & 1) ||
      cfg->frames < 1) {
    fprintf(stderr, "kul_model: bad picture size or frame count\n");
    return 1;
  }

  enc->mb_w = (cfg->width + 15) / 16;
  enc->mb_h = (cfg->height + 15) / 16;
  enc->mbs = enc->mb_w * enc->mb_h;
  enc->cw = 16 * enc->mb_w;
  enc->ch = 16 * enc->mb_h;
  int luma_size = enc->cw * enc->ch, chroma_size = luma_size / 4;
  uint8_t *out[3];
  for (int k = 0; k < 3; k++) {
    int size = k ? chroma_size : luma_size;
    enc->src[k] = (uint8_t *)calloc((size_t)size, 1);
    enc->rec[k] = (uint8_t *)calloc((size_t)size, 1);
    enc->ref[k] = (uint8_t *)calloc((size_t)size, 1);
    out[k] = (uint8_t *)calloc((size_t)size, 1);
  }
  enc->pad = 80;
  enc->pad_pitch = enc->cw + 2 * enc->pad;
  enc->ref_pad = (uint8_t *)calloc((size_t)(enc->pad_pitch * (enc->ch + 2 * enc->pad)), 1);
  enc->fin = (kul_final_t *)calloc((size_t)enc->mbs, sizeof(kul_final_t));
  enc->ime_est = (kul_mvest_t *)calloc((size_t)enc->mbs, sizeof(kul_mvest_t));
  enc->fme_est = (kul_mvest_t *)calloc((size_t)enc->mbs, sizeof(kul_mvest_t));
  enc->md_est = (kul_mvest_t *)calloc((size_t)enc->mbs, sizeof(kul_mvest_t));
  enc->ipe_est = (kul_ipe_est_t *)calloc((size_t)enc->mbs, sizeof(kul_ipe_est_t));
  run->commit_bits = (int *)calloc((size_t)enc->mbs, sizeof(int));
  kul_bits_init(&run->slice, 65536);
  kul_mb_init_search(enc);

  FILE *in = fopen(input_path, "rb");
  FILE *stream = open_out(out_dir, "stream.264", "wb");
  FILE *recon = open_out(out_dir, "recon.yuv", "wb");
  FILE *cpb = open_out(out_dir, "cpb.txt", "w");
  run->trace = open_out(out_dir, "trace.txt", "w");
  run->refused = open_out(out_dir, "refused.txt", "w");
  run->counts = open_out(out_dir, "counts.txt", "w");
  if (!in) fprintf(stderr, "kul_model: cannot read %s\n", input_path);
  if (!in || !stream || !recon || !cpb || !run->trace || !run->refused || !run->counts)
    return 1;
  if (check_commands(run) != 0) return 1;
  run->seq_start = 1;
  if (stages && kul_stage_open(&run->stages, out_dir) != 0) return 1;
  fprintf(cpb, "# pic bits fullness filler avg_qp underflow bytes slices\n");

  long frame_size = (long)cfg->width * cfg->height * 3 / 2;
  uint8_t *frame = (uint8_t *)malloc((size_t)frame_size);
  kul_bytes_t au = {NULL, 0, 0};
  int status = 0;
  int stop_picture = -1;
  if (!cfg->intra_only && cfg->abort_picture > 0) stop_picture = cfg->abort_picture;
  if (!cfg->intra_only && cfg->error_picture > 0) stop_picture = cfg->error_picture;
  if (!cfg->intra_only && cfg->stream_error_picture > 0) stop_picture = cfg->stream_error_picture;
  // The intra build drops the lines of a stopped picture instead of coding it again, so the
  // command after the stop codes the next picture and starts the new sequence, with its own
  // CPB_SIZE when the case gives one
  int restart_picture = cfg->intra_only && cfg->abort_picture >= 0 ? cfg->abort_picture + 1 : -1;
  // An abort while idle sets IDR_REQUIRED, so the next command accepted after it starts a
  // new sequence as well
  int idle_restart_picture = cfg->intra_only && cfg->idle_abort > 0 ? cfg->idle_abort : -1;
  for (int pic = 0; pic < cfg->frames; pic++) {
    if (fread(frame, 1, (size_t)frame_size, in) != (size_t)frame_size) {
      fprintf(stderr, "kul_model: input ends before picture %d\n", pic);
      status = 1;
      break;
    }

    // Source with the last column and row replicated into the padding
    int w = cfg->width, h = cfg->height, cw2 = enc->cw / 2;
    for (int y = 0; y < enc->ch; y++)
      for (int x = 0; x < enc->cw; x++)
        enc->src[0][y * enc->cw + x] = frame[kul_min(y, h - 1) * w + kul_min(x, w - 1)];
    for (int y = 0; y < enc->ch / 2; y++)
      for (int x = 0; x < cw2; x++) {
        long at = (long)w * h + (long)kul_min(y, h / 2 - 1) * w + 2 * kul_min(x, w / 2 - 1);
        enc->src[1][y * cw2 + x] = frame[at];
        enc->src[2][y * cw2 + x] = frame[at + 1];
      }

    int idr = pic == 0 || (cfg->idr_period > 0 && pic % cfg->idr_period == 0);
    if (pic == restart_picture || pic == idle_restart_picture) run->seq_start = 1;
    if (pic == restart_picture && cfg->restart_cpb_size > 0) cfg->cpb_size = cfg->restart_cpb_size;
    long long bits, filler;
    int avg_qp, underflow;

    // Stopped picture: the attempt that the stop cuts is coded first, without output, as
    // the testbench pushed it (IDR for a source read error, P for an abort or a bitstream
    // error at a restart). The picture is then coded again as the IDR picture that
    // recovery pushes.
    if (pic == stop_picture) {
      int attempt_idr = pic == cfg->error_picture || idr;
      FILE *trace = run->trace;
      int stages_on = run->stages.enabled;
      FILE *attempt = open_out(out_dir, "stopped_model.264", "wb");
      run->stops = open_out(out_dir, "stops.txt", "w");
      if (!attempt || !run->stops) return 1;
      fprintf(stderr, "kul_model: picture %d first coded as the %s attempt that the stop cuts\n",
              pic, attempt_idr ? "IDR" : "P");
      run->trace = NULL;
      run->stages.enabled = 0;
      if (!attempt_idr) pad_reference(enc);
      au.size = 0;
      encode_picture(run, pic, attempt_idr, &au, &bits, &filler, &avg_qp, &underflow);
      fwrite(au.data, 1, (size_t)au.size, attempt);
      fclose(attempt);
      fclose(run->stops);
      run->stops = NULL;
      run->trace = trace;
      run->stages.enabled = stages_on;
      run->seq_start = 1;
      idr = 1;
    }

    if (!idr) pad_reference(enc);
    au.size = 0;
    encode_picture(run, pic, idr, &au, &bits, &filler, &avg_qp, &underflow);
    fwrite(au.data, 1, (size_t)au.size, stream);
    fprintf(cpb, "%d %lld %lld %lld %d %d %ld %d\n", pic, bits, cfg->rc ? run->fullness : 0LL,
            filler, avg_qp, underflow, au.size, run->slices);
    if (run->claim_failed) {
      status = 1;
      break;
    }

    deblock_picture(enc, out);
    kul_stage_deblocked(&run->stages, enc, pic, out);
    for (int k = 0; k < 3; k++) {
      int size = k ? chroma_size : luma_size;
      fwrite(out[k], 1, (size_t)size, recon);
      memcpy(enc->ref[k], out[k], (size_t)size);
    }
  }

  fclose(in);
  fclose(stream);
  fclose(recon);
  fclose(cpb);
  fclose(run->trace);
  fclose(run->refused);
  fclose(run->counts);
  if (enc->forced_skip_moved)
    fprintf(stderr, "kul_model: %d forced P macroblocks coded as intra because the final P_Skip vector left the candidate\n",
            enc->forced_skip_moved);
  kul_stage_close(&run->stages);
  free(frame);
  free(au.data);
  for (int k = 0; k < 3; k++) {
    free(enc->src[k]);
    free(enc->rec[k]);
    free(enc->ref[k]);
    free(out[k]);
  }
  free(enc->ref_pad);
  free(enc->fin);
  free(enc->ime_est);
  free(enc->fme_est);
  free(enc->md_est);
  free(enc->ipe_est);
  free(enc->ime_order);
  free(run->commit_bits);
  kul_bits_free(&run->slice);
  free(run);
  return status;
}
