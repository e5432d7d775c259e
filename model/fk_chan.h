#ifndef FK_CHAN_H
#define FK_CHAN_H

#include "fk_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* capacities of the caller's arrays */
#define FK_CHAN_CODES 16
#define FK_CHAN_LEN_CAP (FK_N_CAP * FK_Q_CAP)
#define FK_CHAN_WORDS_CAP (FK_N_CAP * 12)
#define FK_CHAN_DEC_WORDS_CAP 256

/* gf32 bit LLR = round(2 y / sigma^2 * scale / 1000), clamped to -31..31 */
#define FK_CHAN_GF32_SCALE 3000
/* gf64 metric = round(llr(a) * scale / 1000) + offset, clamped to 0..63 */
#define FK_CHAN_GF64_SCALE 1000
#define FK_CHAN_GF64_OFFSET 20

/* code tables from a code JSON file; returns a code id, or -1 */
int fk_chan_code_load(const char *path);
/* optional null-space generator from mkcode --gen; 0 on success */
int fk_chan_code_load_gen(int code, const char *path);

int fk_chan_code_q(int code);
int fk_chan_code_z(int code);
int fk_chan_code_nb(int code);
int fk_chan_code_mb(int code);
int fk_chan_code_n(int code);
int fk_chan_code_k(int code);
int fk_chan_code_shift(int code, int b, int j);
int fk_chan_code_mult(int code, int n);
/* recovery offset of the symbols outside the entries, 0 where the table has none */
int fk_chan_code_recover(int code);
/* input beats of a frame, 32-bit words per input beat, output decision beats */
int fk_chan_code_beats(int code);
int fk_chan_code_beat_words(int code);
int fk_chan_code_dec_beats(int code);
/* shift[b * FK_NB_CAP + j] and mult[n], the layout fk_model_set_code takes */
void fk_chan_code_tables(int code, int *shift, int *mult);
/* checks of H not satisfied by x (natural order), 0 for a codeword */
int fk_chan_syndrome(int code, const int *x);

/* codewords x[n], n < N */
void fk_chan_zero_codeword(int code, int *x);
void fk_chan_random_codeword(int code, int seed, int *x);

/*
 * channel values in the fk_model_decode layout (gf32 chan[n * 5 + k],
 * gf64 chan[n * 64 + a]); Eb/N0 in thousandths of a dB
 */
void fk_chan_awgn(int code, const int *x, int ebn0_mdb, int seed, int *chan);
/* noiseless, saturated: gf32 +-31, gf64 63 for x_n and 0 elsewhere */
void fk_chan_clean(int code, const int *x, int *chan);
/* uniformly random values over the whole input range, -32 included */
void fk_chan_random_values(int code, int seed, int *chan);

/* input beat k as 32-bit words, word 0 holding bits 31:0 */
void fk_chan_beat(int code, const int *chan, int beat, int *words);
/* all input beats, words[beat * beat_words + w]; returns the beat count */
int fk_chan_pack(int code, const int *chan, int *words);
/* output decision beats, 4 words each; returns the beat count */
int fk_chan_pack_decisions(int code, const int *dec, int *words);
/* status beat, 4 words */
void fk_chan_status(int seq, int slot, int converged, int err_len, int err_slot, int iters,
                    int layer, int *words);

/*
 * for the error-rate tool: also returns the unquantized channel, gf32 bit
 * LLRs 2 y / sigma^2 at llr[n * 5 + k], gf64 L_x(a) at llr[n * 64 + a]
 */
void fk_chan_awgn_real(int code, const int *x, double ebn0_db, unsigned long long seed,
                       int *chan, double *llr);
double fk_chan_rate(int code);

#ifdef __cplusplus
}
#endif

#endif
