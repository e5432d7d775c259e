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
    input msg_vec_t          vn_cn_v2c_s4,
    input llr_vec_t          vn_llr_v2c_s4
);

  localparam int unsigned SCALED_MAX = (3 * MSG_MAX + 2) >> 2;

  logic checking;
  logic reference_zero_s4;
  logic scaled_in_range_s4;
  logic scale_matches_s4;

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

  // start one edge after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking <= 1'b0;
    end else begin
      checking <= 1'b1;
    end
  end

  assign reference_zero_s4  = vn_llr_v2c_s4[0] == '0 && vn_cn_v2c_s4[0] == '0;
  assign scaled_in_range_s4 = scaled_in_range(vn_cn_v2c_s4);
  assign scale_matches_s4   = scale_matches(vn_llr_v2c_s4, vn_cn_v2c_s4);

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
    .vn_cn_v2c_s4   (vn_cn_v2c_s4),
    .vn_llr_v2c_s4  (vn_llr_v2c_s4)
);
