#include <cstdint>
#include <cstring>
#include <map>
#include <random>
#include <vector>

#include "Vfk_tb__Dpi.h"
#include "svdpi.h"

#include "fk_chan.h"
#include "fk_mix.h"
#include "fk_model.h"

extern "C" {
#include "fk_core.h"
}

namespace {

struct Frame {
  int code;
  std::vector<int> x;
  std::vector<int> chan;
  int handle;
};

std::mt19937 rng;
int variant_q = 32;
int next_frame = 0;
std::map<int, Frame> frames;

// valid-layer runs of a model frame, by the termination rule and by theta alone
struct Runs {
  std::vector<int> valid;
  std::vector<int> theta_only;
};
std::map<int, Runs> runs;

fk_field_t field;

// weak channel value for the x-domain difference d of symbol n, so that the
// delta-domain value of h_n d on first touch is the weight
void weaken(Frame &frame, int n, int d, int weight) {
  int x = frame.x[n];
  if (variant_q == 32) {
    for (int k = 0; k < 5; k++) {
      if ((d >> k) & 1) {
        frame.chan[n * 5 + k] = ((x >> k) & 1) ? -weight : weight;
      }
    }
  } else {
    frame.chan[n * 64 + (x ^ d)] = 63 - weight;
  }
}

// an x-domain difference of symbol n whose delta symbol h_n d is not in used;
// gf32 takes single bits, so one weight gives one delta value
int pick_difference(int code, int n, std::vector<int> &used, std::mt19937 &local) {
  int q = variant_q;
  int h = fk_chan_code_mult(code, n);
  int start = static_cast<int>(local() % static_cast<uint32_t>(q - 1));
  for (int i = 0; i < q - 1; i++) {
    int d = 1 + (start + i) % (q - 1);
    if (q == 32 && (d & (d - 1)) != 0) continue;
    int e = field.mul[h][d];
    bool taken = false;
    for (int u : used) taken |= u == e;
    if (!taken) {
      used.push_back(e);
      return d;
    }
  }
  return 0;
}

Frame *find_frame(int id) {
  auto it = frames.find(id);
  return it == frames.end() ? nullptr : &it->second;
}

}  // namespace

extern "C" {

void dv_init(int q, int seed) {
  variant_q = q;
  rng.seed(static_cast<uint32_t>(seed));
  fk_model_init(q);
  fk_field_init(&field, q);
  for (auto &entry : frames) {
    if (entry.second.handle >= 0) {
      fk_model_free(entry.second.handle);
    }
  }
  frames.clear();
}

// uniform in 0 .. range - 1
int dv_rand(int range) {
  if (range <= 1) {
    return 0;
  }
  return static_cast<int>(rng() % static_cast<uint32_t>(range));
}

int dv_code_load(const char *path) { return fk_chan_code_load(path); }

// code parameter by name index: 0 q, 1 z, 2 nb, 3 mb, 4 n, 5 k, 6 beats, 7 decision beats,
// 8 recovery offset
int dv_code_param(int code, int which) {
  switch (which) {
    case 0:
      return fk_chan_code_q(code);
    case 1:
      return fk_chan_code_z(code);
    case 2:
      return fk_chan_code_nb(code);
    case 3:
      return fk_chan_code_mb(code);
    case 4:
      return fk_chan_code_n(code);
    case 5:
      return fk_chan_code_k(code);
    case 6:
      return fk_chan_code_beats(code);
    case 7:
      return fk_chan_code_dec_beats(code);
    case 8:
      return fk_chan_code_recover(code);
    default:
      return -1;
  }
}

int dv_code_shift(int code, int b, int j) { return fk_chan_code_shift(code, b, j); }

int dv_code_mult(int code, int n) { return fk_chan_code_mult(code, n); }

// model slot tables follow the code a frame found in its hardware slot, and the offset
// its RECOVER register held
void dv_model_set_code(int slot, int code, int recover) {
  std::vector<int> shift(FK_MB_CAP * FK_NB_CAP, 0);
  std::vector<int> mult(FK_N_CAP, 1);
  fk_chan_code_tables(code, shift.data(), mult.data());
  fk_model_set_code(slot, fk_chan_code_nb(code), fk_chan_code_mb(code), shift.data(),
                    mult.data());
  fk_model_set_recover(slot, recover);
}

// kind: 0 all-zero noiseless, 1 random codeword noiseless, 2 random codeword
// through AWGN, 3 all-zero through AWGN, 4 random channel values
int dv_frame_new(int code, int kind, int ebn0_mdb, int seed) {
  Frame frame;
  frame.code = code;
  frame.handle = -1;
  frame.x.assign(FK_N_CAP, 0);
  frame.chan.assign(FK_CHAN_LEN_CAP, 0);
  switch (kind) {
    case 0:
      fk_chan_zero_codeword(code, frame.x.data());
      fk_chan_clean(code, frame.x.data(), frame.chan.data());
      break;
    case 1:
      fk_chan_random_codeword(code, seed, frame.x.data());
      fk_chan_clean(code, frame.x.data(), frame.chan.data());
      break;
    case 2:
      fk_chan_random_codeword(code, seed, frame.x.data());
      fk_chan_awgn(code, frame.x.data(), ebn0_mdb, seed, frame.chan.data());
      break;
    case 3:
      fk_chan_zero_codeword(code, frame.x.data());
      fk_chan_awgn(code, frame.x.data(), ebn0_mdb, seed, frame.chan.data());
      break;
    default:
      fk_chan_zero_codeword(code, frame.x.data());
      fk_chan_random_values(code, seed, frame.chan.data());
      break;
  }
  int id = next_frame++;
  frames[id] = std::move(frame);
  return id;
}

// frame number index at point number point of the model's error-rate program run with
// seed run_seed, drawn from the same hash of the three numbers
int dv_frame_fer(int code, int ebn0_mdb, int run_seed, int point, int index) {
  Frame frame;
  frame.code = code;
  frame.handle = -1;
  frame.x.assign(FK_N_CAP, 0);
  frame.chan.assign(FK_CHAN_LEN_CAP, 0);
  uint64_t key = fk_mix64(fk_mix64(static_cast<uint64_t>(run_seed)) ^
                          (static_cast<uint64_t>(point) << 32) ^ static_cast<uint64_t>(index));
  fk_chan_random_codeword(code, static_cast<int>(key & 0x7fffffff), frame.x.data());
  fk_chan_awgn_real(code, frame.x.data(), ebn0_mdb / 1000.0, fk_mix64(key), frame.chan.data(),
                    nullptr);
  int id = next_frame++;
  frames[id] = std::move(frame);
  return id;
}

// input beat as a 384-bit vector, unused high words zero
void dv_frame_beat(int id, int beat, svBitVecVal *data) {
  int words[12] = {0};
  Frame *frame = find_frame(id);
  if (frame != nullptr) {
    fk_chan_beat(frame->code, frame->chan.data(), beat, words);
  }
  for (int w = 0; w < 12; w++) {
    data[w] = static_cast<svBitVecVal>(words[w]);
  }
}

// saturated channel values on the all-zero codeword
// gf32: 0 all +31, 1 all -32, 2 random signs at +31 or -32
// gf64: 0 mu(0) = 63 and 0 elsewhere, 1 all 63, 2 random 0 or 63, 3 mu(0) = 0 and 63 elsewhere
int dv_frame_saturated(int code, int pattern, int seed) {
  Frame frame;
  std::mt19937 local(static_cast<uint32_t>(seed));
  frame.code = code;
  frame.handle = -1;
  frame.x.assign(FK_N_CAP, 0);
  frame.chan.assign(FK_CHAN_LEN_CAP, 0);
  fk_chan_zero_codeword(code, frame.x.data());
  int n = fk_chan_code_n(code);
  bool gf32 = fk_chan_code_q(code) == 32;
  for (int i = 0; i < n * (gf32 ? 5 : 64); i++) {
    int coin = static_cast<int>(local() & 1);
    int a = i % 64;
    if (gf32) {
      frame.chan[i] = pattern == 0 ? 31 : pattern == 1 ? -32 : (coin ? 31 : -32);
    } else if (pattern == 0) {
      frame.chan[i] = a == 0 ? 63 : 0;
    } else if (pattern == 1) {
      frame.chan[i] = 63;
    } else if (pattern == 2) {
      frame.chan[i] = coin ? 63 : 0;
    } else {
      frame.chan[i] = a == 0 ? 0 : 63;
    }
  }
  int id = next_frame++;
  frames[id] = std::move(frame);
  return id;
}

// runs the model on the frame's channel values; returns the model handle
int dv_frame_decode(int id, int slot, int imax, int tau, int recover) {
  Frame *frame = find_frame(id);
  if (frame == nullptr) {
    return -1;
  }
  dv_model_set_code(slot, frame->code, recover);
  frame->handle = fk_model_decode(slot, imax, tau, frame->chan.data());
  return frame->handle;
}

// symbol errors of the model's decisions against the transmitted codeword
int dv_frame_symbol_errors(int id, const int *dec) {
  Frame *frame = find_frame(id);
  if (frame == nullptr) {
    return -1;
  }
  int n = fk_chan_code_n(frame->code);
  int errors = 0;
  for (int i = 0; i < n; i++) {
    errors += dec[i] != frame->x[i];
  }
  return errors;
}

int dv_frame_syndrome(int id, const int *dec) {
  Frame *frame = find_frame(id);
  return frame == nullptr ? -1 : fk_chan_syndrome(frame->code, dec);
}

// symbols whose channel values alone point to another symbol, ties to the smaller value
int dv_frame_channel_errors(int id) {
  Frame *frame = find_frame(id);
  if (frame == nullptr) {
    return -1;
  }
  int n_total = fk_chan_code_n(frame->code);
  int errors = 0;
  for (int n = 0; n < n_total; n++) {
    int hard = 0;
    if (variant_q == 32) {
      for (int k = 0; k < 5; k++) hard |= (frame->chan[n * 5 + k] < 0) << k;
    } else {
      for (int a = 1; a < 64; a++) {
        if (frame->chan[n * 64 + a] > frame->chan[n * 64 + hard]) hard = a;
      }
    }
    errors += hard != frame->x[n];
  }
  return errors;
}

// First live layer whose CN message or write-back differs between two recovery offsets,
// or -1 if none does. The frame is decoded in model slot 2, which the testbench's
// slots 0 and 1 never use.
int dv_frame_offset_split(int id, int imax, int tau, int recover_a, int recover_b) {
  Frame *frame = find_frame(id);
  if (frame == nullptr) {
    return -1;
  }
  int handles[2];
  int offsets[2] = {recover_a, recover_b};
  for (int i = 0; i < 2; i++) {
    dv_model_set_code(2, frame->code, offsets[i]);
    handles[i] = fk_model_decode(2, imax, tau, frame->chan.data());
  }
  int nb = fk_chan_code_nb(frame->code);
  int layers[2] = {fk_model_layers(handles[0]), fk_model_layers(handles[1])};
  int common = layers[0] < layers[1] ? layers[0] : layers[1];
  int split = layers[0] == layers[1] ? -1 : common;
  for (int k = 0; k < common && split < 0; k++) {
    fk_msg_t msg[2];
    int addr[2];
    int zref[2];
    int llr[2][FK_Q_CAP];
    for (int i = 0; i < 2; i++) {
      std::memset(&msg[i], 0, sizeof(fk_msg_t));
      fk_model_cn(handles[i], k, &msg[i].theta, msg[i].sym, msg[i].intr, msg[i].extr,
                  msg[i].pos_a, msg[i].pos_b, msg[i].zstar);
    }
    bool same = std::memcmp(&msg[0], &msg[1], sizeof(fk_msg_t)) == 0;
    for (int j = 0; j < nb && same; j++) {
      for (int i = 0; i < 2; i++) fk_model_llr(handles[i], k, j, &addr[i], &zref[i], llr[i]);
      same = addr[0] == addr[1] && zref[0] == zref[1] &&
             std::memcmp(llr[0], llr[1], sizeof(int) * variant_q) == 0;
    }
    if (!same) split = k;
  }
  fk_model_free(handles[0]);
  fk_model_free(handles[1]);
  return split;
}

void dv_frame_free(int id) {
  Frame *frame = find_frame(id);
  if (frame == nullptr) {
    return;
  }
  if (frame->handle >= 0) {
    runs.erase(frame->handle);
    fk_model_free(frame->handle);
  }
  frames.erase(id);
}

int dv_model_layers(int handle) { return fk_model_layers(handle); }

int dv_model_offset(int handle, int k) { return fk_model_issue_offset(handle, k); }

void dv_model_cn(int handle, int k, int *theta, int *sym, int *intr, int *extr, int *pos_a,
                 int *pos_b, int *zstar) {
  std::memset(zstar, 0, sizeof(int) * FK_NB_CAP);
  fk_model_cn(handle, k, theta, sym, intr, extr, pos_a, pos_b, zstar);
}

void dv_model_llr(int handle, int k, int lane, int *addr, int *zref, int *llr) {
  fk_model_llr(handle, k, lane, addr, zref, llr);
}

void dv_model_result(int handle, int *dec, int *term_layer, int *iters, int *converged) {
  fk_model_result(handle, dec, term_layer, iters, converged);
}


// Rebuilds the valid-layer test of the termination rule from the model's trace:
// theta = 0, and every z_j equal to the hard decision of n_j left by the layers
// before (block row 0 of iteration 0 passes). The theta-only run is the rule
// without the decision test. Returns the number of layers scanned.
int dv_model_scan(int handle, int nb, int z, int mb) {
  int layers = fk_model_layers(handle);
  int q = variant_q;
  std::vector<int> hard(FK_N_CAP, -1);
  Runs result;
  int run = 0;
  int run_theta = 0;
  int theta;
  int sym[FK_L_CAP];
  int intr[FK_L_CAP];
  int extr[FK_L_CAP];
  int pos_a[FK_L_CAP];
  int pos_b[FK_L_CAP];
  int zstar[FK_NB_CAP];
  int llr[FK_Q_CAP];
  for (int k = 0; k < layers; k++) {
    fk_model_cn(handle, k, &theta, sym, intr, extr, pos_a, pos_b, zstar);
    bool first = k < z;
    bool decisions_hold = true;
    for (int j = 0; j < nb; j++) {
      int addr;
      int zref;
      fk_model_llr(handle, k, j, &addr, &zref, llr);
      int n = j * z + addr;
      if (!first && hard[n] != zref) {
        decisions_hold = false;
      }
      int best = zref;
      for (int a = 0; a < q; a++) {
        if (llr[a] < llr[best]) {
          best = a;
        }
      }
      hard[n] = best;
    }
    run = (theta == 0 && decisions_hold) ? run + 1 : 0;
    run_theta = theta == 0 ? run_theta + 1 : 0;
    result.valid.push_back(run);
    result.theta_only.push_back(run_theta);
  }
  (void)mb;
  runs[handle] = result;
  return layers;
}

// run length at layer k after dv_model_scan; which 0 the rule, 1 theta alone
int dv_model_run(int handle, int k, int which) {
  auto it = runs.find(handle);
  if (it == runs.end() || k < 0 || k >= static_cast<int>(it->second.valid.size())) {
    return -1;
  }
  return which == 0 ? it->second.valid[k] : it->second.theta_only[k];
}


// Random codeword, noiseless channel with weak values placed so that layers 0 to 4 of
// block row 0 reach the check-node corner cases on first touch. Pattern 0 aims at ties
// among the m1 values, pattern 1 at two of the L smallest in one lane. Every other
// symbol gets one or two weak differences with probability one third.
int dv_frame_corner(int code, int pattern, int seed) {
  Frame frame;
  std::mt19937 local(static_cast<uint32_t>(seed));
  frame.code = code;
  frame.handle = -1;
  frame.x.assign(FK_N_CAP, 0);
  frame.chan.assign(FK_CHAN_LEN_CAP, 0);
  fk_chan_random_codeword(code, seed, frame.x.data());
  fk_chan_clean(code, frame.x.data(), frame.chan.data());
  int z = fk_chan_code_z(code);
  int nb = fk_chan_code_nb(code);
  int n_total = fk_chan_code_n(code);
  std::vector<bool> touched(n_total, false);

  // per layer: weights of lane 0, 1, ...; a lane with several weights holds them all
  std::vector<std::vector<std::vector<int>>> recipes;
  if (pattern == 0) {
    recipes.push_back({{4}, {4}, {4}, {4}, {4}, {4}, {4}, {4}});
    recipes.push_back({{2}, {3}, {9}});
    recipes.push_back({{2}, {4}, {4}, {4}, {4}, {4}, {4}, {4}, {4}, {4}});
    recipes.push_back({{5}, {3}, {5}, {3}, {5}});
    recipes.push_back({{6}, {7}, {6}, {7}});
  } else {
    recipes.push_back({{2, 5, 6}, {9}});
    recipes.push_back({{4, 4}, {4}, {4}});
    recipes.push_back({{7}, {3, 3, 8}, {3}});
    recipes.push_back({{10}, {12}, {2, 11}});
    recipes.push_back({{5, 5, 5}, {5, 5}});
  }
  for (size_t r = 0; r < recipes.size(); r++) {
    int row = static_cast<int>(r);
    std::vector<int> used;
    for (size_t j = 0; j < recipes[r].size(); j++) {
      int lane = static_cast<int>(j);
      if (lane >= nb) break;
      int n = lane * z + (row + fk_chan_code_shift(code, 0, lane)) % z;
      touched[n] = true;
      int weights = static_cast<int>(recipes[r][j].size());
      for (int w = 0; w < weights; w++) {
        int d = pick_difference(code, n, used, local);
        if (d != 0) weaken(frame, n, d, recipes[r][j][w]);
      }
    }
  }

  for (int n = 0; n < n_total; n++) {
    if (touched[n] || local() % 3 != 0) continue;
    std::vector<int> used;
    int count = 1 + static_cast<int>(local() % 2);
    for (int i = 0; i < count; i++) {
      int d = pick_difference(code, n, used, local);
      if (d != 0) weaken(frame, n, d, 1 + static_cast<int>(local() % 12));
    }
  }
  int id = next_frame++;
  frames[id] = std::move(frame);
  return id;
}

// Check-node corner cases of layer k, from the model's trace. The CN input is rebuilt as
// Q'_j = L_new,j - R_new,j, clipped at 63 as the check node takes it, and checked by
// running the check node on it again. Where the update clamped L_new,j at 127 the
// difference is below Q'_j, but R_new,j is at most 54, so both clip to 63. Returns -1 if that does not give the model's message, and otherwise bit 0
// for two of beta_1 to beta_L with equal m1, bit 1 for m1 of beta_L equal to that of the
// next symbol, bit 2 for a two-deviation candidate with p_k = p_l, bit 3 for an m1 among
// the L smallest reached by two lanes.
int dv_model_corner(int handle, int k, int nb, int recover) {
  int q = variant_q;
  int l = field.l;
  fk_msg_t msg;
  std::memset(&msg, 0, sizeof(msg));
  fk_model_cn(handle, k, &msg.theta, msg.sym, msg.intr, msg.extr, msg.pos_a, msg.pos_b,
              msg.zstar);
  int qs[FK_NB_CAP][FK_Q_CAP];
  int zref[FK_NB_CAP];
  int llr[FK_Q_CAP];
  int r[FK_Q_CAP];
  for (int j = 0; j < nb; j++) {
    int addr;
    fk_model_llr(handle, k, j, &addr, &zref[j], llr);
    fk_c2v_core(&field, &msg, j, recover, r);
    int qprime[FK_Q_CAP];
    for (int a = 0; a < q; a++) {
      qprime[a] = llr[a] - r[a];
      if (qprime[a] < 0 || qprime[a] > 127) return -1;
    }
    if (qprime[zref[j]] != 0) return -1;
    for (int e = 0; e < q; e++) {
      int clipped = qprime[e ^ zref[j]] > 63 ? 63 : qprime[e ^ zref[j]];
      qs[j][e] = (3 * clipped + 2) >> 2;
    }
  }
  fk_msg_t again;
  fk_cn_core(&field, nb, (const int(*)[FK_Q_CAP])qs, zref, &again);
  if (again.theta != msg.theta) return -1;
  for (int i = 0; i < l; i++) {
    if (again.sym[i] != msg.sym[i] || again.intr[i] != msg.intr[i] ||
        again.extr[i] != msg.extr[i] || again.pos_a[i] != msg.pos_a[i] ||
        again.pos_b[i] != msg.pos_b[i]) {
      return -1;
    }
  }

  int m1[FK_Q_CAP];
  int pos[FK_Q_CAP];
  int lanes_at_m1[FK_Q_CAP];
  for (int e = 1; e < q; e++) {
    m1[e] = qs[0][e];
    pos[e] = 0;
    for (int j = 1; j < nb; j++) {
      if (qs[j][e] < m1[e]) {
        m1[e] = qs[j][e];
        pos[e] = j;
      }
    }
    lanes_at_m1[e] = 0;
    for (int j = 0; j < nb; j++) lanes_at_m1[e] += qs[j][e] == m1[e];
  }
  int beta[FK_L_CAP + 2];
  bool taken[FK_Q_CAP] = {false};
  for (int rank = 1; rank <= l + 1; rank++) {
    int pick = -1;
    for (int e = 1; e < q; e++) {
      if (!taken[e] && (pick < 0 || m1[e] < m1[pick])) pick = e;
    }
    taken[pick] = true;
    beta[rank] = pick;
  }
  int flags = 0;
  for (int a = 1; a <= l; a++) {
    for (int b = a + 1; b <= l; b++) {
      if (m1[beta[a]] == m1[beta[b]]) flags |= 1;
    }
    if (lanes_at_m1[beta[a]] > 1) flags |= 8;
  }
  if (m1[beta[l]] == m1[beta[l + 1]]) flags |= 2;
  // two-deviation candidates (2, 1), and for L = 8 also (3, 1) and (3, 2)
  if (pos[beta[2]] == pos[beta[1]]) flags |= 4;
  if (l == 8 && (pos[beta[3]] == pos[beta[1]] || pos[beta[3]] == pos[beta[2]])) flags |= 4;
  return flags;
}

}
