#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fk_chan.h"
#include "fk_core.h"
#include "fk_dm_model.h"
#include "fk_dm_wave.h"

#define POINT_CAP 64
#define PI 3.141592653589793

typedef struct {
  int code;
  fk_field_t field;
  fk_code_t tables;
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
  fk_dm_config_t cfg;
  int verbose;
} run_t;

typedef struct {
  long chain_errors;
  long ideal_errors;
  long missed;
  long false_detects;
  long marker_errors;
  long noise_beats;
  long symbol_errors;
  long tested;
  double ratio_sum;
  double ratio_sq;
  double ratio_min;
} tally_t;

static uint64_t mix(uint64_t x) {
  x += 0x9e3779b97f4a7c15ULL;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ULL;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebULL;
  return x ^ (x >> 31);
}

static double uniform(uint64_t *key) {
  *key = mix(*key);
  return (*key >> 11) * (1.0 / 9007199254740992.0);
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
  int16_t *in_i = malloc(sizeof(int16_t) * cap);
  int16_t *in_q = malloc(sizeof(int16_t) * cap);
  fk_dm_t *dm = fk_dm_new(&run->cfg);
  memset(t, 0, sizeof(*t));
  t->ratio_min = 1e9;

  for (int b = run->first; b < run->bursts; b++) {
    uint64_t key = mix(mix(run->seed) ^ ((uint64_t)point << 40) ^ (uint64_t)b);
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
    wave.start = run->gap + 2.0 * FK_DM_CHIPS * uniform(&key);
    wave.level = run->level_low * pow(run->level_high / run->level_low, uniform(&key));
    wave.reps = reps;
    wave.symbols = n;
    wave.data = x;
    wave.seed = mix(key);
    int64_t count = (int64_t)ceil(fk_dm_wave_chip_time(&wave, (reps + 2 + n) * FK_DM_CHIPS)) +
                    run->gap;
    if (count > cap) count = cap;
    fk_dm_wave_samples(&wave, count, in_i, in_q);

    /* ideal metrics on the same codeword */
    fk_chan_awgn_real(run->code, x, ebn0, mix(key ^ 0x5555), ideal, NULL);
    fk_status_t status;
    fk_decode_core(&run->field, &run->tables, run->imax, run->tau, ideal, NULL, dec, &status);
    int wrong = 0;
    for (int i = 0; i < n; i++) wrong += dec[i] != x[i];
    t->ideal_errors += wrong != 0;

    fk_dm_restart(dm, &run->cfg);
    int beats = 0;
    int last_seen = 0;
    int marker_bad = 0;
    fk_dm_burst_t ended[8];
    int ends = 0;
    double first_chip = fk_dm_wave_chip_time(&wave, (reps + 2) * FK_DM_CHIPS);
    for (int64_t m = 0; m < count; m++) {
      int events = fk_dm_sample(dm, in_i[m], in_q[m]);
      if ((events & FK_DM_EV_BURST) && ends < 8) ended[ends++] = *fk_dm_last_burst(dm);
      if (!(events & FK_DM_EV_SYMBOL)) continue;
      const fk_dm_symbol_t *sym = fk_dm_last_symbol(dm);
      if (!sym->beat) continue;
      if (sym->symbol == 0 && !last_seen && beats == 0) {
        double at = (double)sym->tau / (double)(1 << 24);
        marker_bad = fabs(at - first_chip) > 4.0;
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
    t->false_detects += counters.false_detects;
    for (int e = 0; e < ends; e++) {
      /* A / sigma of every detection that reached the signal test */
      if (ended[e].amp_sum == 0 && ended[e].noise_sum == 0) continue;
      double a = (double)ended[e].amp_sum / run->cfg.amp_reps;
      double v = (double)ended[e].noise_sum / (63.0 * run->cfg.amp_reps);
      double ratio = v > 0.0 ? a / sqrt(v) : 0.0;
      t->tested++;
      t->ratio_sum += ratio;
      t->ratio_sq += ratio * ratio;
      if (ratio < t->ratio_min) t->ratio_min = ratio;
    }
    if (run->verbose > 2) {
      printf("# burst %d: freq %.5f (theta %.0f) ppm %.1f level %.3f start %.2f\n", b, wave.freq,
             wave.freq * 4194304.0, wave.ppm, wave.level, wave.start);
      for (int e = 0; e < ends; e++) {
        double a = (double)ended[e].amp_sum / run->cfg.amp_reps;
        double v = (double)ended[e].noise_sum / (63.0 * run->cfg.amp_reps);
        printf("#   detection: cross %lld peak %lld theta %d A %.1f sigma2 %.1f snr %.2f marker %d"
               " end %d\n",
               (long long)ended[e].cross_sample, (long long)ended[e].peak_sample,
               ended[e].freq_est, a, v, v > 0.0 ? a * a / v : 0.0, ended[e].marker_rep,
               ended[e].end);
      }
    }
    int got = beats == n && last_seen;
    if (!got) {
      t->missed++;
      t->chain_errors++;
      if (run->verbose) {
        printf("# burst %d missed: beats %d, detects %u, false %u\n", b, beats, counters.detects,
               counters.false_detects);
      }
      continue;
    }
    t->marker_errors += marker_bad;
    fk_decode_core(&run->field, &run->tables, run->imax, run->tau, chan, NULL, dec, &status);
    wrong = 0;
    for (int i = 0; i < n; i++) wrong += dec[i] != x[i];
    t->chain_errors += wrong != 0;
    if (run->verbose > 1 || (run->verbose && wrong)) {
      printf("# burst %d: %s, freq %.5f ppm %.1f level %.3f start %.2f phase %.2f marker %s\n", b,
             wrong ? "frame error" : "decoded", wave.freq, wave.ppm, wave.level, wave.start,
             wave.phase, marker_bad ? "wrong" : "right");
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
      wave.seed = mix(run->seed ^ ((uint64_t)l << 48) ^ (uint64_t)done);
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

static int parse_points(const char *text, double *ebn0) {
  double start, step, stop;
  if (strchr(text, ':')) {
    if (sscanf(text, "%lf:%lf:%lf", &start, &step, &stop) != 3 || step <= 0.0) return -1;
    int count = 0;
    for (int i = 0; start + i * step <= stop + 1e-9 && count < POINT_CAP; i++) {
      ebn0[count++] = start + i * step;
    }
    return count;
  }
  int count = 0;
  const char *p = text;
  while (*p && count < POINT_CAP) {
    char *end;
    double value = strtod(p, &end);
    if (end == p) return -1;
    ebn0[count++] = value;
    p = end;
    while (*p == ',' || *p == ' ') p++;
  }
  return count;
}

static void usage(void) {
  fprintf(stderr,
          "usage: dmfer --code FILE --ebn0 START:STEP:STOP|LIST [--frames N] [--imax N]\n"
          "             [--seed N] [--freq MAX] [--ppm MAX] [--level LOW:HIGH] [--gap N]\n"
          "             [--thresh N] [--reps R] [--gain INDEX:MANT:SHIFT] [--corners 0|1]\n"
          "             [--first BURST] [--verbose 0 to 4]\n"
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
      points = parse_points(val, ebn0);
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

  run.code = fk_chan_code_load(path);
  if (run.code < 0) return 2;
  if (fk_chan_code_q(run.code) != 64) {
    fprintf(stderr, "dmfer: %s is not a gf64 code\n", path);
    return 2;
  }
  fk_field_init(&run.field, 64);
  run.tables.nb = fk_chan_code_nb(run.code);
  run.tables.mb = fk_chan_code_mb(run.code);
  int shift[FK_MB_CAP * FK_NB_CAP];
  fk_chan_code_tables(run.code, shift, run.tables.mult);
  for (int b = 0; b < FK_MB_CAP; b++) {
    for (int j = 0; j < FK_NB_CAP; j++) run.tables.shift[b][j] = shift[b * FK_NB_CAP + j];
  }
  run.n = fk_chan_code_n(run.code);
  run.tau = run.tables.mb * run.field.z;
  run.cfg.burst_syms = run.n;

  printf("# code %s: N %d, rate %.4f, imax %d, R %d, threshold %d, seed %llu\n", path, run.n,
         fk_chan_rate(run.code), run.imax, run.cfg.pre_reps, run.cfg.thresh,
         (unsigned long long)run.seed);
  printf("# offsets: frequency %s +-%g of the chip rate, clock %s +-%g ppm, level %g to %g\n",
         run.corners ? "at" : "within", run.freq_max, run.corners ? "at" : "within", run.ppm_max,
         run.level_low, run.level_high);
  printf("# %7s %8s %8s %11s %11s %8s %8s %8s %8s %10s %8s %8s %8s\n", "ebn0_db", "ecn0_db",
         "bursts", "fer_chain", "fer_ideal", "missed", "false", "marker", "extra", "ser_chain",
         "a_sigma", "sd", "min");
  fflush(stdout);
  for (int p = 0; p < points; p++) {
    tally_t t;
    run_point(&run, p, ebn0[p], &t);
    double received = (double)(run.bursts - t.missed) * run.n;
    double mean = t.tested ? t.ratio_sum / t.tested : 0.0;
    double sd = t.tested ? sqrt(fmax(0.0, t.ratio_sq / t.tested - mean * mean)) : 0.0;
    printf("  %7.3f %8.3f %8d %11.4e %11.4e %8ld %8ld %8ld %8ld %10.4e %8.3f %8.3f %8.3f\n",
           ebn0[p], fk_dm_wave_ecn0(ebn0[p], fk_chan_rate(run.code)), run.bursts,
           (double)t.chain_errors / run.bursts, (double)t.ideal_errors / run.bursts, t.missed,
           t.false_detects, t.marker_errors, t.noise_beats,
           received > 0 ? t.symbol_errors / received : 0.0, mean, sd,
           t.tested ? t.ratio_min : 0.0);
    fflush(stdout);
  }
  return 0;
}
