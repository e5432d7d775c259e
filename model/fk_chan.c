#include "fk_chan.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fk_core.h"
#include "fk_mix.h"

typedef struct {
  int loaded;
  fk_field_t field;
  fk_code_t code;
  int n;
  int m;
  int rank;
  int k;
  int recover;
  /* reduced row echelon form of H, rank x n, and its pivot columns */
  unsigned char *echelon;
  int *pivot;
  int *is_pivot;
  /* optional generator, k x n */
  unsigned char *gen;
} chan_code_t;

static chan_code_t codes[FK_CHAN_CODES];

static chan_code_t *code_at(int code) {
  if (code < 0 || code >= FK_CHAN_CODES || !codes[code].loaded) return NULL;
  return &codes[code];
}

typedef struct {
  uint64_t state;
} rng_t;

static uint64_t rng_next(rng_t *rng) { return fk_mix64_next(&rng->state); }

static void rng_seed(rng_t *rng, unsigned long long seed, unsigned long long stream) {
  rng->state = seed * 0x2545f4914f6cdd1dULL + stream;
  rng_next(rng);
}

static double rng_uniform(rng_t *rng) { return (rng_next(rng) >> 11) * (1.0 / 9007199254740992.0); }

static int rng_below(rng_t *rng, int bound) { return (int)(rng_next(rng) % (unsigned)bound); }

static double rng_gauss(rng_t *rng) {
  double u = rng_uniform(rng);
  double v = rng_uniform(rng);
  if (u < 1e-300) u = 1e-300;
  return sqrt(-2.0 * log(u)) * cos(6.283185307179586 * v);
}

/* json scanning: the value after "key": */
static const char *json_value(const char *text, const char *key) {
  char pattern[64];
  snprintf(pattern, sizeof(pattern), "\"%s\"", key);
  const char *p = strstr(text, pattern);
  if (!p) return NULL;
  p += strlen(pattern);
  while (*p == ' ' || *p == '\t' || *p == '\n' || *p == '\r') p++;
  if (*p != ':') return NULL;
  return p + 1;
}

static int json_int(const char *text, const char *key, int *value) {
  const char *p = json_value(text, key);
  if (!p) return -1;
  char *end;
  long v = strtol(p, &end, 10);
  if (end == p) return -1;
  *value = (int)v;
  return 0;
}

/* integers of a (nested) array, in order; returns the count, or -1 */
static int json_ints(const char *text, const char *key, int *values, int cap) {
  const char *p = json_value(text, key);
  if (!p) return -1;
  while (*p && *p != '[') p++;
  if (!*p) return -1;
  int depth = 0;
  int count = 0;
  while (*p) {
    if (*p == '[') {
      depth++;
      p++;
    } else if (*p == ']') {
      depth--;
      p++;
      if (depth == 0) return count;
    } else if (*p == '-' || (*p >= '0' && *p <= '9')) {
      char *end;
      long v = strtol(p, &end, 10);
      if (count >= cap) return -1;
      values[count++] = (int)v;
      p = end;
    } else {
      p++;
    }
  }
  return -1;
}

static char *read_text(const char *path) {
  FILE *file = fopen(path, "rb");
  if (!file) return NULL;
  fseek(file, 0, SEEK_END);
  long size = ftell(file);
  fseek(file, 0, SEEK_SET);
  char *text = malloc((size_t)size + 1);
  if (text && fread(text, 1, (size_t)size, file) != (size_t)size) {
    free(text);
    text = NULL;
  }
  if (text) text[size] = 0;
  fclose(file);
  return text;
}

static void release(chan_code_t *c) {
  free(c->echelon);
  free(c->pivot);
  free(c->is_pivot);
  free(c->gen);
  memset(c, 0, sizeof(*c));
}

static int row_column(const chan_code_t *c, int m, int j) {
  int z = c->field.z;
  return j * z + (m % z + c->code.shift[m / z][j]) % z;
}

/* gaussian elimination of H over GF(q) */
static int eliminate(chan_code_t *c) {
  int n = c->n;
  int m = c->m;
  const fk_field_t *f = &c->field;
  unsigned char *h = calloc((size_t)m * n, 1);
  c->pivot = malloc(sizeof(int) * m);
  c->is_pivot = calloc(n, sizeof(int));
  if (!h || !c->pivot || !c->is_pivot) {
    free(h);
    return -1;
  }
  for (int row = 0; row < m; row++) {
    for (int j = 0; j < c->code.nb; j++) {
      int col = row_column(c, row, j);
      h[(size_t)row * n + col] = (unsigned char)c->code.mult[col];
    }
  }

  int rank = 0;
  for (int col = 0; col < n && rank < m; col++) {
    int sel = -1;
    for (int row = rank; row < m; row++) {
      if (h[(size_t)row * n + col]) {
        sel = row;
        break;
      }
    }
    if (sel < 0) continue;
    unsigned char *top = h + (size_t)rank * n;
    if (sel != rank) {
      unsigned char *other = h + (size_t)sel * n;
      for (int x = 0; x < n; x++) {
        unsigned char tmp = top[x];
        top[x] = other[x];
        other[x] = tmp;
      }
    }
    int scale = f->inv[top[col]];
    for (int x = 0; x < n; x++) top[x] = f->mul[scale][top[x]];
    for (int row = 0; row < m; row++) {
      unsigned char *line = h + (size_t)row * n;
      if (row == rank || !line[col]) continue;
      int factor = line[col];
      for (int x = 0; x < n; x++) line[x] ^= f->mul[factor][top[x]];
    }
    c->pivot[rank] = col;
    c->is_pivot[col] = 1;
    rank++;
  }
  c->rank = rank;
  c->k = n - rank;
  c->echelon = h;
  return 0;
}

int fk_chan_code_load(const char *path) {
  int slot = 0;
  while (slot < FK_CHAN_CODES && codes[slot].loaded) slot++;
  if (slot == FK_CHAN_CODES) return -1;

  char *text = read_text(path);
  if (!text) {
    fprintf(stderr, "fk_chan: cannot read %s\n", path);
    return -1;
  }

  chan_code_t *c = &codes[slot];
  memset(c, 0, sizeof(*c));
  int q = 0, z = 0, nb = 0, mb = 0, k = -1;
  int shift[FK_MB_CAP * FK_NB_CAP];
  int ok = json_int(text, "q", &q) == 0 && json_int(text, "z", &z) == 0 &&
           json_int(text, "nb", &nb) == 0 && json_int(text, "mb", &mb) == 0 &&
           fk_field_init(&c->field, q) == 0 && z == c->field.z && nb >= 1 &&
           nb <= c->field.nb_max && mb >= 1 && mb <= FK_MB_CAP;
  if (ok) {
    c->code.nb = nb;
    c->code.mb = mb;
    c->n = nb * z;
    c->m = mb * z;
    ok = json_ints(text, "shift", shift, FK_MB_CAP * FK_NB_CAP) == nb * mb &&
         json_ints(text, "mult", c->code.mult, FK_N_CAP) == c->n;
  }
  if (ok) {
    for (int b = 0; b < mb; b++) {
      for (int j = 0; j < nb; j++) {
        c->code.shift[b][j] = shift[b * nb + j];
        ok &= shift[b * nb + j] >= 0 && shift[b * nb + j] < z;
      }
    }
    for (int n = 0; n < c->n; n++) ok &= c->code.mult[n] >= 1 && c->code.mult[n] < q;
  }
  if (ok && json_value(text, "recover_offset")) {
    ok = json_int(text, "recover_offset", &c->recover) == 0 && c->recover >= 0 &&
         c->recover <= 7;
  }
  if (ok) ok = eliminate(c) == 0;
  if (ok && json_int(text, "k", &k) == 0 && k != c->k) {
    fprintf(stderr, "fk_chan: %s gives k = %d, elimination finds %d\n", path, k, c->k);
    ok = 0;
  }
  free(text);
  if (!ok) {
    fprintf(stderr, "fk_chan: bad code table %s\n", path);
    release(c);
    return -1;
  }
  c->loaded = 1;
  return slot;
}

int fk_chan_code_load_gen(int code, const char *path) {
  chan_code_t *c = code_at(code);
  if (!c) return -1;
  FILE *file = fopen(path, "r");
  if (!file) return -1;

  int q = 0, n = 0, k = 0;
  char line[256];
  long header = -1;
  while (fgets(line, sizeof(line), file)) {
    if (line[0] == '#') continue;
    if (sscanf(line, "%d %d %d", &q, &n, &k) == 3) header = 0;
    break;
  }
  int ok = header == 0 && q == c->field.q && n == c->n && k == c->k;
  unsigned char *gen = ok ? malloc((size_t)k * n) : NULL;
  ok = ok && gen;
  for (long i = 0; ok && i < (long)k * n; i++) {
    int v;
    ok = fscanf(file, "%d", &v) == 1 && v >= 0 && v < q;
    if (ok) gen[i] = (unsigned char)v;
  }
  fclose(file);
  if (!ok) {
    free(gen);
    fprintf(stderr, "fk_chan: bad generator %s\n", path);
    return -1;
  }
  free(c->gen);
  c->gen = gen;
  return 0;
}

int fk_chan_code_q(int code) { return code_at(code) ? codes[code].field.q : 0; }
int fk_chan_code_z(int code) { return code_at(code) ? codes[code].field.z : 0; }
int fk_chan_code_nb(int code) { return code_at(code) ? codes[code].code.nb : 0; }
int fk_chan_code_mb(int code) { return code_at(code) ? codes[code].code.mb : 0; }
int fk_chan_code_n(int code) { return code_at(code) ? codes[code].n : 0; }
int fk_chan_code_k(int code) { return code_at(code) ? codes[code].k : 0; }

int fk_chan_code_shift(int code, int b, int j) {
  chan_code_t *c = code_at(code);
  if (!c || b < 0 || b >= c->code.mb || j < 0 || j >= c->code.nb) return 0;
  return c->code.shift[b][j];
}

int fk_chan_code_recover(int code) {
  chan_code_t *c = code_at(code);
  return c ? c->recover : 0;
}

int fk_chan_code_mult(int code, int n) {
  chan_code_t *c = code_at(code);
  if (!c || n < 0 || n >= c->n) return 0;
  return c->code.mult[n];
}

int fk_chan_code_beats(int code) {
  chan_code_t *c = code_at(code);
  if (!c) return 0;
  return c->field.q == 32 ? (c->n + 3) / 4 : c->n;
}

int fk_chan_code_beat_words(int code) {
  chan_code_t *c = code_at(code);
  if (!c) return 0;
  return c->field.q == 32 ? 4 : 12;
}

int fk_chan_code_dec_beats(int code) {
  chan_code_t *c = code_at(code);
  if (!c) return 0;
  int per_beat = c->field.q == 32 ? 25 : 21;
  return (c->n + per_beat - 1) / per_beat;
}

void fk_chan_code_tables(int code, int *shift, int *mult) {
  chan_code_t *c = code_at(code);
  if (!c) return;
  for (int b = 0; b < FK_MB_CAP; b++) {
    for (int j = 0; j < FK_NB_CAP; j++) {
      int used = b < c->code.mb && j < c->code.nb;
      shift[b * FK_NB_CAP + j] = used ? c->code.shift[b][j] : 0;
    }
  }
  for (int n = 0; n < c->n; n++) mult[n] = c->code.mult[n];
}

int fk_chan_syndrome(int code, const int *x) {
  chan_code_t *c = code_at(code);
  if (!c) return -1;
  int failing = 0;
  for (int row = 0; row < c->m; row++) {
    int sum = 0;
    for (int j = 0; j < c->code.nb; j++) {
      int col = row_column(c, row, j);
      sum ^= c->field.mul[c->code.mult[col]][x[col] & (c->field.q - 1)];
    }
    failing += sum != 0;
  }
  return failing;
}

void fk_chan_zero_codeword(int code, int *x) {
  chan_code_t *c = code_at(code);
  if (!c) return;
  for (int n = 0; n < c->n; n++) x[n] = 0;
}

void fk_chan_random_codeword(int code, int seed, int *x) {
  chan_code_t *c = code_at(code);
  if (!c) return;
  const fk_field_t *f = &c->field;
  int n_total = c->n;
  rng_t rng;
  rng_seed(&rng, (unsigned long long)(unsigned)seed, 1);

  if (c->gen) {
    for (int n = 0; n < n_total; n++) x[n] = 0;
    for (int i = 0; i < c->k; i++) {
      int u = rng_below(&rng, f->q);
      const unsigned char *g = c->gen + (size_t)i * n_total;
      for (int n = 0; n < n_total; n++) x[n] ^= f->mul[u][g[n]];
    }
    return;
  }

  /* free symbols at random, pivot symbols from the echelon rows */
  for (int n = 0; n < n_total; n++) x[n] = c->is_pivot[n] ? 0 : rng_below(&rng, f->q);
  for (int row = 0; row < c->rank; row++) {
    const unsigned char *line = c->echelon + (size_t)row * n_total;
    int sum = 0;
    for (int n = 0; n < n_total; n++) {
      if (!c->is_pivot[n] && line[n]) sum ^= f->mul[line[n]][x[n]];
    }
    x[c->pivot[row]] = sum;
  }
}

static int round_clamp(double v, int low, int high) {
  double r = floor(v + 0.5);
  if (r < low) return low;
  if (r > high) return high;
  return (int)r;
}

double fk_chan_rate(int code) {
  chan_code_t *c = code_at(code);
  return c ? (double)c->k / c->n : 0.0;
}

void fk_chan_awgn_real(int code, const int *x, double ebn0_db, unsigned long long seed,
                       int *chan, double *llr) {
  chan_code_t *c = code_at(code);
  if (!c) return;
  int q = c->field.q;
  int bits = c->field.width;
  double rate = (double)c->k / c->n;
  double ebn0 = pow(10.0, ebn0_db / 10.0);
  rng_t rng;
  rng_seed(&rng, seed, 2);

  if (q == 32) {
    /* bpsk, unit energy per coded bit */
    double sigma2 = 1.0 / (2.0 * rate * ebn0);
    double sigma = sqrt(sigma2);
    for (int n = 0; n < c->n; n++) {
      for (int k = 0; k < bits; k++) {
        double y = (((x[n] >> k) & 1) ? -1.0 : 1.0) + sigma * rng_gauss(&rng);
        double l = 2.0 * y / sigma2;
        chan[n * 5 + k] = round_clamp(l * FK_CHAN_GF32_SCALE / 1000.0, -31, 31);
        if (llr) llr[n * 5 + k] = l;
      }
    }
  } else {
    /* coherent 64-ary orthogonal signalling, unit symbol energy */
    double n0 = 1.0 / (bits * rate * ebn0);
    double sigma = sqrt(n0 / 2.0);
    for (int n = 0; n < c->n; n++) {
      double metric[FK_Q_CAP];
      double top = -1e300;
      for (int a = 0; a < q; a++) {
        double corr = (a == x[n] ? 1.0 : 0.0) + sigma * rng_gauss(&rng);
        metric[a] = 2.0 * corr / n0;
        if (metric[a] > top) top = metric[a];
        chan[n * 64 + a] =
            round_clamp(metric[a] * FK_CHAN_GF64_SCALE / 1000.0 + FK_CHAN_GF64_OFFSET, 0, 63);
      }
      if (llr) {
        for (int a = 0; a < q; a++) llr[n * 64 + a] = top - metric[a];
      }
    }
  }
}

void fk_chan_awgn(int code, const int *x, int ebn0_mdb, int seed, int *chan) {
  fk_chan_awgn_real(code, x, ebn0_mdb / 1000.0, (unsigned long long)(unsigned)seed, chan, NULL);
}

void fk_chan_clean(int code, const int *x, int *chan) {
  chan_code_t *c = code_at(code);
  if (!c) return;
  for (int n = 0; n < c->n; n++) {
    if (c->field.q == 32) {
      for (int k = 0; k < 5; k++) chan[n * 5 + k] = ((x[n] >> k) & 1) ? -31 : 31;
    } else {
      for (int a = 0; a < 64; a++) chan[n * 64 + a] = a == x[n] ? 63 : 0;
    }
  }
}

void fk_chan_random_values(int code, int seed, int *chan) {
  chan_code_t *c = code_at(code);
  if (!c) return;
  rng_t rng;
  rng_seed(&rng, (unsigned long long)(unsigned)seed, 3);
  int per_symbol = c->field.q == 32 ? 5 : 64;
  for (int i = 0; i < c->n * per_symbol; i++) {
    int v = rng_below(&rng, 64);
    chan[i] = c->field.q == 32 ? v - 32 : v;
  }
}

static void put_bits(int *words, int pos, int width, int value) {
  for (int i = 0; i < width; i++) {
    int bit = pos + i;
    unsigned mask = 1u << (bit & 31);
    unsigned word = (unsigned)words[bit >> 5];
    word = ((value >> i) & 1) ? (word | mask) : (word & ~mask);
    words[bit >> 5] = (int)word;
  }
}

void fk_chan_beat(int code, const int *chan, int beat, int *words) {
  chan_code_t *c = code_at(code);
  if (!c) return;
  if (c->field.q == 32) {
    for (int w = 0; w < 4; w++) words[w] = 0;
    for (int i = 0; i < 4; i++) {
      int n = beat * 4 + i;
      if (n >= c->n) break;
      for (int k = 0; k < 5; k++) put_bits(words, 30 * i + 6 * k, 6, chan[n * 5 + k] & 63);
    }
  } else {
    for (int w = 0; w < 12; w++) words[w] = 0;
    if (beat >= c->n) return;
    for (int a = 0; a < 64; a++) put_bits(words, 6 * a, 6, chan[beat * 64 + a] & 63);
  }
}

int fk_chan_pack(int code, const int *chan, int *words) {
  int beats = fk_chan_code_beats(code);
  int per_beat = fk_chan_code_beat_words(code);
  for (int beat = 0; beat < beats; beat++) fk_chan_beat(code, chan, beat, words + beat * per_beat);
  return beats;
}

int fk_chan_pack_decisions(int code, const int *dec, int *words) {
  chan_code_t *c = code_at(code);
  if (!c) return 0;
  int per_beat = c->field.q == 32 ? 25 : 21;
  int width = c->field.width;
  int beats = fk_chan_code_dec_beats(code);
  for (int i = 0; i < beats * 4; i++) words[i] = 0;
  for (int n = 0; n < c->n; n++) {
    put_bits(words + (n / per_beat) * 4, width * (n % per_beat), width, dec[n] & (c->field.q - 1));
  }
  return beats;
}

void fk_chan_status(int seq, int slot, int converged, int err_len, int err_slot, int iters,
                    int layer, int *words) {
  for (int w = 0; w < 4; w++) words[w] = 0;
  put_bits(words, 0, 16, seq);
  put_bits(words, 16, 1, slot);
  put_bits(words, 17, 1, converged);
  put_bits(words, 18, 1, err_len);
  put_bits(words, 19, 1, err_slot);
  put_bits(words, 20, 4, iters);
  put_bits(words, 24, 12, layer);
}
