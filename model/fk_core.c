#include "fk_core.h"

#include <stdlib.h>
#include <string.h>

int fk_field_init(fk_field_t *field, int q) {
  memset(field, 0, sizeof(*field));
  if (q == 32) {
    field->width = 5;
    field->poly = 0x25;
    field->nb_max = 30;
    field->mb_min = 3;
    field->l = 4;
  } else if (q == 64) {
    field->width = 6;
    field->poly = 0x5b;
    field->nb_max = 16;
    field->mb_min = 2;
    field->l = 8;
  } else {
    return -1;
  }
  field->q = q;
  field->z = q - 1;
  field->msg_max = 63;

  int value = 1;
  for (int i = 0; i < q - 1; i++) {
    field->exp[i] = value;
    field->exp[i + q - 1] = value;
    field->log[value] = i;
    value <<= 1;
    if (value & q) value ^= field->poly;
  }

  for (int a = 0; a < q; a++) {
    for (int b = 0; b < q; b++) {
      field->mul[a][b] =
          (a && b) ? (unsigned char)field->exp[field->log[a] + field->log[b]] : 0;
    }
  }
  for (int a = 1; a < q; a++) field->inv[a] = field->exp[(q - 1 - field->log[a]) % (q - 1)];
  return 0;
}

/* candidate lists: {k, l} with l = 0 for a one-deviation candidate */
static const int cand_l4[][2] = {{1, 0}, {2, 0}, {2, 1}, {3, 0}, {4, 0}};
static const int cand_l8[][2] = {{1, 0}, {2, 0}, {2, 1}, {3, 0}, {3, 1}, {3, 2},
                                 {4, 0}, {5, 0}, {6, 0}, {7, 0}, {8, 0}};

void fk_cn_core(const fk_field_t *field, int nb, const int qs[][FK_Q_CAP], const int *zref,
                fk_msg_t *msg) {
  int q = field->q;
  int l = field->l;
  int m1[FK_Q_CAP], m2[FK_Q_CAP], pos[FK_Q_CAP];

  memset(msg, 0, sizeof(*msg));
  int theta = 0;
  for (int j = 0; j < nb; j++) theta ^= zref[j];
  msg->theta = theta;

  /* two-minimum finder */
  for (int e = 1; e < q; e++) {
    int best = qs[0][e];
    int best_lane = 0;
    for (int j = 1; j < nb; j++) {
      if (qs[j][e] < best) {
        best = qs[j][e];
        best_lane = j;
      }
    }
    int second = -1;
    for (int j = 0; j < nb; j++) {
      if (j == best_lane) continue;
      if (second < 0 || qs[j][e] < second) second = qs[j][e];
    }
    m1[e] = best;
    m2[e] = second;
    pos[e] = best_lane;
  }

  /* l-minimum finder, key (m1, e) */
  int beta[FK_L_CAP + 1];
  int taken[FK_Q_CAP] = {0};
  for (int k = 1; k <= l; k++) {
    int pick = -1;
    for (int e = 1; e < q; e++) {
      if (taken[e]) continue;
      if (pick < 0 || m1[e] < m1[pick]) pick = e;
    }
    taken[pick] = 1;
    beta[k] = pick;
  }

  /* candidates in priority order */
  const int(*list)[2] = (l == 4) ? cand_l4 : cand_l8;
  int count = (l == 4) ? 5 : 11;
  int legal_sym[16];
  int legal_count = 0;
  int entries = 0;
  for (int c = 0; c < count && entries < l; c++) {
    int k = list[c][0];
    int m = list[c][1];
    int sym, intr, extr, pa, pb;
    if (m == 0) {
      sym = beta[k];
      intr = m1[sym];
      extr = m2[sym];
      pa = pos[sym];
      pb = pos[sym];
    } else {
      if (pos[beta[k]] == pos[beta[m]]) continue;
      sym = beta[k] ^ beta[m];
      intr = m1[beta[k]];
      extr = m1[sym];
      pa = pos[beta[k]];
      pb = pos[beta[m]];
    }
    int duplicate = 0;
    for (int i = 0; i < legal_count; i++) duplicate |= (legal_sym[i] == sym);
    legal_sym[legal_count++] = sym;
    if (duplicate) continue;
    msg->sym[entries] = sym;
    msg->intr[entries] = intr;
    msg->extr[entries] = extr;
    msg->pos_a[entries] = pa;
    msg->pos_b[entries] = pb;
    entries++;
  }

  for (int j = 0; j < nb; j++) msg->zstar[j] = zref[j] ^ theta;
}

void fk_c2v_core(const fk_field_t *field, const fk_msg_t *msg, int lane, int recover, int *r) {
  int q = field->q;
  int l = field->l;
  int zstar = msg->zstar[lane];
  int last_hit = (lane == msg->pos_a[l - 1]) || (lane == msg->pos_b[l - 1]);
  int floor_value = last_hit ? msg->extr[l - 1] : msg->intr[l - 1];
  if (recover > 0) {
    floor_value = msg->intr[l - 1] + recover;
    if (floor_value > field->msg_max) floor_value = field->msg_max;
    if (last_hit && floor_value > msg->extr[l - 1]) floor_value = msg->extr[l - 1];
  }

  for (int a = 0; a < q; a++) r[a] = floor_value;
  r[zstar] = 0;
  for (int i = 0; i < l; i++) {
    int hit = (lane == msg->pos_a[i]) || (lane == msg->pos_b[i]);
    r[msg->sym[i] ^ zstar] = hit ? msg->extr[i] : msg->intr[i];
  }
}

static int code_ok(const fk_field_t *field, const fk_code_t *code) {
  if (code->nb < 4 || code->nb > field->nb_max) return 0;
  if (code->mb < field->mb_min || code->mb > FK_MB_CAP) return 0;
  for (int b = 0; b < code->mb; b++) {
    for (int j = 0; j < code->nb; j++) {
      if (code->shift[b][j] < 0 || code->shift[b][j] >= field->z) return 0;
    }
  }
  for (int n = 0; n < code->nb * field->z; n++) {
    if (code->mult[n] < 1 || code->mult[n] >= field->q) return 0;
  }
  return 1;
}

void fk_channel_llr(const fk_field_t *field, const int *chan, int mult, int *ly) {
  int q = field->q;
  int lx[FK_Q_CAP];

  if (q == 32) {
    int mag[5], hard = 0;
    for (int k = 0; k < 5; k++) {
      int lambda = chan[k] & 63;
      if (lambda & 32) lambda -= 64;
      if (lambda == -32) lambda = -31;
      mag[k] = lambda < 0 ? -lambda : lambda;
      if (lambda < 0) hard |= 1 << k;
    }
    for (int a = 0; a < q; a++) {
      int sum = 0;
      for (int k = 0; k < 5; k++) {
        if (((a ^ hard) >> k) & 1) sum += mag[k];
      }
      lx[a] = sum > 127 ? 127 : sum;
    }
  } else {
    int top = 0;
    for (int a = 0; a < q; a++) {
      int mu = chan[a] & 63;
      if (mu > top) top = mu;
    }
    for (int a = 0; a < q; a++) lx[a] = top - (chan[a] & 63);
  }

  for (int a = 0; a < q; a++) ly[field->mul[mult][a]] = lx[a];
}

static int trace_alloc(fk_trace_t *trace, int layers, int nb, int q) {
  memset(trace, 0, sizeof(*trace));
  trace->nb = nb;
  trace->q = q;
  trace->cn = malloc(sizeof(fk_msg_t) * layers);
  trace->addr = malloc((size_t)layers * nb);
  trace->zref = malloc((size_t)layers * nb);
  trace->llr = malloc((size_t)layers * nb * q);
  trace->offset = malloc(sizeof(int) * layers);
  if (!trace->cn || !trace->addr || !trace->zref || !trace->llr || !trace->offset) {
    fk_trace_free(trace);
    return -1;
  }
  return 0;
}

void fk_trace_free(fk_trace_t *trace) {
  free(trace->cn);
  free(trace->addr);
  free(trace->zref);
  free(trace->llr);
  free(trace->offset);
  memset(trace, 0, sizeof(*trace));
}

/* d_k of the latency formula, from the lane addresses of the last six layers */
static void issue_offsets(fk_trace_t *trace, int z) {
  int nb = trace->nb;
  for (int k = 0; k < trace->layers; k++) {
    if (k == 0) {
      trace->offset[0] = 0;
      continue;
    }
    int d = trace->offset[k - 1] + 1;
    if (!fk_first_touch(k, z)) {
      for (int w = k - 1; w >= 0 && w >= k - 6; w--) {
        int shared = 0;
        for (int j = 0; j < nb; j++) {
          shared |= trace->addr[(size_t)w * nb + j] == trace->addr[(size_t)k * nb + j];
        }
        if (shared && trace->offset[w] + 7 > d) d = trace->offset[w] + 7;
      }
    }
    trace->offset[k] = d;
  }
}

int fk_decode_core(const fk_field_t *field, const fk_code_t *code, int imax, int tau,
                   const int *chan, fk_trace_t *trace, int *dec, fk_status_t *status) {
  return fk_decode_opt(field, code, 0, imax, tau, NULL, chan, trace, dec, status);
}

int fk_decode_opt(const fk_field_t *field, const fk_code_t *code, int recover, int imax, int tau,
                  fk_exact_cn_t exact, const int *chan, fk_trace_t *trace, int *dec,
                  fk_status_t *status) {
  int q = field->q;
  int z = field->z;
  int nb = code->nb;
  int n_total = nb * z;
  int m_total = code->mb * z;
  int layer_cap = imax * m_total;

  if (!code_ok(field, code) || recover < 0 || recover > 7 || imax < 1 || imax > 15 || tau < 1)
    return -1;
  int tau_eff = tau < m_total ? tau : m_total;

  int(*post)[FK_Q_CAP] = malloc(sizeof(*post) * n_total);
  fk_msg_t *store = malloc(sizeof(fk_msg_t) * m_total);
  int *hard = malloc(sizeof(int) * n_total);
  short(*full)[FK_NB_CAP][FK_Q_CAP] = exact ? malloc(sizeof(*full) * m_total) : NULL;
  if (!post || !store || !hard || (exact && !full) ||
      (trace && trace_alloc(trace, layer_cap, nb, q))) {
    free(post);
    free(store);
    free(hard);
    free(full);
    return -1;
  }

  int stride = (q == 32) ? 5 : 64;
  for (int n = 0; n < n_total; n++) {
    fk_channel_llr(field, chan + (size_t)n * stride, code->mult[n], post[n]);
    hard[n] = 0;
  }

  int qprime[FK_NB_CAP][FK_Q_CAP];
  int qs[FK_NB_CAP][FK_Q_CAP];
  int zref[FK_NB_CAP];
  int symbol[FK_NB_CAP];
  int r[FK_Q_CAP];
  int counter = 0;
  int t = 0;
  int converged = 0;

  for (t = 0; t < layer_cap; t++) {
    int iter = t / m_total;
    int row = t % m_total;
    int b = row / z;
    int rr = row % z;

    /* variable-node step */
    for (int j = 0; j < nb; j++) {
      int addr = (rr + code->shift[b][j]) % z;
      symbol[j] = j * z + addr;
      if (iter > 0 && exact) {
        for (int a = 0; a < q; a++) r[a] = full[row][j][a];
      } else if (iter > 0) {
        fk_c2v_core(field, &store[row], j, recover, r);
      } else {
        memset(r, 0, sizeof(r));
      }
      int qv[FK_Q_CAP];
      int best = 0;
      for (int a = 0; a < q; a++) {
        qv[a] = post[symbol[j]][a] - r[a];
        if (qv[a] < qv[best]) best = a;
      }
      zref[j] = best;
      /* Q' of 7 bits for the update; the CN input takes it clipped at 63 */
      for (int a = 0; a < q; a++) {
        int delta = qv[a] - qv[best];
        qprime[j][a] = delta > 127 ? 127 : delta;
      }
      for (int e = 0; e < q; e++) {
        int clipped = qprime[j][e ^ best] > 63 ? 63 : qprime[j][e ^ best];
        qs[j][e] = (3 * clipped + 2) >> 2;
      }
    }

    /* check-node step */
    fk_msg_t msg;
    fk_cn_core(field, nb, (const int(*)[FK_Q_CAP])qs, zref, &msg);
    store[row] = msg;

    /* exact messages over every symbol, for the error-rate comparison only */
    if (exact) {
      float values[FK_NB_CAP][FK_Q_CAP], delta[FK_NB_CAP][FK_Q_CAP];
      for (int j = 0; j < nb; j++) {
        for (int e = 0; e < q; e++) values[j][e] = (float)qs[j][e];
      }
      exact(q, nb, (const float(*)[FK_Q_CAP])values, delta);
      for (int j = 0; j < nb; j++) {
        for (int e = 0; e < q; e++) full[row][j][e ^ msg.zstar[j]] = (short)delta[j][e];
      }
    }

    /* validity against the decisions left by earlier layers */
    int valid = (msg.theta == 0);
    if (!fk_first_touch(t, z)) {
      for (int j = 0; j < nb; j++) valid &= (zref[j] == hard[symbol[j]]);
    }

    /* update and hard decision */
    for (int j = 0; j < nb; j++) {
      if (exact) {
        for (int a = 0; a < q; a++) r[a] = full[row][j][a];
      } else {
        fk_c2v_core(field, &msg, j, recover, r);
      }
      int *lnew = post[symbol[j]];
      int best = 0;
      for (int a = 0; a < q; a++) {
        int sum = qprime[j][a] + r[a];
        lnew[a] = sum > 127 ? 127 : sum;
        if (lnew[a] < lnew[best]) best = a;
      }
      hard[symbol[j]] = (lnew[zref[j]] == lnew[best]) ? zref[j] : best;
    }

    if (trace) {
      trace->cn[t] = msg;
      for (int j = 0; j < nb; j++) {
        size_t at = (size_t)t * nb + j;
        trace->addr[at] = (unsigned char)(symbol[j] - j * z);
        trace->zref[at] = (unsigned char)zref[j];
        for (int a = 0; a < q; a++) trace->llr[at * q + a] = (unsigned char)post[symbol[j]][a];
      }
    }

    /* valid-layer counter and stop */
    counter = valid ? (counter + 1 < tau_eff ? counter + 1 : tau_eff) : 0;
    if (counter == tau_eff && t >= z - 1) {
      converged = 1;
      break;
    }
  }
  if (t == layer_cap) t = layer_cap - 1;

  for (int n = 0; n < n_total; n++) dec[n] = field->mul[field->inv[code->mult[n]]][hard[n]];
  status->term_layer = t;
  status->iters = t / m_total + 1;
  status->converged = converged;

  if (trace) {
    trace->layers = t + 1;
    issue_offsets(trace, z);
  }

  free(post);
  free(store);
  free(hard);
  free(full);
  return 0;
}
