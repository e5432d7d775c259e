#include <limits.h>
#include <stdlib.h>
#include <string.h>

#include "fk_chan.h"
#include "fk_core.h"

#define SCALE 0.75f

static void sort_index(int q, const float *value, int *order) {
  for (int i = 0; i < q; i++) {
    int at = i;
    while (at > 0 && value[order[at - 1]] > value[i]) {
      order[at] = order[at - 1];
      at--;
    }
    order[at] = i;
  }
}

/*
 * out(e) = min over e1 of max(a(e1), b(e + e1)), with a and b given with
 * their ascending orders. Entries are merged in ascending order and a pair is
 * formed when its larger member arrives, so the first pair that reaches a
 * symbol sets its final value, symbols are set in ascending order of out, and
 * the merge stops once every symbol is set.
 */
static void conv_sorted(int q, const float *a, const int *order_a, const float *b,
                        const int *order_b, float *out, int *order_out) {
  int seen_a[FK_Q_CAP], seen_b[FK_Q_CAP];
  unsigned char set[FK_Q_CAP] = {0};
  int count_a = 0, count_b = 0, done = 0;
  while (done < q) {
    int take_a = count_b == q || (count_a < q && a[order_a[count_a]] <= b[order_b[count_b]]);
    int sym = take_a ? order_a[count_a] : order_b[count_b];
    float value = take_a ? a[sym] : b[sym];
    const int *other = take_a ? seen_b : seen_a;
    int other_count = take_a ? count_b : count_a;
    for (int i = 0; i < other_count; i++) {
      int e = sym ^ other[i];
      if (!set[e]) {
        set[e] = 1;
        out[e] = value;
        if (order_out) order_out[done] = e;
        done++;
      }
    }
    if (take_a) {
      seen_a[count_a++] = sym;
    } else {
      seen_b[count_b++] = sym;
    }
  }
}

void fk_minmax_conv(int q, const float *a, const float *b, float *out) {
  int order_a[FK_Q_CAP], order_b[FK_Q_CAP];
  sort_index(q, a, order_a);
  sort_index(q, b, order_b);
  conv_sorted(q, a, order_a, b, order_b, out, NULL);
}

/* exact min-max check node: delta[j](e) over the paths of the other lanes */
void fk_minmax_cn(int q, int nb, const float (*qs)[FK_Q_CAP], float (*delta)[FK_Q_CAP]) {
  static _Thread_local float fwd[FK_NB_CAP][FK_Q_CAP], bwd[FK_NB_CAP][FK_Q_CAP];
  static _Thread_local int qs_order[FK_NB_CAP][FK_Q_CAP];
  static _Thread_local int fwd_order[FK_NB_CAP][FK_Q_CAP], bwd_order[FK_NB_CAP][FK_Q_CAP];

  for (int j = 0; j < nb; j++) sort_index(q, qs[j], qs_order[j]);
  memcpy(fwd[0], qs[0], sizeof(float) * q);
  memcpy(fwd_order[0], qs_order[0], sizeof(int) * q);
  for (int j = 1; j < nb; j++) {
    conv_sorted(q, fwd[j - 1], fwd_order[j - 1], qs[j], qs_order[j], fwd[j], fwd_order[j]);
  }
  memcpy(bwd[nb - 1], qs[nb - 1], sizeof(float) * q);
  memcpy(bwd_order[nb - 1], qs_order[nb - 1], sizeof(int) * q);
  for (int j = nb - 2; j >= 0; j--) {
    conv_sorted(q, bwd[j + 1], bwd_order[j + 1], qs[j], qs_order[j], bwd[j], bwd_order[j]);
  }

  for (int j = 0; j < nb; j++) {
    if (j == 0) {
      memcpy(delta[j], bwd[1], sizeof(float) * q);
    } else if (j == nb - 1) {
      memcpy(delta[j], fwd[nb - 2], sizeof(float) * q);
    } else {
      conv_sorted(q, fwd[j - 1], fwd_order[j - 1], bwd[j + 1], bwd_order[j + 1], delta[j],
                  NULL);
    }
  }
}

/* every check holds for the argmin decisions of y */
static int syndrome_zero(int q, int z, const fk_code_t *code, float (*post)[FK_Q_CAP]) {
  for (int b = 0; b < code->mb; b++) {
    for (int r = 0; r < z; r++) {
      int sum = 0;
      for (int j = 0; j < code->nb; j++) {
        const float *lj = post[j * z + (r + code->shift[b][j]) % z];
        int best = 0;
        for (int a = 1; a < q; a++) {
          if (lj[a] < lj[best]) best = a;
        }
        sum ^= best;
      }
      if (sum != 0) return 0;
    }
  }
  return 1;
}

/*
 * Real values go through the fixed-point compression at a step of 1/4096,
 * fine enough that it only breaks ties, and are clamped well inside an int.
 */
#define SHORT_STEP 4096.0f
#define SHORT_TOP 100000.0f

static void short_cn(const fk_field_t *field, int nb, int recover, const float (*qs)[FK_Q_CAP],
                     const int *zref, float (*delta)[FK_Q_CAP]) {
  int q = field->q;
  int fixed[FK_NB_CAP][FK_Q_CAP];
  int r[FK_Q_CAP];
  for (int j = 0; j < nb; j++) {
    for (int e = 0; e < q; e++) {
      float value = qs[j][e] < SHORT_TOP ? qs[j][e] : SHORT_TOP;
      fixed[j][e] = (int)(value * SHORT_STEP + 0.5f);
    }
  }
  fk_msg_t msg;
  fk_cn_core(field, nb, (const int(*)[FK_Q_CAP])fixed, zref, &msg);

  /* the offset counts steps of the fixed-point channel input, and nothing saturates */
  fk_field_t real = *field;
  float input_step = 1000.0f / (field->q == 32 ? FK_CHAN_GF32_SCALE : FK_CHAN_GF64_SCALE);
  int real_recover = (int)(recover * input_step * SHORT_STEP + 0.5f);
  real.msg_max = INT_MAX;

  /* back to the delta domain of each lane */
  for (int j = 0; j < nb; j++) {
    fk_c2v_core(&real, &msg, j, real_recover, r);
    for (int e = 0; e < q; e++) delta[j][e] = r[e ^ msg.zstar[j]] / SHORT_STEP;
  }
}

int fk_float_decode(const fk_field_t *field, const fk_code_t *code, int recover, int imax,
                    int compress, int tau, const double *llr, int *dec) {
  int q = field->q;
  int z = field->z;
  int nb = code->nb;
  int n_total = nb * z;
  int m_total = code->mb * z;
  int tau_eff = tau < m_total ? tau : m_total;

  float(*post)[FK_Q_CAP] = malloc(sizeof(*post) * n_total);
  float(*c2v)[FK_NB_CAP][FK_Q_CAP] = malloc(sizeof(*c2v) * m_total);
  float(*qs)[FK_Q_CAP] = malloc(sizeof(*qs) * nb);
  float(*qn)[FK_Q_CAP] = malloc(sizeof(*qn) * nb);
  float(*delta)[FK_Q_CAP] = malloc(sizeof(*delta) * nb);
  int *hard = calloc(n_total, sizeof(int));
  memset(c2v, 0, sizeof(*c2v) * m_total);

  /* channel LLRs of y */
  for (int n = 0; n < n_total; n++) {
    float lx[FK_Q_CAP];
    if (q == 32) {
      const double *bit = llr + (size_t)n * 5;
      for (int a = 0; a < q; a++) {
        double sum = 0.0;
        for (int k = 0; k < 5; k++) {
          int sign = bit[k] < 0.0;
          if (((a >> k) & 1) != sign) sum += bit[k] < 0.0 ? -bit[k] : bit[k];
        }
        lx[a] = (float)sum;
      }
    } else {
      for (int a = 0; a < q; a++) lx[a] = (float)llr[(size_t)n * 64 + a];
    }
    for (int a = 0; a < q; a++) post[n][field->mul[code->mult[n]][a]] = lx[a];
  }

  int iters = 0;
  int counter = 0;
  int symbol[FK_NB_CAP];
  int zref[FK_NB_CAP];
  for (int t = 0; t < imax * m_total; t++) {
    int row = t % m_total;
    int b = row / z;
    int r = row % z;

    /* variable-node step, delta domain */
    int theta = 0;
    for (int j = 0; j < nb; j++) {
      symbol[j] = j * z + (r + code->shift[b][j]) % z;
      float *lj = post[symbol[j]];
      int best = 0;
      for (int a = 0; a < q; a++) {
        qn[j][a] = lj[a] - c2v[row][j][a];
        if (qn[j][a] < qn[j][best]) best = a;
      }
      float floor_value = qn[j][best];
      for (int a = 0; a < q; a++) qn[j][a] -= floor_value;
      for (int e = 0; e < q; e++) qs[j][e] = SCALE * qn[j][e ^ best];
      zref[j] = best;
      theta ^= best;
    }

    /* check node, exact or compressed */
    if (compress) {
      short_cn(field, nb, recover, (const float(*)[FK_Q_CAP])qs, zref, delta);
    } else {
      fk_minmax_cn(q, nb, (const float(*)[FK_Q_CAP])qs, delta);
    }

    int valid = theta == 0;
    for (int j = 0; j < nb; j++) {
      valid &= fk_first_touch(t, z) || zref[j] == hard[symbol[j]];
      int zstar = zref[j] ^ theta;
      float *rj = c2v[row][j];
      for (int e = 0; e < q; e++) rj[e ^ zstar] = delta[j][e];
      float *lj = post[symbol[j]];
      int best = 0;
      for (int a = 0; a < q; a++) {
        lj[a] = qn[j][a] + rj[a];
        if (lj[a] < lj[best]) best = a;
      }
      hard[symbol[j]] = lj[zref[j]] == lj[best] ? zref[j] : best;
    }

    /* stop on the syndrome at the end of an iteration, or on tau valid layers */
    if (tau > 0) {
      counter = valid ? (counter + 1 < tau_eff ? counter + 1 : tau_eff) : 0;
      if (counter == tau_eff && t >= z - 1) {
        iters = t / m_total + 1;
        break;
      }
    }
    if (row == m_total - 1) {
      iters++;
      if (tau <= 0 && syndrome_zero(q, z, code, post)) break;
    }
  }

  for (int n = 0; n < n_total; n++) {
    int best = 0;
    for (int a = 1; a < q; a++) {
      if (post[n][a] < post[n][best]) best = a;
    }
    dec[n] = field->mul[field->inv[code->mult[n]]][best];
  }

  free(post);
  free(c2v);
  free(qs);
  free(qn);
  free(delta);
  free(hard);
  return iters;
}
