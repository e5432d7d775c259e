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
  logic           last_deviates;
  logic [MSG_W:0] rest_sum;
  msg_t           rest_value;

  assign last_deviates = pos_a[L-1] == lane || pos_b[L-1] == lane;
  assign rest_sum      = {1'b0, intr[L-1]} + (MSG_W+1)'(recover);

  always_comb begin
    if (recover == '0) begin
      rest_value = entry_value[L-1];
    end else begin
      rest_value = rest_sum[MSG_W] ? msg_t'(MSG_MAX) : rest_sum[MSG_W-1:0];
      if (last_deviates && rest_value > extr[L-1]) begin
        rest_value = extr[L-1];
      end
    end
  end

  // entry symbols are nonzero and distinct, so at most one entry hits a symbol
  for (genvar x = 0; x < Q; x++) begin : g_symbol
    logic [L-1:0] hit;
    msg_t hit_value;

    for (genvar entry = 0; entry < L; entry++) begin : g_hit
      assign hit[entry] = entry_sym[entry] == sym_t'(x);
    end

    always_comb begin
      hit_value = '0;
      for (int entry = 0; entry < L; entry++) begin
        hit_value = hit_value | (entry_value[entry] & {MSG_W{hit[entry]}});
      end
    end

    always_comb begin
      if (offset == sym_t'(x)) begin
        c2v[x] = '0;
      end else if (|hit) begin
        c2v[x] = hit_value;
      end else begin
        c2v[x] = rest_value;
      end
    end
  end

endmodule
