// Command-line front end of the reference model, built only by the model Makefile
#ifdef KUL_MODEL_MAIN
#include <stdio.h>
#include <string.h>

int kul_model_run(const char *case_path, const char *input_path, const char *out_dir,
                  int stages);

int main(int argc, char **argv) {
  int stages = argc == 5 && !strcmp(argv[4], "--stages");
  if (argc != 4 && !stages) {
    fprintf(stderr, "usage: kul_model CASE INPUT.nv12 OUTDIR [--stages]\n");
    return 2;
  }
  return kul_model_run(argv[1], argv[2], argv[3], stages);
}
#endif
