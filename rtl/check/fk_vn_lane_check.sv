module fk_vn_lane_check
  import fk_cfg_pkg::*;
  import fk_pkg::*;
#(
    parameter int unsigned GROUPS = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              active_s2,
    input logic              first_s2,
    input logic              desc_first_s2,
    input logic [GROUPS-1:0] group_winner_s2,
    input logic              active_s3,
    input logic [ITER_W-1:0] iter_s1,
    input logic              slot_s1,
    input recover_t    [1:0] recover,
    input llr_vec_t          channel_llr_s2,
    input llr_vec_t          post_llr_s2,
    input sym_t              zref_s4,
    input msg_vec_t          vn_cn_v2c_s4,
    input llr_vec_t          vn_llr_v2c_s4
);

  localparam int unsigned SCALED_MAX = (3 * MSG_MAX + 2) >> 2;

  logic checking;
  logic reference_zero_s4;
  logic scaled_in_range_s4;
  logic scale_matches_s4;
  logic q_from_llr_s4;

  int unsigned rest_max_s2;
  int unsigned rest_max_s3;
  int unsigned rest_max_s4;
  llr_vec_t llr_s3;
  llr_vec_t llr_s4;

  function automatic logic scaled_in_range(msg_vec_t scaled);
    for (int e = 0; e < Q; e++) begin
      if (scaled[e] > msg_t'(SCALED_MAX)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // the CN value is the update value clipped to a message, then scaled
  function automatic logic scale_matches(llr_vec_t delta, msg_vec_t scaled);
    int clipped;
    for (int e = 0; e < Q; e++) begin
      clipped = (int'(delta[e]) > MSG_MAX) ? MSG_MAX : int'(delta[e]);
      if (int'(scaled[e]) != (3 * clipped + 2) / 4) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Q'(a) is min(LLR_MAX, Q(a) - Q(z)) with Q(a) = L(a) - R(a) and R(a) from 0 to
  // rest_max, so it lies within rest_max of L(a) less the least L
  function automatic logic q_from_llr(llr_vec_t llr, llr_vec_t delta, sym_t zref,
                                      int unsigned rest_max);
    int least;
    int spread;
    int low;
    int high;
    least = LLR_MAX;
    for (int a = 0; a < Q; a++) begin
      least = (int'(llr[a]) < least) ? int'(llr[a]) : least;
    end
    for (int a = 0; a < Q; a++) begin
      spread = int'(llr[a]) - least;
      low    = spread - int'(rest_max);
      low    = (low < 0) ? 0 : ((low > LLR_MAX) ? LLR_MAX : low);
      high   = spread + int'(rest_max);
      high   = (high > LLR_MAX) ? LLR_MAX : high;
      if (int'(delta[sym_t'(a)^zref]) < low || int'(delta[sym_t'(a)^zref]) > high) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // start one edge after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking <= 1'b0;
    end else begin
      checking <= 1'b1;
    end
  end

  // iteration 0 has no old message, later ones at most a scaled value plus the offset
  always_ff @(posedge clk) begin
    rest_max_s2 <= (iter_s1 == '0) ? 0 : SCALED_MAX + int'(recover[slot_s1]);
    if (active_s2) begin
      rest_max_s3 <= rest_max_s2;
      llr_s3      <= desc_first_s2 ? channel_llr_s2 : post_llr_s2;
    end
    if (active_s3) begin
      rest_max_s4 <= rest_max_s3;
      llr_s4      <= llr_s3;
    end
  end

  assign reference_zero_s4  = vn_llr_v2c_s4[0] == '0 && vn_cn_v2c_s4[0] == '0;
  assign scaled_in_range_s4 = scaled_in_range(vn_cn_v2c_s4);
  assign scale_matches_s4   = scale_matches(vn_llr_v2c_s4, vn_cn_v2c_s4);
  assign q_from_llr_s4      = q_from_llr(llr_s4, vn_llr_v2c_s4, zref_s4, rest_max_s4);

  // the lane's first-touch flag follows the descriptor
  a_first_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) active_s2 |-> first_s2 == desc_first_s2);

  a_one_winner :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) active_s2 |-> $onehot(group_winner_s2));

  // lane outputs of an enabled lane, one edge after S3
  a_reference_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) active_s3 |=> reference_zero_s4);

  a_scaled_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) active_s3 |=> scaled_in_range_s4);

  a_scale :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) active_s3 |=> scale_matches_s4);

  // Q' against the lane's own LLR input
  a_q_from_llr :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) active_s3 |=> q_from_llr_s4);

endmodule

bind fk_vn_lane fk_vn_lane_check #(
    .GROUPS(GROUPS)
) u_vn_lane_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .active_s2      (active_s2),
    .first_s2       (first_s2),
    .desc_first_s2  (pipe_vn_desc_s2.first),
    .group_winner_s2(group_winner_s2),
    .active_s3      (active_s3),
    .iter_s1        (pipe_vn_desc_s1.iter),
    .slot_s1        (pipe_vn_desc_s1.code_slot),
    .recover        (seq_vn_recover),
    .channel_llr_s2 (ingest_vn_llr_s2),
    .post_llr_s2    (llr_vn_post_s2),
    .zref_s4        (vn_all_zref_s4),
    .vn_cn_v2c_s4   (vn_cn_v2c_s4),
    .vn_llr_v2c_s4  (vn_llr_v2c_s4)
);
