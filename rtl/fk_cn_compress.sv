module fk_cn_compress
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input  logic          clk,
    input  sym_t  [L-1:0] beta_s6,
    input  msg_t  [L-1:0] beta_min1_s6,
    input  lane_t [L-1:0] beta_pos_s6,
    input  msg_t  [L-1:0] beta_min2_s6,
    input  msg_t  [Q-1:1] min1_s6,
    output sym_t  [L-1:0] sym_s7,
    output msg_t  [L-1:0] intr_s7,
    output msg_t  [L-1:0] extr_s7,
    output lane_t [L-1:0] pos_a_s7,
    output lane_t [L-1:0] pos_b_s7
);

  // two-deviation pairs are formed among beta_1 to beta_PAIR_TOP
  localparam int unsigned PAIR_TOP = (L == 8) ? 3 : 2;
  localparam int unsigned PAIRS = PAIR_TOP * (PAIR_TOP - 1) / 2;
  localparam int unsigned CANDIDATES = L + PAIRS;
  localparam int unsigned INDEX_W = $clog2(L);
  localparam int unsigned SLOT_W = $clog2(CANDIDATES);

  if (L != 4 && L != 8) begin : g_list_check
    $error("fk_cn_compress has candidate lists for L = 4 and L = 8 only");
  end

  typedef struct packed {
    logic               pair;
    logic [INDEX_W-1:0] high;
    logic [INDEX_W-1:0] low;
  } candidate_t;

  typedef candidate_t [CANDIDATES-1:0] candidate_list_t;

  // priority order, each pair (k, l) right after candidate k
  function automatic candidate_list_t candidate_list();
    candidate_list_t list;
    int unsigned     count;
    list  = '0;
    count = 0;
    for (int unsigned k = 0; k < L; k++) begin
      list[count].high = INDEX_W'(k);
      list[count].low  = INDEX_W'(k);
      count++;
      if (k < PAIR_TOP) begin
        for (int unsigned l = 0; l < k; l++) begin
          list[count].pair = 1'b1;
          list[count].high = INDEX_W'(k);
          list[count].low  = INDEX_W'(l);
          count++;
        end
      end
    end
    return list;
  endfunction

  localparam candidate_list_t LIST = candidate_list();

  // The L-MF symbols are distinct and nonzero. Two singles therefore never
  // carry the same symbol, nor do two pairs that share a member, nor a pair
  // and one of its own members, and those tests are left out.
  function automatic logic may_repeat(int unsigned a, int unsigned b);
    if (!LIST[a].pair && !LIST[b].pair) begin
      return 1'b0;
    end else if (LIST[a].pair && LIST[b].pair) begin
      return LIST[a].high != LIST[b].high && LIST[a].high != LIST[b].low
          && LIST[a].low != LIST[b].high && LIST[a].low != LIST[b].low;
    end else if (LIST[a].pair) begin
      return LIST[b].high != LIST[a].high && LIST[b].high != LIST[a].low;
    end else begin
      return LIST[a].high != LIST[b].high && LIST[a].high != LIST[b].low;
    end
  endfunction

  // position of a pair candidate among the pairs
  function automatic int unsigned pair_number(int unsigned c);
    int unsigned number;
    number = 0;
    for (int unsigned d = 0; d < c; d++) begin
      number += int'(LIST[d].pair);
    end
    return number;
  endfunction

  function automatic msg_t min1_of(sym_t symbol, msg_t [Q-1:1] table_min1);
    msg_t value;
    value = '0;
    for (int unsigned e = 1; e < Q; e++) begin
      if (symbol == sym_t'(e)) begin
        value = table_min1[e];
      end
    end
    return value;
  endfunction

  // a candidate that no test can drop
  function automatic logic always_valid(int unsigned c);
    logic tested;
    tested = LIST[c].pair;
    for (int unsigned d = 0; d < c; d++) begin
      tested = tested | may_repeat(c, d);
    end
    return !tested;
  endfunction

  sym_t  [CANDIDATES-1:0]             cand_sym_s6;
  logic  [CANDIDATES-1:0]             legal_s6;
  logic  [CANDIDATES-1:0]             valid_s6;
  logic  [CANDIDATES-1:0]             valid_s7;
  logic  [CANDIDATES-1:0]             entered;
  logic  [CANDIDATES-1:0][SLOT_W-1:0] slot;
  sym_t  [PAIRS-1:0]                  pair_sym_s6;
  sym_t  [PAIRS-1:0]                  pair_sym_s7;
  sym_t  [L-1:0]                      beta_s7;
  msg_t  [L-1:0]                      beta_min1_s7;
  lane_t [L-1:0]                      beta_pos_s7;
  msg_t  [L-1:0]                      beta_min2_s7;
  msg_t  [Q-1:1]                      min1_s7;

  // candidate symbols and legality
  always_comb begin
    for (int unsigned c = 0; c < CANDIDATES; c++) begin
      if (LIST[c].pair) begin
        cand_sym_s6[c] = beta_s6[LIST[c].high] ^ beta_s6[LIST[c].low];
        legal_s6[c]    = beta_pos_s6[LIST[c].high] != beta_pos_s6[LIST[c].low];
        pair_sym_s6[pair_number(c)] = cand_sym_s6[c];
      end else begin
        cand_sym_s6[c] = beta_s6[LIST[c].high];
        legal_s6[c]    = 1'b1;
      end
    end
  end

  // validity against every earlier legal candidate, a stage ahead of the list
  always_comb begin
    for (int unsigned c = 0; c < CANDIDATES; c++) begin
      logic repeated;
      repeated = 1'b0;
      for (int unsigned d = 0; d < c; d++) begin
        if (may_repeat(c, d)) begin
          repeated = repeated | (legal_s6[d] && cand_sym_s6[d] == cand_sym_s6[c]);
        end
      end
      valid_s6[c] = legal_s6[c] && !repeated;
    end
  end

  always_ff @(posedge clk) begin
    valid_s7     <= valid_s6;
    pair_sym_s7  <= pair_sym_s6;
    beta_s7      <= beta_s6;
    beta_min1_s7 <= beta_min1_s6;
    beta_pos_s7  <= beta_pos_s6;
    beta_min2_s7 <= beta_min2_s6;
    min1_s7      <= min1_s6;
  end

  // candidates in the list
  always_comb begin
    for (int unsigned c = 0; c < CANDIDATES; c++) begin
      entered[c] = always_valid(c) || valid_s7[c];
    end
  end

  // entry slot of each valid candidate
  always_comb begin
    for (int unsigned c = 0; c < CANDIDATES; c++) begin
      logic [CANDIDATES-1:0] earlier;
      earlier = entered & ((CANDIDATES'(1) << c) - CANDIDATES'(1));
      slot[c] = SLOT_W'($countones(earlier));
    end
  end

  // first L valid candidates
  always_comb begin
    sym_s7   = '0;
    intr_s7  = '0;
    extr_s7  = '0;
    pos_a_s7 = '0;
    pos_b_s7 = '0;
    for (int unsigned entry = 0; entry < L; entry++) begin
      for (int unsigned c = entry; c < CANDIDATES; c++) begin
        if (entered[c] && slot[c] == SLOT_W'(entry)) begin
          pos_a_s7[entry] = pos_a_s7[entry] | beta_pos_s7[LIST[c].high];
          intr_s7[entry]  = intr_s7[entry] | beta_min1_s7[LIST[c].high];
          if (LIST[c].pair) begin
            sym_s7[entry]   = sym_s7[entry] | pair_sym_s7[pair_number(c)];
            extr_s7[entry]  = extr_s7[entry] | min1_of(pair_sym_s7[pair_number(c)], min1_s7);
            pos_b_s7[entry] = pos_b_s7[entry] | beta_pos_s7[LIST[c].low];
          end else begin
            sym_s7[entry]   = sym_s7[entry] | beta_s7[LIST[c].high];
            extr_s7[entry]  = extr_s7[entry] | beta_min2_s7[LIST[c].high];
            pos_b_s7[entry] = pos_b_s7[entry] | beta_pos_s7[LIST[c].high];
          end
        end
      end
    end
  end

endmodule
