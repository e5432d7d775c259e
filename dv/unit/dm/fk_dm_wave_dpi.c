#include <stdint.h>
#include <stdlib.h>

#include "fk_dm_wave.h"

static int16_t *wave_i;
static int16_t *wave_q;
static int64_t wave_count;

/* input samples of one burst or of noise alone, kept for dm_wave_sample */
int dm_wave_make(int64_t seed, double ecn0_db, double freq, double phase, double ppm, double start,
                  double level, int noise_only, int reps, int symbols, int count) {
  fk_dm_wave_t wave = {0};
  int *data = calloc(symbols > 0 ? symbols : 1, sizeof(int));
  if (!data) return 0;
  for (int j = 0; j < symbols; j++) data[j] = (int)((seed * 37 + j * 11) & 63);
  wave.ecn0_db = ecn0_db;
  wave.freq = freq;
  wave.phase = phase;
  wave.ppm = ppm;
  wave.start = start;
  wave.level = level;
  wave.noise_only = noise_only;
  wave.reps = reps;
  wave.symbols = symbols;
  wave.data = data;
  wave.seed = (uint64_t)seed;
  free(wave_i);
  free(wave_q);
  wave_i = malloc(sizeof(int16_t) * count);
  wave_q = malloc(sizeof(int16_t) * count);
  if (!wave_i || !wave_q) {
    free(data);
    return 0;
  }
  fk_dm_wave_samples(&wave, count, wave_i, wave_q);
  wave_count = count;
  free(data);
  return count;
}

void dm_wave_sample(int k, int *in_i, int *in_q) {
  if (k < 0 || k >= wave_count) {
    *in_i = 0;
    *in_q = 0;
    return;
  }
  *in_i = wave_i[k];
  *in_q = wave_q[k];
}
