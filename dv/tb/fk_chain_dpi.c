#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "fk_chan.h"
#include "fk_dm_model.h"
#include "fk_dm_wave.h"
#include "fk_mix.h"
#include "fk_model.h"

#define PI 3.141592653589793
#define BURSTS_CAP 4096
#define FREQ_MAX 0.004
#define PPM_MAX 100.0
#define LEVEL_LOW (1.0 / 16.0)
#define LEVEL_HIGH (1.0 / 4.0)

/* a payload start further than this from the sent one, in samples, is a marker error */
#define MARKER_SLACK 4.0

typedef struct {
  int code;
  int slot;
  int n;
  int x[FK_N_CAP];
  int64_t offset;
  double first_payload;
  double freq;
  double ppm;
  double phase;
  double level;
} burst_t;

static uint64_t seed_base;
static int16_t *stream_i;
static int16_t *stream_q;
static int64_t stream_len;
static int64_t stream_cap;
static burst_t bursts[BURSTS_CAP];
static int burst_count;

static fk_dm_t *dm;
static fk_dm_config_t dm_cfg;
static int64_t restart_base;

/* the model's frame under construction */
static int frame_metrics[FK_N_CAP * FK_Q_CAP];
static int frame_len;
static int frame_burst;
static double frame_marker;
static int frame_slot;
static int model_imax = 8;
static int model_tau = 252;

/* the model's latest beat */
static int beat_metric[FK_DM_CHIPS];
static int beat_last;
static int beat_slot;

static double uniform(uint64_t *key) {
  *key = fk_mix64(*key);
  return (*key >> 11) * (1.0 / 9007199254740992.0);
}

static int grow(int64_t count) {
  if (stream_len + count <= stream_cap) return 1;
  int64_t cap = stream_cap ? stream_cap : 1 << 18;
  while (cap < stream_len + count) cap *= 2;
  int16_t *i = realloc(stream_i, sizeof(int16_t) * cap);
  if (!i) return 0;
  stream_i = i;
  int16_t *q = realloc(stream_q, sizeof(int16_t) * cap);
  if (!q) return 0;
  stream_q = q;
  stream_cap = cap;
  return 1;
}

static double noise_n0(int ecn0_mdb) { return pow(10.0, -ecn0_mdb / 10000.0); }

void chain_init(int seed) {
  seed_base = fk_mix64((uint64_t)(uint32_t)seed);
  stream_len = 0;
  burst_count = 0;
  fk_dm_default_config(&dm_cfg);
  if (!dm) dm = fk_dm_new(&dm_cfg);
}

/* Noise alone at the noise power of a burst of the given Ec/N0 and a random level. */
int chain_add_noise(int samples, int ecn0_mdb) {
  if (samples <= 0 || !grow(samples)) return 0;
  uint64_t key = fk_mix64(seed_base ^ 0xa5a5a5a5ULL ^ (uint64_t)stream_len);
  double level = LEVEL_LOW * pow(LEVEL_HIGH / LEVEL_LOW, uniform(&key));
  double n0 = noise_n0(ecn0_mdb);
  fk_dm_wave_t wave;
  memset(&wave, 0, sizeof(wave));
  wave.noise_only = 1;
  wave.level = level * sqrt(2.0 * n0 / (1.0 + 2.0 * n0));
  wave.seed = fk_mix64(key);
  fk_dm_wave_samples(&wave, samples, stream_i + stream_len, stream_q + stream_len);
  stream_len += samples;
  return 1;
}

/*
 * One burst of a random codeword of the code. Its first chip lies lead + spread u
 * samples into its stretch (u uniform in 0 to 1), and the stretch ends tail samples
 * after the centre of its last chip. Returns the burst's index, or -1.
 */
int chain_add_burst(int code, int slot, int ecn0_mdb, int lead, int spread, int tail) {
  if (burst_count >= BURSTS_CAP || fk_chan_code_q(code) != 64) return -1;
  burst_t *b = &bursts[burst_count];
  uint64_t key = fk_mix64(seed_base ^ ((uint64_t)burst_count << 32));
  b->code = code;
  b->slot = slot;
  b->n = fk_chan_code_n(code);
  fk_chan_random_codeword(code, (int)(fk_mix64(key) & 0x7fffffff), b->x);

  fk_dm_wave_t wave;
  memset(&wave, 0, sizeof(wave));
  wave.ecn0_db = ecn0_mdb / 1000.0;
  wave.freq = (2.0 * uniform(&key) - 1.0) * FREQ_MAX;
  wave.phase = 2.0 * PI * uniform(&key);
  wave.ppm = (2.0 * uniform(&key) - 1.0) * PPM_MAX;
  wave.start = lead + spread * uniform(&key);
  wave.level = LEVEL_LOW * pow(LEVEL_HIGH / LEVEL_LOW, uniform(&key));
  wave.reps = dm_cfg.pre_reps;
  wave.symbols = b->n;
  wave.data = b->x;
  wave.seed = fk_mix64(key ^ 0x3c3c3c3cULL);
  int chips = (wave.reps + 2 + b->n) * FK_DM_CHIPS;
  int64_t count = (int64_t)ceil(fk_dm_wave_chip_time(&wave, chips - 1)) + tail;
  if (!grow(count)) return -1;
  fk_dm_wave_samples(&wave, count, stream_i + stream_len, stream_q + stream_len);

  b->offset = stream_len;
  b->first_payload = stream_len + fk_dm_wave_chip_time(&wave, (wave.reps + 2) * FK_DM_CHIPS);
  b->freq = wave.freq;
  b->ppm = wave.ppm;
  b->phase = wave.phase;
  b->level = wave.level;
  stream_len += count;
  return burst_count++;
}

/* chip Ec/N0 of a burst of the code at the given Eb/N0, both in 1/1000 dB */
int chain_ecn0(int code, int ebn0_mdb) {
  return (int)lround(1000.0 * fk_dm_wave_ecn0(ebn0_mdb / 1000.0, fk_chan_rate(code)));
}

int chain_samples(void) { return (int)stream_len; }

void chain_sample(int k, int *in_i, int *in_q) {
  int inside = k >= 0 && k < stream_len;
  *in_i = inside ? stream_i[k] : 0;
  *in_q = inside ? stream_q[k] : 0;
}

int chain_burst_symbol(int burst, int n) {
  return burst >= 0 && burst < burst_count && n < bursts[burst].n ? bursts[burst].x[n] : -1;
}

int chain_burst_code(int burst) {
  return burst >= 0 && burst < burst_count ? bursts[burst].code : -1;
}

/* stream index of the first payload chip, rounded down */
int chain_burst_payload(int burst) {
  return burst >= 0 && burst < burst_count ? (int)floor(bursts[burst].first_payload) : -1;
}

/* 0 frequency in 1e-6 of the chip rate, 1 clock offset in 0.01 ppm, 2 phase in mrad,
   3 level in 1e-4 of full scale */
int chain_burst_param(int burst, int which) {
  if (burst < 0 || burst >= burst_count) return 0;
  const burst_t *b = &bursts[burst];
  switch (which) {
    case 0: return (int)lround(b->freq * 1e6);
    case 1: return (int)lround(b->ppm * 100.0);
    case 2: return (int)lround(b->phase * 1000.0);
    default: return (int)lround(b->level * 1e4);
  }
}

void chain_limits(int imax, int tau) {
  model_imax = imax;
  model_tau = tau;
}

/* restart as the demodulator does when ENABLE is set; sample k is the first one after it */
void chain_restart(int k, int burst_syms, int code_slot) {
  dm_cfg.burst_syms = burst_syms;
  dm_cfg.code_slot = code_slot;
  fk_dm_restart(dm, &dm_cfg);
  restart_base = k;
  frame_len = 0;
}

/* register values sampled at the next detection */
void chain_configure(int burst_syms, int code_slot) {
  dm_cfg.burst_syms = burst_syms;
  dm_cfg.code_slot = code_slot;
  fk_dm_configure(dm, &dm_cfg);
}

/* the frame in progress is lost with a reset */
void chain_drop_frame(void) { frame_len = 0; }

/* The burst whose payload start lies nearest the model's symbol 0 strobe. */
static void place_frame(void) {
  double at = (double)fk_dm_symbol_field(dm, FK_DM_SYM_TAU, 0) / (double)(1 << 24) +
              (double)restart_base;
  frame_burst = -1;
  frame_marker = 1e9;
  for (int b = 0; b < burst_count; b++) {
    double off = at - bursts[b].first_payload;
    if (fabs(off) < fabs(frame_marker)) {
      frame_marker = off;
      frame_burst = b;
    }
  }
}

/*
 * Sample k of the stream into the demodulator model. Bit 0 of the result is set when
 * the model emits a beat, and bit 1 when that beat ends a frame, which then goes
 * through the decoder model.
 */
int chain_step(int k) {
  int in_i, in_q;
  chain_sample(k, &in_i, &in_q);
  int events = fk_dm_sample(dm, in_i, in_q);
  if (!(events & FK_DM_EV_SYMBOL) || !fk_dm_symbol_field(dm, FK_DM_SYM_BEAT, 0)) return 0;

  for (int a = 0; a < FK_DM_CHIPS; a++) {
    beat_metric[a] = (int)fk_dm_symbol_field(dm, FK_DM_SYM_METRIC, a);
  }
  beat_last = (int)fk_dm_symbol_field(dm, FK_DM_SYM_LAST, 0);
  beat_slot = (int)fk_dm_symbol_field(dm, FK_DM_SYM_SLOT, 0);
  if (frame_len == 0) {
    place_frame();
    frame_slot = beat_slot;
  }
  if (frame_len < FK_N_CAP) memcpy(frame_metrics + frame_len * FK_Q_CAP, beat_metric,
                                   sizeof(beat_metric));
  frame_len++;
  if (!beat_last) return 1;
  return 3;
}

int chain_beat_metric(int row) { return row >= 0 && row < FK_DM_CHIPS ? beat_metric[row] : 0; }
int chain_beat_last(void) { return beat_last; }
int chain_beat_slot(void) { return beat_slot; }

/* the frame just ended: length, burst, payload start error in 1/1000 sample */
int chain_frame_len(void) { return frame_len; }
int chain_frame_burst(void) { return frame_burst; }
int chain_frame_marker_milli(void) { return (int)lround(frame_marker * 1000.0); }
int chain_marker_slack_milli(void) { return (int)(MARKER_SLACK * 1000.0); }

/* decoder model on the frame just ended, with the code of its slot; a handle or -1 */
int chain_frame_decode(void) {
  int handle = fk_model_decode(frame_slot, model_imax, model_tau, frame_metrics);
  frame_len = 0;
  return handle;
}

void chain_frame_free(int handle) {
  if (handle >= 0) fk_model_free(handle);
}

int chain_counter(int which) {
  fk_dm_counters_t c;
  fk_dm_counters(dm, &c);
  switch (which) {
    case 0: return (int)c.detects;
    case 1: return (int)c.false_detects;
    default: return (int)c.bursts;
  }
}

/* checks of H not met by the decisions, with the model's field arithmetic */
int chain_syndrome(int code, const int *dec) { return fk_chan_syndrome(code, dec); }
