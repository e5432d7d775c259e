#include "fk_fer.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fk_chan.h"

int fk_fer_points(const char *text, double *ebn0, int cap) {
  double start, step, stop;
  if (strchr(text, ':')) {
    if (sscanf(text, "%lf:%lf:%lf", &start, &step, &stop) != 3 || step <= 0.0) return -1;
    int count = 0;
    for (int i = 0; start + i * step <= stop + 1e-9 && count < cap; i++) {
      ebn0[count++] = start + i * step;
    }
    return count;
  }
  int count = 0;
  const char *p = text;
  while (*p && count < cap) {
    char *end;
    double value = strtod(p, &end);
    if (end == p) return -1;
    ebn0[count++] = value;
    p = end;
    while (*p == ',' || *p == ' ') p++;
  }
  return count;
}

int fk_fer_code(const char *path, fk_field_t *field, fk_code_t *tables) {
  int code = fk_chan_code_load(path);
  if (code < 0) return -1;
  fk_field_init(field, fk_chan_code_q(code));
  tables->nb = fk_chan_code_nb(code);
  tables->mb = fk_chan_code_mb(code);
  int shift[FK_MB_CAP * FK_NB_CAP];
  fk_chan_code_tables(code, shift, tables->mult);
  for (int b = 0; b < FK_MB_CAP; b++) {
    for (int j = 0; j < FK_NB_CAP; j++) tables->shift[b][j] = shift[b * FK_NB_CAP + j];
  }
  return code;
}
