/* The model's source is included, so the shim links on its own. */
#include "fk_dm_model.c"
#include "fk_dm_wave.c"
#include "fk_mix.h"

#define DMT_WAVE_CAP 1000000

static fk_dm_t *dmt;
static fk_dm_config_t dmt_regs;
static int16_t dmt_wave_i[DMT_WAVE_CAP];
static int16_t dmt_wave_q[DMT_WAVE_CAP];
static int dmt_wave_len;

/* payload symbols of the last burst that dmt_wave_burst made */
static int dmt_sent[FK_DM_SYMS_MAX];
static int dmt_sent_count;

/* model state after reset: default registers, nothing taken yet */
void dmt_model_reset(void) {
  fk_dm_default_config(&dmt_regs);
  if (!dmt) dmt = fk_dm_new(&dmt_regs);
  fk_dm_restart(dmt, &dmt_regs);
}

/* CTRL.ENABLE set from IDLE */
void dmt_model_restart(void) { fk_dm_restart(dmt, &dmt_regs); }

/* register write the block took; the model samples it at the next detection */
void dmt_model_config(int field, int value) {
  fk_dm_config_set(&dmt_regs, field, value);
  fk_dm_configure(dmt, &dmt_regs);
}

int dmt_model_step(int in_i, int in_q) { return fk_dm_sample(dmt, in_i, in_q); }

int dmt_model_state(void) { return fk_dm_state(dmt); }

long long dmt_model_samples(void) { return (long long)fk_dm_samples(dmt); }

long long dmt_symbol(int field, int index) {
  return (long long)fk_dm_symbol_field(dmt, field, index);
}

long long dmt_burst(int field) { return (long long)fk_dm_burst_field(dmt, field); }

void dmt_wave_clear(void) { dmt_wave_len = 0; }

int dmt_wave_length(void) { return dmt_wave_len; }

/* count samples holding one burst of random payload symbols after start samples */
int dmt_wave_burst(int seed, double ecn0_db, double freq, double phase, double ppm, double start,
                   double level, int reps, int symbols, int count) {
  dmt_sent_count = 0;
  if (count <= 0 || dmt_wave_len + count > DMT_WAVE_CAP || symbols <= 0) return 0;
  int *data = malloc(sizeof(int) * symbols);
  if (!data) return 0;
  uint64_t state = (uint64_t)seed * 7919u + 13u;
  for (int j = 0; j < symbols; j++) data[j] = (int)(fk_mix64_next(&state) >> 58);
  for (int j = 0; j < symbols && j < FK_DM_SYMS_MAX; j++) dmt_sent[j] = data[j];
  dmt_sent_count = symbols < FK_DM_SYMS_MAX ? symbols : FK_DM_SYMS_MAX;
  fk_dm_wave_t wave = {0};
  wave.ecn0_db = ecn0_db;
  wave.no_noise = ecn0_db > 90.0;
  wave.freq = freq;
  wave.phase = phase;
  wave.ppm = ppm;
  wave.start = start;
  wave.level = level;
  wave.reps = reps;
  wave.symbols = symbols;
  wave.data = data;
  wave.seed = (uint64_t)seed;
  fk_dm_wave_samples(&wave, count, dmt_wave_i + dmt_wave_len, dmt_wave_q + dmt_wave_len);
  dmt_wave_len += count;
  free(data);
  return 1;
}

int dmt_sent_symbol(int index) {
  return index >= 0 && index < dmt_sent_count ? dmt_sent[index] : -1;
}

/* samples of one burst, preamble to last payload chip, at the clock offset */
int dmt_burst_samples(int reps, int symbols, double ppm) {
  double chips = (double)(reps + 2 + symbols) * FK_DM_CHIPS;
  return (int)ceil(chips * 2.0 / (1.0 + ppm * 1e-6));
}

int dmt_wave_noise(int seed, double level, int count) {
  if (count <= 0 || dmt_wave_len + count > DMT_WAVE_CAP) return 0;
  fk_dm_wave_t wave = {0};
  wave.ecn0_db = 0.0;
  wave.level = level;
  wave.noise_only = 1;
  wave.seed = (uint64_t)seed;
  fk_dm_wave_samples(&wave, count, dmt_wave_i + dmt_wave_len, dmt_wave_q + dmt_wave_len);
  dmt_wave_len += count;
  return 1;
}

void dmt_wave_sample(int k, int *in_i, int *in_q) {
  if (k < 0 || k >= dmt_wave_len) {
    *in_i = 0;
    *in_q = 0;
    return;
  }
  *in_i = dmt_wave_i[k];
  *in_q = dmt_wave_q[k];
}

/* payload symbol 0, whose marker test finds the marker, only in previews */
#define DMT_EV_MARKER 8

/* the copy of the last preview, as it stood after the step it returned */
static fk_dm_t *dmt_peek;

/* Runs a copy of the model from its current state over wave samples from..to-1 and returns
   the sample whose step gives the count-th of the events, or -1. From sample switch_at on,
   when it is not negative, the copy tests its crossings against thresh. */
int dmt_preview_events(int from, int to, int switch_at, int thresh, int events, int count) {
  fk_dm_t *copy = malloc(sizeof(*copy));
  if (!copy) return -1;
  *copy = *dmt;
  int found = -1;
  for (int k = from; k < to && k < dmt_wave_len; k++) {
    if (k == switch_at) copy->regs.thresh = thresh;
    int seen = fk_dm_sample(copy, dmt_wave_i[k], dmt_wave_q[k]);
    if ((seen & FK_DM_EV_SYMBOL) && copy->sym.state == FK_DM_PAYLOAD && copy->sym.symbol == 0) {
      seen |= DMT_EV_MARKER;
    }
    if ((seen & events) && --count <= 0) {
      found = k;
      break;
    }
  }
  free(dmt_peek);
  dmt_peek = copy;
  return found;
}

long long dmt_peek_burst(int field) {
  return dmt_peek ? (long long)fk_dm_burst_field(dmt_peek, field) : -1;
}

int dmt_preview(int from, int to, int events) {
  return dmt_preview_events(from, to, -1, 0, events, 1);
}

/* drops the wave from sample length on, to build it again */
void dmt_wave_cut(int length) {
  if (length >= 0 && length < dmt_wave_len) dmt_wave_len = length;
}

/* uniform in [low, high) from the test's seed */
static uint64_t dmt_rng_state = 1;
void dmt_rng_seed(int seed) { dmt_rng_state = (uint64_t)seed * 0x2545f4914f6cdd1dULL + 5u; }
double dmt_uniform(double low, double high) {
  return low + (high - low) * ((fk_mix64_next(&dmt_rng_state) >> 11) * (1.0 / 9007199254740992.0));
}
