module fk_demod
  import fk_dm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    input  logic            s_axis_tvalid,
    output logic            s_axis_tready,
    input  logic [IN_W-1:0] s_axis_tdata,

    output logic             m_axis_tvalid,
    input  logic             m_axis_tready,
    output logic [OUT_W-1:0] m_axis_tdata,
    output logic [      0:0] m_axis_tuser,
    output logic             m_axis_tlast
);

  localparam int unsigned TAU_W = SAMPLE_INDEX_W + NCO_FRAC_W;
  localparam int unsigned TIMING_PRODUCT_W = ROW_VALUE_W + TIMING_SUM_W + 1;

  logic rst_sync_n;
  logic ports_open;

  // control
  logic ctrl_all_restart;
  dm_burst_cfg_t ctrl_all_config;
  logic [REPS_W-1:0] ctrl_detect_det_reps;
  logic [REPS_W-1:0] ctrl_decide_det_reps;
  logic [THRESH_W-1:0] ctrl_detect_thresh;
  logic ctrl_detect_search;
  sample_index_t ctrl_detect_resume_index;
  logic ctrl_detect_received_end;
  dm_timing_start_t ctrl_timing_start;
  logic ctrl_timing_ending;
  dm_symbol_info_t ctrl_corr_symbol;
  logic ctrl_corr_marker_test;
  logic [AMPLITUDE_W-1:0] ctrl_corr_amplitude;
  dm_burst_end_t ctrl_burst_end;
  dm_state_e ctrl_state;

  // sample and chip streams
  dm_sample_t front_all_sample_s5;
  det_corr_iq_t detect_corr_s8;
  logic [ENERGY_W-1:0] detect_energy_s9;
  diff_iq_t detect_diff_s11;
  sum_iq_t detect_sum_s12;
  dm_cross_t detect_ctrl_cross_s15;
  dm_peak_t detect_all_peak_s15;
  dm_chip_t timing_all_chip_s10;
  logic timing_nco_valid_s10;
  logic [TAU_W-1:0] timing_nco_tau_s10;
  logic signed [TIMING_RATE_W-1:0] timing_nco_rate_s10;
  dm_chip_t carrier_corr_chip_s14;
  logic carrier_nco_valid_s10;
  logic [CARRIER_PHASE_W-1:0] carrier_nco_phase_s10;
  logic signed [CARRIER_FREQ_W-1:0] carrier_nco_freq_s10;

  // symbols
  dm_symbol_t corr_all_symbol_c7;
  rows_t corr_all_rows_c7;
  dm_timing_sum_t corr_decide_timing_sum_c23;
  dm_winner_t decide_corr_winner_c15;
  dm_marker_t corr_ctrl_marker_c1;
  logic signed [TIMING_PRODUCT_W-1:0] decide_timing_product_c25;
  dm_loop_error_t decide_timing_error_c26;
  dm_loop_error_t decide_carrier_error_c33;
  dm_acquire_t decide_all_acquire;
  dm_estimate_t decide_ctrl_estimate;
  logic [GAIN_W-1:0] decide_out_gain;
  dm_beat_t out_beat_c16;
  logic out_ctrl_overflow;

  // reset
  fk_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n),
      .ports_open(ports_open)
  );

  // registers and burst control
  fk_dm_ctrl u_ctrl (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .ports_open              (ports_open),
      .word_addr               (paddr[APB_ADDR_W-1:2]),
      .psel                    (psel),
      .penable                 (penable),
      .pwrite                  (pwrite),
      .pwdata                  (pwdata),
      .pstrb                   (pstrb),
      .prdata                  (prdata),
      .pready                  (pready),
      .pslverr                 (pslverr),
      .detect_ctrl_cross_s15   (detect_ctrl_cross_s15),
      .detect_all_peak_s15     (detect_all_peak_s15),
      .decide_all_acquire      (decide_all_acquire),
      .timing_all_chip_s10     (timing_all_chip_s10),
      .corr_ctrl_marker_c1     (corr_ctrl_marker_c1),
      .decide_ctrl_estimate    (decide_ctrl_estimate),
      .out_ctrl_overflow       (out_ctrl_overflow),
      .ctrl_all_restart        (ctrl_all_restart),
      .ctrl_all_config         (ctrl_all_config),
      .ctrl_detect_det_reps    (ctrl_detect_det_reps),
      .ctrl_decide_det_reps    (ctrl_decide_det_reps),
      .ctrl_detect_thresh      (ctrl_detect_thresh),
      .ctrl_detect_search      (ctrl_detect_search),
      .ctrl_detect_resume_index(ctrl_detect_resume_index),
      .ctrl_detect_received_end(ctrl_detect_received_end),
      .ctrl_timing_start       (ctrl_timing_start),
      .ctrl_timing_ending      (ctrl_timing_ending),
      .ctrl_corr_symbol        (ctrl_corr_symbol),
      .ctrl_corr_marker_test   (ctrl_corr_marker_test),
      .ctrl_corr_amplitude     (ctrl_corr_amplitude),
      .ctrl_burst_end          (ctrl_burst_end),
      .ctrl_state              (ctrl_state)
  );

  // matched filter
  fk_dm_front u_front (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .ports_open         (ports_open),
      .ctrl_all_restart   (ctrl_all_restart),
      .s_axis_tvalid      (s_axis_tvalid),
      .s_axis_tready      (s_axis_tready),
      .s_axis_tdata       (s_axis_tdata),
      .front_all_sample_s5(front_all_sample_s5)
  );

  // preamble detector
  fk_dm_detect u_detect (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .ctrl_all_restart        (ctrl_all_restart),
      .ctrl_detect_det_reps    (ctrl_detect_det_reps),
      .ctrl_detect_thresh      (ctrl_detect_thresh),
      .ctrl_detect_search      (ctrl_detect_search),
      .ctrl_detect_resume_index(ctrl_detect_resume_index),
      .ctrl_detect_received_end(ctrl_detect_received_end),
      .front_all_sample_s5     (front_all_sample_s5),
      .detect_corr_s8          (detect_corr_s8),
      .detect_energy_s9        (detect_energy_s9),
      .detect_diff_s11         (detect_diff_s11),
      .detect_sum_s12          (detect_sum_s12),
      .detect_ctrl_cross_s15   (detect_ctrl_cross_s15),
      .detect_all_peak_s15     (detect_all_peak_s15)
  );

  // timing recovery
  fk_dm_timing u_timing (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .ctrl_all_restart       (ctrl_all_restart),
      .ctrl_all_config        (ctrl_all_config),
      .ctrl_timing_start      (ctrl_timing_start),
      .ctrl_timing_ending     (ctrl_timing_ending),
      .decide_timing_error_c26(decide_timing_error_c26),
      .front_all_sample_s5    (front_all_sample_s5),
      .timing_all_chip_s10    (timing_all_chip_s10),
      .timing_nco_valid_s10   (timing_nco_valid_s10),
      .timing_nco_tau_s10     (timing_nco_tau_s10),
      .timing_nco_rate_s10    (timing_nco_rate_s10)
  );

  // carrier recovery
  fk_dm_carrier u_carrier (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .ctrl_all_restart        (ctrl_all_restart),
      .ctrl_all_config         (ctrl_all_config),
      .decide_all_acquire      (decide_all_acquire),
      .decide_carrier_error_c33(decide_carrier_error_c33),
      .timing_all_chip_s10     (timing_all_chip_s10),
      .carrier_corr_chip_s14   (carrier_corr_chip_s14),
      .carrier_nco_valid_s10   (carrier_nco_valid_s10),
      .carrier_nco_phase_s10   (carrier_nco_phase_s10),
      .carrier_nco_freq_s10    (carrier_nco_freq_s10)
  );

  // symbol correlator
  fk_dm_corr u_corr (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .carrier_corr_chip_s14     (carrier_corr_chip_s14),
      .ctrl_all_config           (ctrl_all_config),
      .ctrl_corr_symbol          (ctrl_corr_symbol),
      .ctrl_corr_marker_test     (ctrl_corr_marker_test),
      .ctrl_corr_amplitude       (ctrl_corr_amplitude),
      .decide_corr_winner_c15    (decide_corr_winner_c15),
      .corr_ctrl_marker_c1       (corr_ctrl_marker_c1),
      .corr_all_symbol_c7        (corr_all_symbol_c7),
      .corr_all_rows_c7          (corr_all_rows_c7),
      .corr_decide_timing_sum_c23(corr_decide_timing_sum_c23)
  );

  // decision and estimation
  fk_dm_decide #(
      .TIMING_PRODUCT_W(TIMING_PRODUCT_W)
  ) u_decide (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .ctrl_all_config           (ctrl_all_config),
      .ctrl_decide_det_reps      (ctrl_decide_det_reps),
      .detect_all_peak_s15       (detect_all_peak_s15),
      .corr_all_symbol_c7        (corr_all_symbol_c7),
      .corr_all_rows_c7          (corr_all_rows_c7),
      .corr_decide_timing_sum_c23(corr_decide_timing_sum_c23),
      .decide_corr_winner_c15    (decide_corr_winner_c15),
      .decide_timing_product_c25 (decide_timing_product_c25),
      .decide_timing_error_c26   (decide_timing_error_c26),
      .decide_carrier_error_c33  (decide_carrier_error_c33),
      .decide_all_acquire        (decide_all_acquire),
      .decide_ctrl_estimate      (decide_ctrl_estimate),
      .decide_out_gain           (decide_out_gain)
  );

  // metric output
  fk_dm_out u_out (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .ports_open        (ports_open),
      .corr_all_symbol_c7(corr_all_symbol_c7),
      .corr_all_rows_c7  (corr_all_rows_c7),
      .decide_out_gain   (decide_out_gain),
      .out_beat_c16      (out_beat_c16),
      .out_ctrl_overflow (out_ctrl_overflow),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tready     (m_axis_tready),
      .m_axis_tdata      (m_axis_tdata),
      .m_axis_tuser      (m_axis_tuser),
      .m_axis_tlast      (m_axis_tlast)
  );

  // observation points read only by the testbench's monitors
  logic unused_observed;
  assign unused_observed = ^{
    paddr[1:0],
    pprot,
    detect_corr_s8,
    detect_energy_s9,
    detect_diff_s11,
    detect_sum_s12,
    timing_nco_valid_s10,
    timing_nco_tau_s10,
    timing_nco_rate_s10,
    carrier_nco_valid_s10,
    carrier_nco_phase_s10,
    carrier_nco_freq_s10,
    decide_timing_product_c25,
    out_beat_c16,
    ctrl_burst_end,
    ctrl_state
  };

endmodule
