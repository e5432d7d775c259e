// the checker reads the compressor's inputs, which are not all used by every point
/* verilator lint_off UNUSEDSIGNAL */
module fk_cn_unit_cover
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 write_valid,
    input sym_t  [L-1:0]        beta,
    input msg_t  [L-1:0]        beta_min1,
    input lane_t [L-1:0]        beta_pos,
    input msg_t  [Q-1:1]        min1
);

  localparam int unsigned PAIR_TOP = (L == 8) ? 3 : 2;
  localparam int unsigned CANDIDATES = L + PAIR_TOP * (PAIR_TOP - 1) / 2;
  localparam int unsigned INDEX_W = $clog2(CANDIDATES + 1);

  typedef logic [INDEX_W-1:0] index_t;

  logic in_reset;
  logic [CANDIDATES-1:0] pair;
  logic [CANDIDATES-1:0] legal;
  logic [CANDIDATES-1:0] repeated;
  sym_t [CANDIDATES-1:0] cand_sym;
  index_t [L-1:0] source;
  logic tie_inside;
  logic tie_boundary;

  assign in_reset = !rst_n;

  // candidate list in priority order, each pair (k, l) right after k
  always_comb begin
    int unsigned count;
    count = 0;
    pair = '0;
    legal = '0;
    cand_sym = '0;
    for (int unsigned k = 0; k < L; k++) begin
      cand_sym[count] = beta[k];
      legal[count] = 1'b1;
      count++;
      if (k < PAIR_TOP) begin
        for (int unsigned l = 0; l < k; l++) begin
          pair[count] = 1'b1;
          cand_sym[count] = beta[k] ^ beta[l];
          legal[count] = beta_pos[k] != beta_pos[l];
          count++;
        end
      end
    end
  end

  // entry sources, first L legal candidates that repeat no earlier one
  always_comb begin
    int unsigned entry;
    entry = 0;
    source = '1;
    for (int unsigned c = 0; c < CANDIDATES; c++) begin
      repeated[c] = 1'b0;
      for (int unsigned d = 0; d < c; d++) begin
        repeated[c] = repeated[c] | (legal[d] && cand_sym[d] == cand_sym[c]);
      end
      if (legal[c] && !repeated[c] && entry < L) begin
        source[entry] = index_t'(c);
        entry++;
      end
    end
  end

  // m1 ties among the chosen symbols and at the L-th place
  always_comb begin
    tie_inside = 1'b0;
    tie_boundary = 1'b0;
    for (int unsigned k = 0; k + 1 < L; k++) begin
      tie_inside = tie_inside | (beta_min1[k] == beta_min1[k+1]);
    end
    for (int unsigned e = 1; e < Q; e++) begin
      logic chosen;
      chosen = 1'b0;
      for (int unsigned k = 0; k < L; k++) begin
        chosen = chosen | (beta[k] == sym_t'(e));
      end
      tie_boundary = tie_boundary | (!chosen && min1[e] == beta_min1[L-1]);
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (in_reset);

  c_m1_tie_inside :
  cover property (write_valid && tie_inside);

  c_m1_tie_boundary :
  cover property (write_valid && tie_boundary);

  // two m1 minima in one column make a pair candidate illegal
  c_pair_one_column :
  cover property (write_valid && |(pair & ~legal));

  c_duplicate_skipped :
  cover property (write_valid && |(legal & repeated));

  c_entry0_c0 :
  cover property (write_valid && source[0] == index_t'(0));

  c_entry1_c1 :
  cover property (write_valid && source[1] == index_t'(1));

  c_entry2_c2 :
  cover property (write_valid && source[2] == index_t'(2));

  c_entry2_c3 :
  cover property (write_valid && source[2] == index_t'(3));

  c_entry3_c3 :
  cover property (write_valid && source[3] == index_t'(3));

  c_entry3_c4 :
  cover property (write_valid && source[3] == index_t'(4));

  // candidates 2, 4 and 5 are the pairs (1, 0), (2, 0) and (2, 1)
  if (L == 8) begin : g_l8
    c_entry3_c6 :
    cover property (write_valid && source[3] == index_t'(6));

    c_entry4_c4 :
    cover property (write_valid && source[4] == index_t'(4));

    c_entry4_c5 :
    cover property (write_valid && source[4] == index_t'(5));

    c_entry4_c7 :
    cover property (write_valid && source[4] == index_t'(7));

    c_entry5_c5 :
    cover property (write_valid && source[5] == index_t'(5));

    c_entry5_c6 :
    cover property (write_valid && source[5] == index_t'(6));

    c_entry5_c7 :
    cover property (write_valid && source[5] == index_t'(7));

    c_entry5_c8 :
    cover property (write_valid && source[5] == index_t'(8));

    c_entry6_c6 :
    cover property (write_valid && source[6] == index_t'(6));

    c_entry6_c7 :
    cover property (write_valid && source[6] == index_t'(7));

    c_entry6_c8 :
    cover property (write_valid && source[6] == index_t'(8));

    c_entry6_c9 :
    cover property (write_valid && source[6] == index_t'(9));

    c_entry7_c7 :
    cover property (write_valid && source[7] == index_t'(7));

    c_entry7_c8 :
    cover property (write_valid && source[7] == index_t'(8));

    c_entry7_c9 :
    cover property (write_valid && source[7] == index_t'(9));

    c_entry7_c10 :
    cover property (write_valid && source[7] == index_t'(10));
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind fk_cn_unit fk_cn_unit_cover u_cn_unit_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .write_valid(cn_all_write_s7.valid),
    .beta       (u_compress.beta_s7),
    .beta_min1  (u_compress.beta_min1_s7),
    .beta_pos   (u_compress.beta_pos_s7),
    .min1       (u_compress.min1_s7)
);
