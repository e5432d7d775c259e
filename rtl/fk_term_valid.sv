module fk_term_valid
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  frame_info_t                          seq_term_frame,
    input  layer_desc_t                          pipe_term_desc_s4,
    input  sym_t        [NB_MAX-1:0]             vn_term_zref_s4,
    input  sym_t                                 cn_term_theta_s4,
    input  sym_t        [NB_MAX-1:0]             decision_s4,
    output stop_table_t                          term_all_stops,
    output logic        [       1:0]             result_converged,
    output logic        [       1:0][ITER_W-1:0] result_iters,
    output layer_t      [       1:0]             result_layer,
    output logic                                 final_valid,
    output logic                                 final_tag
);

  localparam int unsigned FINAL_DEPTH = STAGE_DEC_WRITE - 5;

  typedef logic [TAU_W-1:0] count_t;

  count_t [1:0] valid_count;
  count_t [1:0] frame_tau;

  layer_desc_t desc_s4;
  logic [NB_MAX-1:0] lane_match_s4;
  logic layer_valid_s4;
  logic valid_s5;
  logic tag_s5;
  layer_t layer_s5;
  logic [ITER_W-1:0] iter_s5;
  logic last_s5;
  logic layer_valid_s5;
  layer_desc_t desc_s5;
  logic live;
  count_t count_now;
  count_t tau_now;
  count_t count_next;
  logic converged;
  logic stop;
  logic [FINAL_DEPTH-1:0] final_pipe_valid;
  logic [FINAL_DEPTH-1:0] final_pipe_tag;

  assign desc_s4 = pipe_term_desc_s4;

  // layer validity against the decisions left by earlier layers
  for (genvar lane = 0; lane < NB_MAX; lane++) begin : g_lane
    assign lane_match_s4[lane] = !desc_s4.lane_en[lane] || vn_term_zref_s4[lane] == decision_s4[lane];
  end

  assign layer_valid_s4 = cn_term_theta_s4 == '0 && (desc_s4.first || &lane_match_s4);

  // the decisions are read in S4, where the hazard spacing guarantees them,
  // and the counter and stop follow in S5
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= desc_s4.valid;
    end
  end

  always_ff @(posedge clk) begin
    tag_s5         <= desc_s4.tag;
    layer_s5       <= desc_s4.layer;
    iter_s5        <= desc_s4.iter;
    last_s5        <= desc_s4.last;
    layer_valid_s5 <= layer_valid_s4;
  end

  always_comb begin
    desc_s5       = '0;
    desc_s5.valid = valid_s5;
    desc_s5.tag   = tag_s5;
    desc_s5.layer = layer_s5;
  end

  assign live = layer_live(desc_s5, term_all_stops);

  // valid-layer counter and stop
  assign count_now = valid_count[tag_s5];
  assign tau_now = frame_tau[tag_s5];
  assign count_next = !layer_valid_s5 ? '0 : (count_now >= tau_now) ? tau_now : count_now + 1'b1;
  assign converged = count_next == tau_now && layer_s5 >= layer_t'(Z - 1);
  assign stop = converged || last_s5;

  for (genvar tag = 0; tag < 2; tag++) begin : g_tag
    logic start;
    logic update;

    assign start  = seq_term_frame.valid && seq_term_frame.tag == 1'(tag);
    assign update = live && tag_s5 == 1'(tag);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        term_all_stops[tag]   <= '0;
        valid_count[tag]      <= '0;
        frame_tau[tag]        <= '0;
        result_converged[tag] <= 1'b0;
        result_iters[tag]     <= '0;
      end else if (start) begin
        term_all_stops[tag]   <= '0;
        valid_count[tag]      <= '0;
        frame_tau[tag]        <= seq_term_frame.tau;
        result_converged[tag] <= 1'b0;
        result_iters[tag]     <= '0;
      end else if (update) begin
        valid_count[tag] <= count_next;
        if (stop) begin
          term_all_stops[tag]   <= '{stopped: 1'b1, layer: layer_s5};
          result_converged[tag] <= converged;
          result_iters[tag]     <= iter_s5 + 1'b1;
        end
      end
    end

    assign result_layer[tag] = term_all_stops[tag].layer;
  end

  // terminating layer, carried to its decision write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_pipe_valid <= '0;
      final_pipe_tag   <= '0;
    end else begin
      final_pipe_valid <= {final_pipe_valid[FINAL_DEPTH-2:0], live && stop};
      final_pipe_tag   <= {final_pipe_tag[FINAL_DEPTH-2:0], tag_s5};
    end
  end

  assign final_valid = final_pipe_valid[FINAL_DEPTH-1];
  assign final_tag   = final_pipe_tag[FINAL_DEPTH-1];

  logic unused_desc;
  assign unused_desc = ^{
      desc_s4.code_slot,
      desc_s4.in_slot,
      desc_s4.brow,
      desc_s4.row,
      desc_s4.cn_row,
      desc_s4.lane_addr,
      seq_term_frame.code_slot,
      seq_term_frame.err_len,
      seq_term_frame.err_slot,
      seq_term_frame.seq_num,
      seq_term_frame.imax,
      seq_term_frame.nb,
      seq_term_frame.mb
  };

endmodule
