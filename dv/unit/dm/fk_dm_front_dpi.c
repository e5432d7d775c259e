#include <stdint.h>

#include "fk_dm_model.h"

static fk_dm_t *model;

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
