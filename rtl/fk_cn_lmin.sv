module fk_cn_lmin
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input  logic          clk,
    input  msg_t  [Q-1:1] min1_s5,
    input  lane_t [Q-1:1] pos_s5,
    input  msg_t  [Q-1:1] min2_s6,
    output sym_t  [L-1:0] beta_s6,
    output msg_t  [L-1:0] beta_min1_s6,
    output lane_t [L-1:0] beta_pos_s6,
    output msg_t  [L-1:0] beta_min2_s6,
    output msg_t  [Q-1:1] min1_s6
);

  // The count of symbols ahead is split between S5 and S6: S5 counts each of
  // PARTS ranges of the field, saturated at L, and S6 adds the counts.
  localparam int unsigned PARTS = 4;
  localparam int unsigned PART_SIZE = (Q - 1 + PARTS - 1) / PARTS;
  localparam int unsigned COUNT_W = $clog2(PART_SIZE + 1);
  localparam int unsigned RANK_W = $clog2(L + 1);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [RANK_W-1:0] rank_t;
  typedef logic [$clog2(PARTS * L + 1)-1:0] sum_t;

  function automatic count_t count_ones(logic [PART_SIZE-1:0] bits);
    count_t [PART_SIZE-1:0] partial;
    for (int unsigned e = 0; e < PART_SIZE; e++) begin
      partial[e] = count_t'(bits[e]);
    end
    for (int unsigned span = 1; span < PART_SIZE; span = 2 * span) begin
      for (int unsigned e = 0; e + span < PART_SIZE; e = e + 2 * span) begin
        partial[e] = partial[e] + partial[e+span];
      end
    end
    return partial[0];
  endfunction

  logic  [Q-1:1][    Q-1:1] ahead;
  rank_t [Q-1:1][PARTS-1:0] part;
  rank_t [Q-1:1][PARTS-1:0] part_s6;
  rank_t [Q-1:1]            rank_s6;
  lane_t [Q-1:1]            pos_s6;

  // pairwise order by (m1, symbol)
  always_comb begin
    ahead = '0;
    for (int unsigned low = 1; low < Q; low++) begin
      for (int unsigned high = low + 1; high < Q; high++) begin
        ahead[high][low] = min1_s5[low] <= min1_s5[high];
        ahead[low][high] = !ahead[high][low];
      end
    end
  end

  // symbols ahead in each range, saturated at L
  always_comb begin
    for (int unsigned e = 1; e < Q; e++) begin
      for (int unsigned p = 0; p < PARTS; p++) begin
        logic   [PART_SIZE-1:0] bits;
        count_t                 count;
        bits = '0;
        for (int unsigned i = 0; i < PART_SIZE; i++) begin
          if (p * PART_SIZE + i + 1 < Q) begin
            bits[i] = ahead[e][p*PART_SIZE+i+1];
          end
        end
        count = count_ones(bits);
        part[e][p] = (count >= count_t'(L)) ? rank_t'(L) : rank_t'(count);
      end
    end
  end

  always_ff @(posedge clk) begin
    part_s6 <= part;
    min1_s6 <= min1_s5;
    pos_s6  <= pos_s5;
  end

  // rank, saturated at L
  always_comb begin
    for (int unsigned e = 1; e < Q; e++) begin
      sum_t sum;
      sum = '0;
      for (int unsigned p = 0; p < PARTS; p++) begin
        sum = sum + sum_t'(part_s6[e][p]);
      end
      rank_s6[e] = (sum >= sum_t'(L)) ? rank_t'(L) : rank_t'(sum);
    end
  end

  // every rank below L belongs to exactly one symbol
  always_comb begin
    beta_s6      = '0;
    beta_min1_s6 = '0;
    beta_pos_s6  = '0;
    beta_min2_s6 = '0;
    for (int unsigned k = 0; k < L; k++) begin
      for (int unsigned e = 1; e < Q; e++) begin
        if (rank_s6[e] == rank_t'(k)) begin
          beta_s6[k]      = beta_s6[k] | sym_t'(e);
          beta_min1_s6[k] = beta_min1_s6[k] | min1_s6[e];
          beta_pos_s6[k]  = beta_pos_s6[k] | pos_s6[e];
          beta_min2_s6[k] = beta_min2_s6[k] | min2_s6[e];
        end
      end
    end
  end

endmodule
