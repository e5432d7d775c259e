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
        c2v[x] = entry_value[L-1];
      end
    end
  end

endmodule
