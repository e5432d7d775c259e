#include "fk_model.h"

#include <stdlib.h>
#include <string.h>

#include "fk_core.h"

#define SLOT_CAP 8

typedef struct {
  fk_trace_t trace;
  fk_status_t status;
  int dec[FK_N_CAP];
} frame_t;

static fk_field_t field;
static int field_ready;
static fk_code_t slots[SLOT_CAP];
static int slot_ready[SLOT_CAP];
static int slot_recover[SLOT_CAP];
static frame_t **frames;
static int frame_cap;

static void free_frames(void) {
  for (int h = 0; h < frame_cap; h++) {
    if (frames[h]) {
      fk_trace_free(&frames[h]->trace);
      free(frames[h]);
    }
  }
  free(frames);
  frames = NULL;
  frame_cap = 0;
}

static frame_t *frame_at(int handle) {
  if (handle < 0 || handle >= frame_cap) return NULL;
  return frames[handle];
}

void fk_model_init(int q) {
  free_frames();
  memset(slots, 0, sizeof(slots));
  memset(slot_ready, 0, sizeof(slot_ready));
  memset(slot_recover, 0, sizeof(slot_recover));
  field_ready = (fk_field_init(&field, q) == 0);
}

void fk_model_set_code(int slot, int nb, int mb, const int *shift, const int *mult) {
  if (!field_ready || slot < 0 || slot >= SLOT_CAP) return;
  if (nb < 1 || nb > FK_NB_CAP || mb < 1 || mb > FK_MB_CAP) return;
  fk_code_t *code = &slots[slot];
  memset(code, 0, sizeof(*code));
  code->nb = nb;
  code->mb = mb;
  for (int b = 0; b < mb; b++) {
    for (int j = 0; j < nb; j++) code->shift[b][j] = shift[b * FK_NB_CAP + j];
  }
  int n_total = nb * field.z;
  if (n_total > FK_N_CAP) n_total = FK_N_CAP;
  for (int n = 0; n < n_total; n++) code->mult[n] = mult[n];
  slot_recover[slot] = 0;
  slot_ready[slot] = 1;
}

void fk_model_set_recover(int slot, int offset) {
  if (slot < 0 || slot >= SLOT_CAP || offset < 0 || offset > 7) return;
  slot_recover[slot] = offset;
}

int fk_model_decode(int slot, int imax, int tau, const int *chan) {
  if (!field_ready || slot < 0 || slot >= SLOT_CAP || !slot_ready[slot]) return -1;

  frame_t *frame = calloc(1, sizeof(*frame));
  if (!frame) return -1;
  if (fk_decode_opt(&field, &slots[slot], slot_recover[slot], imax, tau, NULL, chan,
                    &frame->trace, frame->dec, &frame->status)) {
    free(frame);
    return -1;
  }

  int handle = 0;
  while (handle < frame_cap && frames[handle]) handle++;
  if (handle == frame_cap) {
    int cap = frame_cap ? 2 * frame_cap : 16;
    frame_t **grown = realloc(frames, sizeof(*grown) * cap);
    if (!grown) {
      fk_trace_free(&frame->trace);
      free(frame);
      return -1;
    }
    for (int h = frame_cap; h < cap; h++) grown[h] = NULL;
    frames = grown;
    frame_cap = cap;
  }
  frames[handle] = frame;
  return handle;
}

int fk_model_layers(int handle) {
  frame_t *frame = frame_at(handle);
  return frame ? frame->trace.layers : 0;
}

void fk_model_cn(int handle, int k, int *theta, int *sym, int *intr, int *extr, int *pos_a,
                 int *pos_b, int *zstar) {
  frame_t *frame = frame_at(handle);
  if (!frame || k < 0 || k >= frame->trace.layers) return;
  const fk_msg_t *msg = &frame->trace.cn[k];
  *theta = msg->theta;
  for (int i = 0; i < field.l; i++) {
    sym[i] = msg->sym[i];
    intr[i] = msg->intr[i];
    extr[i] = msg->extr[i];
    pos_a[i] = msg->pos_a[i];
    pos_b[i] = msg->pos_b[i];
  }
  for (int j = 0; j < field.nb_max; j++) zstar[j] = j < frame->trace.nb ? msg->zstar[j] : 0;
}

void fk_model_llr(int handle, int k, int lane, int *addr, int *zref, int *llr) {
  frame_t *frame = frame_at(handle);
  if (!frame || k < 0 || k >= frame->trace.layers) return;
  int nb = frame->trace.nb;
  int q = field.q;
  if (lane < 0 || lane >= nb) {
    *addr = 0;
    *zref = 0;
    for (int a = 0; a < q; a++) llr[a] = 0;
    return;
  }
  size_t at = (size_t)k * nb + lane;
  *addr = frame->trace.addr[at];
  *zref = frame->trace.zref[at];
  for (int a = 0; a < q; a++) llr[a] = frame->trace.llr[at * q + a];
}

void fk_model_result(int handle, int *dec, int *term_layer, int *iters, int *converged) {
  frame_t *frame = frame_at(handle);
  if (!frame) return;
  memcpy(dec, frame->dec, sizeof(int) * (size_t)frame->trace.nb * field.z);
  *term_layer = frame->status.term_layer;
  *iters = frame->status.iters;
  *converged = frame->status.converged;
}

void fk_model_free(int handle) {
  frame_t *frame = frame_at(handle);
  if (!frame) return;
  fk_trace_free(&frame->trace);
  free(frame);
  frames[handle] = NULL;
}

void fk_model_check_node(int nb, const int *v2c, const int *zref, int *theta, int *sym,
                         int *intr, int *extr, int *pos_a, int *pos_b, int *zstar) {
  if (!field_ready || nb < 2 || nb > FK_NB_CAP) return;
  int qs[FK_NB_CAP][FK_Q_CAP];
  for (int j = 0; j < nb; j++) {
    for (int e = 0; e < field.q; e++) qs[j][e] = v2c[j * FK_Q_CAP + e];
  }
  fk_msg_t msg;
  fk_cn_core(&field, nb, (const int(*)[FK_Q_CAP])qs, zref, &msg);
  *theta = msg.theta;
  for (int i = 0; i < field.l; i++) {
    sym[i] = msg.sym[i];
    intr[i] = msg.intr[i];
    extr[i] = msg.extr[i];
    pos_a[i] = msg.pos_a[i];
    pos_b[i] = msg.pos_b[i];
  }
  for (int j = 0; j < field.nb_max; j++) zstar[j] = j < nb ? msg.zstar[j] : 0;
}

int fk_model_issue_offset(int handle, int k) {
  frame_t *frame = frame_at(handle);
  if (!frame || k < 0 || k >= frame->trace.layers) return -1;
  return frame->trace.offset[k];
}
