/* the model's source is included to read its NCO and repetition state */
#include "fk_dm_model.c"

enum {
  TIMING_SAMPLE,
  TIMING_START,
  TIMING_QUARTER,
  TIMING_CHIP,
  TIMING_ON_RE,
  TIMING_ON_IM,
  TIMING_HALF_RE,
  TIMING_HALF_IM,
  TIMING_TAU,
  TIMING_NU,
  TIMING_ERROR,
  TIMING_TRACKING,
  TIMING_FIELDS
};

/* flags returned by dm_timing_model_sample */
#define TIMING_FILTERED 1
#define TIMING_START_EVENT 2
#define TIMING_STROBE 4
#define TIMING_ERROR_EVENT 8
#define TIMING_END 16

static fk_dm_t *model;

void dm_timing_model_restart(int burst_syms) {
  fk_dm_config_t cfg;
  fk_dm_default_config(&cfg);
  cfg.burst_syms = burst_syms;
  if (!model) {
    model = fk_dm_new(&cfg);
  } else {
    fk_dm_restart(model, &cfg);
  }
}

/* tracking from a start index and quarter given by the testbench, as if a peak had been
   found START_OFFSET samples before it */
void dm_timing_model_start(int start, int quarter) {
  model->peak = (int64_t)start - START_OFFSET;
  model->peak_power = 1;
  model->peak_before = quarter < 0 ? 4 : 0;
  model->peak_after = quarter > 0 ? 4 : 0;
  model->peak_s_re = 1 << 12;
  model->peak_s_im = 0;
  model->peak_c_re = 1 << 12;
  model->peak_c_im = 0;
  start_tracking(model);
}

int dm_timing_model_sample(int in_i, int in_q, int64_t *values) {
  int tracking = model->tracking;
  int64_t tau = model->tau;
  int nu = model->nu;
  int chip = model->chip;
  int events = fk_dm_sample(model, in_i, in_q);
  int flags = 0;
  if (fk_dm_samples(model) <= FK_DM_MF_HALF) return 0;
  int64_t n = model->n;
  flags |= TIMING_FILTERED;
  values[TIMING_SAMPLE] = n;
  if (!tracking && model->tracking) {
    flags |= TIMING_START_EVENT;
    values[TIMING_START] = model->peak + START_OFFSET;
    values[TIMING_QUARTER] = model->burst.peak_quarter;
  }
  if (tracking && (tau >> NCO_FRAC) + 3 == n) {
    int64_t nk = tau >> NCO_FRAC;
    int mu = (int)((tau >> (NCO_FRAC - 8)) & 255);
    int win_re[5], win_im[5];
    for (int i = 0; i < 5; i++) {
      win_re[i] = y_at(model, nk - 1 + i, 0);
      win_im[i] = y_at(model, nk - 1 + i, 1);
    }
    flags |= TIMING_STROBE;
    values[TIMING_CHIP] = chip;
    values[TIMING_ON_RE] = fk_dm_farrow(win_re, mu);
    values[TIMING_ON_IM] = fk_dm_farrow(win_im, mu);
    values[TIMING_HALF_RE] = fk_dm_farrow(win_re + 1, mu);
    values[TIMING_HALF_IM] = fk_dm_farrow(win_im + 1, mu);
    values[TIMING_TAU] = tau;
    values[TIMING_NU] = nu;
    if (events & FK_DM_EV_SYMBOL) {
      flags |= TIMING_ERROR_EVENT;
      values[TIMING_ERROR] = model->sym.timing_error;
      values[TIMING_TRACKING] =
          model->sym.state != FK_DM_PULL_IN && model->sym.state != FK_DM_ESTIMATE;
    }
  }
  if (events & FK_DM_EV_BURST) flags |= TIMING_END;
  return flags;
}
