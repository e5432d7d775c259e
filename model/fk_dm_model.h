#ifndef FK_DM_MODEL_H
#define FK_DM_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define FK_DM_CHIPS 64
#define FK_DM_SYMS_MAX 1008
#define FK_DM_MF_HALF 7
#define FK_DM_MF_TAPS (2 * FK_DM_MF_HALF + 1)
#define FK_DM_REPS_MAX 15
#define FK_DM_PRE_MAX 63

/* preamble chip k is -1 where bit k is set */
#define FK_DM_PREAMBLE 0x0FBB19AA1852D068ULL

/* cover LFSR b(n + 17) = b(n + 14) xor b(n), seeded with b(0..16) = 1 */
#define FK_DM_COVER_LEN 17
#define FK_DM_COVER_TAP 14

/* defaults */
#define FK_DM_THRESH_DEFAULT 2800
#define FK_DM_PRE_REPS_DEFAULT 32
#define FK_DM_DET_REPS_DEFAULT 8
#define FK_DM_PULL_REPS_DEFAULT 6
#define FK_DM_AMP_REPS_DEFAULT 8
/* S^2 x 16 of the signal test */
#define FK_DM_SIGNAL_S2 64
/* 2^16 / 1.6467603, the inverse CORDIC gain */
#define FK_DM_CORDIC_INV_GAIN 39797

/* metric scale */
#define FK_DM_GAIN_FRAC 20
#define FK_DM_GAIN_MAX 65535
#define FK_DM_METRIC_OFFSET 20
#define FK_DM_GAIN_CAP 43

enum {
  FK_DM_GAIN_TIM_KP_ACQ,
  FK_DM_GAIN_TIM_KI_ACQ,
  FK_DM_GAIN_TIM_KP_TRK,
  FK_DM_GAIN_TIM_KI_TRK,
  FK_DM_GAIN_CAR_KP_ACQ,
  FK_DM_GAIN_CAR_KI_ACQ,
  FK_DM_GAIN_CAR_KP_TRK,
  FK_DM_GAIN_CAR_KI_TRK,
  FK_DM_GAINS
};

enum {
  FK_DM_SEARCH,
  FK_DM_ACQUIRE,
  FK_DM_PULL_IN,
  FK_DM_ESTIMATE,
  FK_DM_MARKER,
  FK_DM_PAYLOAD
};

/* end of a detection */
enum {
  FK_DM_END_PAYLOAD,
  FK_DM_END_SIGNAL_TEST,
  FK_DM_END_TIMEOUT
};

typedef struct {
  int thresh;
  int pre_reps;
  int det_reps;
  int pull_reps;
  int amp_reps;
  int burst_syms;
  int code_slot;
  /* gain = mant / 2^shift */
  int gain_mant[FK_DM_GAINS];
  int gain_shift[FK_DM_GAINS];
} fk_dm_config_t;

/* one correlator repetition or payload symbol */
typedef struct {
  int64_t strobe_sample; /* filtered sample of the strobe of chip 63 */
  int state;
  int rep;    /* correlator repetition from the first PULL-IN one */
  int symbol; /* payload symbol, -1 outside PAYLOAD */
  int corr_re[FK_DM_CHIPS];
  int corr_im[FK_DM_CHIPS];
  int winner;
  int phase_error;
  int64_t timing_x;
  int timing_error;
  /* NCO words in force for chip 0 of this repetition */
  int64_t tau;
  int nu;
  int phase;
  int freq;
  int beat; /* metrics valid */
  int last;
  int slot;
  int metric[FK_DM_CHIPS];
} fk_dm_symbol_t;

typedef struct {
  int64_t cross_sample;
  int64_t peak_sample;
  int64_t peak_power;
  int peak_quarter;
  int freq_est;
  int init_phase;
  int64_t sum_mag;
  uint32_t timing_scale;
  int64_t amp_re;
  int64_t amp_im;
  int64_t amp_sum; /* |sum of c(0)| from the CORDIC magnitude */
  uint64_t noise_sum;
  int signal_ok;
  int gain;
  int marker_rep; /* second marker repetition, the payload starts after it; -1 if none */
  int end;
  int64_t end_sample;
  int64_t search_from; /* first sample whose crossing counts after this end */
  int sum_clear;       /* the detector's sum is cleared at this end */
} fk_dm_burst_t;

typedef struct fk_dm fk_dm_t;

void fk_dm_default_config(fk_dm_config_t *cfg);
fk_dm_t *fk_dm_new(const fk_dm_config_t *cfg);
void fk_dm_free(fk_dm_t *dm);
/* restart as after reset or an enable, with a new configuration */
void fk_dm_restart(fk_dm_t *dm, const fk_dm_config_t *cfg);
/* configuration taken at the next crossing */
void fk_dm_configure(fk_dm_t *dm, const fk_dm_config_t *cfg);

/* flags of fk_dm_sample */
#define FK_DM_EV_SYMBOL 1
#define FK_DM_EV_BURST 2
#define FK_DM_EV_DETECT 4

/* one input sample, 12-bit I and Q; returns FK_DM_EV_* flags */
int fk_dm_sample(fk_dm_t *dm, int in_i, int in_q);
const fk_dm_symbol_t *fk_dm_last_symbol(const fk_dm_t *dm);
const fk_dm_burst_t *fk_dm_last_burst(const fk_dm_t *dm);
int fk_dm_state(const fk_dm_t *dm);
/* input samples taken since the restart */
int64_t fk_dm_samples(const fk_dm_t *dm);

typedef struct {
  uint32_t detects;
  uint32_t false_detects;
  uint32_t bursts;
} fk_dm_counters_t;
void fk_dm_counters(const fk_dm_t *dm, fk_dm_counters_t *counters);

/* detector internals of the latest filtered sample, for unit comparisons */
typedef struct {
  int64_t sample;
  int y_re, y_im;
  int c_re, c_im;
  int64_t d_re, d_im;
  int64_t s_re, s_im;
  int64_t energy;
  int64_t reference; /* the larger of E and the held energy */
  int crossed;
} fk_dm_detect_t;
void fk_dm_detector(const fk_dm_t *dm, fk_dm_detect_t *out);

/* scalar access for DPI callers, which cannot take the structs above */
enum {
  FK_DM_SYM_STROBE,
  FK_DM_SYM_STATE,
  FK_DM_SYM_REP,
  FK_DM_SYM_SYMBOL,
  FK_DM_SYM_CORR_RE, /* index = row */
  FK_DM_SYM_CORR_IM,
  FK_DM_SYM_WINNER,
  FK_DM_SYM_PHASE_ERROR,
  FK_DM_SYM_TIMING_X,
  FK_DM_SYM_TIMING_ERROR,
  FK_DM_SYM_TAU,
  FK_DM_SYM_NU,
  FK_DM_SYM_PHASE,
  FK_DM_SYM_FREQ,
  FK_DM_SYM_BEAT,
  FK_DM_SYM_LAST,
  FK_DM_SYM_SLOT,
  FK_DM_SYM_METRIC /* index = row */
};
enum {
  FK_DM_BURST_CROSS,
  FK_DM_BURST_PEAK,
  FK_DM_BURST_QUARTER,
  FK_DM_BURST_FREQ_EST,
  FK_DM_BURST_INIT_PHASE,
  FK_DM_BURST_SUM_MAG,
  FK_DM_BURST_TIMING_SCALE,
  FK_DM_BURST_AMP_RE,
  FK_DM_BURST_AMP_IM,
  FK_DM_BURST_AMPLITUDE,
  FK_DM_BURST_NOISE_SUM,
  FK_DM_BURST_SIGNAL_OK,
  FK_DM_BURST_GAIN,
  FK_DM_BURST_MARKER_REP,
  FK_DM_BURST_END,
  FK_DM_BURST_END_SAMPLE,
  FK_DM_BURST_SEARCH_FROM,
  FK_DM_BURST_SUM_CLEAR
};
int64_t fk_dm_symbol_field(const fk_dm_t *dm, int field, int index);
int64_t fk_dm_burst_field(const fk_dm_t *dm, int field);

/* fields 0 to 6 in the order of fk_dm_config_t, then gain g as 7 + 2 g (mantissa), 8 + 2 g (shift) */
void fk_dm_config_set(fk_dm_config_t *cfg, int field, int value);

/* constant tables and the shared arithmetic */
int fk_dm_preamble_chip(int k);
/* cover chip of payload chip n (counted from the first payload chip) */
int fk_dm_cover_chip(int n);
int fk_dm_hadamard(int row, int k);
int fk_dm_mf_tap(int k);
void fk_dm_cordic(int64_t x, int64_t y, int folded, int *angle, int64_t *magnitude);
int fk_dm_farrow(const int *y, int mu);
void fk_dm_derotate(int re, int im, int phase, int *out_re, int *out_im);
void fk_dm_fht(const int *in_re, const int *in_im, int *out_re, int *out_im);
int fk_dm_metric(int gain, int corr);
/* 2 K_a times the real part of the correlation of 64 on-time chips with p */
int64_t fk_dm_marker_corr(const int *on_re, int amp_reps);
/* marker at repetitions r - 2 and r - 1 from the values of r - 2, r - 1 and r and A_q */
int fk_dm_marker_test(int64_t older, int64_t old, int64_t now, int64_t amplitude);

#ifdef __cplusplus
}
#endif

#endif
