module fk_llr_update_check
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input layer_desc_t              pipe_llr_desc_s8,
    input recover_t                 recover_s8,
    input stop_table_t              term_all_stops,
    input logic                     cn_write_valid_s7,
    input sym_t        [     L-1:0] cn_write_sym_s7,
    input llr_vec_t    [NB_MAX-1:0] lane_v2c_s4,
    input sym_t        [NB_MAX-1:0] lane_zref_s4,
    input logic                     live_s8,
    input logic        [NB_MAX-1:0] lane_write_s8,
    input llr_vec_t    [NB_MAX-1:0] v2c_s8,
    input sym_t        [NB_MAX-1:0] zref_s8,
    input llr_vec_t    [NB_MAX-1:0] llr_new_s8
);

  // A new C2V value is at most the largest scaled V2C plus the slot's recovery
  // offset, so a write is Q' plus at most that much, clamped at LLR_MAX.
  localparam int unsigned SCALED_MAX = (3 * MSG_MAX + 2) >> 2;

  logic checking;
  logic cn_valid_s8;
  logic live_expected_s8;
  logic written_in_range_s8;
  logic reference_zero_s8;
  logic symbols_distinct_s7;
  logic written_from_lane_s8;

  llr_vec_t [STAGE_LLR_WRITE-1:4][NB_MAX-1:0] lane_v2c;
  sym_t     [STAGE_LLR_WRITE-1:4][NB_MAX-1:0] lane_zref;

  function automatic logic written_in_range(logic [NB_MAX-1:0] lane_write, llr_vec_t [NB_MAX-1:0] v2c,
                                            llr_vec_t [NB_MAX-1:0] llr, recover_t recover);
    int low;
    int high;
    for (int lane = 0; lane < NB_MAX; lane++) begin
      for (int a = 0; a < Q; a++) begin
        low  = int'(v2c[lane][a]);
        high = low + SCALED_MAX + int'(recover);
        high = (high > LLR_MAX) ? LLR_MAX : high;
        if (lane_write[lane] && (int'(llr[lane][a]) < low || int'(llr[lane][a]) > high)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // The same bounds on the delta-domain Q' as it left the lane, so that a Q'
  // clipped on its way to S8 fails here and not only against the model.
  function automatic logic written_from_lane(logic [NB_MAX-1:0] lane_write,
                                             llr_vec_t [NB_MAX-1:0] delta, sym_t [NB_MAX-1:0] zref,
                                             llr_vec_t [NB_MAX-1:0] llr, recover_t recover);
    int low;
    int high;
    for (int lane = 0; lane < NB_MAX; lane++) begin
      for (int e = 0; e < Q; e++) begin
        low  = int'(delta[lane][e]);
        high = low + SCALED_MAX + int'(recover);
        high = (high > LLR_MAX) ? LLR_MAX : high;
        if (lane_write[lane] && (int'(llr[lane][sym_t'(e)^zref[lane]]) < low ||
                                 int'(llr[lane][sym_t'(e)^zref[lane]]) > high)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic logic reference_zero(logic [NB_MAX-1:0] lane_write, llr_vec_t [NB_MAX-1:0] v2c,
                                          sym_t [NB_MAX-1:0] zref);
    for (int lane = 0; lane < NB_MAX; lane++) begin
      if (lane_write[lane] && v2c[lane][zref[lane]] != '0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic symbols_distinct(sym_t [L-1:0] sym);
    for (int entry = 0; entry < L; entry++) begin
      if (sym[entry] == '0) begin
        return 1'b0;
      end
      for (int other = 0; other < entry; other++) begin
        if (sym[entry] == sym[other]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // start one edge after reset, once every pipeline valid is known
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking    <= 1'b0;
      cn_valid_s8 <= 1'b0;
    end else begin
      checking    <= 1'b1;
      cn_valid_s8 <= cn_write_valid_s7;
    end
  end

  // lane outputs at the ends of S4 to S7
  always_ff @(posedge clk) begin
    lane_v2c[4]  <= lane_v2c_s4;
    lane_zref[4] <= lane_zref_s4;
    for (int stage = 5; stage < STAGE_LLR_WRITE; stage++) begin
      lane_v2c[stage]  <= lane_v2c[stage-1];
      lane_zref[stage] <= lane_zref[stage-1];
    end
  end

  assign live_expected_s8    = layer_live(pipe_llr_desc_s8, term_all_stops);
  assign written_in_range_s8 = written_in_range(lane_write_s8, v2c_s8, llr_new_s8, recover_s8);
  assign reference_zero_s8   = reference_zero(lane_write_s8, v2c_s8, zref_s8);
  assign symbols_distinct_s7 = symbols_distinct(cn_write_sym_s7);
  assign written_from_lane_s8 = written_from_lane(lane_write_s8, lane_v2c[STAGE_LLR_WRITE-1],
                                                  lane_zref[STAGE_LLR_WRITE-1], llr_new_s8,
                                                  recover_s8);

  // writes
  a_dead_no_write :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) lane_write_s8 != '0 |-> live_expected_s8);

  a_enabled_lanes :
  assert property (@(posedge clk) disable iff (!rst_n || !checking)
      (lane_write_s8 & ~pipe_llr_desc_s8.lane_en) == '0);

  a_write_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) written_in_range_s8);

  a_write_from_lane :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) written_from_lane_s8);

  // Q' of the reference symbol, in the order of the memory
  a_reference_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) reference_zero_s8);

  // new message
  a_cn_agrees :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) live_s8 == cn_valid_s8);

  // the recovery takes entry symbols as nonzero and distinct
  a_cn_symbols :
  assert property (@(posedge clk) disable iff (!rst_n || !checking)
      cn_write_valid_s7 |-> symbols_distinct_s7);

endmodule

bind fk_llr_update fk_llr_update_check u_llr_update_check (
    .clk              (clk),
    .rst_n            (rst_n),
    .pipe_llr_desc_s8 (pipe_llr_desc_s8),
    .recover_s8       (recover_s8),
    .term_all_stops   (term_all_stops),
    .cn_write_valid_s7(cn_llr_write_s7.valid),
    .cn_write_sym_s7  (cn_llr_write_s7.msg.sym),
    .lane_v2c_s4      (vn_llr_v2c_s4),
    .lane_zref_s4     (vn_llr_zref_s4),
    .live_s8          (live_s8),
    .lane_write_s8    (lane_write_s8),
    .v2c_s8           (v2c_s8),
    .zref_s8          (zref_s8),
    .llr_new_s8       (llr_new_s8)
);
