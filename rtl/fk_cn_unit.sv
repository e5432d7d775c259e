module fk_cn_unit
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  layer_desc_t              pipe_cn_desc_s4,
    input  msg_vec_t    [NB_MAX-1:0] vn_cn_v2c_s4,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sym_t        [NB_MAX-1:0] vn_cn_zref_s4,
    input  stop_table_t              term_all_stops,
    output sym_t                     cn_term_theta_s4,
    output cn_write_t                cn_all_write_s7
);

  typedef struct packed {
    logic              tag;
    layer_t            layer;
    cn_row_t           cn_row;
    logic [NB_MAX-1:0] lane_en;
  } track_t;

  logic valid_s5;
  logic valid_s6;
  logic valid_s7;
  track_t track_s4;
  track_t track_s5;
  track_t track_s6;
  track_t track_s7;
  sym_t [NB_MAX-1:0] zref_s5;
  sym_t [NB_MAX-1:0] zref_s6;
  sym_t [NB_MAX-1:0] zref_s7;
  sym_t theta_s5;
  sym_t theta_s6;
  sym_t theta_s7;

  assign track_s4 = '{
          tag: pipe_cn_desc_s4.tag,
          layer: pipe_cn_desc_s4.layer,
          cn_row: pipe_cn_desc_s4.cn_row,
          lane_en: pipe_cn_desc_s4.lane_en
      };

  // theta over the enabled lanes
  always_comb begin
    cn_term_theta_s4 = '0;
    for (int unsigned lane = 0; lane < NB_MAX; lane++) begin
      if (track_s4.lane_en[lane]) begin
        cn_term_theta_s4 = cn_term_theta_s4 ^ vn_cn_zref_s4[lane];
      end
    end
  end

  // two-minimum finder, one per nonzero symbol
  msg_t  [Q-1:1] min1_s5;
  lane_t [Q-1:1] pos_s5;
  msg_t  [Q-1:1] min2_s6;

  for (genvar symbol = 1; symbol < Q; symbol++) begin : g_symbol
    msg_t [NB_MAX-1:0] column_s4;

    for (genvar lane = 0; lane < NB_MAX; lane++) begin : g_lane
      assign column_s4[lane] = vn_cn_v2c_s4[lane][symbol];
    end

    fk_cn_two_min u_two_min (
        .clk       (clk),
        .lane_en_s4(track_s4.lane_en),
        .v2c_s4    (column_s4),
        .min1_s5   (min1_s5[symbol]),
        .pos_s5    (pos_s5[symbol]),
        .min2_s6   (min2_s6[symbol])
    );
  end

  // L smallest symbols
  sym_t  [L-1:0] beta_s6;
  msg_t  [L-1:0] beta_min1_s6;
  lane_t [L-1:0] beta_pos_s6;
  msg_t  [L-1:0] beta_min2_s6;
  msg_t  [Q-1:1] min1_s6;

  fk_cn_lmin u_lmin (
      .clk         (clk),
      .min1_s5     (min1_s5),
      .pos_s5      (pos_s5),
      .min2_s6     (min2_s6),
      .beta_s6     (beta_s6),
      .beta_min1_s6(beta_min1_s6),
      .beta_pos_s6 (beta_pos_s6),
      .beta_min2_s6(beta_min2_s6),
      .min1_s6     (min1_s6)
  );

  // compressed message
  sym_t  [     L-1:0] sym_s7;
  msg_t  [     L-1:0] intr_s7;
  msg_t  [     L-1:0] extr_s7;
  lane_t [     L-1:0] pos_a_s7;
  lane_t [     L-1:0] pos_b_s7;
  sym_t  [NB_MAX-1:0] zstar_s7;

  fk_cn_compress u_compress (
      .clk         (clk),
      .beta_s6     (beta_s6),
      .beta_min1_s6(beta_min1_s6),
      .beta_pos_s6 (beta_pos_s6),
      .beta_min2_s6(beta_min2_s6),
      .min1_s6     (min1_s6),
      .sym_s7      (sym_s7),
      .intr_s7     (intr_s7),
      .extr_s7     (extr_s7),
      .pos_a_s7    (pos_a_s7),
      .pos_b_s7    (pos_b_s7)
  );

  always_comb begin
    for (int unsigned lane = 0; lane < NB_MAX; lane++) begin
      if (track_s7.lane_en[lane]) begin
        zstar_s7[lane] = zref_s7[lane] ^ theta_s7;
      end else begin
        zstar_s7[lane] = '0;
      end
    end
  end

  // layer tracking to S7
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
    end else begin
      valid_s5 <= pipe_cn_desc_s4.valid;
      valid_s6 <= valid_s5;
      valid_s7 <= valid_s6;
    end
  end

  always_ff @(posedge clk) begin
    track_s5 <= track_s4;
    track_s6 <= track_s5;
    track_s7 <= track_s6;
    zref_s5  <= vn_cn_zref_s4;
    zref_s6  <= zref_s5;
    zref_s7  <= zref_s6;
    theta_s5 <= cn_term_theta_s4;
    theta_s6 <= theta_s5;
    theta_s7 <= theta_s6;
  end

  // store write and observation point
  layer_desc_t live_desc_s7;

  always_comb begin
    live_desc_s7       = '0;
    live_desc_s7.valid = valid_s7;
    live_desc_s7.tag   = track_s7.tag;
    live_desc_s7.layer = track_s7.layer;
  end

  assign cn_all_write_s7 = '{
          valid: layer_live(live_desc_s7, term_all_stops),
          tag: track_s7.tag,
          layer: track_s7.layer,
          cn_row: track_s7.cn_row,
          theta: theta_s7,
          msg: '{
              zstar: zstar_s7,
              pos_b: pos_b_s7,
              pos_a: pos_a_s7,
              extr: extr_s7,
              intr: intr_s7,
              sym: sym_s7
          }
      };

endmodule
