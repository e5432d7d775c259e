#include <stdint.h>
#include <stdlib.h>

#include "fk_dm_model.h"
#include "fk_dm_wave.h"

static fk_dm_t *model;
static int16_t *wave_i;
static int16_t *wave_q;
static int64_t wave_count;

void dm_front_model_restart(void) {
  fk_dm_config_t cfg;
  fk_dm_default_config(&cfg);
  if (!model) {
    model = fk_dm_new(&cfg);
  } else {
    fk_dm_restart(model, &cfg);
  }
}

/* one input sample; 1 when it completes a filtered sample */
int dm_front_model_sample(int in_i, int in_q, int *y_re, int *y_im, int64_t *index) {
  fk_dm_detect_t det;
  fk_dm_sample(model, in_i, in_q);
  if (fk_dm_samples(model) <= FK_DM_MF_HALF) return 0;
  fk_dm_detector(model, &det);
  *y_re = det.y_re;
  *y_im = det.y_im;
  *index = det.sample;
  return 1;
}

/* input samples of one burst or of noise alone, kept for dm_front_wave_sample */
int dm_front_wave(int64_t seed, double ecn0_db, double freq, double phase, double ppm, double start,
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

void dm_front_wave_sample(int k, int *in_i, int *in_q) {
  if (k < 0 || k >= wave_count) {
    *in_i = 0;
    *in_q = 0;
    return;
  }
  *in_i = wave_i[k];
  *in_q = wave_q[k];
}
