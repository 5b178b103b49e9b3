// Command-line front end of the reference model, built only by the model Makefile
#ifdef KUL_MODEL_MAIN
#include <stdio.h>

int kul_model_run(const char *case_path, const char *input_path, const char *out_dir);

int main(int argc, char **argv) {
  if (argc != 4) {
    fprintf(stderr, "usage: kul_model CASE INPUT.nv12 OUTDIR\n");
    return 2;
  }
  return kul_model_run(argv[1], argv[2], argv[3]);
}
#endif
