#include <stdio.h>
#include <stdlib.h>

#include "fk_chan.h"
#include "fk_model.h"

/* one frame's channel values and every observation of the model, as text */
int main(int argc, char **argv) {
  if (argc != 7) {
    fprintf(stderr, "usage: model_dump CODE SEED EBN0_MDB IMAX TAU KIND\n");
    return 2;
  }
  int code = fk_chan_code_load(argv[1]);
  if (code < 0) return 2;
  int seed = atoi(argv[2]);
  int ebn0_mdb = atoi(argv[3]);
  int imax = atoi(argv[4]);
  int tau = atoi(argv[5]);
  int kind = atoi(argv[6]);

  int q = fk_chan_code_q(code);
  int n_total = fk_chan_code_n(code);
  int nb = fk_chan_code_nb(code);
  int l = q == 32 ? 4 : 8;
  int nb_max = q == 32 ? 30 : 16;
  int per_symbol = q == 32 ? 5 : 64;
  static int x[FK_N_CAP], chan[FK_CHAN_LEN_CAP], dec[FK_N_CAP];
  static int shift[FK_MB_CAP * FK_NB_CAP], mult[FK_N_CAP];

  fk_chan_random_codeword(code, seed, x);
  if (kind == 0) {
    fk_chan_awgn(code, x, ebn0_mdb, seed, chan);
  } else {
    fk_chan_random_values(code, seed, chan);
  }

  fk_model_init(q);
  fk_chan_code_tables(code, shift, mult);
  fk_model_set_code(0, nb, fk_chan_code_mb(code), shift, mult);
  fk_model_set_recover(0, fk_chan_code_recover(code));
  int handle = fk_model_decode(0, imax, tau, chan);
  if (handle < 0) return 2;

  printf("chan");
  for (int i = 0; i < n_total * per_symbol; i++) printf(" %d", chan[i]);
  printf("\n");

  int layers = fk_model_layers(handle);
  for (int k = 0; k < layers; k++) {
    int theta, sym[FK_L_CAP], intr[FK_L_CAP], extr[FK_L_CAP], pa[FK_L_CAP], pb[FK_L_CAP];
    int zstar[FK_NB_CAP];
    fk_model_cn(handle, k, &theta, sym, intr, extr, pa, pb, zstar);
    printf("cn %d %d %d", k, fk_model_issue_offset(handle, k), theta);
    for (int i = 0; i < l; i++) printf(" %d %d %d %d %d", sym[i], intr[i], extr[i], pa[i], pb[i]);
    for (int j = 0; j < nb_max; j++) printf(" %d", zstar[j]);
    printf("\n");
    for (int j = 0; j < nb; j++) {
      int addr, zref, llr[FK_Q_CAP];
      fk_model_llr(handle, k, j, &addr, &zref, llr);
      printf("llr %d %d %d %d", k, j, addr, zref);
      for (int a = 0; a < q; a++) printf(" %d", llr[a]);
      printf("\n");
    }
  }

  int term, iters, conv;
  fk_model_result(handle, dec, &term, &iters, &conv);
  printf("result %d %d %d", term, iters, conv);
  for (int n = 0; n < n_total; n++) printf(" %d", dec[n]);
  printf("\n");
  fk_model_free(handle);
  return 0;
}
