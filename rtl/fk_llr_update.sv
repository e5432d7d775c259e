module fk_llr_update
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input  layer_desc_t              pipe_llr_desc_s1,
    output llr_vec_t    [NB_MAX-1:0] llr_vn_post_s2,
    input  layer_desc_t              pipe_llr_desc_s4,
    input  llr_vec_t    [NB_MAX-1:0] vn_llr_v2c_s4,
    input  sym_t        [NB_MAX-1:0] vn_llr_zref_s4,
    input  cn_write_t                cn_llr_write_s7,
    input  layer_desc_t              pipe_llr_desc_s8,
    // verilator lint_on UNUSEDSIGNAL
    input  recover_t    [       1:0] seq_llr_recover,
    input  stop_table_t              term_all_stops,
    output llr_write_t               llr_term_write_s8
);

  logic     [NB_MAX-1:0] active_s1;
  logic     [NB_MAX-1:0] active_s4;
  logic     [NB_MAX-1:0] active_s5;
  logic     [NB_MAX-1:0] active_s6;
  logic     [NB_MAX-1:0] active_s7;

  llr_vec_t [NB_MAX-1:0] v2c_normal_s4;
  llr_vec_t [NB_MAX-1:0] v2c_s5;
  llr_vec_t [NB_MAX-1:0] v2c_s6;
  llr_vec_t [NB_MAX-1:0] v2c_s7;
  llr_vec_t [NB_MAX-1:0] v2c_s8;
  sym_t     [NB_MAX-1:0] zref_s5;
  sym_t     [NB_MAX-1:0] zref_s6;
  sym_t     [NB_MAX-1:0] zref_s7;
  sym_t     [NB_MAX-1:0] zref_s8;

  sym_t     [NB_MAX-1:0] offset_s8;
  sym_t     [     L-1:0] cn_sym_s8;
  msg_t     [     L-1:0] cn_intr_s8;
  msg_t     [     L-1:0] cn_extr_s8;
  lane_t    [     L-1:0] cn_pos_a_s8;
  lane_t    [     L-1:0] cn_pos_b_s8;

  recover_t              recover_s8;
  logic                  live_s8;
  logic     [NB_MAX-1:0] lane_write_s8;
  llr_vec_t [NB_MAX-1:0] llr_new_s8;

  // lane enables down the pipeline
  assign active_s1 = pipe_llr_desc_s1.lane_en & {NB_MAX{pipe_llr_desc_s1.valid}};
  assign active_s4 = pipe_llr_desc_s4.lane_en & {NB_MAX{pipe_llr_desc_s4.valid}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_s5 <= '0;
      active_s6 <= '0;
      active_s7 <= '0;
    end else begin
      active_s5 <= active_s4;
      active_s6 <= active_s5;
      active_s7 <= active_s6;
    end
  end

  // D2N of the V2C in S4, so that the delay line carries it in the order of the memory
  for (genvar lane = 0; lane < NB_MAX; lane++) begin : g_d2n
    fk_xor_permute #(
        .WIDTH(LLR_W)
    ) u_d2n (
        .data_in (vn_llr_v2c_s4[lane]),
        .shift   (vn_llr_zref_s4[lane]),
        .data_out(v2c_normal_s4[lane])
    );
  end

  // V2C delay line, S4 to S8
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NB_MAX; lane++) begin
      if (active_s4[lane]) begin
        v2c_s5[lane]  <= v2c_normal_s4[lane];
        zref_s5[lane] <= vn_llr_zref_s4[lane];
      end
      if (active_s5[lane]) begin
        v2c_s6[lane]  <= v2c_s5[lane];
        zref_s6[lane] <= zref_s5[lane];
      end
      if (active_s6[lane]) begin
        v2c_s7[lane]  <= v2c_s6[lane];
        zref_s7[lane] <= zref_s6[lane];
      end
      if (active_s7[lane]) begin
        v2c_s8[lane]  <= v2c_s7[lane];
        zref_s8[lane] <= zref_s7[lane];
      end
    end
  end

  // new CN message
  always_ff @(posedge clk) begin
    if (cn_llr_write_s7.valid) begin
      cn_sym_s8   <= cn_llr_write_s7.msg.sym;
      cn_intr_s8  <= cn_llr_write_s7.msg.intr;
      cn_extr_s8  <= cn_llr_write_s7.msg.extr;
      cn_pos_a_s8 <= cn_llr_write_s7.msg.pos_a;
      cn_pos_b_s8 <= cn_llr_write_s7.msg.pos_b;
    end
  end

  // The offset of a lane's C2V recovery takes in its reference symbol, which
  // gives the new C2V in the order of the memory and leaves no D2N for S8.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NB_MAX; lane++) begin
      if (active_s7[lane]) begin
        offset_s8[lane] <= cn_llr_write_s7.theta ^ zref_s7[lane];
      end
    end
  end

  // write only for a live layer
  assign recover_s8    = seq_llr_recover[pipe_llr_desc_s8.code_slot];
  assign live_s8       = layer_live(pipe_llr_desc_s8, term_all_stops);
  assign lane_write_s8 = pipe_llr_desc_s8.lane_en & {NB_MAX{live_s8}};

  for (genvar lane = 0; lane < NB_MAX; lane++) begin : g_lane
    msg_vec_t c2v_new_s8;

    // new C2V
    fk_c2v_recover u_c2v_new (
        .sym    (cn_sym_s8),
        .intr   (cn_intr_s8),
        .extr   (cn_extr_s8),
        .pos_a  (cn_pos_a_s8),
        .pos_b  (cn_pos_b_s8),
        .offset (offset_s8[lane]),
        .lane   (lane_t'(lane)),
        .recover(recover_s8),
        .c2v    (c2v_new_s8)
    );

    // update, clamped at LLR_MAX
    for (genvar x = 0; x < Q; x++) begin : g_sum
      logic [LLR_W:0] sum;
      assign sum = {1'b0, v2c_s8[lane][x]} + (LLR_W + 1)'(c2v_new_s8[x]);
      assign llr_new_s8[lane][x] = (sum > (LLR_W + 1)'(LLR_MAX)) ? llr_t'(LLR_MAX) : sum[LLR_W-1:0];
    end

    // a posteriori bank
    fk_llr_bank u_bank (
        .clk       (clk),
        .read_en   (active_s1[lane]),
        .read_addr (pipe_llr_desc_s1.lane_addr[lane]),
        .read_data (llr_vn_post_s2[lane]),
        .write_en  (lane_write_s8[lane]),
        .write_addr(pipe_llr_desc_s8.lane_addr[lane]),
        .write_data(llr_new_s8[lane])
    );
  end

  // write-back observation point
  always_comb begin
    llr_term_write_s8.valid     = live_s8;
    llr_term_write_s8.tag       = pipe_llr_desc_s8.tag;
    llr_term_write_s8.layer     = pipe_llr_desc_s8.layer;
    llr_term_write_s8.lane_en   = pipe_llr_desc_s8.lane_en;
    llr_term_write_s8.lane_addr = pipe_llr_desc_s8.lane_addr;
    llr_term_write_s8.zref      = zref_s8;
    llr_term_write_s8.llr       = llr_new_s8;
  end

endmodule
