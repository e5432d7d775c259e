#ifndef FK_MODEL_H
#define FK_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* array bounds, large enough for both variants */
#define FK_NB_CAP 32
#define FK_MB_CAP 4
#define FK_Q_CAP 64
#define FK_L_CAP 8
#define FK_N_CAP 1008

/* variant: q = 32 or 64; resets every slot and frame */
void fk_model_init(int q);

/* code slot tables: shift[b * FK_NB_CAP + j], mult[n] */
void fk_model_set_code(int slot, int nb, int mb, const int *shift, const int *mult);

/* recovery offset 0 to 7 of a slot, after its code; fk_model_set_code sets 0 */
void fk_model_set_recover(int slot, int offset);

/*
 * decode one frame; chan holds FK_N_CAP * 5 bit LLRs (gf32, symbol-major,
 * chan[n * 5 + k]) or FK_N_CAP * 64 metrics (gf64, chan[n * 64 + a]);
 * returns a handle, or -1 if the slot has no code
 */
int fk_model_decode(int slot, int imax, int tau, const int *chan);

/* live layers of a decoded frame, terminating layer included */
int fk_model_layers(int handle);

/* CN store write of live layer k */
void fk_model_cn(int handle, int k, int *theta, int *sym, int *intr, int *extr,
                 int *pos_a, int *pos_b, int *zstar);

/* a posteriori write-back of live layer k, lane j: address, z_j, L_new,j */
void fk_model_llr(int handle, int k, int lane, int *addr, int *zref, int *llr);

/* result: decisions x_n in natural order, terminating layer, iterations, converged */
void fk_model_result(int handle, int *dec, int *term_layer, int *iters, int *converged);

void fk_model_free(int handle);

/*
 * check-node step alone: v2c[j * FK_Q_CAP + e] scaled delta-domain inputs and
 * zref[j] for j < nb; outputs as fk_model_cn
 */
void fk_model_check_node(int nb, const int *v2c, const int *zref, int *theta, int *sym,
                         int *intr, int *extr, int *pos_a, int *pos_b, int *zstar);

/* cycle schedule: issue offset d_k of live layer k from the latency formula */
int fk_model_issue_offset(int handle, int k);

#ifdef __cplusplus
}
#endif

#endif
