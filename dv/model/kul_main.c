// Command-line front end of the reference model, built only by the model Makefile
#ifdef KUL_MODEL_MAIN
#include <stdio.h>
#include <string.h>

#include "kul_dpi.h"

static const char usage[] =
    "usage: kul_model CASE INPUT.nv12 OUTDIR [--stages] [--intra]\n"
    "\n"
    "Encodes the pictures of CASE from INPUT.nv12 and writes into OUTDIR:\n"
    "  stream.264    the Annex B byte stream\n"
    "  recon.yuv     the decoded pictures, planar 4:2:0 at the coded size\n"
    "  cpb.txt       per picture: bits, CPB fullness, filler, avgQP, underflow, bytes\n"
    "  trace.txt     per macroblock: slice, type, QP, vectors, committed bits, forced, and\n"
    "                the neighbour configurations of counts.txt that it holds (nb=)\n"
    "  refused.txt   commands of the case that the registers would refuse\n"
    "  counts.txt    per picture: macroblock types, intra modes and the intra neighbour\n"
    "                configurations that the cases of intra in P pictures must contain\n"
    "\n"
    "  --stages  also writes stage_*.txt, the channel contents for kul_stage_monitor\n"
    "  --intra   codes as the intra-only build kul_enc_intra_top: every picture IDR, one\n"
    "            slice a macroblock row (the case key intra_only 1 does the same)\n"
    "\n"
    "Each picture's slices, early slice closes, restarts and forced macroblocks are\n"
    "reported on stderr. The same run is reachable over DPI-C as kul_model_encode().\n";

int main(int argc, char **argv) {
  int options = 0;
  int bad = argc < 4;
  for (int k = 4; k < argc; k++) {
    if (!strcmp(argv[k], "--stages"))
      options |= KUL_MODEL_STAGES;
    else if (!strcmp(argv[k], "--intra"))
      options |= KUL_MODEL_INTRA;
    else
      bad = 1;
  }
  if (bad) {
    fputs(usage, stderr);
    return 2;
  }
  return kul_model_encode(argv[1], argv[2], argv[3], options);
}
#endif
