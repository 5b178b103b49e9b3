// Per-macroblock stage traces of the reference model, one line per macroblock and file
#include <stdio.h>
#include <string.h>

#include "kul_stage.h"

static const char *const stage_names[KUL_STAGES] = {"pic", "src", "ime", "ipe", "fme",
                                                    "rec", "blk", "bits", "recon", "dbf"};

const char *kul_stage_name(int stage) { return stage_names[stage]; }

int kul_stage_open(kul_stage_out_t *out, const char *dir) {
  char path[4096];
  memset(out, 0, sizeof(*out));
  for (int k = 0; k < KUL_STAGES; k++) {
    snprintf(path, sizeof(path), "%s/stage_%s.txt", dir, stage_names[k]);
    out->file[k] = fopen(path, "w");
    if (!out->file[k]) {
      fprintf(stderr, "kul_model: cannot write %s\n", path);
      kul_stage_close(out);
      return -1;
    }
  }
  out->enabled = 1;
  return 0;
}

void kul_stage_close(kul_stage_out_t *out) {
  for (int k = 0; k < KUL_STAGES; k++)
    if (out->file[k]) fclose(out->file[k]);
  memset(out, 0, sizeof(*out));
}

// Field writers. A field that is not known is written as x.

static void put_int(FILE *f, const char *key, int value, int known) {
  if (known)
    fprintf(f, " %s=%d", key, value);
  else
    fprintf(f, " %s=x", key);
}

// Vector fields are named mv0.x, mv0.y and so on, or skip_mv.x without an index
static void put_vec(FILE *f, const char *name, int index, const int *mv, int known) {
  char key[64];
  if (index < 0)
    snprintf(key, sizeof(key), "%s.x", name);
  else
    snprintf(key, sizeof(key), "%s%d.x", name, index);
  put_int(f, key, mv[0], known);
  key[strlen(key) - 1] = 'y';
  put_int(f, key, mv[1], known);
}

static void put_array(FILE *f, const char *name, const int *values, int count, int known_count) {
  char key[64];
  for (int k = 0; k < count; k++) {
    snprintf(key, sizeof(key), "%s%d", name, k);
    put_int(f, key, values[k], k < known_count);
  }
}

// A beat as 16 bytes in memory order, xx where the byte is open
static void put_beat(FILE *f, int index, const int *bytes) {
  fprintf(f, " b%d=", index);
  for (int k = 0; k < 16; k++) {
    if (bytes[k] < 0)
      fputs("xx", f);
    else
      fprintf(f, "%02x", bytes[k] & 0xff);
  }
}

static void put_open_beats(FILE *f, int first, int count) {
  int open[16];
  for (int k = 0; k < 16; k++) open[k] = -1;
  for (int b = first; b < first + count; b++) put_beat(f, b, open);
}

// 24 pixel beats of a macroblock held as luma 256, Cb 64 and Cr 64 samples
static void put_pixels(FILE *f, int first, const uint8_t *pix) {
  int bytes[16];
  for (int r = 0; r < 16; r++) {
    for (int k = 0; k < 16; k++) bytes[k] = pix[16 * r + k];
    put_beat(f, first + r, bytes);
  }
  for (int r = 0; r < 8; r++) {
    for (int k = 0; k < 8; k++) {
      bytes[2 * k] = pix[256 + 8 * r + k];
      bytes[2 * k + 1] = pix[320 + 8 * r + k];
    }
    put_beat(f, first + 16 + r, bytes);
  }
}

static void put_token(FILE *f, int pic, const kul_token_t *t, int qp) {
  fprintf(f, "%d %d", pic, t->addr);
  put_int(f, "x", t->x, 1);
  put_int(f, "y", t->y, 1);
  put_int(f, "slice_first", t->slice_first, 1);
  put_int(f, "qp", qp, 1);
  put_int(f, "forced", t->forced, 1);
}

static int part_count(int part) { return part == 0 ? 1 : part == 3 ? 4 : 2; }

static void source_mb(const kul_enc_t *enc, const kul_token_t *t, uint8_t *pix) {
  int cw2 = enc->cw / 2;
  for (int r = 0; r < 16; r++)
    memcpy(pix + 16 * r, enc->src[0] + (16 * t->y + r) * enc->cw + 16 * t->x, 16);
  for (int comp = 0; comp < 2; comp++)
    for (int r = 0; r < 8; r++)
      memcpy(pix + 256 + 64 * comp + 8 * r, enc->src[1 + comp] + (8 * t->y + r) * cw2 + 8 * t->x,
             8);
}

// Fetch output: the macroblock and the source row above it
static void write_src(FILE *f, const kul_enc_t *enc, int pic, const kul_mb_t *mb,
                      const uint8_t *pix) {
  const kul_token_t *t = &mb->token;
  int cw2 = enc->cw / 2;
  int bytes[16];
  put_token(f, pic, t, t->qp);
  put_int(f, "beats", 28, 1);
  put_pixels(f, 0, pix);

  int above = 16 * t->y - 1, above_c = 8 * t->y - 1;
  const uint8_t *row = enc->src[0] + (long)above * enc->cw;
  const uint8_t *cb = enc->src[1] + (long)above_c * cw2, *cr = enc->src[2] + (long)above_c * cw2;
  int has_row = t->y > 0, has_left = t->x > 0, has_right = t->x + 1 < enc->mb_w;

  for (int k = 0; k < 16; k++) bytes[k] = has_row ? row[16 * t->x + k] : 0;
  put_beat(f, 24, bytes);

  // Above-right and above-left samples outside the coded width are left open
  for (int k = 0; k < 16; k++) bytes[k] = 0;
  if (has_row) {
    for (int k = 0; k < 8; k++) bytes[k] = has_right ? row[16 * t->x + 16 + k] : -1;
    bytes[8] = has_left ? row[16 * t->x - 1] : -1;
  }
  put_beat(f, 25, bytes);

  for (int k = 0; k < 8; k++) {
    bytes[2 * k] = has_row ? cb[8 * t->x + k] : 0;
    bytes[2 * k + 1] = has_row ? cr[8 * t->x + k] : 0;
  }
  put_beat(f, 26, bytes);

  for (int k = 0; k < 16; k++) bytes[k] = 0;
  if (has_row) {
    bytes[0] = has_left ? cb[8 * t->x - 1] : -1;
    bytes[1] = has_left ? cr[8 * t->x - 1] : -1;
  }
  put_beat(f, 27, bytes);
  fputc('\n', f);
}

static void write_ime(FILE *f, const kul_enc_t *enc, int pic, const kul_mb_t *mb,
                      const uint8_t *pix) {
  const kul_stage_t *s = &mb->stage;
  int p = enc->p_pic;
  put_token(f, pic, &mb->token, mb->token.qp);
  put_int(f, "part", s->ime_part, p);
  for (int i = 0; i < 4; i++) put_vec(f, "mv", i, s->ime_mv[i], p && i < part_count(s->ime_part));
  put_int(f, "cost", s->ime_cost, p);
  put_int(f, "beats", 24, 1);
  put_pixels(f, 0, pix);
  fputc('\n', f);
}

static void write_ipe(FILE *f, const kul_enc_t *enc, int pic, const kul_mb_t *mb) {
  const kul_stage_t *s = &mb->stage;
  int known = 1;
  (void)enc;
  put_token(f, pic, &mb->token, mb->token.qp);
  put_array(f, "i4_modes", mb->ipe.i4_modes, 16, known ? 16 : 0);
  put_int(f, "i4_cost", s->j4, known);
  put_array(f, "i8_modes", mb->ipe.i8_modes, 4, known ? 4 : 0);
  put_int(f, "i8_cost", s->j8, known);
  put_int(f, "i16_mode", s->i16_mode, known);
  put_int(f, "i16_cost", s->j16, known);
  put_int(f, "chroma_mode", s->chroma_mode, known);
  fputc('\n', f);
}

static void write_fme(FILE *f, const kul_enc_t *enc, int pic, const kul_mb_t *mb,
                      const uint8_t *pix) {
  const kul_stage_t *s = &mb->stage;
  int p = enc->p_pic, skip = p && s->skip_valid;
  put_token(f, pic, &mb->token, mb->token.qp);
  put_int(f, "part", s->fme_part, p);
  for (int i = 0; i < 4; i++) put_vec(f, "mv", i, s->fme_mv[i], p && i < part_count(s->fme_part));
  put_int(f, "cost", s->fme_cost, p);
  put_int(f, "skip_valid", s->skip_valid, p);
  put_vec(f, "skip_mv", -1, s->skip_mv, skip);
  put_int(f, "skip_cost", s->skip_cost, skip);
  put_int(f, "beats", p ? 72 : 24, 1);
  put_pixels(f, 0, pix);
  if (p) {
    put_pixels(f, 24, s->inter_pred);
    if (skip)
      put_pixels(f, 48, s->skip_pred);
    else
      put_open_beats(f, 48, 24);
  }
  fputc('\n', f);
}

// The record as kul_rec publishes it. Vectors are per quadrant, 16-entry arrays are by
// luma4x4BlkIdx and chroma totals by component then block.
static void write_rec(FILE *f, const kul_enc_t *enc, int pic, const kul_mb_t *mb,
                      const kul_syntax_t *syn) {
  int type = mb->type;
  int intra = type >= KUL_MB_I4X4, pcm = type == KUL_MB_IPCM, skip = type == KUL_MB_PSKIP;
  int coded_inter = !intra && !skip;
  int parts = skip ? 1 : coded_inter ? part_count(type - KUL_MB_P16X16) : 0;
  int writes_delta = type == KUL_MB_I16X16 || (!skip && !pcm && mb->cbp != 0);
  int tc[16], ctc[8];
  (void)enc;

  put_token(f, pic, &mb->token, mb->qp_final);
  put_int(f, "mb_type", type, 1);
  put_int(f, "transform_8x8", mb->t8, 1);
  put_int(f, "i16_mode", mb->i16_mode, type == KUL_MB_I16X16);
  put_int(f, "chroma_mode", mb->chroma_mode, intra && !pcm);

  // Intra8x8 modes have no agreed place in the 16 entries, so only the flags are kept
  put_array(f, "intra_modes", mb->i4_modes, 16, type == KUL_MB_I4X4 ? 16 : 0);
  int flags = type == KUL_MB_I4X4 ? 16 : type == KUL_MB_I8X8 ? 4 : 0;
  put_array(f, "prev_intra_flag", syn->prev_flag, 16, flags);
  char key[64];
  for (int k = 0; k < 16; k++) {
    snprintf(key, sizeof(key), "rem_intra_mode%d", k);
    put_int(f, key, syn->rem_mode[k], k < flags && !syn->prev_flag[k]);
  }

  // Record vectors are per 8x8 quadrant in raster order
  static const int quad_part[4][4] = {{0, 0, 0, 0}, {0, 0, 1, 1}, {0, 1, 0, 1}, {0, 1, 2, 3}};
  int shape = skip ? 0 : coded_inter ? type - KUL_MB_P16X16 : 0;
  for (int i = 0; i < 4; i++) put_vec(f, "mv", i, mb->part_mv[quad_part[shape][i]], parts > 0);
  for (int i = 0; i < 4; i++) put_vec(f, "mvd", i, mb->mvd[i], coded_inter && i < parts);
  put_int(f, "cbp", skip ? 0 : mb->cbp, !pcm);
  put_int(f, "qp_delta", syn->qp_delta, writes_delta);
  put_int(f, "qp_dbf", pcm ? 0 : mb->qp_final, 1);

  for (int blk = 0; blk < 16; blk++)
    tc[blk] = pcm ? 16 : skip ? 0 : mb->tc[4 * kul_blk4x4_y[blk] + kul_blk4x4_x[blk]];
  for (int k = 0; k < 8; k++) ctc[k] = pcm ? 16 : skip ? 0 : mb->tc_chroma[k >> 2][k & 3];
  put_array(f, "luma_tc", tc, 16, 16);
  put_array(f, "chroma_tc", ctc, 8, 8);
  fputc('\n', f);
}

// Coefficient blocks as kind, index and 16 levels, x where the entry is not carried
static void write_blk(FILE *f, int pic, const kul_mb_t *mb, const kul_syntax_t *syn) {
  fprintf(f, "%d %d", pic, mb->token.addr);
  put_int(f, "blocks", syn->nblk, 1);
  for (int k = 0; k < syn->nblk; k++) {
    const kul_blk_t *b = &syn->blk[k];
    int used = b->kind == KUL_BLK_LUMA_AC || b->kind == KUL_BLK_CHROMA_AC ? 15
               : b->kind == KUL_BLK_CHROMA_DC                             ? 4
                                                                          : 16;
    fprintf(f, " blk%d=%d,%d", k, b->kind, b->index);
    for (int i = 0; i < 16; i++) {
      if (i < used)
        fprintf(f, ",%d", b->level[i]);
      else
        fputs(",x", f);
    }
  }
  fputc('\n', f);
}

// Bits of the macroblock as kul_ec sends them, mb_skip_run included, packed MSB first.
// commit differs from len only for the last skipped macroblock of a slice closed by a
// restart, whose final mb_skip_run is written by kul_nal.
void kul_stage_bits(kul_stage_out_t *out, int pic, int addr, const kul_bits_t *bits, long from,
                    int slice_start, int slice_qp, int commit) {
  FILE *f = out->file[KUL_STAGE_BITS];
  long count = bits->nbits - from;
  if (!out->enabled) return;
  fprintf(f, "%d %d", pic, addr);
  put_int(f, "slice_start", slice_start, 1);
  put_int(f, "slice_qp", slice_qp, slice_start);
  put_int(f, "phase", (int)from, 1);
  put_int(f, "len", (int)count, 1);
  put_int(f, "commit", commit, 1);
  fputs(" bits=", f);
  for (long byte = 0; byte < (count + 7) / 8; byte++) {
    int value = 0;
    for (int i = 0; i < 8; i++) {
      long at = from + 8 * byte + i;
      int bit = 8 * byte + i < count ? (bits->buf[at >> 3] >> (7 - (at & 7))) & 1 : 0;
      value = (value << 1) | bit;
    }
    fprintf(f, "%02x", value);
  }
  if (count == 0) fputc('-', f);
  fputc('\n', f);
}

void kul_stage_picture_start(kul_stage_out_t *out, const kul_enc_t *enc, int pic) {
  FILE *f = out->file[KUL_STAGE_PIC];
  if (!out->enabled) return;
  fprintf(f, "%d 0", pic);
  put_int(f, "p_pic", enc->p_pic, 1);
  put_int(f, "width_mbs", enc->mb_w, 1);
  put_int(f, "height_mbs", enc->mb_h, 1);
  fputc('\n', f);
}

void kul_stage_mb(kul_stage_out_t *out, const kul_enc_t *enc, int pic, const kul_mb_t *mb) {
  kul_syntax_t syn;
  kul_ec_nb_t nb;
  uint8_t pix[384];
  if (!out->enabled) return;
  kul_mb_syntax(enc, mb, &syn, &nb);
  source_mb(enc, &mb->token, pix);
  write_src(out->file[KUL_STAGE_SRC], enc, pic, mb, pix);
  write_ime(out->file[KUL_STAGE_IME], enc, pic, mb, pix);
  write_ipe(out->file[KUL_STAGE_IPE], enc, pic, mb);
  write_fme(out->file[KUL_STAGE_FME], enc, pic, mb, pix);
  write_rec(out->file[KUL_STAGE_REC], enc, pic, mb, &syn);
  write_blk(out->file[KUL_STAGE_BLK], pic, mb, &syn);

  FILE *f = out->file[KUL_STAGE_RECON];
  fprintf(f, "%d %d", pic, mb->token.addr);
  put_int(f, "beats", 24, 1);
  put_pixels(f, 0, mb->recon);
  fputc('\n', f);
}

void kul_stage_deblocked(kul_stage_out_t *out, const kul_enc_t *enc, int pic,
                         uint8_t *const plane[3]) {
  FILE *f = out->file[KUL_STAGE_DBF];
  uint8_t pix[384];
  int cw2 = enc->cw / 2;
  if (!out->enabled) return;
  for (int m = 0; m < enc->mbs; m++) {
    int x = m % enc->mb_w, y = m / enc->mb_w;
    for (int r = 0; r < 16; r++)
      memcpy(pix + 16 * r, plane[0] + (16 * y + r) * enc->cw + 16 * x, 16);
    for (int comp = 0; comp < 2; comp++)
      for (int r = 0; r < 8; r++)
        memcpy(pix + 256 + 64 * comp + 8 * r, plane[1 + comp] + (8 * y + r) * cw2 + 8 * x, 8);
    fprintf(f, "%d %d", pic, m);
    put_int(f, "beats", 24, 1);
    put_pixels(f, 0, pix);
    fputc('\n', f);
  }
}
