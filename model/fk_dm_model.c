#include "fk_dm_model.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

#define Y_RING 2048
#define D_RING 2048
#define PHASES 128
#define NCO_FRAC 24
#define PHASE_MASK ((1u << NCO_FRAC) - 1u)
#define TABLE_BITS 10
#define TIMING_SHIFT 33
#define TIMING_SCALE_BITS 24
#define TIMING_JUMP_MAX (1 << 23)
#define RATE_MAX 32767
#define FREQ_MAX ((1 << 17) - 1)
#define START_OFFSET 258
#define HELD_BLOCKS 5
/* the end sample completes the last chip three samples after its on-time point, and a product
   whose two windows lie after that point is more than 2 x 128 - 5 samples past the end */
#define CLEAR_GAP (2 * PHASES - 5)
#define CORDIC_GUARD 4

static const int mf_taps[FK_DM_MF_HALF + 1] = {127, 70, -10, -16, 7, 3, -3, 1};

/* atan(2^-i) in 2^-20 cycles */
static const int cordic_atan[16] = {131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304,
                                    652,    326,   163,   81,    41,    20,   10,   5};

static int cos_table[1 << TABLE_BITS];
static int tables_ready;

typedef struct {
  int valid;
  int64_t tau;
  int64_t nu;
  int64_t phase;
  int64_t freq;
  int end;
} update_t;

struct fk_dm {
  fk_dm_config_t regs;
  fk_dm_config_t cfg;
  int64_t inputs;

  /* front end */
  int x_re[FK_DM_MF_TAPS];
  int x_im[FK_DM_MF_TAPS];
  int y_re[Y_RING];
  int y_im[Y_RING];
  int64_t n;

  /* detector */
  int cq_re[PHASES];
  int cq_im[PHASES];
  int64_t dq_re[D_RING];
  int64_t dq_im[D_RING];
  int64_t s_re[PHASES];
  int64_t s_im[PHASES];
  int64_t energy[2];
  int64_t held[HELD_BLOCKS][2];
  fk_dm_detect_t det;

  /* control */
  int state;
  int peak_active;
  int64_t cross;
  int64_t search_from;
  int64_t sum_end;      /* the sum holds no product of this sample or an earlier one */
  int64_t last_aligned; /* the latest sample whose two correlations both look like a preamble */
  int64_t peak;
  int64_t peak_power;
  int64_t peak_before;
  int64_t peak_after;
  int64_t last_power;
  int64_t peak_s_re, peak_s_im;
  int peak_c_re, peak_c_im;

  /* chip path */
  int tracking;
  int64_t tau;
  int nu;
  uint32_t phase;
  int freq;
  uint32_t timing_scale;
  int chip;
  int rep;
  int on_re[FK_DM_CHIPS], on_im[FK_DM_CHIPS];
  int half_re[FK_DM_CHIPS], half_im[FK_DM_CHIPS];
  int64_t rep_tau;
  int rep_nu;
  uint32_t rep_phase;
  int rep_freq;

  /* loop updates of a repetition take effect at chip 0 of the repetition after next */
  update_t fresh;
  update_t queued;
  int ending;

  /* burst */
  int64_t marker_corr[2]; /* repetitions r - 2 and r - 1 */
  int marker_rep;
  int symbol;
  uint32_t cover;
  int64_t amp_re;
  int64_t amp_im;
  uint64_t noise_sum;
  int gain;

  fk_dm_symbol_t sym;
  fk_dm_burst_t burst;
  fk_dm_counters_t counters;
};

static int64_t asr(int64_t value, int shift) {
  return value >= 0 ? value >> shift : ~((~value) >> shift);
}

static int64_t clamp64(int64_t value, int64_t low, int64_t high) {
  return value < low ? low : (value > high ? high : value);
}

/* symmetric, so that negating a clamped value never overflows */
static int sat_bits(int64_t value, int bits) {
  int64_t high = ((int64_t)1 << (bits - 1)) - 1;
  return (int)clamp64(value, -high, high);
}

static void tables_init(void) {
  if (tables_ready) return;
  for (int i = 0; i < (1 << TABLE_BITS); i++) {
    cos_table[i] = (int)floor(2047.0 * cos(6.283185307179586 * i / (1 << TABLE_BITS)) + 0.5);
  }
  tables_ready = 1;
}

int fk_dm_preamble_chip(int k) { return (FK_DM_PREAMBLE >> (k & 63)) & 1 ? -1 : 1; }

int fk_dm_hadamard(int row, int k) { return __builtin_parity((unsigned)(row & k)) ? -1 : 1; }

int fk_dm_mf_tap(int k) {
  if (k < -FK_DM_MF_HALF || k > FK_DM_MF_HALF) return 0;
  return mf_taps[k < 0 ? -k : k];
}

static uint32_t cover_seed(void) { return (1u << FK_DM_COVER_LEN) - 1u; }

static int cover_step(uint32_t *state) {
  uint32_t s = *state;
  int bit = s & 1u;
  uint32_t fresh = (s ^ (s >> FK_DM_COVER_TAP)) & 1u;
  *state = (s >> 1) | (fresh << (FK_DM_COVER_LEN - 1));
  return bit ? -1 : 1;
}

int fk_dm_cover_chip(int n) {
  uint32_t state = cover_seed();
  int chip = 1;
  for (int i = 0; i <= n; i++) chip = cover_step(&state);
  return chip;
}

void fk_dm_cordic(int64_t x, int64_t y, int folded, int *angle, int64_t *magnitude) {
  int z = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    if (!folded) z = 1 << 19;
  }
  x *= 1 << CORDIC_GUARD;
  y *= 1 << CORDIC_GUARD;
  for (int i = 0; i < 16; i++) {
    int64_t dx = asr(y, i);
    int64_t dy = asr(x, i);
    if (y >= 0) {
      x += dx;
      y -= dy;
      z += cordic_atan[i];
    } else {
      x -= dx;
      y += dy;
      z -= cordic_atan[i];
    }
  }
  z = (int)(asr(z + 8, 4) & 0xFFFF);
  *angle = z >= 0x8000 ? z - 0x10000 : z;
  *magnitude = x >> CORDIC_GUARD;
}

int fk_dm_farrow(const int *y, int mu) {
  int64_t a = y[0], b = y[1], c = y[2], d = y[3];
  int64_t d1 = -2 * a - 3 * b + 6 * c - d;
  int64_t d2 = 3 * a - 6 * b + 3 * c;
  int64_t d3 = -a + 3 * b - 3 * c + d;
  int64_t t = 4 * d3;
  t = asr(t * mu, 8) + 4 * d2;
  t = asr(t * mu, 8) + 4 * d1;
  t = asr(t * mu, 8);
  return sat_bits(b + asr(t * 43691 + (1 << 19), 20), 11);
}

void fk_dm_derotate(int re, int im, int phase, int *out_re, int *out_im) {
  tables_init();
  int index = (phase >> (NCO_FRAC - TABLE_BITS)) & ((1 << TABLE_BITS) - 1);
  int64_t c = cos_table[index];
  int64_t s = cos_table[(index - (1 << (TABLE_BITS - 2))) & ((1 << TABLE_BITS) - 1)];
  *out_re = sat_bits(asr(re * c + im * s + 1024, 11), 11);
  *out_im = sat_bits(asr(im * c - re * s + 1024, 11), 11);
}

void fk_dm_fht(const int *in_re, const int *in_im, int *out_re, int *out_im) {
  for (int k = 0; k < FK_DM_CHIPS; k++) {
    out_re[k] = in_re[k];
    out_im[k] = in_im[k];
  }
  for (int h = 1; h < FK_DM_CHIPS; h <<= 1) {
    for (int i = 0; i < FK_DM_CHIPS; i += 2 * h) {
      for (int j = i; j < i + h; j++) {
        int ar = out_re[j], ai = out_im[j];
        int br = out_re[j + h], bi = out_im[j + h];
        out_re[j] = ar + br;
        out_im[j] = ai + bi;
        out_re[j + h] = ar - br;
        out_im[j + h] = ai - bi;
      }
    }
  }
}

int fk_dm_metric(int gain, int corr) {
  int64_t v = asr((int64_t)gain * corr + (1 << (FK_DM_GAIN_FRAC - 1)), FK_DM_GAIN_FRAC);
  return (int)clamp64(v + FK_DM_METRIC_OFFSET, 0, 63);
}

void fk_dm_default_config(fk_dm_config_t *cfg) {
  memset(cfg, 0, sizeof(*cfg));
  cfg->thresh = FK_DM_THRESH_DEFAULT;
  cfg->pre_reps = FK_DM_PRE_REPS_DEFAULT;
  cfg->det_reps = FK_DM_DET_REPS_DEFAULT;
  cfg->pull_reps = FK_DM_PULL_REPS_DEFAULT;
  cfg->amp_reps = FK_DM_AMP_REPS_DEFAULT;
  cfg->burst_syms = FK_DM_SYMS_MAX;
  cfg->code_slot = 0;
  static const int mant[FK_DM_GAINS] = {7, 10, 9, 12, 5, 13, 13, 10};
  static const int shift[FK_DM_GAINS] = {4, 17, 6, 17, 4, 14, 6, 15};
  for (int g = 0; g < FK_DM_GAINS; g++) {
    cfg->gain_mant[g] = mant[g];
    cfg->gain_shift[g] = shift[g];
  }
}

void fk_dm_restart(fk_dm_t *dm, const fk_dm_config_t *cfg) {
  tables_init();
  memset(dm, 0, sizeof(*dm));
  dm->regs = *cfg;
  dm->cfg = *cfg;
  dm->state = FK_DM_SEARCH;
  dm->n = -1;
  dm->sum_end = INT64_MIN / 2;
  dm->last_aligned = INT64_MIN / 2;
}

fk_dm_t *fk_dm_new(const fk_dm_config_t *cfg) {
  fk_dm_t *dm = malloc(sizeof(*dm));
  if (dm) fk_dm_restart(dm, cfg);
  return dm;
}

void fk_dm_free(fk_dm_t *dm) { free(dm); }

void fk_dm_configure(fk_dm_t *dm, const fk_dm_config_t *cfg) {
  /* the detector keeps the repetition count it was restarted with */
  int det_reps = dm->regs.det_reps;
  dm->regs = *cfg;
  dm->regs.det_reps = det_reps;
}

const fk_dm_symbol_t *fk_dm_last_symbol(const fk_dm_t *dm) { return &dm->sym; }
const fk_dm_burst_t *fk_dm_last_burst(const fk_dm_t *dm) { return &dm->burst; }
int fk_dm_state(const fk_dm_t *dm) { return dm->state; }
int64_t fk_dm_samples(const fk_dm_t *dm) { return dm->inputs; }
void fk_dm_counters(const fk_dm_t *dm, fk_dm_counters_t *counters) { *counters = dm->counters; }
void fk_dm_detector(const fk_dm_t *dm, fk_dm_detect_t *out) { *out = dm->det; }

static int y_at(const fk_dm_t *dm, int64_t index, int imag) {
  if (index < 0) return 0;
  return imag ? dm->y_im[index & (Y_RING - 1)] : dm->y_re[index & (Y_RING - 1)];
}

/* matched filter output centred on the input sample FK_DM_MF_HALF before the newest */
static void front_end(fk_dm_t *dm, int in_i, int in_q, int *y_re, int *y_im) {
  memmove(dm->x_re, dm->x_re + 1, sizeof(int) * (FK_DM_MF_TAPS - 1));
  memmove(dm->x_im, dm->x_im + 1, sizeof(int) * (FK_DM_MF_TAPS - 1));
  dm->x_re[FK_DM_MF_TAPS - 1] = in_i;
  dm->x_im[FK_DM_MF_TAPS - 1] = in_q;
  int64_t acc_re = 0, acc_im = 0;
  for (int k = 0; k < FK_DM_MF_TAPS; k++) {
    int tap = fk_dm_mf_tap(k - FK_DM_MF_HALF);
    acc_re += (int64_t)tap * dm->x_re[k];
    acc_im += (int64_t)tap * dm->x_im[k];
  }
  *y_re = sat_bits(asr(acc_re + 256, 9), 10);
  *y_im = sat_bits(asr(acc_im + 256, 9), 10);
}

static void detector(fk_dm_t *dm) {
  int64_t n = dm->n;
  int64_t c_re = 0, c_im = 0;
  for (int i = 0; i < FK_DM_CHIPS; i++) {
    int64_t at = n - 2 * (FK_DM_CHIPS - 1) + 2 * i;
    int p = fk_dm_preamble_chip(i);
    c_re += p * y_at(dm, at, 0);
    c_im += p * y_at(dm, at, 1);
  }
  int cq_re = sat_bits(asr(c_re + 8, 4), 12);
  int cq_im = sat_bits(asr(c_im + 8, 4), 12);
  int phase = (int)(n & (PHASES - 1));
  int64_t old_re = dm->cq_re[phase], old_im = dm->cq_im[phase];
  dm->cq_re[phase] = cq_re;
  dm->cq_im[phase] = cq_im;

  int64_t d_re = cq_re * old_re + cq_im * old_im;
  int64_t d_im = cq_im * old_re - cq_re * old_im;
  int64_t dq_re = asr(d_re + 8, 4);
  int64_t dq_im = asr(d_im + 8, 4);
  /* after the sum is cleared, the new product, the sum one repetition back and the leaving
     product count only where their sample is past the cleared span */
  int64_t since_end = n - dm->sum_end;
  int64_t span = (int64_t)PHASES * dm->regs.det_reps;
  int64_t gone = (n - span) & (D_RING - 1);
  int take = since_end > 0;
  int keep = since_end > PHASES;
  int leave = since_end > span;
  dm->s_re[phase] =
      (keep ? dm->s_re[phase] : 0) + (take ? dq_re : 0) - (leave ? dm->dq_re[gone] : 0);
  dm->s_im[phase] =
      (keep ? dm->s_im[phase] : 0) + (take ? dq_im : 0) - (leave ? dm->dq_im[gone] : 0);
  dm->dq_re[n & (D_RING - 1)] = dq_re;
  dm->dq_im[n & (D_RING - 1)] = dq_im;

  /* energy over the same K_det repetitions as the sum */
  int64_t yr = y_at(dm, n, 0), yi = y_at(dm, n, 1);
  int64_t orr = y_at(dm, n - span, 0), oi = y_at(dm, n - span, 1);
  dm->energy[n & 1] += yr * yr + yi * yi - orr * orr - oi * oi;

  /* both correlations of the product more than half a preamble's at this energy */
  int64_t scale = (int64_t)16 * dm->regs.det_reps;
  int64_t new_square = (int64_t)cq_re * cq_re + (int64_t)cq_im * cq_im;
  int64_t old_square = old_re * old_re + old_im * old_im;
  if (scale * new_square > dm->energy[n & 1] && scale * old_square > dm->energy[n & 1]) {
    dm->last_aligned = n;
  }

  fk_dm_detect_t *det = &dm->det;
  det->sample = n;
  det->y_re = (int)yr;
  det->y_im = (int)yi;
  det->c_re = (int)c_re;
  det->c_im = (int)c_im;
  det->d_re = dq_re;
  det->d_im = dq_im;
  det->s_re = dm->s_re[phase];
  det->s_im = dm->s_im[phase];
  det->energy = dm->energy[n & 1];

  /* the energy of the same parity at the start of this block of 128 samples and the four
     before it; after a strong burst the sum keeps its last products longer than the energy */
  int parity = (int)(n & 1);
  if ((n & (PHASES - 1)) < 2) {
    for (int b = HELD_BLOCKS - 1; b > 0; b--) dm->held[b][parity] = dm->held[b - 1][parity];
    dm->held[0][parity] = det->energy;
  }
  int64_t older = dm->held[HELD_BLOCKS - 1][parity];
  det->reference = det->energy > older ? det->energy : older;
  int64_t level = asr((int64_t)dm->regs.thresh * det->reference, 22);
  int64_t power = det->s_re * det->s_re + det->s_im * det->s_im;
  det->crossed = n >= (int64_t)PHASES * (dm->regs.det_reps + 1) && power > level * level;
}

/* After a received burst the sum takes only products whose two windows lie after its last chip.
   When the last repetition before the end holds a preamble, the end came inside the next
   burst's preamble, and the products after the end, whose windows lie in it, count at once. */
static void resume_search(fk_dm_t *dm, int received) {
  int preamble_before = dm->n - dm->last_aligned < PHASES;
  int clear_sum = received;
  dm->search_from = dm->n + 1;
  if (clear_sum) dm->sum_end = dm->n + (preamble_before ? 0 : CLEAR_GAP);
  dm->burst.search_from = dm->search_from;
  dm->burst.sum_clear = clear_sum;
}

static void start_tracking(fk_dm_t *dm) {
  int theta, psi;
  int64_t mag_s, mag_c;
  fk_dm_cordic(dm->peak_s_re, dm->peak_s_im, 0, &theta, &mag_s);
  fk_dm_cordic(dm->peak_c_re, dm->peak_c_im, 0, &psi, &mag_c);
  int freq = sat_bits((int64_t)theta * 4, 18);
  /* chip 0 of the first PULL-IN repetition is 96.5 chips after the middle of the window */
  int64_t phase = (int64_t)psi * 256 + (int64_t)freq * 64 + (int64_t)freq * 32 + asr(freq, 1);
  uint64_t scale = mag_s > 0 ? ((uint64_t)dm->cfg.det_reps << 30) / (uint64_t)mag_s
                             : (1u << TIMING_SCALE_BITS) - 1u;
  if (scale > (1u << TIMING_SCALE_BITS) - 1u) scale = (1u << TIMING_SCALE_BITS) - 1u;

  dm->tracking = 1;
  dm->state = FK_DM_ACQUIRE;
  /* a quarter sample toward the larger neighbour of the peak */
  int quarter = 0;
  if (3 * dm->peak_after - dm->peak_before > 2 * dm->peak_power) {
    quarter = 1;
  } else if (3 * dm->peak_before - dm->peak_after > 2 * dm->peak_power) {
    quarter = -1;
  }
  dm->tau = ((dm->peak + START_OFFSET) << NCO_FRAC) + quarter * ((int64_t)1 << (NCO_FRAC - 2));
  dm->nu = 0;
  dm->phase = (uint32_t)phase & PHASE_MASK;
  dm->freq = freq;
  dm->timing_scale = (uint32_t)scale;
  dm->chip = 0;
  dm->rep = 0;
  dm->queued.valid = 0;
  dm->ending = 0;
  dm->marker_corr[0] = 0;
  dm->marker_corr[1] = 0;
  dm->marker_rep = -1;
  dm->symbol = -1;
  dm->amp_re = 0;
  dm->amp_im = 0;
  dm->noise_sum = 0;
  dm->gain = 0;

  fk_dm_burst_t *b = &dm->burst;
  memset(b, 0, sizeof(*b));
  b->cross_sample = dm->cross;
  b->peak_sample = dm->peak;
  b->peak_power = dm->peak_power;
  b->peak_quarter = quarter;
  b->freq_est = theta;
  b->init_phase = (int)dm->phase;
  b->sum_mag = mag_s;
  b->timing_scale = dm->timing_scale;
  b->marker_rep = -1;
  b->end = -1;
}

static int rep_state(const fk_dm_t *dm, int rep) {
  /* the repetition after a last symbol 0 is despread as in MARKER */
  if (dm->marker_rep >= 0 && rep > dm->marker_rep) {
    return rep - dm->marker_rep <= dm->cfg.burst_syms ? FK_DM_PAYLOAD : FK_DM_MARKER;
  }
  if (rep < dm->cfg.pull_reps) return FK_DM_PULL_IN;
  if (rep < dm->cfg.pull_reps + dm->cfg.amp_reps) return FK_DM_ESTIMATE;
  return FK_DM_MARKER;
}

static int64_t scaled(int mant, int shift, int64_t value) { return asr(mant * value, shift); }

int64_t fk_dm_marker_corr(const int *on_re, int amp_reps) {
  int64_t sum = 0;
  for (int k = 0; k < FK_DM_CHIPS; k++) sum += fk_dm_preamble_chip(k) * on_re[k];
  return 2 * amp_reps * sum;
}

int fk_dm_marker_test(int64_t older, int64_t old, int64_t now, int64_t amplitude) {
  int64_t single = 2 * older - amplitude;
  int64_t pair = 2 * (older + old) - amplitude;
  return now > single && now > pair && now < -pair;
}

/* FHT, decision, errors and burst steps of one complete repetition */
static int finish_rep(fk_dm_t *dm) {
  const fk_dm_config_t *cfg = &dm->cfg;
  fk_dm_symbol_t *sym = &dm->sym;
  int events = FK_DM_EV_SYMBOL;
  int state = rep_state(dm, dm->rep);

  /* marker test, on the repetition's correlation with p before it is despread */
  int64_t marker_corr = fk_dm_marker_corr(dm->on_re, cfg->amp_reps);
  int marker_test = state == FK_DM_MARKER && dm->marker_rep < 0 && !dm->ending &&
                    dm->rep > cfg->pull_reps + cfg->amp_reps;
  int marker_found = marker_test && fk_dm_marker_test(dm->marker_corr[0], dm->marker_corr[1],
                                                      marker_corr, dm->burst.amp_sum);
  dm->marker_corr[0] = dm->marker_corr[1];
  dm->marker_corr[1] = marker_corr;
  if (marker_found) {
    dm->marker_rep = dm->rep - 1;
    dm->burst.marker_rep = dm->marker_rep;
    dm->cover = cover_seed();
    state = FK_DM_PAYLOAD;
    dm->state = state;
  }
  int payload = state == FK_DM_PAYLOAD;

  int cover[FK_DM_CHIPS];
  for (int k = 0; k < FK_DM_CHIPS; k++) {
    cover[k] = payload ? cover_step(&dm->cover) : fk_dm_preamble_chip(k);
  }
  int u_re[FK_DM_CHIPS], u_im[FK_DM_CHIPS];
  for (int k = 0; k < FK_DM_CHIPS; k++) {
    u_re[k] = cover[k] * dm->on_re[k];
    u_im[k] = cover[k] * dm->on_im[k];
  }

  memset(sym, 0, sizeof(*sym));
  sym->strobe_sample = dm->n;
  sym->state = state;
  sym->rep = dm->rep;
  sym->symbol = payload ? dm->rep - dm->marker_rep - 1 : -1;
  sym->tau = dm->rep_tau;
  sym->nu = dm->rep_nu;
  sym->phase = (int)dm->rep_phase;
  sym->freq = dm->rep_freq;
  sym->slot = cfg->code_slot;
  fk_dm_fht(u_re, u_im, sym->corr_re, sym->corr_im);

  /* decision */
  int win = 0;
  if (payload) {
    for (int a = 1; a < FK_DM_CHIPS; a++) {
      if (sym->corr_re[a] > sym->corr_re[win]) win = a;
    }
  }
  sym->winner = win;
  int64_t w_re = sym->corr_re[win], w_im = sym->corr_im[win];

  /* errors */
  int64_t angle_mag;
  /* the sign of row 0 is known until the marker can come */
  int folded = state == FK_DM_MARKER || payload;
  fk_dm_cordic(w_re, w_im, folded, &sym->phase_error, &angle_mag);
  int64_t le_re = 0, le_im = 0;
  for (int k = 0; k < FK_DM_CHIPS - 1; k++) {
    int step = fk_dm_hadamard(win, k) * cover[k] - fk_dm_hadamard(win, k + 1) * cover[k + 1];
    le_re += step * dm->half_re[k];
    le_im += step * dm->half_im[k];
  }
  sym->timing_x = w_re * le_re + w_im * le_im;
  sym->timing_error =
      sat_bits(asr(sym->timing_x * (int64_t)dm->timing_scale, TIMING_SHIFT), 16);

  /* loop filters */
  int base = state == FK_DM_PULL_IN || state == FK_DM_ESTIMATE ? 0 : 2;
  const int *m = cfg->gain_mant;
  const int *s = cfg->gain_shift;
  int64_t e_tau = (int64_t)sym->timing_error * 4096;
  int64_t e_phase = (int64_t)sym->phase_error * 256;
  update_t *up = &dm->fresh;
  up->valid = 1;
  up->end = -1;
  int g = FK_DM_GAIN_TIM_KP_ACQ + base;
  up->tau = clamp64(scaled(m[g], s[g], e_tau), -TIMING_JUMP_MAX, TIMING_JUMP_MAX);
  g = FK_DM_GAIN_TIM_KI_ACQ + base;
  up->nu = scaled(m[g], s[g], e_tau);
  g = FK_DM_GAIN_CAR_KP_ACQ + base;
  up->phase = scaled(m[g], s[g], e_phase);
  g = FK_DM_GAIN_CAR_KI_ACQ + base;
  up->freq = scaled(m[g], s[g], e_phase);

  /* estimate and signal test */
  if (state == FK_DM_ESTIMATE) {
    dm->amp_re += sym->corr_re[0];
    dm->amp_im += sym->corr_im[0];
    for (int a = 1; a < FK_DM_CHIPS; a++) {
      dm->noise_sum += (uint64_t)((int64_t)sym->corr_re[a] * sym->corr_re[a]);
    }
    if (dm->rep == cfg->pull_reps + cfg->amp_reps - 1) {
      uint64_t power = (uint64_t)(dm->amp_re * dm->amp_re + dm->amp_im * dm->amp_im);
      uint64_t noise = dm->noise_sum;
      int ok = 63 * 16 * power >= (uint64_t)FK_DM_SIGNAL_S2 * (uint64_t)cfg->amp_reps * noise &&
               power > 0;
      int angle;
      int64_t magnitude;
      fk_dm_cordic(dm->amp_re, dm->amp_im, 0, &angle, &magnitude);
      uint64_t amp = ((uint64_t)magnitude * FK_DM_CORDIC_INV_GAIN) >> 16;
      dm->burst.amp_re = dm->amp_re;
      dm->burst.amp_im = dm->amp_im;
      dm->burst.amp_sum = (int64_t)amp;
      dm->burst.noise_sum = noise;
      dm->burst.signal_ok = ok;
      if (ok) {
        uint64_t gain = FK_DM_GAIN_MAX;
        if (amp > 0) {
          uint64_t capped = ((uint64_t)FK_DM_GAIN_CAP * cfg->amp_reps << FK_DM_GAIN_FRAC) / amp;
          if (capped < gain) gain = capped;
        }
        if (noise > 0) {
          uint64_t plain = ((uint64_t)63 * amp << FK_DM_GAIN_FRAC) / noise;
          if (plain < gain) gain = plain;
        }
        dm->gain = (int)gain;
        dm->burst.gain = dm->gain;
      } else {
        up->end = FK_DM_END_SIGNAL_TEST;
        dm->ending = 1;
      }
    }
  }

  if (marker_test && !marker_found && dm->rep >= cfg->pre_reps + 1) {
    up->end = FK_DM_END_TIMEOUT;
    dm->ending = 1;
  }

  /* payload beat */
  if (payload) {
    sym->beat = 1;
    sym->last = sym->symbol == cfg->burst_syms - 1;
    for (int a = 0; a < FK_DM_CHIPS; a++) sym->metric[a] = fk_dm_metric(dm->gain, sym->corr_re[a]);
    if (sym->last && marker_found) {
      /* its last chip has passed, so the chip path runs one more repetition */
      up->end = FK_DM_END_PAYLOAD;
      dm->ending = 1;
    } else if (sym->last) {
      dm->tracking = 0;
      dm->state = FK_DM_SEARCH;
      dm->counters.bursts++;
      dm->burst.end = FK_DM_END_PAYLOAD;
      dm->burst.end_sample = dm->n;
      resume_search(dm, 1);
      events |= FK_DM_EV_BURST;
    }
  }
  return events;
}

static int chip_strobe(fk_dm_t *dm) {
  int events = 0;
  int64_t nk = dm->tau >> NCO_FRAC;
  int mu = (int)((dm->tau >> (NCO_FRAC - 8)) & 255);
  if (dm->chip == 0) {
    dm->rep_tau = dm->tau;
    dm->rep_nu = dm->nu;
    dm->rep_phase = dm->phase;
    dm->rep_freq = dm->freq;
    dm->state = rep_state(dm, dm->rep);
    /* the block stays in PAYLOAD through the repetition after a last symbol 0 */
    if (dm->marker_rep >= 0) dm->state = FK_DM_PAYLOAD;
  }

  int win_re[5], win_im[5];
  for (int i = 0; i < 5; i++) {
    win_re[i] = y_at(dm, nk - 1 + i, 0);
    win_im[i] = y_at(dm, nk - 1 + i, 1);
  }
  int on_re = fk_dm_farrow(win_re, mu), on_im = fk_dm_farrow(win_im, mu);
  int half_re = fk_dm_farrow(win_re + 1, mu), half_im = fk_dm_farrow(win_im + 1, mu);
  int k = dm->chip;
  fk_dm_derotate(on_re, on_im, (int)dm->phase, &dm->on_re[k], &dm->on_im[k]);
  uint32_t mid = (dm->phase + (uint32_t)(int32_t)asr(dm->freq, 1)) & PHASE_MASK;
  fk_dm_derotate(half_re, half_im, (int)mid, &dm->half_re[k], &dm->half_im[k]);

  dm->tau += ((int64_t)2 << NCO_FRAC) + dm->nu;
  dm->phase = (dm->phase + (uint32_t)dm->freq) & PHASE_MASK;
  if (++dm->chip < FK_DM_CHIPS) return events;

  /* repetition complete */
  dm->chip = 0;
  events |= finish_rep(dm);
  if (!dm->tracking) return events;
  update_t *q = &dm->queued;
  if (q->valid) {
    dm->nu = (int)clamp64(dm->nu + q->nu, -RATE_MAX, RATE_MAX);
    dm->freq = (int)clamp64(dm->freq + q->freq, -FREQ_MAX, FREQ_MAX);
    dm->tau += q->tau;
    dm->phase = (dm->phase + (uint32_t)q->phase) & PHASE_MASK;
    if (q->end >= 0) {
      dm->tracking = 0;
      dm->state = FK_DM_SEARCH;
      if (q->end == FK_DM_END_PAYLOAD) {
        dm->counters.bursts++;
      } else {
        dm->counters.false_detects++;
      }
      dm->burst.end = q->end;
      dm->burst.end_sample = dm->n;
      resume_search(dm, q->end == FK_DM_END_PAYLOAD);
      return events | FK_DM_EV_BURST;
    }
  }
  *q = dm->fresh;
  dm->rep++;
  return events;
}

int fk_dm_sample(fk_dm_t *dm, int in_i, int in_q) {
  int events = 0;
  int y_re, y_im;
  front_end(dm, in_i, in_q, &y_re, &y_im);
  dm->inputs++;
  if (dm->inputs <= FK_DM_MF_HALF) return 0;

  int64_t n = ++dm->n;
  dm->y_re[n & (Y_RING - 1)] = y_re;
  dm->y_im[n & (Y_RING - 1)] = y_im;
  detector(dm);

  /* search and peak pick */
  const fk_dm_detect_t *det = &dm->det;
  if (!dm->tracking) {
    if (dm->state == FK_DM_SEARCH && det->crossed && n >= dm->search_from) {
      dm->state = FK_DM_ACQUIRE;
      dm->peak_active = 1;
      dm->cross = n;
      dm->peak_power = -1;
      dm->cfg = dm->regs;
      dm->counters.detects++;
      events |= FK_DM_EV_DETECT;
    }
    int64_t power = det->s_re * det->s_re + det->s_im * det->s_im;
    if (dm->peak_active && n <= dm->cross + PHASES - 1 && power > dm->peak_power) {
      dm->peak_power = power;
      dm->peak = n;
      dm->peak_before = dm->last_power;
    }
    if (dm->peak_active && n == dm->peak + 1) dm->peak_after = power;

    /* estimates from the same phase one repetition on, when the sum holds one more term */
    if (dm->peak_active && n == dm->peak + PHASES) {
      dm->peak_active = 0;
      dm->peak_s_re = det->s_re;
      dm->peak_s_im = det->s_im;
      dm->peak_c_re = det->c_re;
      dm->peak_c_im = det->c_im;
      start_tracking(dm);
    }
  }
  dm->last_power = dm->det.s_re * dm->det.s_re + dm->det.s_im * dm->det.s_im;

  /* chip strobe once the half-chip sample's last input is in */
  if (dm->tracking && (dm->tau >> NCO_FRAC) + 3 == n) events |= chip_strobe(dm);
  return events;
}

int64_t fk_dm_symbol_field(const fk_dm_t *dm, int field, int index) {
  const fk_dm_symbol_t *sym = &dm->sym;
  int row = index & (FK_DM_CHIPS - 1);
  switch (field) {
    case FK_DM_SYM_STROBE: return sym->strobe_sample;
    case FK_DM_SYM_STATE: return sym->state;
    case FK_DM_SYM_REP: return sym->rep;
    case FK_DM_SYM_SYMBOL: return sym->symbol;
    case FK_DM_SYM_CORR_RE: return sym->corr_re[row];
    case FK_DM_SYM_CORR_IM: return sym->corr_im[row];
    case FK_DM_SYM_WINNER: return sym->winner;
    case FK_DM_SYM_PHASE_ERROR: return sym->phase_error;
    case FK_DM_SYM_TIMING_X: return sym->timing_x;
    case FK_DM_SYM_TIMING_ERROR: return sym->timing_error;
    case FK_DM_SYM_TAU: return sym->tau;
    case FK_DM_SYM_NU: return sym->nu;
    case FK_DM_SYM_PHASE: return sym->phase;
    case FK_DM_SYM_FREQ: return sym->freq;
    case FK_DM_SYM_BEAT: return sym->beat;
    case FK_DM_SYM_LAST: return sym->last;
    case FK_DM_SYM_SLOT: return sym->slot;
    case FK_DM_SYM_METRIC: return sym->metric[row];
    default: return 0;
  }
}

int64_t fk_dm_burst_field(const fk_dm_t *dm, int field) {
  const fk_dm_burst_t *b = &dm->burst;
  switch (field) {
    case FK_DM_BURST_CROSS: return b->cross_sample;
    case FK_DM_BURST_PEAK: return b->peak_sample;
    case FK_DM_BURST_QUARTER: return b->peak_quarter;
    case FK_DM_BURST_FREQ_EST: return b->freq_est;
    case FK_DM_BURST_INIT_PHASE: return b->init_phase;
    case FK_DM_BURST_SUM_MAG: return b->sum_mag;
    case FK_DM_BURST_TIMING_SCALE: return b->timing_scale;
    case FK_DM_BURST_AMP_RE: return b->amp_re;
    case FK_DM_BURST_AMP_IM: return b->amp_im;
    case FK_DM_BURST_AMPLITUDE: return b->amp_sum;
    case FK_DM_BURST_NOISE_SUM: return (int64_t)b->noise_sum;
    case FK_DM_BURST_SIGNAL_OK: return b->signal_ok;
    case FK_DM_BURST_GAIN: return b->gain;
    case FK_DM_BURST_MARKER_REP: return b->marker_rep;
    case FK_DM_BURST_END: return b->end;
    case FK_DM_BURST_END_SAMPLE: return b->end_sample;
    case FK_DM_BURST_SEARCH_FROM: return b->search_from;
    case FK_DM_BURST_SUM_CLEAR: return b->sum_clear;
    default: return 0;
  }
}

void fk_dm_config_set(fk_dm_config_t *cfg, int field, int value) {
  int *plain[] = {&cfg->thresh,    &cfg->pre_reps,   &cfg->det_reps, &cfg->pull_reps,
                  &cfg->amp_reps,  &cfg->burst_syms, &cfg->code_slot};
  if (field >= 0 && field < 7) {
    *plain[field] = value;
  } else if (field >= 7 && field < 7 + 2 * FK_DM_GAINS) {
    int g = (field - 7) / 2;
    if ((field - 7) & 1) {
      cfg->gain_shift[g] = value;
    } else {
      cfg->gain_mant[g] = value;
    }
  }
}
