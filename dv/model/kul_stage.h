// Stage traces of the reference model
#ifndef KUL_STAGE_H
#define KUL_STAGE_H

#include <stdio.h>

#include "kul_enc.h"

#ifdef __cplusplus
extern "C" {
#endif

enum {
  KUL_STAGE_PIC,
  KUL_STAGE_SRC,
  KUL_STAGE_IME,
  KUL_STAGE_IPE,
  KUL_STAGE_FME,
  KUL_STAGE_REC,
  KUL_STAGE_BLK,
  KUL_STAGE_BITS,
  KUL_STAGE_RECON,
  KUL_STAGE_DBF,
  KUL_STAGES
};

typedef struct {
  int enabled;
  FILE *file[KUL_STAGES];
} kul_stage_out_t;

const char *kul_stage_name(int stage);
int kul_stage_open(kul_stage_out_t *out, const char *dir);
void kul_stage_close(kul_stage_out_t *out);
void kul_stage_picture_start(kul_stage_out_t *out, const kul_enc_t *enc, int pic);
void kul_stage_mb(kul_stage_out_t *out, const kul_enc_t *enc, int pic, const kul_mb_t *mb);
void kul_stage_bits(kul_stage_out_t *out, int pic, int addr, const kul_bits_t *bits, long from,
                    int slice_start, int slice_qp, int commit);
void kul_stage_deblocked(kul_stage_out_t *out, const kul_enc_t *enc, int pic,
                         uint8_t *const plane[3]);

#ifdef __cplusplus
}
#endif

#endif
