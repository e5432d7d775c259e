#include <pthread.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <unistd.h>

#include "fk_chan.h"
#include "fk_core.h"
#include "fk_fer.h"
#include "fk_mix.h"

typedef struct {
  int code;
  fk_field_t field;
  fk_code_t tables;
  int recover;
  int imax;
  int tau;
  int frames;
  int threads;
  int with_float;
  int fixed_cn;
  int float_cn;
  int float_tau;
  int runaway;
  unsigned long long seed;
  int point;
  double ebn0;
} run_t;

/* failed frames by how many decisions they got wrong */
typedef struct {
  long all;
  long most;
  long worse;
} runaway_t;

typedef struct {
  const run_t *run;
  int index;
  long fixed_errors;
  long fixed_iters;
  long fixed_converged;
  long float_errors;
  long float_iters;
  runaway_t fixed_runaway;
  runaway_t float_runaway;
} worker_t;

enum { CN_SHORT, CN_EXACT, CN_NONE };

static int parse_cn(const char *text, int none_ok) {
  if (!strcmp(text, "short")) return CN_SHORT;
  if (!strcmp(text, "exact")) return CN_EXACT;
  if (none_ok && !strcmp(text, "none")) return CN_NONE;
  return -1;
}

/* symbols whose channel values alone point to another symbol, ties to the smaller value */
static int channel_errors(int q, int n_total, const int *chan, const int *x) {
  int errors = 0;
  for (int n = 0; n < n_total; n++) {
    int hard = 0;
    if (q == 32) {
      for (int k = 0; k < 5; k++) hard |= (chan[n * 5 + k] < 0) << k;
    } else {
      for (int a = 1; a < 64; a++) {
        if (chan[n * 64 + a] > chan[n * 64 + hard]) hard = a;
      }
    }
    errors += hard != x[n];
  }
  return errors;
}

static void count_runaway(runaway_t *r, int wrong, int n_total, int channel_wrong) {
  if (!wrong) return;
  r->all += wrong == n_total;
  r->most += 2 * wrong > n_total;
  r->worse += wrong > channel_wrong;
}

static void *work(void *arg) {
  worker_t *w = arg;
  const run_t *run = w->run;
  int n_total = fk_chan_code_n(run->code);
  int *x = malloc(sizeof(int) * FK_N_CAP);
  int *dec = malloc(sizeof(int) * FK_N_CAP);
  int *chan = malloc(sizeof(int) * FK_CHAN_LEN_CAP);
  double *llr = malloc(sizeof(double) * FK_CHAN_LEN_CAP);

  for (int f = w->index; f < run->frames; f += run->threads) {
    unsigned long long key = fk_mix64(fk_mix64(run->seed) ^ ((unsigned long long)run->point << 32) ^ f);
    fk_chan_random_codeword(run->code, (int)(key & 0x7fffffff), x);
    fk_chan_awgn_real(run->code, x, run->ebn0, fk_mix64(key), chan, llr);
    int channel_wrong = run->runaway ? channel_errors(run->field.q, n_total, chan, x) : 0;

    int wrong = 0;
    if (run->fixed_cn != CN_NONE) {
      fk_status_t status;
      if (fk_decode_opt(&run->field, &run->tables, run->recover, run->imax, run->tau,
                        run->fixed_cn == CN_EXACT ? fk_minmax_cn : NULL, chan, NULL, dec,
                        &status)) {
        fprintf(stderr, "fer: decoder rejected the code tables\n");
        exit(2);
      }
      for (int n = 0; n < n_total; n++) wrong += dec[n] != x[n];
      w->fixed_errors += wrong != 0;
      w->fixed_iters += status.iters;
      w->fixed_converged += status.converged;
      count_runaway(&w->fixed_runaway, wrong, n_total, channel_wrong);
    }

    if (!run->with_float) continue;
    w->float_iters += fk_float_decode(&run->field, &run->tables, run->recover, run->imax,
                                      run->float_cn == CN_SHORT, run->float_tau, llr, dec);
    wrong = 0;
    for (int n = 0; n < n_total; n++) wrong += dec[n] != x[n];
    w->float_errors += wrong != 0;
    count_runaway(&w->float_runaway, wrong, n_total, channel_wrong);
  }

  free(x);
  free(dec);
  free(chan);
  free(llr);
  return NULL;
}

#define POINT_CAP 256

static void usage(void) {
  fprintf(stderr,
          "usage: fer --code FILE --ebn0 START:STEP:STOP|LIST [--frames N] [--imax N]\n"
          "           [--tau N] [--seed N] [--threads N] [--float 0|1]\n"
          "           [--fixed-cn short|exact|none] [--float-cn exact|short] [--float-tau N]\n"
          "           [--recover 0..7|table] [--runaway 0|1]\n");
  exit(2);
}

int main(int argc, char **argv) {
  const char *path = NULL;
  double ebn0[POINT_CAP];
  int points = 0;
  run_t run;
  memset(&run, 0, sizeof(run));
  run.frames = 1000;
  run.imax = 8;
  run.tau = 0;
  run.seed = 1;
  run.with_float = 1;
  run.fixed_cn = CN_SHORT;
  run.float_cn = CN_EXACT;
  run.threads = (int)sysconf(_SC_NPROCESSORS_ONLN);
  int recover = -1;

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
      run.frames = atoi(val);
    } else if (!strcmp(opt, "--imax")) {
      run.imax = atoi(val);
    } else if (!strcmp(opt, "--tau")) {
      run.tau = atoi(val);
    } else if (!strcmp(opt, "--seed")) {
      run.seed = strtoull(val, NULL, 10);
    } else if (!strcmp(opt, "--float")) {
      run.with_float = atoi(val);
    } else if (!strcmp(opt, "--fixed-cn")) {
      run.fixed_cn = parse_cn(val, 1);
      if (run.fixed_cn < 0) usage();
    } else if (!strcmp(opt, "--float-cn")) {
      run.float_cn = parse_cn(val, 0);
      if (run.float_cn < 0) usage();
    } else if (!strcmp(opt, "--float-tau")) {
      run.float_tau = atoi(val);
    } else if (!strcmp(opt, "--recover")) {
      if (strcmp(val, "table")) {
        char *end;
        recover = (int)strtol(val, &end, 10);
        if (*end || recover < 0 || recover > 7) usage();
      }
    } else if (!strcmp(opt, "--runaway")) {
      run.runaway = atoi(val);
    } else if (!strcmp(opt, "--threads")) {
      run.threads = atoi(val);
    } else {
      usage();
    }
  }
  if (!path || points < 1 || run.frames < 1 || run.imax < 1 || run.imax > 15) usage();
  if (run.threads < 1) run.threads = (int)sysconf(_SC_NPROCESSORS_ONLN);
  if (run.threads < 1) run.threads = 1;

  run.code = fk_fer_code(path, &run.field, &run.tables);
  if (run.code < 0) return 2;
  int q = fk_chan_code_q(run.code);
  run.recover = recover >= 0 ? recover : fk_chan_code_recover(run.code);
  int m_total = run.tables.mb * run.field.z;
  if (run.tau <= 0) run.tau = m_total;

  static const char *cn_name[] = {"short", "exact", "none"};
  printf("# code %s: q %d, N %d, K %d, rate %.4f, imax %d, tau %d, seed %llu\n", path, q,
         fk_chan_code_n(run.code), fk_chan_code_k(run.code), fk_chan_rate(run.code), run.imax,
         run.tau < m_total ? run.tau : m_total, run.seed);
  printf("# recovery offset %d%s\n", run.recover, recover >= 0 ? "" : ", from the table");
  printf("# fixed cn %s; float cn %s, stop %s\n", cn_name[run.fixed_cn],
         run.with_float ? cn_name[run.float_cn] : "none",
         run.float_tau > 0 ? "on valid layers" : "on the syndrome");
  if (run.float_tau > 0) {
    printf("# float tau %d\n", run.float_tau < m_total ? run.float_tau : m_total);
  }
  printf("# %7s %8s %12s %10s %12s %10s %10s\n", "ebn0_db", "frames", "fer_fixed", "it_fixed",
         "fer_float", "it_float", "conv_fixed");
  fflush(stdout);

  worker_t *workers = calloc(run.threads, sizeof(worker_t));
  pthread_t *ids = calloc(run.threads, sizeof(pthread_t));
  for (int point = 0; point < points; point++) {
    run.point = point;
    run.ebn0 = ebn0[point];
    for (int i = 0; i < run.threads; i++) {
      memset(&workers[i], 0, sizeof(worker_t));
      workers[i].run = &run;
      workers[i].index = i;
      pthread_create(&ids[i], NULL, work, &workers[i]);
    }
    worker_t total;
    memset(&total, 0, sizeof(total));
    for (int i = 0; i < run.threads; i++) {
      pthread_join(ids[i], NULL);
      total.fixed_errors += workers[i].fixed_errors;
      total.fixed_iters += workers[i].fixed_iters;
      total.fixed_converged += workers[i].fixed_converged;
      total.float_errors += workers[i].float_errors;
      total.float_iters += workers[i].float_iters;
      total.fixed_runaway.all += workers[i].fixed_runaway.all;
      total.fixed_runaway.most += workers[i].fixed_runaway.most;
      total.fixed_runaway.worse += workers[i].fixed_runaway.worse;
      total.float_runaway.all += workers[i].float_runaway.all;
      total.float_runaway.most += workers[i].float_runaway.most;
      total.float_runaway.worse += workers[i].float_runaway.worse;
    }
    char fixed_fer[16] = "-", fixed_it[16] = "-", float_fer[16] = "-", float_it[16] = "-";
    char fixed_conv[16] = "-";
    if (run.fixed_cn != CN_NONE) {
      snprintf(fixed_fer, sizeof(fixed_fer), "%.4e", (double)total.fixed_errors / run.frames);
      snprintf(fixed_it, sizeof(fixed_it), "%.3f", (double)total.fixed_iters / run.frames);
      snprintf(fixed_conv, sizeof(fixed_conv), "%ld", total.fixed_converged);
    }
    if (run.with_float) {
      snprintf(float_fer, sizeof(float_fer), "%.4e", (double)total.float_errors / run.frames);
      snprintf(float_it, sizeof(float_it), "%.3f", (double)total.float_iters / run.frames);
    }
    printf("  %7.3f %8d %12s %10s %12s %10s %10s\n", run.ebn0, run.frames, fixed_fer, fixed_it,
           float_fer, float_it, fixed_conv);
    if (run.runaway) {
      if (run.fixed_cn != CN_NONE) {
        printf("#   fixed failed frames: %ld all wrong, %ld over half wrong, %ld worse than the"
               " channel\n",
               total.fixed_runaway.all, total.fixed_runaway.most, total.fixed_runaway.worse);
      }
      if (run.with_float) {
        printf("#   float failed frames: %ld all wrong, %ld over half wrong, %ld worse than the"
               " channel\n",
               total.float_runaway.all, total.float_runaway.most, total.float_runaway.worse);
      }
    }
    fflush(stdout);
  }
  free(workers);
  free(ids);
  return 0;
}
