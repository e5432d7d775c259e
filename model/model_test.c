#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fk_chan.h"
#include "fk_core.h"
#include "fk_mix.h"
#include "fk_model.h"

static int passed;
static int failed;

static void check(int ok, const char *fmt, ...) {
  va_list args;
  va_start(args, fmt);
  printf("%s ", ok ? "PASS" : "FAIL");
  vprintf(fmt, args);
  printf("\n");
  va_end(args);
  if (ok) {
    passed++;
  } else {
    failed++;
  }
}

static int same(const int *a, const int *b, int count) {
  for (int i = 0; i < count; i++) {
    if (a[i] != b[i]) return 0;
  }
  return 1;
}

static void field_tests(void) {
  fk_field_t f;
  fk_field_init(&f, 32);
  int ok = f.exp[5] == 0x05 && f.mul[2][16] == 0x05;
  for (int a = 1; a < 32; a++) ok &= f.mul[a][f.inv[a]] == 1;
  check(ok, "gf32 field: alpha^5 = x^2 + 1, inverses");

  fk_field_init(&f, 64);
  ok = f.exp[6] == 0x1b && f.mul[2][32] == 0x1b;
  for (int a = 1; a < 64; a++) ok &= f.mul[a][f.inv[a]] == 1;
  check(ok, "gf64 field: alpha^6 = x^4 + x^3 + x + 1, inverses");
}

static void channel_tests(void) {
  fk_field_t f;
  int ly[FK_Q_CAP];

  fk_field_init(&f, 32);
  int lambda[5] = {5, -3, -32, 0, 10};
  fk_channel_llr(&f, lambda, 1, ly);
  check(ly[6] == 0 && ly[7] == 5 && ly[0] == 34 && ly[31] == 15 && ly[4] == 3,
        "gf32 channel LLR, -32 taken as -31");
  fk_channel_llr(&f, lambda, 2, ly);
  check(ly[12] == 0 && ly[27] == 15, "gf32 channel LLR multiplied by alpha");
  int strong[5] = {-31, -31, -31, -31, -31};
  fk_channel_llr(&f, strong, 1, ly);
  check(ly[31] == 0 && ly[0] == 127 && ly[1] == 124, "gf32 channel LLR saturates at 127");

  fk_field_init(&f, 64);
  int mu[64];
  for (int a = 0; a < 64; a++) mu[a] = 10;
  mu[5] = 40;
  mu[9] = 12;
  fk_channel_llr(&f, mu, 1, ly);
  check(ly[5] == 0 && ly[9] == 28 && ly[0] == 30, "gf64 channel LLR, max minus metric");
  fk_channel_llr(&f, mu, 2, ly);
  check(ly[10] == 0 && ly[18] == 28, "gf64 channel LLR multiplied by alpha");
}

/* one check-node case: lanes default to 47, a list of (lane, e, value) overrides */
typedef struct {
  const char *name;
  int q;
  int nb;
  int zref[4];
  int overrides[16][3];
  int theta;
  int entries[8][5];
  int zstar[4];
} cn_case_t;

static const cn_case_t cn_cases[] = {
    {"gf32 check node, illegal (2, 1) with p_1 = p_2",
     32,
     4,
     {1, 4, 7, 3},
     {{1, 3, 2}, {1, 5, 4}, {2, 3, 6}, {2, 9, 7}, {2, 6, 20}, {3, 12, 9}, {0, 6, 30}, {-1}},
     1,
     {{3, 2, 6, 1, 1}, {5, 4, 47, 1, 1}, {9, 7, 47, 2, 2}, {12, 9, 47, 3, 3}},
     {0, 5, 6, 2}},
    {"gf32 check node, candidate 3 repeats the symbol of (2, 1)",
     32,
     4,
     {0, 0, 0, 0},
     {{0, 1, 3}, {1, 2, 5}, {2, 3, 8}, {2, 1, 6}, {3, 7, 10}, {3, 2, 12}, {-1}},
     0,
     {{1, 3, 6, 0, 0}, {2, 5, 12, 1, 1}, {3, 5, 8, 1, 0}, {7, 10, 47, 3, 3}},
     {0, 0, 0, 0}},
    {"gf32 check node, ties in m1 and in lane",
     32,
     4,
     {2, 2, 9, 9},
     {{2, 4, 1}, {0, 4, 1}, {1, 8, 1}, {-1}},
     0,
     {{4, 1, 1, 0, 0}, {8, 1, 47, 1, 1}, {12, 1, 47, 1, 0}, {1, 47, 47, 0, 0}},
     {2, 2, 9, 9}},
    {"gf64 check node, (3, 1) and (3, 2) repeat one-deviation symbols",
     64,
     4,
     {1, 2, 4, 8},
     {{0, 1, 2}, {1, 2, 3}, {2, 3, 4}, {3, 4, 5}, {0, 8, 6}, {1, 16, 7}, {2, 32, 8}, {3, 9, 9},
      {-1}},
     15,
     {{1, 2, 47, 0, 0},
      {2, 3, 47, 1, 1},
      {3, 3, 4, 1, 0},
      {4, 5, 47, 3, 3},
      {8, 6, 47, 0, 0},
      {16, 7, 47, 1, 1},
      {32, 8, 47, 2, 2},
      {9, 9, 47, 3, 3}},
     {14, 13, 11, 7}},
    {"gf64 check node, all two-deviation candidates illegal",
     64,
     4,
     {0, 0, 0, 0},
     {{0, 1, 2}, {0, 2, 3}, {0, 4, 4}, {1, 8, 5}, {2, 16, 6}, {3, 32, 7}, {1, 3, 8}, {2, 5, 9},
      {-1}},
     0,
     {{1, 2, 47, 0, 0},
      {2, 3, 47, 0, 0},
      {4, 4, 47, 0, 0},
      {8, 5, 47, 1, 1},
      {16, 6, 47, 2, 2},
      {32, 7, 47, 3, 3},
      {3, 8, 47, 1, 1},
      {5, 9, 47, 2, 2}},
     {0, 0, 0, 0}},
};

static void check_node_tests(void) {
  for (size_t c = 0; c < sizeof(cn_cases) / sizeof(cn_cases[0]); c++) {
    const cn_case_t *t = &cn_cases[c];
    int l = t->q == 32 ? 4 : 8;
    static int v2c[FK_NB_CAP * FK_Q_CAP];
    int zref[FK_NB_CAP] = {0};
    for (int j = 0; j < t->nb; j++) {
      zref[j] = t->zref[j];
      v2c[j * FK_Q_CAP] = 0;
      for (int e = 1; e < t->q; e++) v2c[j * FK_Q_CAP + e] = 47;
    }
    for (int i = 0; i < 16 && t->overrides[i][0] >= 0; i++) {
      v2c[t->overrides[i][0] * FK_Q_CAP + t->overrides[i][1]] = t->overrides[i][2];
    }

    fk_model_init(t->q);
    int theta = -1, sym[FK_L_CAP], intr[FK_L_CAP], extr[FK_L_CAP], pa[FK_L_CAP], pb[FK_L_CAP];
    int zstar[FK_NB_CAP];
    fk_model_check_node(t->nb, v2c, zref, &theta, sym, intr, extr, pa, pb, zstar);
    int ok = theta == t->theta;
    for (int i = 0; i < l; i++) {
      ok &= sym[i] == t->entries[i][0] && intr[i] == t->entries[i][1] &&
            extr[i] == t->entries[i][2] && pa[i] == t->entries[i][3] && pb[i] == t->entries[i][4];
    }
    for (int j = 0; j < t->nb; j++) ok &= zstar[j] == t->zstar[j];
    int nb_max = t->q == 32 ? 30 : 16;
    for (int j = t->nb; j < nb_max; j++) ok &= zstar[j] == 0;
    check(ok, "%s", t->name);
  }
}

static void recovery_tests(void) {
  fk_field_t f;
  fk_field_init(&f, 32);
  fk_msg_t msg;
  memset(&msg, 0, sizeof(msg));
  int entries[4][5] = {{1, 3, 6, 0, 0}, {2, 5, 12, 1, 0}, {3, 5, 8, 1, 0}, {7, 10, 47, 3, 3}};
  for (int i = 0; i < 4; i++) {
    msg.sym[i] = entries[i][0];
    msg.intr[i] = entries[i][1];
    msg.extr[i] = entries[i][2];
    msg.pos_a[i] = entries[i][3];
    msg.pos_b[i] = entries[i][4];
  }
  msg.zstar[0] = 4;
  msg.zstar[1] = 0;

  int r[FK_Q_CAP];
  fk_c2v_core(&f, &msg, 0, 0, r);
  int ok = r[4] == 0 && r[5] == 6 && r[6] == 12 && r[7] == 8 && r[3] == 10 && r[0] == 10 &&
           r[31] == 10;
  fk_c2v_core(&f, &msg, 1, 0, r);
  ok &= r[0] == 0 && r[1] == 3 && r[2] == 12 && r[3] == 8 && r[7] == 10 && r[4] == 10;
  msg.zstar[3] = 0;
  fk_c2v_core(&f, &msg, 3, 0, r);
  ok &= r[0] == 0 && r[7] == 47 && r[9] == 47 && r[31] == 47;
  check(ok, "C2V recovery, E on pa and pb lanes, I elsewhere, entry L's value outside");

  /* offset 2: I_L + 2 on every lane, E_L where smaller on pa_L and pb_L */
  msg.zstar[3] = 4;
  fk_c2v_core(&f, &msg, 0, 2, r);
  ok = r[4] == 0 && r[5] == 6 && r[6] == 12 && r[7] == 8 && r[3] == 10 && r[0] == 12 &&
       r[31] == 12;
  fk_c2v_core(&f, &msg, 1, 2, r);
  ok &= r[0] == 0 && r[1] == 3 && r[3] == 8 && r[7] == 10 && r[4] == 12;
  msg.zstar[3] = 0;
  fk_c2v_core(&f, &msg, 3, 2, r);
  ok &= r[0] == 0 && r[7] == 47 && r[9] == 12 && r[31] == 12;
  msg.extr[3] = 11;
  fk_c2v_core(&f, &msg, 3, 2, r);
  ok &= r[7] == 11 && r[9] == 11 && r[31] == 11;
  fk_c2v_core(&f, &msg, 3, 0, r);
  ok &= r[9] == 11;
  check(ok, "C2V recovery gf32 offset 2, I_L + 2 outside the entries, E_L below it on pa_L and pb_L");

  /* saturation at 63 */
  msg.intr[3] = 58;
  msg.extr[3] = 63;
  fk_c2v_core(&f, &msg, 0, 7, r);
  ok = r[3] == 58 && r[0] == 63 && r[31] == 63;
  fk_c2v_core(&f, &msg, 3, 7, r);
  ok &= r[7] == 63 && r[9] == 63;
  fk_c2v_core(&f, &msg, 0, 5, r);
  ok &= r[0] == 63;
  fk_c2v_core(&f, &msg, 0, 4, r);
  ok &= r[0] == 62;
  check(ok, "C2V recovery offset 4, 5 and 7, saturated at 63");

  /* gf64, offset 1 */
  fk_field_init(&f, 64);
  memset(&msg, 0, sizeof(msg));
  for (int i = 0; i < 8; i++) {
    msg.sym[i] = i + 1;
    msg.intr[i] = 2 * i;
    msg.extr[i] = 2 * i + 5;
    msg.pos_a[i] = i;
    msg.pos_b[i] = i == 7 ? 5 : i;
  }
  fk_c2v_core(&f, &msg, 0, 1, r);
  ok = r[0] == 0 && r[1] == 5 && r[8] == 14 && r[9] == 15 && r[63] == 15;
  fk_c2v_core(&f, &msg, 7, 1, r);
  ok &= r[8] == 19 && r[9] == 15 && r[63] == 15;
  fk_c2v_core(&f, &msg, 5, 1, r);
  ok &= r[6] == 15 && r[8] == 19 && r[40] == 15;
  msg.extr[7] = 14;
  fk_c2v_core(&f, &msg, 5, 1, r);
  ok &= r[8] == 14 && r[40] == 14;
  fk_c2v_core(&f, &msg, 0, 1, r);
  ok &= r[9] == 15;
  fk_c2v_core(&f, &msg, 0, 0, r);
  ok &= r[9] == 14 && r[63] == 14;
  check(ok, "C2V recovery gf64 offset 1, I_L + 1 outside the entries, E_L below it on pa_L and pb_L");
}

static void conv_tests(void) {
  int ok = 1;
  unsigned state = 12345;
  for (int trial = 0; trial < 400 && ok; trial++) {
    int q = trial % 2 ? 64 : 32;
    float a[FK_Q_CAP], b[FK_Q_CAP], fast[FK_Q_CAP];
    for (int e = 0; e < q; e++) {
      state = state * 1103515245u + 12345u;
      a[e] = (float)((state >> 16) % (trial % 3 ? 48 : 6));
      state = state * 1103515245u + 12345u;
      b[e] = (float)((state >> 16) % (trial % 3 ? 48 : 6)) * 0.75f;
    }
    fk_minmax_conv(q, a, b, fast);
    for (int e = 0; e < q; e++) {
      float best = 1e30f;
      for (int e1 = 0; e1 < q; e1++) {
        float v = a[e1] > b[e ^ e1] ? a[e1] : b[e ^ e1];
        if (v < best) best = v;
      }
      ok &= best == fast[e];
    }
  }
  check(ok, "min-max convolution against the exhaustive sum");
}

static void pack_tests(void) {
  int code = fk_chan_code_load("codes/small32.json");
  if (code < 0) {
    check(0, "pack tests: codes/small32.json loads");
    return;
  }
  static int chan[FK_CHAN_LEN_CAP];
  memset(chan, 0, sizeof(chan));
  chan[1 * 5 + 2] = -1;
  chan[3 * 5 + 4] = -32;
  chan[5 * 5 + 0] = 21;
  int words[4];
  fk_chan_beat(code, chan, 0, words);
  check(words[0] == 0 && words[1] == 0xfc00 && words[2] == 0 && words[3] == 0x00800000,
        "gf32 input beat: lambda_b of symbol 4k + i at bit 30i + 6b");
  fk_chan_beat(code, chan, 1, words);
  check((unsigned)words[0] == (1u << 30) && words[1] == 5 && words[2] == 0,
        "gf32 input beat: symbol 5 straddles a word");
  static int all[FK_CHAN_WORDS_CAP];
  int beats = fk_chan_pack(code, chan, all);
  check(beats == 31 && fk_chan_code_beats(code) == 31 && all[1] == 0xfc00 && all[5] == 5,
        "gf32 frame packs into ceil(N / 4) beats");

  int dec[FK_N_CAP] = {0};
  dec[0] = 31;
  dec[24] = 1;
  dec[25] = 17;
  static int out[FK_CHAN_DEC_WORDS_CAP * 4];
  int dec_beats = fk_chan_pack_decisions(code, dec, out);
  check(dec_beats == 5 && out[0] == 31 && out[3] == (1 << (120 - 96)) && out[4] == 17,
        "gf32 decision beats: 25 decisions of 5 bits");

  int status[4];
  fk_chan_status(0x1234, 1, 1, 0, 0, 3, 0x123, status);
  check(status[0] == 0x23331234 && status[1] == 1 && status[2] == 0 && status[3] == 0,
        "status word fields");

  int code64 = fk_chan_code_load("codes/small64.json");
  if (code64 < 0) {
    check(0, "pack tests: codes/small64.json loads");
    return;
  }
  memset(chan, 0, sizeof(chan));
  chan[64 * 2 + 5] = 63;
  chan[64 * 2 + 63] = 1;
  int words64[12];
  fk_chan_beat(code64, chan, 2, words64);
  check((unsigned)words64[0] == (3u << 30) && words64[1] == 15 && words64[11] == (1 << 26) &&
            fk_chan_code_beats(code64) == 252 && fk_chan_code_beat_words(code64) == 12,
        "gf64 input beat: mu(a) at bit 6a");
  memset(dec, 0, sizeof(dec));
  dec[0] = 63;
  dec[20] = 1;
  dec[21] = 5;
  dec_beats = fk_chan_pack_decisions(code64, dec, out);
  check(dec_beats == 12 && out[0] == 63 && out[3] == (1 << (120 - 96)) && out[4] == 5,
        "gf64 decision beats: 21 decisions of 6 bits");
}

static void load_model_code(int code, int slot) {
  int shift[FK_MB_CAP * FK_NB_CAP];
  static int mult[FK_N_CAP];
  fk_chan_code_tables(code, shift, mult);
  fk_model_set_code(slot, fk_chan_code_nb(code), fk_chan_code_mb(code), shift, mult);
  fk_model_set_recover(slot, fk_chan_code_recover(code));
}

/* a copy of codes/small32.json with the key set to value, or without it */
static int load_with_offset(const char *work, const char *value) {
  FILE *in = fopen("codes/small32.json", "r");
  if (!in) return -1;
  char path[512];
  snprintf(path, sizeof(path), "%s/recover_%s.json", work, value ? value : "none");
  FILE *out = fopen(path, "w");
  if (!out) {
    fclose(in);
    return -1;
  }
  char line[8192];
  int first = 1;
  while (fgets(line, sizeof(line), in)) {
    fputs(line, out);
    if (first && value) fprintf(out, "  \"recover_offset\": %s,\n", value);
    first = 0;
  }
  fclose(in);
  fclose(out);
  return fk_chan_code_load(path);
}

static void offset_table_tests(const char *work) {
  int none = load_with_offset(work, NULL);
  int three = load_with_offset(work, "3");
  int eight = load_with_offset(work, "8");
  int negative = load_with_offset(work, "-1");
  check(none >= 0 && three >= 0 && eight < 0 && negative < 0 && fk_chan_code_recover(none) == 0 &&
            fk_chan_code_recover(three) == 3,
        "recover_offset: absent reads 0, 3 is kept, 8 and -1 are refused");
  if (three < 0) return;

  /* the slot's offset reaches the decoder and a new code clears it */
  fk_field_t field;
  fk_code_t tables;
  memset(&tables, 0, sizeof(tables));
  fk_field_init(&field, 32);
  int shift[FK_MB_CAP * FK_NB_CAP];
  tables.nb = fk_chan_code_nb(three);
  tables.mb = fk_chan_code_mb(three);
  fk_chan_code_tables(three, shift, tables.mult);
  for (int b = 0; b < FK_MB_CAP; b++) {
    for (int j = 0; j < FK_NB_CAP; j++) tables.shift[b][j] = shift[b * FK_NB_CAP + j];
  }
  static int x[FK_N_CAP], chan[FK_CHAN_LEN_CAP], dec[FK_N_CAP], want[FK_N_CAP],
      plain[FK_N_CAP];
  fk_status_t status, plain_status;
  int differ = 0, agree = 1;
  fk_model_init(32);
  for (int f = 0; f < 20; f++) {
    fk_chan_random_codeword(three, 40 + f, x);
    fk_chan_awgn(three, x, 3500, 40 + f, chan);
    fk_decode_opt(&field, &tables, 3, 8, 93, NULL, chan, NULL, want, &status);
    fk_decode_opt(&field, &tables, 0, 8, 93, NULL, chan, NULL, plain, &plain_status);
    differ += status.term_layer != plain_status.term_layer || !same(want, plain, 124);

    load_model_code(three, 2);
    int handle = fk_model_decode(2, 8, 93, chan);
    int term, iters, conv;
    fk_model_result(handle, dec, &term, &iters, &conv);
    agree &= handle >= 0 && term == status.term_layer && same(dec, want, 124);
    fk_model_free(handle);

    load_model_code(none, 2);
    handle = fk_model_decode(2, 8, 93, chan);
    fk_model_result(handle, dec, &term, &iters, &conv);
    agree &= handle >= 0 && term == plain_status.term_layer && same(dec, plain, 124);
    fk_model_free(handle);
  }
  check(agree && differ > 0 && fk_decode_opt(&field, &tables, 8, 8, 93, NULL, chan, NULL, dec,
                                             &status) == -1,
        "slot offset from the table reaches the decoder (%d of 20 frames change), 8 refused",
        differ);
}

/* per-layer invariants of a decoded frame */
static int trace_ok(int code, int handle, const char **why) {
  int q = fk_chan_code_q(code);
  int z = fk_chan_code_z(code);
  int nb = fk_chan_code_nb(code);
  int l = q == 32 ? 4 : 8;
  int nb_max = q == 32 ? 30 : 16;
  int m_total = fk_chan_code_mb(code) * z;
  int layers = fk_model_layers(handle);

  for (int k = 0; k < layers; k++) {
    int theta, sym[FK_L_CAP], intr[FK_L_CAP], extr[FK_L_CAP], pa[FK_L_CAP], pb[FK_L_CAP];
    int zstar[FK_NB_CAP];
    fk_model_cn(handle, k, &theta, sym, intr, extr, pa, pb, zstar);
    for (int i = 0; i < l; i++) {
      if (sym[i] < 1 || sym[i] >= q || intr[i] > extr[i] || extr[i] > 47 ||
          intr[i] > extr[l - 1] || pa[i] >= nb || pb[i] >= nb) {
        *why = "entry out of range";
        return 0;
      }
      if (i > 0 && intr[i] < intr[i - 1]) {
        *why = "intrinsic values out of order";
        return 0;
      }
      for (int h = 0; h < i; h++) {
        if (sym[h] == sym[i]) {
          *why = "repeated entry symbol";
          return 0;
        }
      }
    }
    for (int j = nb; j < nb_max; j++) {
      if (zstar[j]) {
        *why = "z* nonzero on a disabled lane";
        return 0;
      }
    }

    int row = k % m_total;
    for (int j = 0; j < nb; j++) {
      int addr, zref, llr[FK_Q_CAP];
      fk_model_llr(handle, k, j, &addr, &zref, llr);
      if (addr != (row % z + fk_chan_code_shift(code, row / z, j)) % z) {
        *why = "lane address";
        return 0;
      }
      if ((zref ^ theta) != zstar[j]) {
        *why = "z* is not z_j + theta";
        return 0;
      }
      int low = 127;
      for (int a = 0; a < q; a++) low = llr[a] < low ? llr[a] : low;
      if (theta == 0 && llr[zref] != low) {
        *why = "theta = 0 but z_j is not minimal";
        return 0;
      }
    }

    int d = fk_model_issue_offset(handle, k);
    int prev = k ? fk_model_issue_offset(handle, k - 1) : -1;
    int step = d - prev;
    int boundary = k >= z && k % z == 0;
    if (step < 1 || step > 7 || (step > 1 && !boundary)) {
      *why = "issue offset step";
      return 0;
    }
  }
  return 1;
}

/* symbols whose channel hard decision is wrong */
static int hard_errors(int q, int n_total, const int *x, const int *chan) {
  int wrong = 0;
  for (int n = 0; n < n_total; n++) {
    int guess = 0;
    if (q == 32) {
      for (int k = 0; k < 5; k++) guess |= (chan[n * 5 + k] < 0) << k;
    } else {
      for (int a = 1; a < 64; a++) guess = chan[n * 64 + a] > chan[n * 64 + guess] ? a : guess;
    }
    wrong += guess != x[n];
  }
  return wrong;
}

static void decode_tests(const char *path, const char *gen, const char *work) {
  int code = fk_chan_code_load(path);
  if (code < 0) {
    check(0, "%s loads", path);
    return;
  }
  int q = fk_chan_code_q(code);
  int z = fk_chan_code_z(code);
  int n_total = fk_chan_code_n(code);
  int m_total = fk_chan_code_mb(code) * z;
  /* mild noise: a few wrong channel symbols a frame */
  int ebn0_mdb = fk_chan_rate(code) < 0.5 ? 10000 : 6000;
  const char *base = strrchr(path, '/') ? strrchr(path, '/') + 1 : path;

  fk_model_init(q);
  load_model_code(code, 1);

  char dump_path[512];
  snprintf(dump_path, sizeof(dump_path), "%s/%s.dec", work, base);
  FILE *dump = fopen(dump_path, "w");
  if (!dump) {
    check(0, "%s: decision dump opens", base);
    return;
  }

  static int x[FK_N_CAP], dec[FK_N_CAP], chan[FK_CHAN_LEN_CAP];
  int term, iters, conv;

  /* noiseless frames converge after M layers */
  for (int seed = 0; seed < 3; seed++) {
    if (seed == 0) {
      fk_chan_zero_codeword(code, x);
    } else {
      fk_chan_random_codeword(code, seed, x);
    }
    fk_chan_clean(code, x, chan);
    int handle = fk_model_decode(1, 8, 252, chan);
    fk_model_result(handle, dec, &term, &iters, &conv);
    const char *why = "";
    int traced = trace_ok(code, handle, &why);
    check(handle >= 0 && conv && term == m_total - 1 && iters == 1 && same(dec, x, n_total) &&
              fk_chan_syndrome(code, dec) == 0 && fk_model_layers(handle) == term + 1,
          "%s: noiseless %s codeword, tau = M", base, seed ? "random" : "zero");
    check(traced, "%s: noiseless frame %d trace %s", base, seed, why);
    fprintf(dump, "%d %d", conv, 252);
    for (int n = 0; n < n_total; n++) fprintf(dump, " %d", dec[n]);
    fprintf(dump, "\n");
    fk_model_free(handle);
  }

  /* tau = 1 stops at the end of the first block row */
  fk_chan_random_codeword(code, 7, x);
  fk_chan_clean(code, x, chan);
  int handle = fk_model_decode(1, 8, 1, chan);
  fk_model_result(handle, dec, &term, &iters, &conv);
  check(conv && term == z - 1 && iters == 1 && same(dec, x, n_total),
        "%s: tau = 1 stops at layer Z - 1", base);
  fk_model_free(handle);

  /* mildly noisy frames, several alive at once */
  int handles[6];
  int sent[6][FK_N_CAP];
  int channel_errors = 0;
  for (int f = 0; f < 6; f++) {
    fk_chan_random_codeword(code, 100 + f, sent[f]);
    fk_chan_awgn(code, sent[f], ebn0_mdb, 200 + f, chan);
    channel_errors += hard_errors(q, n_total, sent[f], chan);
    handles[f] = fk_model_decode(1, 8, 252, chan);
  }
  int all_ok = 1, noisy_steps = 0;
  const char *why = "";
  for (int f = 5; f >= 0; f--) {
    fk_model_result(handles[f], dec, &term, &iters, &conv);
    all_ok &= handles[f] >= 0 && conv && same(dec, sent[f], n_total) &&
              fk_chan_syndrome(code, dec) == 0 && term >= m_total - 1;
    all_ok &= trace_ok(code, handles[f], &why);
    noisy_steps += iters;
    fprintf(dump, "%d %d", conv, 252);
    for (int n = 0; n < n_total; n++) fprintf(dump, " %d", dec[n]);
    fprintf(dump, "\n");
    fk_model_free(handles[f]);
  }
  check(all_ok && channel_errors > 0,
        "%s: six noisy frames at %.1f dB, %d wrong channel symbols, decode with tau = M in %d "
        "iterations %s",
        base, ebn0_mdb / 1000.0, channel_errors, noisy_steps, why);

  /* noise alone runs to Imax */
  fk_chan_random_values(code, 11, chan);
  handle = fk_model_decode(1, 2, 252, chan);
  fk_model_result(handle, dec, &term, &iters, &conv);
  int last = fk_model_issue_offset(handle, term);
  int boundaries = 2 * m_total / z - 1;
  why = "";
  check(!conv && term == 2 * m_total - 1 && iters == 2 && fk_model_layers(handle) == term + 1 &&
            trace_ok(code, handle, &why) && last <= term + 6 * boundaries,
        "%s: random values stop at Imax x M - 1, d_t = %d %s", base, last, why);
  if (!strcmp(base, "hazard32.json")) {
    int d[4];
    for (int i = 0; i < 3; i++) {
      d[i] = fk_model_issue_offset(handle, (i + 1) * z) - fk_model_issue_offset(handle, (i + 1) * z - 1);
    }
    check(d[0] == 7 && d[1] == 7 && d[2] == 7 && fk_model_issue_offset(handle, z - 1) == z - 1,
          "%s: six-cycle stall at each block-row boundary", base);
  }
  fk_model_free(handle);

  /* imax = 1 and a missing slot */
  fk_chan_random_values(code, 12, chan);
  handle = fk_model_decode(1, 1, 252, chan);
  fk_model_result(handle, dec, &term, &iters, &conv);
  check(term == m_total - 1 && iters == 1 && fk_model_decode(0, 8, 252, chan) == -1,
        "%s: imax = 1, unset slot refused", base);
  fk_model_free(handle);

  /* seeded channel */
  static int other[FK_CHAN_LEN_CAP];
  int per_symbol = q == 32 ? 5 : 64;
  fk_chan_random_codeword(code, 5, x);
  fk_chan_awgn(code, x, 3000, 9, chan);
  fk_chan_awgn(code, x, 3000, 9, other);
  int repeat = same(chan, other, n_total * per_symbol);
  fk_chan_awgn(code, x, 3000, 10, other);
  check(repeat && !same(chan, other, n_total * per_symbol), "%s: channel repeats for a seed",
        base);

  /* floating-point reference on mild noise */
  fk_field_t field;
  fk_field_init(&field, q);
  fk_code_t tables;
  int shift[FK_MB_CAP * FK_NB_CAP];
  tables.nb = fk_chan_code_nb(code);
  tables.mb = fk_chan_code_mb(code);
  fk_chan_code_tables(code, shift, tables.mult);
  for (int b = 0; b < FK_MB_CAP; b++) {
    for (int j = 0; j < FK_NB_CAP; j++) tables.shift[b][j] = shift[b * FK_NB_CAP + j];
  }
  static double llr[FK_CHAN_LEN_CAP];
  all_ok = 1;
  for (int f = 0; f < 3; f++) {
    fk_chan_random_codeword(code, 300 + f, x);
    fk_chan_awgn_real(code, x, ebn0_mdb / 1000.0, 400 + f, chan, llr);
    fk_float_decode(&field, &tables, 0, 4, 0, 0, llr, dec);
    all_ok &= same(dec, x, n_total);
  }
  check(all_ok, "%s: floating-point decoder on noisy frames", base);

  if (gen) {
    int ok = fk_chan_code_load_gen(code, gen) == 0;
    for (int f = 0; ok && f < 4; f++) {
      fk_chan_random_codeword(code, 500 + f, x);
      int nonzero = 0;
      for (int n = 0; n < n_total; n++) nonzero |= x[n];
      ok &= fk_chan_syndrome(code, x) == 0 && nonzero;
      fk_chan_clean(code, x, chan);
      handle = fk_model_decode(1, 8, 252, chan);
      fk_model_result(handle, dec, &term, &iters, &conv);
      ok &= conv && same(dec, x, n_total);
      fk_model_free(handle);
    }
    check(ok, "%s: generator codewords have zero syndrome and decode", base);
  }
  fclose(dump);
}

/*
 * Frames of the error-rate program (seed 1, frame number frame at point number point) that
 * ended all eight iterations with every decision wrong while Q' was clipped at 63 for the
 * update as well. Q' of 7 bits decodes them, but for one that keeps a wrong decision.
 */
typedef struct {
  const char *code;
  int recover;
  double ebn0;
  int point;
  int frame;
  int wrong_max;
} runaway_case_t;

static const runaway_case_t runaway_cases[] = {
    {"codes/r087.json", 2, 4.25, 0, 1889, 0}, {"codes/r087.json", 2, 4.5, 1, 904, 1},
    {"codes/r075.json", 0, 1.5, 2, 266, 0},   {"codes/r075.json", 0, 1.5, 2, 667, 0},
    {"codes/r075.json", 0, 1.5, 2, 706, 0},   {"codes/r075.json", 0, 1.5, 2, 732, 0},
    {"codes/r075.json", 0, 1.5, 2, 736, 0},   {"codes/r075.json", 0, 1.5, 2, 1028, 0},
    {"codes/r075.json", 0, 1.5, 2, 1565, 0},  {"codes/r075.json", 0, 1.5, 2, 1768, 0},
};

static void runaway_tests(void) {
  static int x[FK_N_CAP], dec[FK_N_CAP], chan[FK_CHAN_LEN_CAP];
  const char *loaded = NULL;
  int code = -1;
  for (size_t i = 0; i < sizeof(runaway_cases) / sizeof(runaway_cases[0]); i++) {
    const runaway_case_t *c = &runaway_cases[i];

    /* the loader holds a few tables only, so each code is loaded once */
    if (!loaded || strcmp(loaded, c->code)) code = fk_chan_code_load(c->code);
    loaded = c->code;
    if (code < 0) {
      check(0, "%s loads", c->code);
      continue;
    }
    fk_field_t field;
    fk_code_t tables;
    int shift[FK_MB_CAP * FK_NB_CAP];
    fk_field_init(&field, fk_chan_code_q(code));
    tables.nb = fk_chan_code_nb(code);
    tables.mb = fk_chan_code_mb(code);
    fk_chan_code_tables(code, shift, tables.mult);
    for (int b = 0; b < FK_MB_CAP; b++) {
      for (int j = 0; j < FK_NB_CAP; j++) tables.shift[b][j] = shift[b * FK_NB_CAP + j];
    }

    /* the error-rate program's frame */
    unsigned long long key = fk_mix64(fk_mix64(1) ^ ((unsigned long long)c->point << 32) ^
                                      (unsigned long long)c->frame);
    fk_chan_random_codeword(code, (int)(key & 0x7fffffff), x);
    fk_chan_awgn_real(code, x, c->ebn0, fk_mix64(key), chan, NULL);

    fk_trace_t trace;
    fk_status_t status;
    int n_total = fk_chan_code_n(code);
    int m_total = tables.mb * field.z;
    fk_decode_opt(&field, &tables, c->recover, 8, m_total, NULL, chan, &trace, dec, &status);
    int wrong = 0;
    for (int n = 0; n < n_total; n++) wrong += dec[n] != x[n];
    int channel = hard_errors(field.q, n_total, x, chan);

    /* write-backs from a Q' above 63, which the old clip would have cut */
    int above = 0;
    for (int k = 0; k < trace.layers; k++) {
      for (int j = 0; j < tables.nb; j++) {
        int r[FK_Q_CAP];
        const unsigned char *llr = &trace.llr[((size_t)k * tables.nb + j) * field.q];
        fk_c2v_core(&field, &trace.cn[k], j, c->recover, r);
        int found = 0;
        for (int a = 0; a < field.q; a++) found |= llr[a] - r[a] > 63;
        above += found;
      }
    }
    fk_trace_free(&trace);
    check(wrong <= c->wrong_max && (c->wrong_max > 0 || status.converged) && wrong < channel &&
              above > 0,
          "%s frame %d at %.2f dB, offset %d: %d wrong decisions (at most %d), %d wrong "
          "channel symbols, %d write-backs from Q' above 63",
          c->code, c->frame, c->ebn0, c->recover, wrong, c->wrong_max, channel, above);
  }
}

int main(int argc, char **argv) {
  const char *work = ".";
  const char *gen_code = NULL;
  const char *gen_file = NULL;
  int first = 1;
  while (first < argc && argv[first][0] == '-') {
    if (!strcmp(argv[first], "--work") && first + 1 < argc) {
      work = argv[first + 1];
      first += 2;
    } else if (!strcmp(argv[first], "--gen") && first + 2 < argc) {
      gen_code = argv[first + 1];
      gen_file = argv[first + 2];
      first += 3;
    } else {
      fprintf(stderr, "usage: model_test [--work DIR] [--gen CODE FILE] CODE...\n");
      return 2;
    }
  }

  field_tests();
  channel_tests();
  check_node_tests();
  recovery_tests();
  conv_tests();
  pack_tests();
  offset_table_tests(work);
  runaway_tests();
  for (int i = first; i < argc; i++) {
    decode_tests(argv[i], gen_code && !strcmp(gen_code, argv[i]) ? gen_file : NULL, work);
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
