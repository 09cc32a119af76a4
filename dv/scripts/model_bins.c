/* Multitone bins from the reference model */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hth_model.h"

#define POINTS 4096
#define LOG2_POINTS 12

static int read_hex(const char *path, unsigned *words, int count) {
  FILE *f = fopen(path, "r");
  char line[256];
  int n = 0;
  if (!f) {
    fprintf(stderr, "model_bins: cannot open %s\n", path);
    return -1;
  }
  while (fgets(line, sizeof(line), f)) {
    char *end;
    unsigned long value;
    if (line[0] == '/' || line[0] == '#' || line[0] == '\n') continue;
    value = strtoul(line, &end, 16);
    if (end == line || n >= count) {
      fprintf(stderr, "model_bins: %s: bad or extra word '%s'\n", path, line);
      fclose(f);
      return -1;
    }
    words[n++] = (unsigned)value;
  }
  fclose(f);
  if (n != count) {
    fprintf(stderr, "model_bins: %s: %d words, expected %d\n", path, n, count);
    return -1;
  }
  return 0;
}

int main(int argc, char **argv) {
  static unsigned samples[POINTS];
  static unsigned half[POINTS / 2];
  char path[1024];
  FILE *out;
  int k;

  if (argc != 3) {
    fprintf(stderr, "usage: model_bins CASES_DIR OUT_FILE\n");
    return 2;
  }

  /* Load the stimulus */
  snprintf(path, sizeof(path), "%s/multitone_4096_iq.hex", argv[1]);
  if (read_hex(path, samples, POINTS)) return 2;
  snprintf(path, sizeof(path), "%s/multitone_4096_win.hex", argv[1]);
  if (read_hex(path, half, POINTS / 2)) return 2;

  /* Run one raw frame on channel 0 */
  hth_m_reset();
  for (k = 0; k < POINTS / 2; k++) hth_m_table_write(0, k, (int)half[k]);
  hth_m_reg_write(0, 0x40, 0x10 | LOG2_POINTS);
  hth_m_reg_write(0, 0x44, POINTS);
  hth_m_reg_write(0, 0x48, LOG2_POINTS);
  if (!hth_m_commit(0)) {
    fprintf(stderr, "model_bins: commit refused\n");
    return 2;
  }
  for (k = 0; k < POINTS; k++) hth_m_frame_sample(0, k, (int)samples[k]);
  hth_m_frame_run(0, 0, 0, 0);

  /* Write the bins */
  out = fopen(argv[2], "w");
  if (!out) {
    fprintf(stderr, "model_bins: cannot write %s\n", argv[2]);
    return 2;
  }
  fprintf(out, "# reference model bins of the multitone stimulus\n");
  fprintf(out, "bexp %d\n", hth_m_frame_bexp(0));
  for (k = 0; k < POINTS; k++) fprintf(out, "%d %d\n", hth_m_frame_bin_re(0, k), hth_m_frame_bin_im(0, k));
  fclose(out);
  printf("model_bins: wrote %s, block exponent %d\n", argv[2], hth_m_frame_bexp(0));
  return 0;
}
