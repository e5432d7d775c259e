module fk_vn_lane
  import fk_cfg_pkg::*;
  import fk_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input  logic        clk,
    input  logic        rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input  layer_desc_t pipe_vn_desc_s1,
    input  cn_msg_t     store_vn_msg_s1,
    input  layer_desc_t pipe_vn_desc_s2,
    // verilator lint_on UNUSEDSIGNAL
    input  recover_t    [1:0] seq_vn_recover,
    input  llr_vec_t    ingest_vn_llr_s2,
    input  llr_vec_t    llr_vn_post_s2,
    output sym_t        vn_all_zref_s4,
    output msg_vec_t    vn_cn_v2c_s4,
    output llr_vec_t    vn_llr_v2c_s4
);

  // the 1-MF works on groups of eight and ends in S2
  localparam int unsigned GROUP_SIZE = 8;
  localparam int unsigned GROUPS = Q / GROUP_SIZE;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned MEMBER_W = $clog2(GROUP_SIZE);
  localparam int unsigned TOTAL_W = LLR_W + 1;
  localparam int unsigned TRIPLE_W = MSG_W + 2;

  typedef logic [TOTAL_W-1:0] total_t;
  typedef logic [MEMBER_W-1:0] member_t;
  typedef logic [GROUP_W-1:0] group_t;

  logic                  active_s1;
  logic                  active_s2;
  logic                  active_s3;

  msg_vec_t              c2v_old_s1;
  msg_vec_t              c2v_rest_s2;
  logic                  first_s2;

  llr_vec_t              llr_s2;
  total_t   [     Q-1:0] total_s2;
  total_t   [GROUPS-1:0] group_min_s2;
  member_t  [GROUPS-1:0] group_member_s2;
  logic     [GROUPS-1:0] group_winner_s2;
  total_t                total_min_s2;
  sym_t                  zref_s2;

  total_t   [     Q-1:0] total_s3;
  total_t                total_min_s3;
  sym_t                  zref_s3;
  llr_vec_t              norm_s3;
  llr_vec_t              delta_s3;
  msg_vec_t              scaled_s3;

  assign active_s1 = pipe_vn_desc_s1.valid && pipe_vn_desc_s1.lane_en[LANE];
  assign active_s2 = pipe_vn_desc_s2.valid && pipe_vn_desc_s2.lane_en[LANE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_s3 <= 1'b0;
    end else begin
      active_s3 <= active_s2;
    end
  end

  // old C2V in S1
  fk_c2v_recover u_c2v_old (
      .sym    (store_vn_msg_s1.sym),
      .intr   (store_vn_msg_s1.intr),
      .extr   (store_vn_msg_s1.extr),
      .pos_a  (store_vn_msg_s1.pos_a),
      .pos_b  (store_vn_msg_s1.pos_b),
      .offset (store_vn_msg_s1.zstar[LANE]),
      .lane   (lane_t'(LANE)),
      .recover(seq_vn_recover[pipe_vn_desc_s1.code_slot]),
      .c2v    (c2v_old_s1)
  );

  // MSG_MAX - R, and iteration 0 has no old message
  always_ff @(posedge clk) begin
    if (active_s1) begin
      c2v_rest_s2 <= (pipe_vn_desc_s1.iter == '0) ? msg_vec_t'('1) : ~c2v_old_s1;
    end
  end

  // The first-touch flag is registered in the lane so that the LLR source
  // select in S2 is driven by a local flop and not by the descriptor pipe,
  // which fans out to every lane.
  always_ff @(posedge clk) begin
    if (active_s1) begin
      first_s2 <= pipe_vn_desc_s1.first;
    end
  end

  // subtraction in S2
  // Q(a) is carried as L(a) + (MSG_MAX - R(a)), which is never negative and orders the symbols the same way.
  assign llr_s2 = first_s2 ? ingest_vn_llr_s2 : llr_vn_post_s2;

  for (genvar x = 0; x < Q; x++) begin : g_total
    assign total_s2[x] = total_t'(llr_s2[x]) + total_t'(c2v_rest_s2[x]);
  end

  // group minima
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    member_t [GROUP_SIZE-1:0] member_tag;

    for (genvar member = 0; member < GROUP_SIZE; member++) begin : g_member
      assign member_tag[member] = member_t'(member);
    end

    fk_min_select #(
        .COUNT(GROUP_SIZE),
        .WIDTH(TOTAL_W),
        .TAG_W(MEMBER_W)
    ) u_group_min (
        .value    (total_s2[group*GROUP_SIZE+:GROUP_SIZE]),
        .tag      (member_tag),
        .min_value(group_min_s2[group]),
        .min_tag  (group_member_s2[group])
    );
  end

  // reference symbol
  fk_min_find #(
      .COUNT(GROUPS),
      .WIDTH(TOTAL_W)
  ) u_total_min (
      .value (group_min_s2),
      .winner(group_winner_s2)
  );

  always_comb begin
    total_min_s2 = '0;
    zref_s2      = '0;
    for (int group = 0; group < GROUPS; group++) begin
      total_min_s2 = total_min_s2 | (group_min_s2[group] & {TOTAL_W{group_winner_s2[group]}});
      zref_s2      = zref_s2 | ({group_t'(group), group_member_s2[group]} & {SYM_W{group_winner_s2[group]}});
    end
  end

  always_ff @(posedge clk) begin
    if (active_s2) begin
      total_s3     <= total_s2;
      total_min_s3 <= total_min_s2;
      zref_s3      <= zref_s2;
    end
  end

  // normalization, saturated at LLR_MAX
  for (genvar x = 0; x < Q; x++) begin : g_norm
    total_t excess;
    assign excess = total_s3[x] - total_min_s3;
    assign norm_s3[x] = (excess > total_t'(LLR_MAX)) ? llr_t'(LLR_MAX) : excess[LLR_W-1:0];
  end

  // N2D
  fk_xor_permute #(
      .WIDTH(LLR_W)
  ) u_n2d (
      .data_in (norm_s3),
      .shift   (zref_s3),
      .data_out(delta_s3)
  );

  // clip at MSG_MAX, then the 0.75 scale rounded half up
  for (genvar e = 0; e < Q; e++) begin : g_scale
    msg_t                clipped;
    logic [TRIPLE_W-1:0] tripled;
    assign clipped = (delta_s3[e] > llr_t'(MSG_MAX)) ? msg_t'(MSG_MAX) : delta_s3[e][MSG_W-1:0];
    assign tripled = {2'b00, clipped} + {1'b0, clipped, 1'b0} + TRIPLE_W'(2);
    assign scaled_s3[e] = msg_t'(tripled >> 2);
  end

  always_ff @(posedge clk) begin
    if (active_s3) begin
      vn_all_zref_s4 <= zref_s3;
      vn_llr_v2c_s4  <= delta_s3;
      vn_cn_v2c_s4   <= scaled_s3;
    end
  end

endmodule
