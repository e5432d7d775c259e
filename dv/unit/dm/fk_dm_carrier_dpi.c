/* the model's source is included to read its NCO and chip state */
#include "fk_dm_model.c"

enum {
  CARRIER_SAMPLE,
  CARRIER_PHASE,
  CARRIER_FREQ,
  CARRIER_CHIP,
  CARRIER_IN_ON_RE,
  CARRIER_IN_ON_IM,
  CARRIER_IN_HALF_RE,
  CARRIER_IN_HALF_IM,
  CARRIER_ON_RE,
  CARRIER_ON_IM,
  CARRIER_HALF_RE,
  CARRIER_HALF_IM,
  CARRIER_ERROR,
  CARRIER_TRACKING,
  CARRIER_START_PHASE,
  CARRIER_START_FREQ,
  CARRIER_FIELDS
};

/* flags returned by dm_carrier_model_sample */
#define CARRIER_START_EVENT 1
#define CARRIER_STROBE 2
#define CARRIER_ERROR_EVENT 4

static fk_dm_t *model;

void dm_carrier_model_restart(int burst_syms) {
  fk_dm_config_t cfg;
  fk_dm_default_config(&cfg);
  cfg.burst_syms = burst_syms;
  if (!model) {
    model = fk_dm_new(&cfg);
  } else {
    fk_dm_restart(model, &cfg);
  }
}

int dm_carrier_model_sample(int in_i, int in_q, int64_t *values) {
  int tracking = model->tracking;
  int64_t tau = model->tau;
  uint32_t phase = model->phase;
  int freq = model->freq;
  int chip = model->chip;
  int events = fk_dm_sample(model, in_i, in_q);
  int flags = 0;
  if (fk_dm_samples(model) <= FK_DM_MF_HALF) return 0;
  int64_t n = model->n;
  values[CARRIER_SAMPLE] = n;
  if (!tracking && model->tracking) {
    flags |= CARRIER_START_EVENT;
    values[CARRIER_START_PHASE] = model->phase;
    values[CARRIER_START_FREQ] = model->freq;
  }
  if (tracking && (tau >> NCO_FRAC) + 3 == n) {
    int64_t nk = tau >> NCO_FRAC;
    int mu = (int)((tau >> (NCO_FRAC - 8)) & 255);
    int win_re[5], win_im[5];
    for (int i = 0; i < 5; i++) {
      win_re[i] = y_at(model, nk - 1 + i, 0);
      win_im[i] = y_at(model, nk - 1 + i, 1);
    }
    flags |= CARRIER_STROBE;
    values[CARRIER_PHASE] = phase;
    values[CARRIER_FREQ] = freq;
    values[CARRIER_CHIP] = chip;
    values[CARRIER_IN_ON_RE] = fk_dm_farrow(win_re, mu);
    values[CARRIER_IN_ON_IM] = fk_dm_farrow(win_im, mu);
    values[CARRIER_IN_HALF_RE] = fk_dm_farrow(win_re + 1, mu);
    values[CARRIER_IN_HALF_IM] = fk_dm_farrow(win_im + 1, mu);
    values[CARRIER_ON_RE] = model->on_re[chip];
    values[CARRIER_ON_IM] = model->on_im[chip];
    values[CARRIER_HALF_RE] = model->half_re[chip];
    values[CARRIER_HALF_IM] = model->half_im[chip];
    if (events & FK_DM_EV_SYMBOL) {
      flags |= CARRIER_ERROR_EVENT;
      values[CARRIER_ERROR] = model->sym.phase_error;
      values[CARRIER_TRACKING] =
          model->sym.state != FK_DM_PULL_IN && model->sym.state != FK_DM_ESTIMATE;
    }
  }
  return flags;
}

/* one derotated chip at phase v; bit 0 of the result is set when a part was clamped at
   the top, bit 1 when one was clamped at the bottom */
int dm_carrier_derotate(int re, int im, int phase, int *out_re, int *out_im) {
  tables_init();
  int index = (phase >> (NCO_FRAC - TABLE_BITS)) & ((1 << TABLE_BITS) - 1);
  int64_t c = cos_table[index];
  int64_t s = cos_table[(index - (1 << (TABLE_BITS - 2))) & ((1 << TABLE_BITS) - 1)];
  int64_t raw_re = asr(re * c + im * s + 1024, 11);
  int64_t raw_im = asr(im * c - re * s + 1024, 11);
  fk_dm_derotate(re, im, phase, out_re, out_im);
  return (raw_re > 1023 || raw_im > 1023 ? 1 : 0) | (raw_re < -1023 || raw_im < -1023 ? 2 : 0);
}
