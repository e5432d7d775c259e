/* The model's source is included, so the shim links on its own. It generates the
   input of the smoke run, runs the model on every sample the testbench sends and
   hands back each payload beat the model emits. */
#include "fk_dm_model.c"
#include "fk_dm_wave.c"

#define DMT_SAMPLES_CAP 400000

static fk_dm_t *dmt;
static fk_dm_config_t dmt_cfg;
static int16_t dmt_in_i[DMT_SAMPLES_CAP];
static int16_t dmt_in_q[DMT_SAMPLES_CAP];
static int dmt_count;

void dmt_begin(int burst_syms, int code_slot) {
  fk_dm_default_config(&dmt_cfg);
  dmt_cfg.burst_syms = burst_syms;
  dmt_cfg.code_slot = code_slot;
  if (!dmt) dmt = fk_dm_new(&dmt_cfg);
  fk_dm_restart(dmt, &dmt_cfg);
  dmt_count = 0;
}

/* appends count samples holding one burst of random payload symbols */
int dmt_add(int seed, double ecn0_db, double freq, double ppm, double start, double level,
            int symbols, int count) {
  if (dmt_count + count > DMT_SAMPLES_CAP || symbols <= 0) return 0;
  int *data = malloc(sizeof(int) * symbols);
  if (!data) return 0;
  uint64_t state = (uint64_t)seed * 0x9e3779b97f4a7c15ULL + 1;
  for (int j = 0; j < symbols; j++) {
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    data[j] = (int)((state * 0x2545f4914f6cdd1dULL) >> 58);
  }
  fk_dm_wave_t wave = {0};
  wave.ecn0_db = ecn0_db;
  wave.freq = freq;
  wave.phase = 0.37 * seed;
  wave.ppm = ppm;
  wave.start = start;
  wave.level = level;
  wave.reps = (int)dmt_cfg.pre_reps;
  wave.symbols = symbols;
  wave.data = data;
  wave.seed = (uint64_t)seed;
  fk_dm_wave_samples(&wave, count, dmt_in_i + dmt_count, dmt_in_q + dmt_count);
  dmt_count += count;
  free(data);
  return 1;
}

int dmt_count_samples(void) { return dmt_count; }

/* sample k into the model; 1 when the model emitted a beat with it */
int dmt_step(int k, int *in_i, int *in_q) {
  *in_i = dmt_in_i[k];
  *in_q = dmt_in_q[k];
  int events = fk_dm_sample(dmt, *in_i, *in_q);
  return (events & FK_DM_EV_SYMBOL) && fk_dm_symbol_field(dmt, FK_DM_SYM_BEAT, 0) ? 1 : 0;
}

long long dmt_symbol(int field, int index) {
  return (long long)fk_dm_symbol_field(dmt, field, index);
}

long long dmt_burst(int field) { return (long long)fk_dm_burst_field(dmt, field); }

long long dmt_counter(int which) {
  fk_dm_counters_t c;
  fk_dm_counters(dmt, &c);
  switch (which) {
    case 0: return (long long)c.detects;
    case 1: return (long long)c.false_detects;
    case 2: return (long long)c.bursts;
    default: return -1;
  }
}
