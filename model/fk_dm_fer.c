#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fk_chan.h"
#include "fk_core.h"
#include "fk_dm_model.h"
#include "fk_dm_wave.h"
#include "fk_fer.h"
#include "fk_mix.h"

#define POINT_CAP 64
#define PI 3.141592653589793

typedef struct {
  int code;
  fk_field_t field;
  fk_code_t tables;
  int recover;
  int n;
  int imax;
  int tau;
  int bursts;
  uint64_t seed;
  double freq_max;
  double ppm_max;
  double level_low;
  double level_high;
  int gap;
  int corners;
  int first;
  int acquire;
  int follow;
  double follow_db;
  int follow_gap;
  double follow_ecn0;
  int follow_ecn0_set;
  fk_dm_config_t cfg;
  int verbose;
} run_t;

typedef struct {
  long chain_errors;
  long ideal_errors;
  long missed;
  long false_detects;
  long marker_errors;
  long marker_early;
  long marker_late;
  long marker_frame_errors;
  long missed_undetected;
  long missed_signal;
  long missed_timeout;
  long missed_other;
  long late_detections;
  long burst_detects;
  long burst_signal_fails;
  long redetected;
  long noise_beats;
  long ratio_below[3];
  long symbol_errors;
  long tested;
  double ratio_sum;
  double ratio_sq;
  double ratio_min;
  long first_reps[FK_DM_PRE_MAX + 4];
  long stronger_received;
} tally_t;

static double uniform(uint64_t *key) {
  *key = fk_mix64(*key);
  return (*key >> 11) * (1.0 / 9007199254740992.0);
}

#define RECORDS 128
#define ENDS 8
#define ACQUIRE_SYMBOLS 8
/* longer than the detector's memory of K_det + 5 repetitions at K_det = 15 */
#define FOLLOW_SYMBOLS 32

typedef struct {
  int state;
  int rep;
  int re;
  int im;
} record_t;

static const char *end_names[] = {"payload", "signal test", "timeout"};
static const double ratio_marks[3] = {2.5, 2.75, 3.0};

static double ratio_of(const run_t *run, const fk_dm_burst_t *b) {
  double a = (double)b->amp_sum / run->cfg.amp_reps;
  double v = (double)b->noise_sum / (63.0 * run->cfg.amp_reps);
  return v > 0.0 ? a / sqrt(v) : 0.0;
}

/* burst chip at filtered sample n */
static double chip_at(const fk_dm_wave_t *wave, double n) {
  return (n - wave->start) * 0.5 * (1.0 + wave->ppm * 1e-6);
}

static void log_detection(const run_t *run, const fk_dm_wave_t *wave, const fk_dm_burst_t *b,
                          const record_t *records, int count) {
  int reps = run->cfg.pre_reps;
  double chip = chip_at(wave, (double)b->peak_sample);
  int rep = (int)floor((chip - 63.0) / 64.0 + 0.5);
  double truth = wave->freq * 4194304.0;
  /* carrier phase at the first correlator chip, in cycles */
  double first = chip_at(wave, (double)b->peak_sample + 258.0);
  double phase = wave->phase / (2.0 * PI) + wave->freq * first;
  double nco = (double)b->init_phase / 16777216.0;
  double error = fmod(nco - phase + 8.5, 1.0) - 0.5;
  const char *end = b->end >= 0 && b->end <= 2 ? end_names[b->end] : "open";
  printf("#   detection: cross %lld peak %lld at rep %d chip %+.2f quarter %+d theta %d (true %.0f)"
         " phase error %+.3f cycle A %.0f A/sigma %.2f end %s marker %d (expected %d)\n",
         (long long)b->cross_sample, (long long)b->peak_sample, rep, chip - (64.0 * rep + 63.0),
         b->peak_quarter, b->freq_est, truth, error, (double)b->amp_sum / run->cfg.amp_reps,
         ratio_of(run, b), end, b->marker_rep, reps - 2 - rep);
  printf("#     c(0), estimate (e) and marker (m) repetitions:");
  for (int i = 0; i < count; i++) {
    if (records[i].state < FK_DM_ESTIMATE) continue;
    printf(" %c%d%+d", records[i].state == FK_DM_MARKER ? 'm' : 'e', records[i].re, records[i].im);
  }
  printf("\n");
}

static int stronger_received(const fk_dm_burst_t *b, double last_chip) {
  return b->end == FK_DM_END_PAYLOAD && fabs((double)b->end_sample - last_chip) < 64.0;
}

/* Noise and the stronger burst through the model, from its restart. Returns the first sample
   after the burst's last chip, where the measured burst's wave takes over. */
static int64_t feed_stronger(const run_t *run, fk_dm_t *dm, uint64_t key, double ecn0,
                             double level, int16_t *in_i, int16_t *in_q, tally_t *t,
                             double *last_chip) {
  int reps = run->cfg.pre_reps;
  int data[FOLLOW_SYMBOLS];
  uint64_t stream = fk_mix64(key ^ 0x3c6ef372fe94f82bULL);
  for (int j = 0; j < FOLLOW_SYMBOLS; j++) data[j] = (int)(fk_mix64_next(&stream) >> 58);

  fk_dm_wave_t wave;
  memset(&wave, 0, sizeof(wave));
  wave.ecn0_db = run->follow_ecn0_set ? run->follow_ecn0 : ecn0;
  wave.freq = (2.0 * uniform(&stream) - 1.0) * run->freq_max;
  wave.phase = 2.0 * PI * uniform(&stream);
  wave.ppm = (2.0 * uniform(&stream) - 1.0) * run->ppm_max;
  if (run->corners) {
    wave.freq = wave.freq < 0.0 ? -run->freq_max : run->freq_max;
    wave.ppm = wave.ppm < 0.0 ? -run->ppm_max : run->ppm_max;
  }
  wave.start = run->gap + 2.0 * FK_DM_CHIPS * uniform(&stream);
  wave.level = level * pow(10.0, run->follow_db / 20.0);
  wave.reps = reps;
  wave.symbols = FOLLOW_SYMBOLS;
  wave.data = data;
  wave.seed = fk_mix64(stream);
  int chips = (reps + 2 + FOLLOW_SYMBOLS) * FK_DM_CHIPS;
  int64_t count = (int64_t)ceil(fk_dm_wave_chip_time(&wave, chips));
  fk_dm_wave_samples(&wave, count, in_i, in_q);
  *last_chip = fk_dm_wave_chip_time(&wave, chips - 1);

  /* crossings from the stronger burst's marker on take the measured burst's length */
  int64_t marker = (int64_t)ceil(fk_dm_wave_chip_time(&wave, reps * FK_DM_CHIPS));
  for (int64_t m = 0; m < count; m++) {
    if (m == marker) fk_dm_configure(dm, &run->cfg);
    if (fk_dm_sample(dm, in_i[m], in_q[m]) & FK_DM_EV_BURST) {
      t->stronger_received += stronger_received(fk_dm_last_burst(dm), *last_chip);
    }
  }
  return count;
}

static void run_point(const run_t *run, int point, double ebn0, tally_t *t) {
  int n = run->n;
  int *x = malloc(sizeof(int) * FK_N_CAP);
  int *dec = malloc(sizeof(int) * FK_N_CAP);
  int *chan = malloc(sizeof(int) * FK_CHAN_LEN_CAP);
  int *ideal = malloc(sizeof(int) * FK_CHAN_LEN_CAP);
  double rate = fk_chan_rate(run->code);
  double ecn0 = fk_dm_wave_ecn0(ebn0, rate);
  int reps = run->cfg.pre_reps;
  int64_t cap = (int64_t)(run->gap + 8 + (reps + 2 + n) * 2 * FK_DM_CHIPS * 1.001) + 2 * run->gap;
  if (run->follow) {
    cap += (int64_t)(run->gap + 2 * FK_DM_CHIPS + 8 +
                     (reps + 2 + FOLLOW_SYMBOLS) * 2 * FK_DM_CHIPS * 1.001) +
           run->follow_gap;
  }
  fk_dm_config_t stronger_cfg = run->cfg;
  stronger_cfg.burst_syms = FOLLOW_SYMBOLS;
  double level_high = run->level_high;
  if (run->follow) level_high /= pow(10.0, run->follow_db / 20.0);
  int16_t *in_i = malloc(sizeof(int16_t) * cap);
  int16_t *in_q = malloc(sizeof(int16_t) * cap);
  fk_dm_t *dm = fk_dm_new(&run->cfg);
  memset(t, 0, sizeof(*t));
  t->ratio_min = 1e9;

  for (int b = run->first; b < run->bursts; b++) {
    uint64_t key = fk_mix64(fk_mix64(run->seed) ^ ((uint64_t)point << 40) ^ (uint64_t)b);
    fk_chan_random_codeword(run->code, (int)(key & 0x7fffffff), x);

    fk_dm_wave_t wave;
    memset(&wave, 0, sizeof(wave));
    wave.ecn0_db = ecn0;
    wave.freq = (2.0 * uniform(&key) - 1.0) * run->freq_max;
    wave.phase = 2.0 * PI * uniform(&key);
    wave.ppm = (2.0 * uniform(&key) - 1.0) * run->ppm_max;
    if (run->corners) {
      /* both offsets at the ends of their ranges, signs at random */
      wave.freq = wave.freq < 0.0 ? -run->freq_max : run->freq_max;
      wave.ppm = wave.ppm < 0.0 ? -run->ppm_max : run->ppm_max;
    }
    double timing = uniform(&key);
    wave.level = run->level_low * pow(level_high / run->level_low, uniform(&key));
    wave.reps = reps;
    wave.symbols = run->acquire ? ACQUIRE_SYMBOLS : n;
    wave.data = x;
    wave.seed = fk_mix64(key);

    /* the stronger burst, when there is one, is fed before the measured burst is made */
    fk_dm_restart(dm, run->follow ? &stronger_cfg : &run->cfg);
    int64_t from = 0;
    double stronger_end = 0.0;
    fk_dm_counters_t before;
    if (run->follow) {
      from = feed_stronger(run, dm, key, ecn0, wave.level, in_i, in_q, t, &stronger_end);
      wave.start = from + run->follow_gap + timing;
    } else {
      wave.start = run->gap + 2.0 * FK_DM_CHIPS * timing;
    }
    fk_dm_counters(dm, &before);

    /* without a payload, room for a late marker or a timeout on the noise after the burst */
    int span = run->acquire ? 2 * reps + 24 : reps + 2 + n;
    int64_t count = (int64_t)ceil(fk_dm_wave_chip_time(&wave, span * FK_DM_CHIPS)) + run->gap;
    if (count > cap) count = cap;
    fk_dm_wave_t shifted = wave;
    shifted.start -= from;
    fk_dm_wave_samples(&shifted, count - from, in_i + from, in_q + from);

    /* ideal metrics on the same codeword */
    fk_status_t status;
    int wrong = 0;
    if (!run->acquire) {
      fk_chan_awgn_real(run->code, x, ebn0, fk_mix64(key ^ 0x5555), ideal, NULL);
      fk_decode_opt(&run->field, &run->tables, run->recover, run->imax, run->tau, NULL, ideal, NULL,
                    dec, &status);
      for (int i = 0; i < n; i++) wrong += dec[i] != x[i];
      t->ideal_errors += wrong != 0;
    }

    int beats = 0;
    int last_seen = 0;
    int marker_bad = 0;
    int marker_offset = 0;
    fk_dm_burst_t ended[ENDS];
    record_t records[ENDS][RECORDS];
    int counts[ENDS] = {0};
    int ends = 0;
    double first_chip = fk_dm_wave_chip_time(&wave, (reps + 2) * FK_DM_CHIPS);
    /* A payload begun before the measured burst cannot be the measured burst's, so its
       symbols and its end are left out. A detection still acquiring can take the burst. */
    int carried = fk_dm_state(dm) == FK_DM_PAYLOAD;
    for (int64_t m = from; m < count; m++) {
      int events = fk_dm_sample(dm, in_i[m], in_q[m]);
      if (carried) {
        if (events & FK_DM_EV_BURST) {
          carried = 0;
          t->stronger_received += stronger_received(fk_dm_last_burst(dm), stronger_end);
        }
        continue;
      }
      if (events & FK_DM_EV_SYMBOL && ends < ENDS) {
        const fk_dm_symbol_t *sym = fk_dm_last_symbol(dm);
        if (!sym->beat && counts[ends] < RECORDS) {
          record_t *r = &records[ends][counts[ends]++];
          r->state = sym->state;
          r->rep = sym->rep;
          r->re = sym->corr_re[0];
          r->im = sym->corr_im[0];
        }
      }
      if ((events & FK_DM_EV_BURST) && ends < ENDS) ended[ends++] = *fk_dm_last_burst(dm);
      if (!(events & FK_DM_EV_SYMBOL)) continue;
      const fk_dm_symbol_t *sym = fk_dm_last_symbol(dm);
      if (!sym->beat) continue;
      if (sym->symbol == 0 && !last_seen && beats == 0) {
        double at = (double)sym->tau / (double)(1 << 24);
        marker_bad = fabs(at - first_chip) > 4.0;
        marker_offset = (int)floor(chip_at(&wave, at) / 64.0 - (reps + 2) + 0.5);
        if (run->acquire) {
          if (ends < ENDS) {
            ended[ends] = *fk_dm_last_burst(dm);
            ended[ends++].end = FK_DM_END_PAYLOAD;
          }
          beats = 1;
          break;
        }
      }
      if (beats < n && !last_seen) {
        memcpy(chan + beats * 64, sym->metric, sizeof(int) * 64);
        t->symbol_errors += sym->winner != x[beats];
        if (run->verbose > 3) {
          double at = (double)sym->tau / (double)(1 << 24);
          double want = fk_dm_wave_chip_time(&wave, (reps + 2 + beats) * FK_DM_CHIPS);
          printf("#   symbol %4d %s timing %+.3f nu %6d freq %7d phase error %6d\n", beats,
                 sym->winner == x[beats] ? "right" : "wrong", at - want, sym->nu, sym->freq,
                 sym->phase_error);
        }
        beats++;
      } else {
        t->noise_beats++;
      }
      if (sym->last) last_seen = 1;
    }
    fk_dm_counters_t counters;
    fk_dm_counters(dm, &counters);
    t->false_detects += counters.false_detects - before.false_detects;

    /* detections on the burst's preamble and marker, against noise before or after it */
    double preamble_end = fk_dm_wave_chip_time(&wave, (reps + 2) * FK_DM_CHIPS);
    int on_burst = 0;
    int last_on_burst = -1;
    int failed_on_burst = 0;
    for (int e = 0; e < ends; e++) {
      if (ended[e].amp_sum == 0 && ended[e].noise_sum == 0) continue;
      double ratio = ratio_of(run, &ended[e]);
      t->tested++;
      t->ratio_sum += ratio;
      t->ratio_sq += ratio * ratio;
      if (ratio < t->ratio_min) t->ratio_min = ratio;
    }
    for (int e = 0; e < ends; e++) {
      double peak = (double)ended[e].peak_sample;
      if (peak < wave.start - 128.0 || peak > preamble_end) continue;
      if (on_burst == 0) {
        int rep = (int)floor((chip_at(&wave, peak) - 63.0) / 64.0 + 0.5);
        int room = reps - (run->cfg.pull_reps + run->cfg.amp_reps + 3);
        t->late_detections += rep > room;
        int bin = rep + 2 < 0 ? 0 : rep + 2;
        t->first_reps[bin < FK_DM_PRE_MAX + 4 ? bin : FK_DM_PRE_MAX + 3]++;
      }
      on_burst++;
      last_on_burst = e;
      t->burst_detects++;
      if (ended[e].end == FK_DM_END_SIGNAL_TEST) {
        t->burst_signal_fails++;
        failed_on_burst = 1;
      }
      if (ended[e].end != FK_DM_END_SIGNAL_TEST) {
        double ratio = ratio_of(run, &ended[e]);
        for (int k = 0; k < 3; k++) t->ratio_below[k] += ratio < ratio_marks[k];
      }
    }
    int got = run->acquire ? beats > 0 : beats == n && last_seen;
    t->redetected += got && failed_on_burst;
    const char *verdict = NULL;
    if (!got) {
      t->missed++;
      t->chain_errors++;
      if (last_on_burst < 0) {
        t->missed_undetected++;
        verdict = "missed, not detected";
      } else if (ended[last_on_burst].end == FK_DM_END_SIGNAL_TEST) {
        t->missed_signal++;
        verdict = "missed at the signal test";
      } else if (ended[last_on_burst].end == FK_DM_END_TIMEOUT) {
        t->missed_timeout++;
        verdict = "missed, marker timeout";
      } else {
        t->missed_other++;
        verdict = "missed";
      }
    } else {
      t->marker_errors += marker_bad;
      t->marker_early += marker_bad && marker_offset < 0;
      t->marker_late += marker_bad && marker_offset > 0;
      if (!run->acquire) {
        fk_decode_opt(&run->field, &run->tables, run->recover, run->imax, run->tau, NULL, chan, NULL,
                      dec, &status);
        wrong = 0;
        for (int i = 0; i < n; i++) wrong += dec[i] != x[i];
        t->chain_errors += wrong != 0;
      }
      t->marker_frame_errors += wrong && marker_bad;
      if (marker_bad) verdict = "marker at the wrong repetition";
      else if (wrong) verdict = "frame error";
      else if (run->verbose > 1) verdict = run->acquire ? "marker found" : "decoded";
    }

    if (verdict && run->verbose) {
      printf("# burst %d: %s, freq %.5f ppm %.1f level %.3f start %.2f phase %.2f", b, verdict,
             wave.freq, wave.ppm, wave.level, wave.start, wave.phase);
      if (got) printf(" payload %+d reps", marker_offset);
      printf(" beats %d detects %u false %u\n", beats, counters.detects, counters.false_detects);
      for (int e = 0; e < ends; e++) log_detection(run, &wave, &ended[e], records[e], counts[e]);
      fflush(stdout);
    }
  }
  fk_dm_free(dm);
  free(x);
  free(dec);
  free(chan);
  free(ideal);
  free(in_i);
  free(in_q);
}

static const int noise_thresholds[] = {1000, 1500, 2000, 2500, 3000, 3500, 4000, 5000};
#define NOISE_THRESHOLDS (int)(sizeof(noise_thresholds) / sizeof(noise_thresholds[0]))

/* noise alone at three levels: detections at the threshold and exceedances of others */
static void run_noise(const run_t *run, int64_t samples) {
  static const double levels[] = {1.0 / 16.0, 1.0 / 8.0, 1.0 / 4.0};
  const int64_t block = 1 << 20;
  int16_t *in_i = malloc(sizeof(int16_t) * block);
  int16_t *in_q = malloc(sizeof(int16_t) * block);
  printf("# noise only, %lld samples a level, threshold %d\n", (long long)samples,
         run->cfg.thresh);
  printf("# %7s %8s %8s %8s", "level", "detects", "false", "beats");
  for (int t = 0; t < NOISE_THRESHOLDS; t++) printf(" %7s%d", ">", noise_thresholds[t]);
  printf("\n");
  for (int l = 0; l < 3; l++) {
    fk_dm_t *dm = fk_dm_new(&run->cfg);
    long exceed[NOISE_THRESHOLDS] = {0};
    long beats = 0;
    for (int64_t done = 0; done < samples; done += block) {
      fk_dm_wave_t wave;
      memset(&wave, 0, sizeof(wave));
      wave.noise_only = 1;
      wave.ecn0_db = 0.0;
      wave.level = levels[l];
      wave.seed = fk_mix64(run->seed ^ ((uint64_t)l << 48) ^ (uint64_t)done);
      int64_t count = samples - done < block ? samples - done : block;
      fk_dm_wave_samples(&wave, count, in_i, in_q);
      for (int64_t m = 0; m < count; m++) {
        int events = fk_dm_sample(dm, in_i[m], in_q[m]);
        if ((events & FK_DM_EV_SYMBOL) && fk_dm_last_symbol(dm)->beat) beats++;
        fk_dm_detect_t det;
        fk_dm_detector(dm, &det);
        if (det.sample < (int64_t)128 * (run->cfg.det_reps + 1) || det.energy <= 0) continue;
        double mag = sqrt((double)det.s_re * det.s_re + (double)det.s_im * det.s_im);
        double equiv = mag * 4194304.0 / (double)det.energy;
        for (int t = 0; t < NOISE_THRESHOLDS; t++) exceed[t] += equiv > noise_thresholds[t];
      }
    }
    fk_dm_counters_t counters;
    fk_dm_counters(dm, &counters);
    printf("  %7.4f %8u %8u %8ld", levels[l], counters.detects, counters.false_detects, beats);
    for (int t = 0; t < NOISE_THRESHOLDS; t++) printf(" %8ld", exceed[t]);
    printf("\n");
    fflush(stdout);
    fk_dm_free(dm);
  }
  free(in_i);
  free(in_q);
}

static void usage(void) {
  fprintf(stderr,
          "usage: dmfer --code FILE --ebn0 START:STEP:STOP|LIST [--frames N] [--imax N]\n"
          "             [--seed N] [--freq MAX] [--ppm MAX] [--level LOW:HIGH] [--gap N]\n"
          "             [--thresh N] [--reps R] [--det K] [--pull P] [--amp K]\n"
          "             [--gain INDEX:MANT:SHIFT] [--corners 0|1] [--acquire 0|1]\n"
          "             [--follow DB:GAP[:ECN0]] [--first BURST] [--verbose 0 to 4]\n"
          "       dmfer --noise SAMPLES [--thresh N] [--seed N]\n");
  exit(2);
}

int main(int argc, char **argv) {
  const char *path = NULL;
  double ebn0[POINT_CAP];
  int points = 0;
  int64_t noise = 0;
  run_t run;
  memset(&run, 0, sizeof(run));
  run.bursts = 100;
  run.imax = 8;
  run.seed = 1;
  run.freq_max = 0.004;
  run.ppm_max = 100.0;
  run.level_low = 1.0 / 16.0;
  run.level_high = 1.0 / 4.0;
  run.gap = 1600;
  fk_dm_default_config(&run.cfg);

  for (int i = 1; i < argc; i++) {
    if (i + 1 >= argc) usage();
    const char *opt = argv[i];
    const char *val = argv[++i];
    if (!strcmp(opt, "--code")) {
      path = val;
    } else if (!strcmp(opt, "--ebn0")) {
      points = fk_fer_points(val, ebn0, POINT_CAP);
      if (points < 1) usage();
    } else if (!strcmp(opt, "--frames")) {
      run.bursts = atoi(val);
    } else if (!strcmp(opt, "--imax")) {
      run.imax = atoi(val);
    } else if (!strcmp(opt, "--seed")) {
      run.seed = strtoull(val, NULL, 10);
    } else if (!strcmp(opt, "--freq")) {
      run.freq_max = atof(val);
    } else if (!strcmp(opt, "--ppm")) {
      run.ppm_max = atof(val);
    } else if (!strcmp(opt, "--level")) {
      if (sscanf(val, "%lf:%lf", &run.level_low, &run.level_high) != 2) usage();
    } else if (!strcmp(opt, "--gap")) {
      run.gap = atoi(val);
    } else if (!strcmp(opt, "--thresh")) {
      run.cfg.thresh = atoi(val);
    } else if (!strcmp(opt, "--reps")) {
      run.cfg.pre_reps = atoi(val);
    } else if (!strcmp(opt, "--det")) {
      run.cfg.det_reps = atoi(val);
    } else if (!strcmp(opt, "--pull")) {
      run.cfg.pull_reps = atoi(val);
    } else if (!strcmp(opt, "--amp")) {
      run.cfg.amp_reps = atoi(val);
    } else if (!strcmp(opt, "--gain")) {
      int index, mant, shift;
      if (sscanf(val, "%d:%d:%d", &index, &mant, &shift) != 3 || index < 0 ||
          index >= FK_DM_GAINS || mant < 0 || mant > 15 || shift < 0 || shift > 31) {
        usage();
      }
      run.cfg.gain_mant[index] = mant;
      run.cfg.gain_shift[index] = shift;
    } else if (!strcmp(opt, "--first")) {
      run.first = atoi(val);
    } else if (!strcmp(opt, "--acquire")) {
      run.acquire = atoi(val);
    } else if (!strcmp(opt, "--follow")) {
      int fields = sscanf(val, "%lf:%d:%lf", &run.follow_db, &run.follow_gap, &run.follow_ecn0);
      if (fields < 2 || run.follow_db < 0.0 || run.follow_gap < 0) usage();
      run.follow = 1;
      run.follow_ecn0_set = fields == 3;
    } else if (!strcmp(opt, "--corners")) {
      run.corners = atoi(val);
    } else if (!strcmp(opt, "--noise")) {
      noise = atoll(val);
    } else if (!strcmp(opt, "--verbose")) {
      run.verbose = atoi(val);
    } else {
      usage();
    }
  }
  if (noise > 0) {
    run_noise(&run, noise);
    return 0;
  }
  if (!path || points < 1 || run.bursts < 1 || run.imax < 1 || run.imax > 15) usage();
  if (run.level_low <= 0.0 || run.level_high < run.level_low || run.gap < 64) usage();
  double step = pow(10.0, run.follow_db / 20.0);
  if (run.follow && run.level_high / step < run.level_low) {
    fprintf(stderr, "dmfer: the level range is narrower than the stronger burst's step\n");
    return 2;
  }
  const fk_dm_config_t *cfg = &run.cfg;
  if (cfg->det_reps < 1 || cfg->det_reps > FK_DM_REPS_MAX || cfg->pull_reps < 1 ||
      cfg->pull_reps > FK_DM_REPS_MAX || cfg->amp_reps < 1 || cfg->amp_reps > FK_DM_REPS_MAX ||
      cfg->pre_reps > FK_DM_PRE_MAX ||
      cfg->pre_reps < cfg->det_reps + cfg->pull_reps + cfg->amp_reps + 10) {
    fprintf(stderr, "dmfer: R must be at least K_det + P + K_a + 10\n");
    return 2;
  }

  run.code = fk_fer_code(path, &run.field, &run.tables);
  if (run.code < 0) return 2;
  if (fk_chan_code_q(run.code) != 64) {
    fprintf(stderr, "dmfer: %s is not a gf64 code\n", path);
    return 2;
  }
  run.n = fk_chan_code_n(run.code);
  run.tau = run.tables.mb * run.field.z;
  run.recover = fk_chan_code_recover(run.code);
  run.cfg.burst_syms = run.n;

  printf("# code %s: N %d, rate %.4f, imax %d, R %d, K_det %d, P %d, K_a %d, threshold %d,"
         " seed %llu\n",
         path, run.n, fk_chan_rate(run.code), run.imax, run.cfg.pre_reps, run.cfg.det_reps,
         run.cfg.pull_reps, run.cfg.amp_reps, run.cfg.thresh, (unsigned long long)run.seed);
  printf("# offsets: frequency %s +-%g of the chip rate, clock %s +-%g ppm, level %g to %g\n",
         run.corners ? "at" : "within", run.freq_max, run.corners ? "at" : "within", run.ppm_max,
         run.level_low, run.level_high);
  if (run.follow) {
    printf("# each burst at level %g to %g, %d samples after a burst of %d symbols %g dB stronger",
           run.level_low, run.level_high / step, run.follow_gap, FOLLOW_SYMBOLS, run.follow_db);
    if (run.follow_ecn0_set) printf(" at Ec/N0 %g dB", run.follow_ecn0);
    printf(", no restart between them\n");
  }
  if (run.acquire) {
    printf("# acquisition only: %d payload symbols, no decoding\n", ACQUIRE_SYMBOLS);
    printf("# %7s %8s %8s %8s %8s %8s %8s %8s %8s\n", "ebn0_db", "ecn0_db", "bursts", "missed",
           "false", "marker", "a_sigma", "sd", "min");
  } else {
    printf("# %7s %8s %8s %11s %11s %8s %8s %8s %8s %10s %8s %8s %8s\n", "ebn0_db", "ecn0_db",
           "bursts", "fer_chain", "fer_ideal", "missed", "false", "marker", "extra", "ser_chain",
           "a_sigma", "sd", "min");
  }
  fflush(stdout);
  for (int p = 0; p < points; p++) {
    tally_t t;
    run_point(&run, p, ebn0[p], &t);
    double received = (double)(run.bursts - t.missed) * run.n;
    double mean = t.tested ? t.ratio_sum / t.tested : 0.0;
    double sd = t.tested ? sqrt(fmax(0.0, t.ratio_sq / t.tested - mean * mean)) : 0.0;
    double ecn0 = fk_dm_wave_ecn0(ebn0[p], fk_chan_rate(run.code));
    if (run.acquire) {
      printf("  %7.3f %8.3f %8d %8ld %8ld %8ld %8.3f %8.3f %8.3f\n", ebn0[p], ecn0, run.bursts,
             t.missed, t.false_detects, t.marker_errors, mean, sd, t.tested ? t.ratio_min : 0.0);
    } else {
      printf("  %7.3f %8.3f %8d %11.4e %11.4e %8ld %8ld %8ld %8ld %10.4e %8.3f %8.3f %8.3f\n",
             ebn0[p], ecn0, run.bursts, (double)t.chain_errors / run.bursts,
             (double)t.ideal_errors / run.bursts, t.missed, t.false_detects, t.marker_errors,
             t.noise_beats, received > 0 ? t.symbol_errors / received : 0.0, mean, sd,
             t.tested ? t.ratio_min : 0.0);
    }
    printf("#   missed: %ld not detected, %ld at the signal test, %ld marker timeouts, %ld other;"
           " marker %ld early, %ld late",
           t.missed_undetected, t.missed_signal, t.missed_timeout, t.missed_other, t.marker_early,
           t.marker_late);
    if (!run.acquire) printf(", %ld of them frame errors", t.marker_frame_errors);
    printf("\n");
    printf("#   detections on bursts %ld, %ld failed the signal test, %ld bursts found again,"
           " %ld first found too late for the marker;"
           " A/sigma below 2.5 %ld, 2.75 %ld, 3.0 %ld\n",
           t.burst_detects, t.burst_signal_fails, t.redetected, t.late_detections,
           t.ratio_below[0], t.ratio_below[1], t.ratio_below[2]);
    if (run.follow) {
      printf("#   stronger bursts received %ld; first detections by preamble repetition:",
             t.stronger_received);
      for (int r = 0; r < FK_DM_PRE_MAX + 4; r++) {
        if (t.first_reps[r]) printf(" %d:%ld", r - 2, t.first_reps[r]);
      }
      printf("\n");
    }
    fflush(stdout);
  }
  return 0;
}
