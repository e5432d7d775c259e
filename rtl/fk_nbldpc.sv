module fk_nbldpc
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,

  input  logic [APB_ADDR_W-1:0] paddr,
  input  logic                  psel,
  input  logic                  penable,
  input  logic                  pwrite,
  input  logic [APB_DATA_W-1:0] pwdata,
  input  logic [3:0]            pstrb,
  input  logic [2:0]            pprot,
  output logic [APB_DATA_W-1:0] prdata,
  output logic                  pready,
  output logic                  pslverr,

  input  logic                  s_axis_tvalid,
  output logic                  s_axis_tready,
  input  logic [IN_W-1:0]       s_axis_tdata,
  input  logic [0:0]            s_axis_tuser,
  input  logic                  s_axis_tlast,

  output logic                  m_axis_tvalid,
  input  logic                  m_axis_tready,
  output logic [OUT_W-1:0]      m_axis_tdata,
  output logic [0:0]            m_axis_tuser,
  output logic                  m_axis_tlast
);

  logic rst_sync_n;
  logic ports_open;

  code_slot_t [1:0] seq_all_code_slots;
  recover_t [1:0] seq_all_recover;
  frame_start_t ingest_seq_start;
  logic seq_ingest_start_ok;
  logic ingest_seq_first_valid;
  logic ingest_seq_first_slot;
  logic seq_ingest_release_valid;
  logic seq_ingest_release_slot;
  frame_info_t seq_term_frame;
  frame_done_t term_seq_done;
  stop_table_t term_all_stops;

  layer_desc_t seq_pipe_desc_s0;
  store_read_t seq_store_read_ahead;
  layer_desc_t pipe_all_desc_s1;
  layer_desc_t pipe_all_desc_s2;
  layer_desc_t pipe_all_desc_s4;
  layer_desc_t pipe_all_desc_s8;

  cn_msg_t store_vn_msg_s1;
  llr_vec_t [NB_MAX-1:0] ingest_vn_llr_s2;
  llr_vec_t [NB_MAX-1:0] llr_vn_post_s2;
  sym_t [NB_MAX-1:0] vn_all_zref_s4;
  msg_vec_t [NB_MAX-1:0] vn_cn_v2c_s4;
  llr_vec_t [NB_MAX-1:0] vn_llr_v2c_s4;
  sym_t cn_term_theta_s4;
  cn_write_t cn_all_write_s7;
  llr_write_t llr_term_write_s8;

  // reset
  fk_reset_sync u_reset_sync (
    .clk        (clk),
    .rst_n      (rst_n),
    .rst_sync_n (rst_sync_n),
    .ports_open (ports_open)
  );

  // configuration and layer issue
  fk_seq u_seq (
    .clk                      (clk),
    .rst_n                    (rst_sync_n),
    .ports_open               (ports_open),
    .paddr                    (paddr),
    .psel                     (psel),
    .penable                  (penable),
    .pwrite                   (pwrite),
    .pwdata                   (pwdata),
    .pstrb                    (pstrb),
    .pprot                    (pprot),
    .prdata                   (prdata),
    .pready                   (pready),
    .pslverr                  (pslverr),
    .seq_all_code_slots       (seq_all_code_slots),
    .ingest_seq_start         (ingest_seq_start),
    .seq_ingest_start_ok      (seq_ingest_start_ok),
    .ingest_seq_first_valid   (ingest_seq_first_valid),
    .ingest_seq_first_slot    (ingest_seq_first_slot),
    .seq_ingest_release_valid (seq_ingest_release_valid),
    .seq_ingest_release_slot  (seq_ingest_release_slot),
    .seq_term_frame           (seq_term_frame),
    .term_seq_done            (term_seq_done),
    .term_all_stops           (term_all_stops),
    .seq_pipe_desc_s0         (seq_pipe_desc_s0),
    .seq_store_read_ahead     (seq_store_read_ahead)
  );

  // descriptor pipeline
  fk_desc_pipe u_desc_pipe (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .seq_pipe_desc_s0 (seq_pipe_desc_s0),
    .pipe_all_desc_s1 (pipe_all_desc_s1),
    .pipe_all_desc_s2 (pipe_all_desc_s2),
    .pipe_all_desc_s4 (pipe_all_desc_s4),
    .pipe_all_desc_s8 (pipe_all_desc_s8)
  );

  // input stream and first-touch LLRs
  fk_ingest u_ingest (
    .clk                      (clk),
    .rst_n                    (rst_sync_n),
    .ports_open               (ports_open),
    .s_axis_tvalid            (s_axis_tvalid),
    .s_axis_tready            (s_axis_tready),
    .s_axis_tdata             (s_axis_tdata),
    .s_axis_tuser             (s_axis_tuser),
    .s_axis_tlast             (s_axis_tlast),
    .seq_all_code_slots       (seq_all_code_slots),
    .ingest_seq_start         (ingest_seq_start),
    .seq_ingest_start_ok      (seq_ingest_start_ok),
    .ingest_seq_first_valid   (ingest_seq_first_valid),
    .ingest_seq_first_slot    (ingest_seq_first_slot),
    .seq_ingest_release_valid (seq_ingest_release_valid),
    .seq_ingest_release_slot  (seq_ingest_release_slot),
    .seq_ingest_desc_s0       (seq_pipe_desc_s0),
    .ingest_vn_llr_s2         (ingest_vn_llr_s2)
  );

  // old CN messages
  fk_cn_store u_cn_store (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .seq_store_read_ahead (seq_store_read_ahead),
    .seq_store_desc_s0 (seq_pipe_desc_s0),
    .store_vn_msg_s1  (store_vn_msg_s1),
    .cn_store_write_s7 (cn_all_write_s7)
  );

  assign seq_all_recover[0] = seq_all_code_slots[0].recover;
  assign seq_all_recover[1] = seq_all_code_slots[1].recover;

  // variable-node lanes
  for (genvar lane = 0; lane < NB_MAX; lane++) begin : g_lane
    fk_vn_lane #(
      .LANE (lane)
    ) u_vn_lane (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .pipe_vn_desc_s1      (pipe_all_desc_s1),
      .store_vn_msg_s1      (store_vn_msg_s1),
      .pipe_vn_desc_s2      (pipe_all_desc_s2),
      .seq_vn_recover       (seq_all_recover),
      .ingest_vn_llr_s2     (ingest_vn_llr_s2[lane]),
      .llr_vn_post_s2       (llr_vn_post_s2[lane]),
      .vn_all_zref_s4       (vn_all_zref_s4[lane]),
      .vn_cn_v2c_s4         (vn_cn_v2c_s4[lane]),
      .vn_llr_v2c_s4        (vn_llr_v2c_s4[lane])
    );
  end

  // check node
  fk_cn_unit u_cn_unit (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .pipe_cn_desc_s4  (pipe_all_desc_s4),
    .vn_cn_v2c_s4     (vn_cn_v2c_s4),
    .vn_cn_zref_s4    (vn_all_zref_s4),
    .term_all_stops   (term_all_stops),
    .cn_term_theta_s4 (cn_term_theta_s4),
    .cn_all_write_s7  (cn_all_write_s7)
  );

  // a posteriori memory and update
  fk_llr_update u_llr_update (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .pipe_llr_desc_s1  (pipe_all_desc_s1),
    .llr_vn_post_s2    (llr_vn_post_s2),
    .pipe_llr_desc_s4  (pipe_all_desc_s4),
    .vn_llr_v2c_s4     (vn_llr_v2c_s4),
    .vn_llr_zref_s4    (vn_all_zref_s4),
    .cn_llr_write_s7   (cn_all_write_s7),
    .pipe_llr_desc_s8  (pipe_all_desc_s8),
    .seq_llr_recover   (seq_all_recover),
    .term_all_stops    (term_all_stops),
    .llr_term_write_s8 (llr_term_write_s8)
  );

  // termination, decisions and output stream
  fk_term_out u_term_out (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .ports_open         (ports_open),
    .m_axis_tvalid      (m_axis_tvalid),
    .m_axis_tready      (m_axis_tready),
    .m_axis_tdata       (m_axis_tdata),
    .m_axis_tuser       (m_axis_tuser),
    .m_axis_tlast       (m_axis_tlast),
    .seq_all_code_slots (seq_all_code_slots),
    .seq_term_frame     (seq_term_frame),
    .pipe_term_desc_s4  (pipe_all_desc_s4),
    .vn_term_zref_s4    (vn_all_zref_s4),
    .cn_term_theta_s4   (cn_term_theta_s4),
    .llr_term_write_s8  (llr_term_write_s8),
    .term_all_stops     (term_all_stops),
    .term_seq_done      (term_seq_done)
  );

endmodule
