#include "fk_dm_wave.h"

#include <math.h>
#include <stdlib.h>

#include "fk_dm_model.h"
#include "fk_mix.h"

#define PI 3.141592653589793
#define ROLL_OFF 0.35

typedef struct {
  uint64_t state;
} rng_t;

static uint64_t rng_next(rng_t *rng) { return fk_mix64_next(&rng->state); }

static double rng_uniform(rng_t *rng) { return (rng_next(rng) >> 11) * (1.0 / 9007199254740992.0); }

/* two independent normal values */
static void rng_gauss2(rng_t *rng, double *a, double *b) {
  double u = rng_uniform(rng);
  double v = rng_uniform(rng);
  if (u < 1e-300) u = 1e-300;
  double r = sqrt(-2.0 * log(u));
  *a = r * cos(2.0 * PI * v);
  *b = r * sin(2.0 * PI * v);
}

double fk_dm_rrc(double t) {
  double a = ROLL_OFF;
  if (fabs(t) < 1e-9) return 1.0 - a + 4.0 * a / PI;
  if (fabs(fabs(4.0 * a * t) - 1.0) < 1e-9) {
    return a / sqrt(2.0) *
           ((1.0 + 2.0 / PI) * sin(PI / (4.0 * a)) + (1.0 - 2.0 / PI) * cos(PI / (4.0 * a)));
  }
  double x = 4.0 * a * t;
  return (sin(PI * t * (1.0 - a)) + x * cos(PI * t * (1.0 + a))) / (PI * t * (1.0 - x * x));
}

double fk_dm_wave_ecn0(double ebn0_db, double rate) {
  return ebn0_db + 10.0 * log10(6.0 * rate / FK_DM_CHIPS);
}

int fk_dm_wave_chips(const fk_dm_wave_t *wave, int *chips, int cap) {
  int count = 0;
  if (wave->noise_only) return 0;
  for (int r = 0; r < wave->reps + 2; r++) {
    int sign = r < wave->reps ? 1 : -1;
    for (int k = 0; k < FK_DM_CHIPS && count < cap; k++) chips[count++] = sign * fk_dm_preamble_chip(k);
  }
  /* the cover runs on from chip to chip */
  uint32_t lfsr = (1u << FK_DM_COVER_LEN) - 1u;
  for (int j = 0; j < wave->symbols; j++) {
    for (int k = 0; k < FK_DM_CHIPS; k++) {
      int bit = lfsr & 1u;
      uint32_t fresh = (lfsr ^ (lfsr >> FK_DM_COVER_TAP)) & 1u;
      lfsr = (lfsr >> 1) | (fresh << (FK_DM_COVER_LEN - 1));
      int chip = fk_dm_hadamard(wave->data[j], k) * (bit ? -1 : 1);
      if (count < cap) chips[count++] = chip;
    }
  }
  return count;
}

double fk_dm_wave_chip_time(const fk_dm_wave_t *wave, double chip) {
  double period = 0.5 * (1.0 + wave->ppm * 1e-6);
  return wave->start + chip / period;
}

void fk_dm_wave_samples(const fk_dm_wave_t *wave, int64_t count, int16_t *in_i, int16_t *in_q) {
  double n0 = wave->no_noise ? 0.0 : pow(10.0, -wave->ecn0_db / 10.0);
  double power = wave->noise_only ? 2.0 * n0 : 1.0 + 2.0 * n0;
  double gain = power > 0.0 ? wave->level * 2048.0 / sqrt(power) : 0.0;
  double sigma = sqrt(n0);
  double period = 0.5 * (1.0 + wave->ppm * 1e-6);
  int total = wave->noise_only ? 0 : (wave->reps + 2 + wave->symbols) * FK_DM_CHIPS;
  int *chips = total ? malloc(sizeof(int) * total) : NULL;
  if (total) fk_dm_wave_chips(wave, chips, total);
  rng_t rng = {wave->seed * 0x2545f4914f6cdd1dULL + 7};
  rng_next(&rng);

  for (int64_t m = 0; m < count; m++) {
    /* time in chips from the centre of chip 0 */
    double t = (m - wave->start) * period;
    double re = 0.0, im = 0.0;
    if (total) {
      int first = (int)ceil(t - FK_DM_WAVE_SPAN);
      int last = (int)floor(t + FK_DM_WAVE_SPAN);
      if (first < 0) first = 0;
      if (last > total - 1) last = total - 1;
      double amp = 0.0;
      for (int i = first; i <= last; i++) amp += chips[i] * fk_dm_rrc(t - i);
      if (first <= last) {
        double arg = 2.0 * PI * wave->freq * t + wave->phase;
        re = amp * cos(arg);
        im = amp * sin(arg);
      }
    }
    double nr = 0.0, ni = 0.0;
    if (sigma > 0.0) rng_gauss2(&rng, &nr, &ni);
    double vr = floor(gain * (re + sigma * nr) + 0.5);
    double vi = floor(gain * (im + sigma * ni) + 0.5);
    in_i[m] = (int16_t)(vr > 2047 ? 2047 : (vr < -2048 ? -2048 : vr));
    in_q[m] = (int16_t)(vi > 2047 ? 2047 : (vi < -2048 ? -2048 : vi));
  }
  free(chips);
}
