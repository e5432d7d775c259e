#ifndef FK_CORE_H
#define FK_CORE_H

#include "fk_model.h"

typedef struct {
  int q;
  int width;
  int poly;
  int z;
  int nb_max;
  int mb_min;
  int l;
  int msg_max;
  int exp[2 * FK_Q_CAP];
  int log[FK_Q_CAP];
  int inv[FK_Q_CAP];
  unsigned char mul[FK_Q_CAP][FK_Q_CAP];
} fk_field_t;

typedef struct {
  int nb;
  int mb;
  int shift[FK_MB_CAP][FK_NB_CAP];
  int mult[FK_N_CAP];
} fk_code_t;

typedef struct {
  int theta;
  int sym[FK_L_CAP];
  int intr[FK_L_CAP];
  int extr[FK_L_CAP];
  int pos_a[FK_L_CAP];
  int pos_b[FK_L_CAP];
  int zstar[FK_NB_CAP];
} fk_msg_t;

/* per-layer observations of one frame; llr is layers x nb x q */
typedef struct {
  int layers;
  int nb;
  int q;
  fk_msg_t *cn;
  unsigned char *addr;
  unsigned char *zref;
  unsigned char *llr;
  int *offset;
} fk_trace_t;

typedef struct {
  int term_layer;
  int iters;
  int converged;
} fk_status_t;

/* returns 0, or -1 for an unsupported q */
int fk_field_init(fk_field_t *field, int q);

/* layers of a code that share no symbol with earlier layers */
static inline int fk_first_touch(int t, int z) { return t < z; }

/* channel LLR of y_n = h_n x_n from one symbol's channel values */
void fk_channel_llr(const fk_field_t *field, const int *chan, int mult, int *ly);

void fk_cn_core(const fk_field_t *field, int nb, const int qs[][FK_Q_CAP], const int *zref,
                fk_msg_t *msg);
/* recover: the code's offset above I_L outside the entries, 0 for entry L's value */
void fk_c2v_core(const fk_field_t *field, const fk_msg_t *msg, int lane, int recover, int *r);

/*
 * sequential layered decoding of one frame; trace may be NULL; dec receives
 * x_n in natural order; returns 0, or -1 if the frame's tables are out of range
 */
int fk_decode_core(const fk_field_t *field, const fk_code_t *code, int imax, int tau,
                   const int *chan, fk_trace_t *trace, int *dec, fk_status_t *status);
void fk_trace_free(fk_trace_t *trace);
/* exact min-max check node over nb lanes of delta-domain inputs */
typedef void (*fk_exact_cn_t)(int q, int nb, const float (*qs)[FK_Q_CAP],
                              float (*delta)[FK_Q_CAP]);

/*
 * as fk_decode_core, with the code's recovery offset; a non-null exact replaces
 * the compressed message with the exact min-max one that it computes
 */
int fk_decode_opt(const fk_field_t *field, const fk_code_t *code, int recover, int imax, int tau,
                  fk_exact_cn_t exact, const int *chan, fk_trace_t *trace, int *dec,
                  fk_status_t *status);

/* out(e) = min over e1 of max(a(e1), b(e + e1)) */
void fk_minmax_conv(int q, const float *a, const float *b, float *out);

void fk_minmax_cn(int q, int nb, const float (*qs)[FK_Q_CAP], float (*delta)[FK_Q_CAP]);

/*
 * floating-point min-max reference, dec as above, returns the iterations run;
 * compress applies the fixed-point compression and recovery to real values, and
 * tau > 0 stops on the valid-layer rule instead of the syndrome
 */
int fk_float_decode(const fk_field_t *field, const fk_code_t *code, int recover, int imax,
                    int compress, int tau, const double *llr, int *dec);

#endif
