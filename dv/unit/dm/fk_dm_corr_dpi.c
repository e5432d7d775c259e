/* The cover generator is static in the model, so its source is included here. */
#include "fk_dm_model.c"

static uint32_t corr_cover_state;

/* cover chips of the next payload symbol, from the seed when restart is set */
void fk_dm_corr_cover(int restart, int *chips) {
  if (restart) corr_cover_state = cover_seed();
  for (int k = 0; k < FK_DM_CHIPS; k++) chips[k] = cover_step(&corr_cover_state);
}
