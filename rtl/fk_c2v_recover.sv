module fk_c2v_recover
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input  sym_t     [L-1:0] sym,
    input  msg_t     [L-1:0] intr,
    input  msg_t     [L-1:0] extr,
    input  lane_t    [L-1:0] pos_a,
    input  lane_t    [L-1:0] pos_b,
    input  sym_t             offset,
    input  lane_t            lane,
    input  recover_t         recover,
    output msg_vec_t         c2v
);

  sym_t [L-1:0] entry_sym;
  msg_t [L-1:0] entry_value;

  // entries as this lane sees them
  for (genvar entry = 0; entry < L; entry++) begin : g_entry
    logic deviates;
    assign deviates           = pos_a[entry] == lane || pos_b[entry] == lane;
    assign entry_value[entry] = deviates ? extr[entry] : intr[entry];
    assign entry_sym[entry]   = sym[entry] ^ offset;
  end

  // value outside the entries
  // It is formed from the stored fields and not from entry L's value, so the
  // lane compare, the adder and the compare with E_L all start at the read.
  logic             last_deviates;
  logic [MSG_W:0]   rest_sum;
  logic [MSG_W+1:0] rest_excess;
  logic             take_extr;
  msg_t             rest_value;

  assign last_deviates = pos_a[L-1] == lane || pos_b[L-1] == lane;
  assign rest_sum      = {1'b0, intr[L-1]} + (MSG_W+1)'(recover);

  // I_L + offset > E_L, taken as I_L + offset + (MSG_MAX - E_L) > MSG_MAX so
  // that it does not wait for the sum. The sum is compared before its bound at
  // 63, which changes the choice only for E_L = 63, where both choices give 63.
  assign rest_excess = {2'b00, intr[L-1]} + (MSG_W+2)'(recover) + {2'b00, ~extr[L-1]};
  assign take_extr   = last_deviates && (recover == '0 || rest_excess > (MSG_W+2)'(MSG_MAX));

  always_comb begin
    if (take_extr) begin
      rest_value = extr[L-1];
    end else begin
      rest_value = rest_sum[MSG_W] ? msg_t'(MSG_MAX) : rest_sum[MSG_W-1:0];
    end
  end

  // Entry symbols are nonzero and distinct, so at most one entry hits a
  // symbol. A hit needs a nonzero stored symbol, so none falls on the lane's
  // own offset and the rest value can enter the select last.
  for (genvar x = 0; x < Q; x++) begin : g_symbol
    logic [L-1:0] hit;
    msg_t hit_value;
    logic use_rest;

    for (genvar entry = 0; entry < L; entry++) begin : g_hit
      assign hit[entry] = entry_sym[entry] == sym_t'(x) && sym[entry] != '0;
    end

    always_comb begin
      hit_value = '0;
      for (int entry = 0; entry < L; entry++) begin
        hit_value = hit_value | (entry_value[entry] & {MSG_W{hit[entry]}});
      end
    end

    assign use_rest = hit == '0 && offset != sym_t'(x);
    assign c2v[x]   = use_rest ? rest_value : hit_value;
  end

endmodule
