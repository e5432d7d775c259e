module fk_term_out
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     ports_open,
    output logic                     m_axis_tvalid,
    input  logic                     m_axis_tready,
    output logic        [ OUT_W-1:0] m_axis_tdata,
    output logic        [       0:0] m_axis_tuser,
    output logic                     m_axis_tlast,
    input  code_slot_t  [       1:0] seq_all_code_slots,
    input  frame_info_t              seq_term_frame,
    input  layer_desc_t              pipe_term_desc_s4,
    input  sym_t        [NB_MAX-1:0] vn_term_zref_s4,
    input  sym_t                     cn_term_theta_s4,
    input  llr_write_t               llr_term_write_s8,
    output stop_table_t              term_all_stops,
    output frame_done_t              term_seq_done
);

  sym_t [NB_MAX-1:0] decision_s4;
  logic [1:0] result_converged;
  logic [1:0][ITER_W-1:0] result_iters;
  layer_t [1:0] result_layer;
  logic final_valid;
  logic final_tag;
  logic decision_write_valid;
  logic decision_write_tag;
  logic [NB_MAX-1:0] decision_write_lane_en;
  addr_t [NB_MAX-1:0] decision_write_addr;
  sym_t [NB_MAX-1:0] decision_write_sym;
  logic bank_tag;
  logic [NB_W-1:0] bank_index;
  sym_t [Z-1:0] bank_sym;

  // validity in S4, counter and stop in S5
  fk_term_valid u_term_valid (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_term_frame   (seq_term_frame),
      .pipe_term_desc_s4(pipe_term_desc_s4),
      .vn_term_zref_s4  (vn_term_zref_s4),
      .cn_term_theta_s4 (cn_term_theta_s4),
      .decision_s4      (decision_s4),
      .term_all_stops   (term_all_stops),
      .result_converged (result_converged),
      .result_iters     (result_iters),
      .result_layer     (result_layer),
      .final_valid      (final_valid),
      .final_tag        (final_tag)
  );

  // hard decisions from the write-back
  fk_hard_decision u_hard_decision (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .llr_term_write_s8     (llr_term_write_s8),
      .decision_write_valid  (decision_write_valid),
      .decision_write_tag    (decision_write_tag),
      .decision_write_lane_en(decision_write_lane_en),
      .decision_write_addr   (decision_write_addr),
      .decision_write_sym    (decision_write_sym)
  );

  // decision arrays
  fk_decision_store u_decision_store (
      .clk          (clk),
      .write_valid  (decision_write_valid),
      .write_tag    (decision_write_tag),
      .write_lane_en(decision_write_lane_en),
      .write_addr   (decision_write_addr),
      .write_sym    (decision_write_sym),
      .check_tag    (pipe_term_desc_s4.tag),
      .check_addr   (pipe_term_desc_s4.lane_addr),
      .check_sym    (decision_s4),
      .bank_tag     (bank_tag),
      .bank_index   (bank_index),
      .bank_sym     (bank_sym)
  );

  // output stream
  fk_out_stream u_out_stream (
      .clk               (clk),
      .rst_n             (rst_n),
      .ports_open        (ports_open),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tready     (m_axis_tready),
      .m_axis_tdata      (m_axis_tdata),
      .m_axis_tuser      (m_axis_tuser),
      .m_axis_tlast      (m_axis_tlast),
      .seq_all_code_slots(seq_all_code_slots),
      .seq_term_frame    (seq_term_frame),
      .final_valid       (final_valid),
      .final_tag         (final_tag),
      .result_converged  (result_converged),
      .result_iters      (result_iters),
      .result_layer      (result_layer),
      .bank_tag          (bank_tag),
      .bank_index        (bank_index),
      .bank_sym          (bank_sym),
      .term_seq_done     (term_seq_done)
  );

endmodule
