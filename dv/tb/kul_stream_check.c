// Independent checks of an encoded byte stream against its case file
// usage: kul_stream_check CASE STREAM.264
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

typedef struct {
  long long width, height, frames, idr_period, rc, bitrate, cpb_size, fps_num, fps_den;
  long long rate_target, restart_picture, slice_max, intra_only, underflow_expected;
  long long restart_cpb_size;
} case_t;

// HRD figures of an SPS
typedef struct {
  long long bit_rate, cpb_size, units_in_tick, time_scale;
  int cbr;
} hrd_t;

typedef struct {
  const uint8_t *data;
  long size;
  long start;
  int type;
} nal_t;

typedef struct {
  uint8_t *data;
  long size;
  long pos;
  int overrun;
} bits_t;

static int failures;

__attribute__((format(printf, 2, 3))) static void fail(const char *check, const char *format, ...) {
  va_list args;
  va_start(args, format);
  printf("FAIL %s: ", check);
  vprintf(format, args);
  printf("\n");
  va_end(args);
  failures++;
}

// Case file

static int read_case(const char *path, case_t *c) {
  FILE *f = fopen(path, "r");
  char line[1024];
  if (!f) return -1;
  memset(c, 0, sizeof(*c));
  c->bitrate = 1000000;
  c->cpb_size = 1000000;
  c->fps_num = 30;
  c->fps_den = 1;
  c->restart_picture = -1;
  while (fgets(line, sizeof(line), f)) {
    char key[128];
    long long value;
    char *hash = strchr(line, '#');
    if (hash) *hash = 0;
    if (sscanf(line, "%127s %lld", key, &value) != 2) continue;
    if (!strcmp(key, "width")) c->width = value;
    else if (!strcmp(key, "height")) c->height = value;
    else if (!strcmp(key, "frames")) c->frames = value;
    else if (!strcmp(key, "idr_period")) c->idr_period = value;
    else if (!strcmp(key, "rc")) c->rc = value;
    else if (!strcmp(key, "bitrate")) c->bitrate = value;
    else if (!strcmp(key, "cpb_size")) c->cpb_size = value;
    else if (!strcmp(key, "fps_num")) c->fps_num = value;
    else if (!strcmp(key, "fps_den")) c->fps_den = value;
    else if (!strcmp(key, "rate_target")) c->rate_target = value;
    else if (!strcmp(key, "error_picture")) c->restart_picture = value;
    else if (!strcmp(key, "abort_picture")) c->restart_picture = value;
    else if (!strcmp(key, "stream_error_picture")) c->restart_picture = value;
    // An abort while idle starts a new sequence at the next command as a stop does
    else if (!strcmp(key, "idle_abort")) c->restart_picture = value;
    else if (!strcmp(key, "restart_cpb_size")) c->restart_cpb_size = value;
    else if (!strcmp(key, "slice_max")) c->slice_max = value;
    else if (!strcmp(key, "intra_only")) c->intra_only = value;
    else if (!strcmp(key, "underflow_expected")) c->underflow_expected = value;
  }
  if (c->intra_only) c->idr_period = 1;
  fclose(f);
  return 0;
}

// RBSP reader with emulation prevention removed

static void rbsp_init(bits_t *b, const nal_t *nal) {
  b->data = malloc((size_t)nal->size + 1);
  b->size = 0;
  b->pos = 8;
  b->overrun = 0;
  int zeros = 0;
  for (long i = 0; i < nal->size; i++) {
    uint8_t byte = nal->data[i];
    if (zeros >= 2 && byte == 3) {
      zeros = 0;
      continue;
    }
    zeros = byte == 0 ? zeros + 1 : 0;
    b->data[b->size++] = byte;
  }
}

static uint32_t read_bits(bits_t *b, int n) {
  uint32_t value = 0;
  for (int i = 0; i < n; i++) {
    if (b->pos >= 8 * b->size) {
      b->overrun = 1;
      return value;
    }
    value = value << 1 | ((b->data[b->pos >> 3] >> (7 - (b->pos & 7))) & 1);
    b->pos++;
  }
  return value;
}

static uint32_t read_ue(bits_t *b) {
  int zeros = 0;
  while (!read_bits(b, 1)) {
    if (b->overrun || ++zeros > 31) {
      b->overrun = 1;
      return 0;
    }
  }
  return ((1u << zeros) - 1) + read_bits(b, zeros);
}

// Framing: every NAL unit follows a four-byte start code

static nal_t *split_nals(const uint8_t *s, long size, int *count) {
  nal_t *nals = NULL;
  int n = 0, cap = 0;
  long i = 0;
  if (size < 5 || s[0] || s[1] || s[2] || s[3] != 1) {
    fail("framing", "stream does not start with 00 00 00 01 (%ld bytes)", size);
    *count = 0;
    return NULL;
  }
  while (i < size) {
    long start = i + 4, end = start;
    while (end < size && !(end + 3 < size && !s[end] && !s[end + 1] && !s[end + 2] &&
                           s[end + 3] == 1))
      end++;
    if (n == cap) {
      cap = cap ? 2 * cap : 256;
      nals = realloc(nals, (size_t)cap * sizeof(nal_t));
    }
    nals[n].data = s + start;
    nals[n].size = end - start;
    nals[n].start = i;
    nals[n].type = end > start ? (s[start] & 0x1F) : -1;
    n++;
    i = end;
  }
  *count = n;
  return nals;
}

static void check_nal(const nal_t *nal, int index) {
  static const int ref_idc[32] = {[1] = 3, [5] = 3, [6] = 0, [7] = 3, [8] = 3, [12] = 0};
  if (nal->size < 2) {
    fail("framing", "NAL unit %d is %ld bytes long", index, nal->size);
    return;
  }
  uint8_t header = nal->data[0];
  int type = header & 0x1F;
  if (header & 0x80) fail("framing", "NAL unit %d has forbidden_zero_bit set", index);
  if (type != 1 && type != 5 && type != 6 && type != 7 && type != 8 && type != 12)
    fail("framing", "NAL unit %d has type %d", index, type);
  else if (((header >> 5) & 3) != ref_idc[type])
    fail("framing", "NAL unit %d has nal_ref_idc %d", index, (header >> 5) & 3);
  if (nal->data[nal->size - 1] == 0)
    fail("framing", "NAL unit %d ends in a zero byte", index);

  // Start code emulation inside the payload
  for (long i = 0; i + 2 < nal->size; i++) {
    if (!nal->data[i] && !nal->data[i + 1] && nal->data[i + 2] <= 2)
      fail("emulation", "NAL unit %d holds 00 00 0x at payload byte %ld", index, i);
    if (!nal->data[i] && !nal->data[i + 1] && nal->data[i + 2] == 3 && i + 3 < nal->size &&
        nal->data[i + 3] > 3)
      fail("emulation", "NAL unit %d has 00 00 03 before a byte above 3 at %ld", index, i);
  }

  // Filler data is 0xFF bytes and the trailing byte
  if (type == 12) {
    for (long i = 1; i + 1 < nal->size; i++)
      if (nal->data[i] != 0xFF) {
        fail("framing", "filler NAL unit %d has a byte other than FF at %ld", index, i);
        break;
      }
    if (nal->data[nal->size - 1] != 0x80)
      fail("framing", "filler NAL unit %d does not end in 80", index);
  }
}

// initial_cpb_removal_delay of the buffering period and cpb_removal_delay of the picture
// timing in an SEI NAL unit, each -1 when absent. Every delay is 24 bits long (checked in
// the SPS).
static void read_sei(const nal_t *nal, int index, long long *initial_delay,
                     long long *removal_delay) {
  bits_t b;
  rbsp_init(&b, nal);
  while (b.pos + 16 <= 8 * b.size && !b.overrun) {
    long long type = 0, size = 0;
    uint32_t byte;
    do type += byte = read_bits(&b, 8); while (byte == 0xFF && !b.overrun);
    do size += byte = read_bits(&b, 8); while (byte == 0xFF && !b.overrun);
    long end = b.pos + 8 * size;
    if (type == 0) {
      read_ue(&b);
      *initial_delay = read_bits(&b, 24);
    } else if (type == 1) {
      *removal_delay = read_bits(&b, 24);
    }
    if (b.overrun || end > 8 * b.size) {
      fail("sei", "SEI NAL unit %d ends inside message type %lld", index, type);
      break;
    }
    b.pos = end;
    if (b.size > 0 && b.pos == 8 * (b.size - 1) && b.data[b.size - 1] == 0x80) break;
  }
  free(b.data);
}

static void check_sps(const nal_t *nal, const case_t *c, long long cpb_size, hrd_t *hrd) {
  bits_t b;
  rbsp_init(&b, nal);
  long long mb_w = (c->width + 15) / 16, mb_h = (c->height + 15) / 16;
  uint32_t profile = read_bits(&b, 8);
  read_bits(&b, 8);
  uint32_t level = read_bits(&b, 8);
  read_ue(&b);
  if (profile != 100 || level != 51) fail("sps", "profile %u level %u", profile, level);
  if (read_ue(&b) != 1) fail("sps", "chroma_format_idc is not 1");
  read_ue(&b);
  read_ue(&b);
  read_bits(&b, 1);
  if (read_bits(&b, 1)) fail("sps", "scaling matrix present");
  read_ue(&b);
  if (read_ue(&b) != 2) fail("sps", "pic_order_cnt_type is not 2");
  read_ue(&b);
  read_bits(&b, 1);
  long long w = read_ue(&b) + 1, h = read_ue(&b) + 1;
  if (w != mb_w || h != mb_h) fail("sps", "coded size %lld by %lld macroblocks", w, h);
  if (!read_bits(&b, 1)) fail("sps", "frame_mbs_only_flag is 0");
  read_bits(&b, 1);
  long long crop_r = 0, crop_b = 0;
  if (read_bits(&b, 1)) {
    read_ue(&b);
    crop_r = read_ue(&b);
    read_ue(&b);
    crop_b = read_ue(&b);
  }
  if (crop_r != (16 * mb_w - c->width) / 2 || crop_b != (16 * mb_h - c->height) / 2)
    fail("sps", "cropping right %lld bottom %lld", crop_r, crop_b);
  if (!read_bits(&b, 1)) {
    fail("sps", "no VUI");
    free(b.data);
    return;
  }
  for (int i = 0; i < 4; i++)
    if (read_bits(&b, 1)) fail("sps", "VUI flag %d set", i);
  if (!read_bits(&b, 1)) fail("sps", "no timing info");
  long long units = read_bits(&b, 32), scale = read_bits(&b, 32);
  hrd->units_in_tick = units;
  hrd->time_scale = scale;
  if (units != c->fps_den || scale != 2 * c->fps_num)
    fail("sps", "num_units_in_tick %lld time_scale %lld", units, scale);
  read_bits(&b, 1);
  int nal_hrd = (int)read_bits(&b, 1);
  if (nal_hrd != (c->rc != 0)) fail("sps", "nal_hrd_parameters_present_flag %d", nal_hrd);
  if (nal_hrd) {
    if (read_ue(&b) != 0) fail("sps", "cpb_cnt_minus1 is not 0");
    long long rate_scale = read_bits(&b, 4), size_scale = read_bits(&b, 4);
    long long rate = read_ue(&b) + 1, size = read_ue(&b) + 1;
    int cbr = (int)read_bits(&b, 1);
    long long rate_bps = rate << (6 + rate_scale), size_bits = size << (4 + size_scale);
    hrd->bit_rate = rate_bps;
    hrd->cpb_size = size_bits;
    hrd->cbr = cbr;
    if (rate_bps != c->bitrate || size_bits != cpb_size)
      fail("sps", "HRD bit rate %lld, CPB size %lld", rate_bps, size_bits);
    if (!cbr) fail("sps", "cbr_flag is 0");
    uint32_t lengths = read_bits(&b, 20);
    if (lengths != (23u << 15 | 23u << 10 | 23u << 5 | 24u))
      fail("sps", "HRD delay lengths %u, %u, %u and time_offset_length %u", (lengths >> 15) + 1,
           ((lengths >> 10) & 31) + 1, ((lengths >> 5) & 31) + 1, lengths & 31);
  }
  if (read_bits(&b, 1)) fail("sps", "vcl_hrd_parameters_present_flag set");
  if (nal_hrd) read_bits(&b, 1);
  read_bits(&b, 2);
  if (b.overrun) fail("sps", "SPS ends early");
  free(b.data);
}

// Slices of one picture: first_mb_in_slice rises from 0, every slice fits SLICE_MAX, and
// the intra build starts a slice at every macroblock row
typedef struct {
  int count;
  long long next_first;
} slices_t;

static void check_slice(const nal_t *nal, int index, int pic, const case_t *c, slices_t *st) {
  bits_t b;
  long long mb_w = (c->width + 15) / 16, mb_h = (c->height + 15) / 16;
  rbsp_init(&b, nal);
  long long first = read_ue(&b);
  free(b.data);
  if (first == 0) st->count = 0;
  if (st->count > 0 && first <= st->next_first - 1)
    fail("slices", "picture %d slice %d starts at %lld, after a slice at %lld", pic,
         st->count, first, st->next_first - 1);
  if (first >= mb_w * mb_h) fail("slices", "picture %d slice starts at %lld", pic, first);
  if (c->slice_max > 0 && nal->size > c->slice_max)
    fail("slices", "NAL unit %d (picture %d, first macroblock %lld) is %ld bytes, limit %lld",
         index, pic, first, nal->size, c->slice_max);
  if (c->intra_only && first != mb_w * st->count)
    fail("slices", "picture %d slice %d starts at %lld, not at row %d", pic, st->count, first,
         st->count);
  st->count++;
  st->next_first = first + 1;
}

int main(int argc, char **argv) {
  case_t c;
  if (argc != 3) {
    fprintf(stderr, "usage: %s CASE STREAM.264\n", argv[0]);
    return 2;
  }
  if (read_case(argv[1], &c) != 0) {
    printf("FAIL case: cannot read %s\n", argv[1]);
    return 1;
  }
  FILE *f = fopen(argv[2], "rb");
  if (!f) {
    printf("FAIL stream: cannot read %s\n", argv[2]);
    return 1;
  }
  fseek(f, 0, SEEK_END);
  long size = ftell(f);
  fseek(f, 0, SEEK_SET);
  uint8_t *stream = malloc((size_t)size + 1);
  if (fread(stream, 1, (size_t)size, f) != (size_t)size) size = 0;
  fclose(f);

  int count;
  nal_t *nals = split_nals(stream, size, &count);
  for (int i = 0; i < count; i++) check_nal(&nals[i], i);

  // Access units: parameter sets or SEI after a picture, or a slice with first_mb 0
  long long *pic_bytes = calloc((size_t)count + 1, sizeof(long long));
  long long *filler_bytes = calloc((size_t)count + 1, sizeof(long long));
  int *pic_idr = calloc((size_t)count + 1, sizeof(int));
  long long *pic_delay = calloc((size_t)count + 1, sizeof(long long));
  long long *pic_removal = calloc((size_t)count + 1, sizeof(long long));
  hrd_t *pic_hrd = calloc((size_t)count + 1, sizeof(hrd_t));
  hrd_t hrd = {c.bitrate, c.cpb_size, c.fps_den, 2 * c.fps_num, 1};
  int pics = -1, last_vcl = 1, sps_seen = 0, slices_max = 0, slices_min = 1 << 30;
  int *pic_slices = calloc((size_t)count + 1, sizeof(int));
  slices_t slice_state = {0, 0};
  for (int i = 0; i < count; i++) {
    const nal_t *nal = &nals[i];
    int type = nal->type;
    int first_mb_zero = (type == 1 || type == 5) && nal->size > 1 && (nal->data[1] & 0x80);
    int starts = ((type == 7 || type == 8 || type == 6) && last_vcl) ||
                 ((type == 1 || type == 5) && first_mb_zero && last_vcl);
    if (starts) {
      ++pics;
      pic_bytes[pics] = 0;
      filler_bytes[pics] = 0;
      pic_idr[pics] = 0;
      pic_delay[pics] = -1;
      pic_removal[pics] = -1;
    }
    if (pics < 0) {
      fail("framing", "NAL unit %d of type %d comes before any picture", i, type);
      continue;
    }
    long long bytes = 4 + nal->size;
    if (type == 12) filler_bytes[pics] += bytes;
    else pic_bytes[pics] += bytes;
    if (type == 5) pic_idr[pics] = 1;
    if (type == 6) read_sei(nal, i, &pic_delay[pics], &pic_removal[pics]);
    if (type == 1 || type == 5) {
      check_slice(nal, i, pics, &c, &slice_state);
      pic_slices[pics] = slice_state.count;
    }
    if (type == 7) {
      int restarted = c.restart_picture >= 0 && pics >= c.restart_picture;
      check_sps(nal, &c, restarted && c.restart_cpb_size > 0 ? c.restart_cpb_size : c.cpb_size,
                &hrd);
      sps_seen = 1;
    }
    pic_hrd[pics] = hrd;
    last_vcl = type == 1 || type == 5 || type == 12;
    if (type == 7 || type == 8 || type == 6) last_vcl = 0;
  }
  pics++;
  if (!sps_seen) fail("sps", "no SPS in the stream");
  if (pics != c.frames) fail("framing", "%d pictures in the stream, %lld in the case", pics, c.frames);
  for (int p = 0; p < pics; p++) {
    int idr = p == 0 || (c.idr_period > 0 && p % c.idr_period == 0) || p == c.restart_picture;
    if (pic_idr[p] != idr) fail("framing", "picture %d has IDR %d", p, pic_idr[p]);
  }
  for (int p = 0; p < pics; p++) {
    if (pic_slices[p] > slices_max) slices_max = pic_slices[p];
    if (pic_slices[p] < slices_min) slices_min = pic_slices[p];
    if (c.intra_only && pic_slices[p] != (c.height + 15) / 16)
      fail("slices", "picture %d has %d slices in the intra build", p, pic_slices[p]);
  }
  printf("stream: %ld bytes, %d NAL units, %d pictures, %d to %d slices a picture\n", size,
         count, pics, pics > 0 ? slices_min : 0, slices_max);

  // CPB arithmetic of the rate control section, from the bytes received. The state runs on
  // across IDR pictures and starts again only with a sequence, which here is the first
  // picture or the IDR picture after a stop or an abort while idle.
  int *model_underflow = calloc((size_t)pics + 1, sizeof(int));
  if (c.rc) {
    long long fb_q = c.bitrate * c.fps_den / c.fps_num;
    long long fb_r = c.bitrate * c.fps_den % c.fps_num;
    long long fullness = 0, acc = 0, min_f = 1LL << 62, max_f = -(1LL << 62), cpb_size = 0;
    for (int p = 0; p < pics; p++) {
      if (p == 0 || p == c.restart_picture) {
        cpb_size = p == c.restart_picture && c.restart_cpb_size > 0 ? c.restart_cpb_size
                                                                     : c.cpb_size;
        fullness = cpb_size >> 1;
        acc = 0;
      } else {
        fullness += fb_q;
        acc += fb_r;
        if (acc >= c.fps_num) {
          fullness++;
          acc -= c.fps_num;
        }
      }
      // The first buffering period of a sequence covers half the CPB, rounded up. Later
      // ones are checked against the HRD timeline below.
      if (p == 0 || p == c.restart_picture) {
        long long delay = (90000 * (cpb_size >> 1) + c.bitrate - 1) / c.bitrate;
        if (pic_delay[p] != delay)
          fail("sei", "picture %d has initial_cpb_removal_delay %lld, expected %lld", p,
               pic_delay[p], delay);
      }
      fullness -= 8 * pic_bytes[p];
      // A case that drives the CPB below zero on purpose lists the underflows, which
      // run_case.sh compares with the done records
      model_underflow[p] = fullness < 0;
      if (fullness < 0 && c.underflow_expected)
        printf("cpb: underflow at picture %d, fullness %lld\n", p, fullness);
      else if (fullness < 0)
        fail("cpb", "underflow at picture %d, fullness %lld", p, fullness);
      if (fullness < min_f) min_f = fullness;
      fullness -= 8 * filler_bytes[p];
      if (filler_bytes[p] && fullness < 0)
        fail("cpb", "filler of %lld bytes takes the fullness to %lld at picture %d",
             filler_bytes[p], fullness, p);
      // The last picture of a stream or sequence has no later picture whose bits could
      // overflow the buffer
      long long arrival = fb_q + (acc + fb_r >= c.fps_num ? 1 : 0);
      int followed = p + 1 < pics && p + 1 != c.restart_picture;
      if (followed && fullness + arrival > cpb_size)
        fail("cpb", "overflow before picture %d, fullness %lld", p + 1, fullness + arrival);
      if (fullness + arrival > max_f) max_f = fullness + arrival;
    }
    printf("cpb: fullness from %lld to %lld bits of %lld\n", min_f, max_f, c.cpb_size);
  }

  // Picture timing: cpb_removal_delay is 0 at the first picture of a sequence and otherwise
  // twice the pictures since the last buffering period
  if (c.rc) {
    int period = 0;
    for (int p = 0; p < pics; p++) {
      if (pic_removal[p] < 0) {
        fail("sei", "picture %d has no picture timing SEI", p);
        continue;
      }
      int sequence_start = p == 0 || p == c.restart_picture;
      long long expected = sequence_start ? 0 : (2LL * (p - period)) & 0xFFFFFF;
      if (pic_removal[p] != expected)
        fail("sei", "picture %d has cpb_removal_delay %lld, expected %lld", p, pic_removal[p],
             expected);
      if (pic_idr[p]) period = p;
    }
  }

  // HRD of Annex C with cbr_flag 1, from the SPS and SEI of the stream. Bits arrive at the
  // bit rate from the first bit of a sequence with no gap, filler included. The first
  // picture leaves at initial_cpb_removal_delay / 90000 s and every later one
  // cpb_removal_delay clock ticks after the first picture of the previous buffering period.
  // Times are kept exactly in units of 1 / (90000 * time_scale * bit_rate) s.
  if (c.rc) {
    typedef __int128 wide_t;
    wide_t removal = 0, previous_removal = 0, period_removal = 0, arrived = 0;
    wide_t sequence_bits = 0, removed_bits = 0;
    double worst_margin = 1e30, most_full = 0;
    int worst_picture = -1, full_picture = -1, underflowed = 0;
    for (int p = 0; p < pics; p++) {
      const hrd_t *h = &pic_hrd[p];
      wide_t per_bit = (wide_t)90000 * h->time_scale;
      wide_t per_second = per_bit * h->bit_rate;
      wide_t per_tick = (wide_t)90000 * h->units_in_tick * h->bit_rate;
      long long delay = pic_removal[p] < 0 ? 0 : pic_removal[p];
      int sequence_start = p == 0 || p == c.restart_picture;
      if (per_second <= 0 || h->units_in_tick <= 0) {
        fail("hrd", "picture %d has no bit rate or clock tick to run the HRD with", p);
        break;
      }
      if (pic_idr[p] && pic_delay[p] < 0) fail("sei", "IDR picture %d has no buffering period", p);
      if (sequence_start) {
        sequence_bits = 0;
        for (int q = p; q < pics && (q == p || q != c.restart_picture); q++)
          sequence_bits += 8 * (pic_bytes[q] + filler_bytes[q]);
        removed_bits = 0;
        arrived = 0;
        underflowed = 0;
        removal = (wide_t)(pic_delay[p] < 0 ? 0 : pic_delay[p]) * h->time_scale * h->bit_rate;
        period_removal = removal;
      } else {
        removal = period_removal + (wide_t)delay * per_tick;
        if (removal <= previous_removal)
          fail("hrd", "picture %d leaves at %.4f s, not after picture %d at %.4f s", p,
               (double)removal / (double)per_second, p - 1,
               (double)previous_removal / (double)per_second);
        if (pic_idr[p]) period_removal = removal;
      }
      previous_removal = removal;

      // A later buffering period with cbr_flag 1 carries dtg90(n) = 90000 * (tr,n(n) -
      // taf(n - 1)) within its floor and ceiling (H.264 C.3), with both times in exact units
      if (!sequence_start && pic_delay[p] >= 0 && h->cbr) {
        wide_t span = removal - arrived * per_bit;
        wide_t unit = (wide_t)h->time_scale * h->bit_rate;
        wide_t low = span >= 0 ? span / unit : -((-span + unit - 1) / unit);
        wide_t high = span >= 0 ? (span + unit - 1) / unit : -(-span / unit);
        // After an expected underflow the last bits can arrive past the next removal, and no
        // delay fits the negative dtg90
        if (underflowed && low < 0)
          printf("hrd: picture %d initial_cpb_removal_delay %lld after an underflow, dtg90 in "
                 "%lld to %lld\n", p, pic_delay[p], (long long)low, (long long)high);
        else if (pic_delay[p] < low || pic_delay[p] > high)
          fail("sei", "picture %d has initial_cpb_removal_delay %lld, dtg90 lies in %lld to %lld",
               p, pic_delay[p], (long long)low, (long long)high);
        else
          printf("hrd: picture %d initial_cpb_removal_delay %lld, dtg90 in %lld to %lld\n", p,
                 pic_delay[p], (long long)low, (long long)high);
      }

      // Fullness just before the removal, the highest that the buffer reaches
      wide_t in_buffer = removal / per_bit;
      if (in_buffer > sequence_bits) in_buffer = sequence_bits;
      in_buffer -= removed_bits;
      if (in_buffer > h->cpb_size)
        fail("hrd", "overflow before picture %d leaves, %lld bits in a CPB of %lld", p,
             (long long)in_buffer, h->cpb_size);
      if ((double)in_buffer > most_full) {
        most_full = (double)in_buffer;
        full_picture = p;
      }

      // Last bit of the access unit against its removal time
      long long bits = 8 * (pic_bytes[p] + filler_bytes[p]);
      arrived += bits;
      removed_bits += bits;
      wide_t last_bit = arrived * per_bit;
      double margin = 1000.0 * (double)(removal - last_bit) / (double)per_second;
      if (margin < worst_margin) {
        worst_margin = margin;
        worst_picture = p;
      }
      if (last_bit > removal) {
        double late = -margin;
        underflowed = 1;
        if (c.underflow_expected && model_underflow[p])
          printf("hrd: underflow at picture %d, last bit %.3f ms after its removal\n", p, late);
        else
          fail("hrd",
               "underflow at picture %d: %lld bits, last bit at %.3f ms, removal at %.3f ms%s", p,
               bits, 1000.0 * (double)last_bit / (double)per_second,
               1000.0 * (double)removal / (double)per_second,
               c.underflow_expected ? ", not reported" : "");
      }
    }
    printf("hrd: least margin %.3f ms (picture %d), most full %.0f bits (picture %d)\n",
           worst_margin, worst_picture, most_full, full_picture);

    // Rate over each whole window of 30 pictures
    long long window = 30;
    for (int first = 0; first + window <= pics; first += (int)window) {
      long long bits = 0;
      for (int p = first; p < first + window; p++) bits += 8 * (pic_bytes[p] + filler_bytes[p]);
      double rate = (double)bits * c.fps_num / ((double)window * c.fps_den);
      double error = 100.0 * (rate - c.bitrate) / c.bitrate;
      printf("rate: pictures %d to %lld, %.0f bit/s, %+.2f%% of %lld\n", first,
             first + window - 1, rate, error, c.bitrate);
      if (c.rate_target > 0 && (error > c.rate_target || error < -c.rate_target))
        fail("rate", "window at picture %d off by more than %lld percent", first, c.rate_target);
    }
  } else {
    for (int p = 0; p < pics; p++)
      if (filler_bytes[p]) fail("framing", "filler in picture %d without rate control", p);
    printf("cpb: rate control off, no HRD to check\n");
  }

  printf("%s stream check, %d failures\n", failures ? "FAIL" : "PASS", failures);
  free(nals);
  free(pic_bytes);
  free(filler_bytes);
  free(pic_idr);
  free(pic_delay);
  free(pic_removal);
  free(pic_hrd);
  free(pic_slices);
  free(model_underflow);
  free(stream);
  return failures ? 1 : 0;
}
