#ifndef FK_DM_WAVE_H
#define FK_DM_WAVE_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* transmitted pulse span each side of its centre, in chips */
#define FK_DM_WAVE_SPAN 6

typedef struct {
  /* chip Ec/N0 in dB; noise is left out when no_noise is set */
  double ecn0_db;
  int no_noise;
  /* carrier offset in cycles per chip and phase in radians */
  double freq;
  double phase;
  /* sample clock offset: the input sample period is (1 + ppm 1e-6) half chips */
  double ppm;
  /* time of the first preamble chip's centre, in input samples */
  double start;
  /* total RMS of a burst's samples (or of the noise alone) over full scale */
  double level;
  int noise_only;
  int reps;
  int symbols;
  const int *data;
  uint64_t seed;
} fk_dm_wave_t;

/* Ec/N0 of a chip for the code rate and Eb/N0 (both in dB) */
double fk_dm_wave_ecn0(double ebn0_db, double rate);

/* chips of the burst, d[i] = +1 or -1; returns the count */
int fk_dm_wave_chips(const fk_dm_wave_t *wave, int *chips, int cap);

/* input samples 0 .. count - 1, 12 bits each */
void fk_dm_wave_samples(const fk_dm_wave_t *wave, int64_t count, int16_t *in_i, int16_t *in_q);

/* input sample nearest to the centre of burst chip i */
double fk_dm_wave_chip_time(const fk_dm_wave_t *wave, double chip);

/* root-raised-cosine pulse of unit energy, roll-off 0.35, t in chips */
double fk_dm_rrc(double t);

#ifdef __cplusplus
}
#endif

#endif
