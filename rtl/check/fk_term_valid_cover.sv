// the checker reads a few fields of the shared structs
/* verilator lint_off UNUSEDSIGNAL */
module fk_term_valid_cover
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input frame_info_t                          seq_term_frame,
    input layer_desc_t                          pipe_term_desc_s4,
    input sym_t        [NB_MAX-1:0]             vn_term_zref_s4,
    input sym_t                                 cn_term_theta_s4,
    input sym_t        [NB_MAX-1:0]             decision_s4,
    input stop_table_t                          term_all_stops,
    input logic        [       1:0]             result_converged,
    input logic        [       1:0][ITER_W-1:0] result_iters
);

  layer_desc_t desc;
  logic in_reset;
  logic live;
  logic layer_valid;
  logic [NB_MAX-1:0] lane_match;
  logic [1:0] last_valid;
  logic [1:0] theta_seen;
  logic [1:0] stopped_q;
  logic [1:0] stop_rise;
  logic [1:0] theta0_stop;

  assign desc = pipe_term_desc_s4;
  assign in_reset = !rst_n;
  assign live = layer_live(desc, term_all_stops);

  for (genvar lane = 0; lane < NB_MAX; lane++) begin : g_lane
    assign lane_match[lane] = !desc.lane_en[lane] || vn_term_zref_s4[lane] == decision_s4[lane];
  end

  assign layer_valid = cn_term_theta_s4 == '0 && (desc.first || &lane_match);

  // per frame tag: last layer's validity, any nonzero theta
  for (genvar tag = 0; tag < 2; tag++) begin : g_tag
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_valid[tag] <= 1'b0;
        theta_seen[tag] <= 1'b0;
      end else if (seq_term_frame.valid && seq_term_frame.tag == 1'(tag)) begin
        last_valid[tag] <= 1'b0;
        theta_seen[tag] <= 1'b0;
      end else if (live && desc.tag == 1'(tag)) begin
        last_valid[tag] <= layer_valid;
        theta_seen[tag] <= theta_seen[tag] || cn_term_theta_s4 != '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stopped_q[tag] <= 1'b0;
      end else begin
        stopped_q[tag] <= term_all_stops[tag].stopped;
      end
    end

    assign stop_rise[tag] = term_all_stops[tag].stopped && !stopped_q[tag];
    assign theta0_stop[tag] = stop_rise[tag] && result_converged[tag] &&
        result_iters[tag] == ITER_W'(1) && !theta_seen[tag];
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (in_reset);

  // the counter was running and drops to zero on the frame's last layer
  c_counter_reset_last_layer :
  cover property (live && desc.last && !layer_valid && last_valid[desc.tag]);

  c_theta0_stop_iteration_one :
  cover property (|theta0_stop);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind fk_term_valid fk_term_valid_cover u_term_valid_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .seq_term_frame   (seq_term_frame),
    .pipe_term_desc_s4(pipe_term_desc_s4),
    .vn_term_zref_s4  (vn_term_zref_s4),
    .cn_term_theta_s4 (cn_term_theta_s4),
    .decision_s4      (decision_s4),
    .term_all_stops   (term_all_stops),
    .result_converged (result_converged),
    .result_iters     (result_iters)
);
