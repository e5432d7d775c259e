/* The model's burst steps are static, so its source is included here. The shim runs the
   model on generated bursts and hands each detection and symbol to the testbench, and it
   runs the model's own acquisition and repetition steps on values the testbench picks. */
#include "fk_dm_model.c"
#include "fk_dm_wave.c"

#define DMD_SAMPLES_CAP 4000000

static fk_dm_t *dmd;
static fk_dm_config_t dmd_cfg;
static int16_t *dmd_in_i;
static int16_t *dmd_in_q;
static int64_t dmd_count;
static int64_t dmd_pos;
static uint32_t dmd_cover;
static int dmd_cover_chips[FK_DM_CHIPS];
static int dmd_acquire_freq_word;

void dmd_begin(int thresh, int det_reps, int pull_reps, int amp_reps, int burst_syms) {
  fk_dm_default_config(&dmd_cfg);
  dmd_cfg.thresh = thresh;
  dmd_cfg.det_reps = det_reps;
  dmd_cfg.pull_reps = pull_reps;
  dmd_cfg.amp_reps = amp_reps;
  dmd_cfg.burst_syms = burst_syms;
  if (!dmd) dmd = fk_dm_new(&dmd_cfg);
  fk_dm_restart(dmd, &dmd_cfg);
  if (!dmd_in_i) {
    dmd_in_i = malloc(sizeof(int16_t) * DMD_SAMPLES_CAP);
    dmd_in_q = malloc(sizeof(int16_t) * DMD_SAMPLES_CAP);
  }
  dmd_count = 0;
  dmd_pos = 0;
}

/* appends count samples of one burst (or of noise alone) */
int dmd_add(int seed, double ecn0_db, int noise_only, double freq, double ppm, double start,
            double level, int reps, int symbols, int count) {
  if (dmd_count + count > DMD_SAMPLES_CAP) return 0;
  int *data = malloc(sizeof(int) * (symbols > 0 ? symbols : 1));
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
  wave.noise_only = noise_only;
  wave.reps = reps;
  wave.symbols = symbols;
  wave.data = data;
  wave.seed = (uint64_t)seed;
  fk_dm_wave_samples(&wave, count, dmd_in_i + dmd_count, dmd_in_q + dmd_count);
  dmd_count += count;
  free(data);
  return 1;
}

/* 1 at a detection's acquisition, 2 at a complete repetition or symbol, 0 at the end */
int dmd_next(void) {
  while (dmd_pos < dmd_count) {
    int tracking = dmd->tracking;
    int events = fk_dm_sample(dmd, dmd_in_i[dmd_pos], dmd_in_q[dmd_pos]);
    dmd_pos++;
    if (!tracking && dmd->tracking) {
      dmd_acquire_freq_word = dmd->freq;
      return 1;
    }
    if (events & FK_DM_EV_SYMBOL) return 2;
  }
  return 0;
}

void dmd_peak(int *s_re, int *s_im, int *c_re, int *c_im) {
  *s_re = (int)dmd->peak_s_re;
  *s_im = (int)dmd->peak_s_im;
  *c_re = dmd->peak_c_re;
  *c_im = dmd->peak_c_im;
}

int dmd_acquire_freq(void) { return dmd_acquire_freq_word; }

long long dmd_burst(int field) { return (long long)fk_dm_burst_field(dmd, field); }

long long dmd_symbol(int field, int index) {
  return (long long)fk_dm_symbol_field(dmd, field, index);
}

/* L - E of the model's winner, as the transform of the despread differences h_k - h_(k-1)
   with h_63 left out; the model sums it chip by chip and the testbench compares X */
static void timing_sum(const int *half_re, const int *half_im, const int *cover, int winner,
                       int *le_re, int *le_im) {
  int g_re[FK_DM_CHIPS], g_im[FK_DM_CHIPS], l_re[FK_DM_CHIPS], l_im[FK_DM_CHIPS];
  for (int k = 0; k < FK_DM_CHIPS; k++) {
    int here_re = k < FK_DM_CHIPS - 1 ? half_re[k] : 0;
    int here_im = k < FK_DM_CHIPS - 1 ? half_im[k] : 0;
    int before_re = k > 0 ? half_re[k - 1] : 0;
    int before_im = k > 0 ? half_im[k - 1] : 0;
    g_re[k] = cover[k] * (here_re - before_re);
    g_im[k] = cover[k] * (here_im - before_im);
  }
  fk_dm_fht(g_re, g_im, l_re, l_im);
  *le_re = l_re[winner];
  *le_im = l_im[winner];
}

void dmd_symbol_timing_sum(int *le_re, int *le_im) {
  const fk_dm_symbol_t *sym = &dmd->sym;
  if (sym->state == FK_DM_PAYLOAD) {
    if (sym->symbol == 0) dmd_cover = cover_seed();
    for (int k = 0; k < FK_DM_CHIPS; k++) dmd_cover_chips[k] = cover_step(&dmd_cover);
  } else {
    for (int k = 0; k < FK_DM_CHIPS; k++) dmd_cover_chips[k] = fk_dm_preamble_chip(k);
  }
  timing_sum(dmd->half_re, dmd->half_im, dmd_cover_chips, sym->winner, le_re, le_im);
}

/* the model's acquisition on a chosen peak */
void dmd_acquire_direct(int s_re, int s_im, int c_re, int c_im, int det_reps, int *freq_est,
                        long long *sum_mag, int *freq, int *phase, int *scale) {
  static fk_dm_t direct;
  fk_dm_config_t cfg;
  fk_dm_default_config(&cfg);
  cfg.det_reps = det_reps;
  fk_dm_restart(&direct, &cfg);
  direct.peak_s_re = s_re;
  direct.peak_s_im = s_im;
  direct.peak_c_re = c_re;
  direct.peak_c_im = c_im;
  start_tracking(&direct);
  *freq_est = direct.burst.freq_est;
  *sum_mag = direct.burst.sum_mag;
  *freq = direct.freq;
  *phase = direct.burst.init_phase;
  *scale = (int)direct.burst.timing_scale;
}

/* the model's step of one complete payload symbol on chosen despread chips, half-chip
   samples and timing scale */
void dmd_payload_direct(const int *u_re, const int *u_im, const int *half_re,
                        const int *half_im, int scale, int gain, int *corr_re, int *corr_im,
                        int *winner, int *phase_error, long long *timing_x, int *timing_error,
                        int *le_re, int *le_im, int *metric) {
  static fk_dm_t direct;
  fk_dm_config_t cfg;
  int cover[FK_DM_CHIPS];
  fk_dm_default_config(&cfg);
  fk_dm_restart(&direct, &cfg);
  direct.cover = cover_seed();
  uint32_t state = cover_seed();
  for (int k = 0; k < FK_DM_CHIPS; k++) {
    cover[k] = cover_step(&state);
    direct.on_re[k] = cover[k] * u_re[k];
    direct.on_im[k] = cover[k] * u_im[k];
    direct.half_re[k] = half_re[k];
    direct.half_im[k] = half_im[k];
  }
  direct.marker_rep = 0;
  direct.rep = 1;
  direct.timing_scale = (uint32_t)scale;
  direct.gain = gain;
  finish_rep(&direct);
  const fk_dm_symbol_t *sym = &direct.sym;
  for (int a = 0; a < FK_DM_CHIPS; a++) {
    corr_re[a] = sym->corr_re[a];
    corr_im[a] = sym->corr_im[a];
    metric[a] = sym->metric[a];
  }
  *winner = sym->winner;
  *phase_error = sym->phase_error;
  *timing_x = sym->timing_x;
  *timing_error = sym->timing_error;
  timing_sum(half_re, half_im, cover, sym->winner, le_re, le_im);
}

/* derotated chips of the repetition or symbol just completed */
void dmd_chips(int *on_re, int *on_im, int *half_re, int *half_im) {
  for (int k = 0; k < FK_DM_CHIPS; k++) {
    on_re[k] = dmd->on_re[k];
    on_im[k] = dmd->on_im[k];
    half_re[k] = dmd->half_re[k];
    half_im[k] = dmd->half_im[k];
  }
}

/* the model's step of one ESTIMATE repetition on chosen despread chips; the first one of
   a burst (rep == pull_reps) starts the sums */
void dmd_estimate_direct(int rep, int pull_reps, int amp_reps, int scale, const int *u_re,
                         const int *u_im, const int *half_re, const int *half_im, int *corr_re,
                         int *corr_im, int *phase_error, long long *timing_x, int *timing_error,
                         int *le_re, int *le_im, long long *z_re, long long *z_im,
                         long long *amplitude, long long *noise_sum, int *pass, int *gain) {
  static fk_dm_t est;
  int cover[FK_DM_CHIPS];
  if (rep == pull_reps) {
    fk_dm_config_t cfg;
    fk_dm_default_config(&cfg);
    cfg.pull_reps = pull_reps;
    cfg.amp_reps = amp_reps;
    fk_dm_restart(&est, &cfg);
    est.marker_rep = -1;
  }
  for (int k = 0; k < FK_DM_CHIPS; k++) {
    cover[k] = fk_dm_preamble_chip(k);
    est.on_re[k] = cover[k] * u_re[k];
    est.on_im[k] = cover[k] * u_im[k];
    est.half_re[k] = half_re[k];
    est.half_im[k] = half_im[k];
  }
  est.rep = rep;
  est.timing_scale = (uint32_t)scale;
  finish_rep(&est);
  const fk_dm_symbol_t *sym = &est.sym;
  for (int a = 0; a < FK_DM_CHIPS; a++) {
    corr_re[a] = sym->corr_re[a];
    corr_im[a] = sym->corr_im[a];
  }
  *phase_error = sym->phase_error;
  *timing_x = sym->timing_x;
  *timing_error = sym->timing_error;
  timing_sum(half_re, half_im, cover, 0, le_re, le_im);
  *z_re = est.burst.amp_re;
  *z_im = est.burst.amp_im;
  *amplitude = est.burst.amp_sum;
  *noise_sum = (long long)est.burst.noise_sum;
  *pass = est.burst.signal_ok;
  *gain = est.burst.gain;
}
