/* the model's source is included to read its peak and tracking state */
#include "fk_dm_model.c"

enum {
  DETECT_SAMPLE,
  DETECT_Y_RE,
  DETECT_Y_IM,
  DETECT_C_RE,
  DETECT_C_IM,
  DETECT_D_RE,
  DETECT_D_IM,
  DETECT_S_RE,
  DETECT_S_IM,
  DETECT_ENERGY,
  DETECT_CROSSED,
  DETECT_PEAK,
  DETECT_QUARTER,
  DETECT_END_SAMPLE,
  DETECT_REFERENCE,
  DETECT_SEARCH_FROM,
  DETECT_CLEAR_SPAN,
  DETECT_RECEIVED,
  DETECT_ALIGNED,
  DETECT_FIELDS
};

/* flags returned by dm_detect_model_sample */
#define DETECT_FILTERED 1
#define DETECT_CROSS 2
#define DETECT_PEAK_EVENT 4
#define DETECT_END 8
#define DETECT_HELD 16

static fk_dm_t *model;

void dm_detect_model_restart(int det_reps, int thresh, int burst_syms) {
  fk_dm_config_t cfg;
  fk_dm_default_config(&cfg);
  cfg.det_reps = det_reps;
  cfg.thresh = thresh;
  cfg.burst_syms = burst_syms;
  if (cfg.pre_reps < det_reps + cfg.pull_reps + cfg.amp_reps + 10) {
    cfg.pre_reps = det_reps + cfg.pull_reps + cfg.amp_reps + 10;
  }
  if (!model) {
    model = fk_dm_new(&cfg);
  } else {
    fk_dm_restart(model, &cfg);
  }
}

int dm_detect_model_sample(int in_i, int in_q, int64_t *values) {
  int tracking = model->tracking;
  int events = fk_dm_sample(model, in_i, in_q);
  int flags = 0;
  if (fk_dm_samples(model) <= FK_DM_MF_HALF) return 0;
  const fk_dm_detect_t *det = &model->det;
  flags |= DETECT_FILTERED;
  if (events & FK_DM_EV_DETECT) flags |= DETECT_CROSS;
  if (!tracking && model->tracking) flags |= DETECT_PEAK_EVENT;
  if (events & FK_DM_EV_BURST) flags |= DETECT_END;

  /* a test that E alone would have passed */
  int64_t level = asr((int64_t)model->regs.thresh * det->energy, 22);
  int64_t power = det->s_re * det->s_re + det->s_im * det->s_im;
  int full = det->sample >= (int64_t)PHASES * (model->regs.det_reps + 1);
  if (full && power > level * level && !det->crossed) flags |= DETECT_HELD;
  values[DETECT_SAMPLE] = det->sample;
  values[DETECT_Y_RE] = det->y_re;
  values[DETECT_Y_IM] = det->y_im;
  values[DETECT_C_RE] = det->c_re;
  values[DETECT_C_IM] = det->c_im;
  values[DETECT_D_RE] = det->d_re;
  values[DETECT_D_IM] = det->d_im;
  values[DETECT_S_RE] = det->s_re;
  values[DETECT_S_IM] = det->s_im;
  values[DETECT_ENERGY] = det->energy;
  values[DETECT_CROSSED] = det->crossed;
  values[DETECT_PEAK] = model->peak;
  values[DETECT_QUARTER] = model->burst.peak_quarter;
  values[DETECT_END_SAMPLE] = model->burst.end_sample;
  values[DETECT_REFERENCE] = det->reference;
  values[DETECT_SEARCH_FROM] = model->burst.search_from;
  /* the span the sum drops after a received end: 0 inside a preamble, 251 otherwise */
  values[DETECT_CLEAR_SPAN] =
      model->burst.sum_clear ? model->sum_end - model->burst.end_sample : -1;
  values[DETECT_RECEIVED] = model->burst.end == FK_DM_END_PAYLOAD;
  values[DETECT_ALIGNED] = model->last_aligned == det->sample;
  return flags;
}

/* THRESH written while the input is idle */
void dm_detect_model_thresh(int thresh) {
  fk_dm_config_t cfg = model->regs;
  cfg.thresh = thresh;
  fk_dm_configure(model, &cfg);
}
