module fk_dm_ctrl
  import fk_dm_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              ports_open,
    input  logic             [APB_ADDR_W-1:2] word_addr,
    input  logic                              psel,
    input  logic                              penable,
    input  logic                              pwrite,
    input  logic             [APB_DATA_W-1:0] pwdata,
    input  logic             [           3:0] pstrb,
    output logic             [APB_DATA_W-1:0] prdata,
    output logic                              pready,
    output logic                              pslverr,
    input  dm_cross_t                         detect_ctrl_cross_s15,
    input  dm_peak_t                          detect_all_peak_s15,
    input  dm_acquire_t                       decide_all_acquire,
    input  dm_chip_t                          timing_all_chip_s10,
    input  dm_marker_t                        corr_ctrl_marker_c1,
    input  dm_estimate_t                      decide_ctrl_estimate,
    input  logic                              out_ctrl_overflow,
    output logic                              ctrl_all_restart,
    output dm_burst_cfg_t                     ctrl_all_config,
    output logic             [    REPS_W-1:0] ctrl_detect_det_reps,
    output logic             [    REPS_W-1:0] ctrl_decide_det_reps,
    output logic             [  THRESH_W-1:0] ctrl_detect_thresh,
    output logic                              ctrl_detect_search,
    output sample_index_t                     ctrl_detect_resume_index,
    output logic                              ctrl_detect_received_end,
    output dm_timing_start_t                  ctrl_timing_start,
    output logic                              ctrl_timing_ending,
    output dm_symbol_info_t                   ctrl_corr_symbol,
    output logic                              ctrl_corr_marker_test,
    output logic             [AMPLITUDE_W-1:0] ctrl_corr_amplitude,
    output dm_burst_end_t                     ctrl_burst_end,
    output dm_state_e                         ctrl_state
);

  localparam int unsigned REP_W = PRE_REPS_W + 1;
  localparam sample_index_t RESUME_ANY = '1;

  typedef logic [REP_W-1:0] rep_t;

  // registers
  logic enable_next;
  logic restart;
  dm_burst_cfg_t regs_config;
  logic load_status;
  logic [3:0] count_event;

  // burst state
  dm_state_e state_q;
  dm_state_e state_next;
  dm_burst_cfg_t config_q;
  logic [REPS_W-1:0] det_reps_run_q;
  rep_t rep_q;
  burst_syms_t payload_count_q;
  rep_t closing_rep_q;
  rep_t marker_rep_q;
  logic false_end_q;
  dm_end_e end_cause_q;
  sample_index_t resume_index_q;
  logic received_end_q;
  dm_timing_start_t timing_start_q;
  dm_symbol_info_t closing_info_q;
  dm_symbol_info_t current_info;
  logic current_marker_test;
  logic closing_marker_test_q;
  dm_burst_end_t burst_end_q;
  logic signed [FREQ_EST_W-1:0] freq_est_q;
  logic [AMPLITUDE_W-1:0] amplitude_q;
  logic [NOISE_W-1:0] noise_sum_q;
  logic [GAIN_W-1:0] gain_q;

  // events
  logic in_burst;
  logic detection;
  logic strobe;
  logic first_chip;
  logic last_chip;
  logic burst_done;
  logic payload_last;
  logic payload_done;
  logic marker_found;
  logic marker_timeout;
  logic test_failed;
  logic [REPS_W:0] estimate_end;

  fk_dm_regs u_regs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ports_open           (ports_open),
      .word_addr            (word_addr),
      .psel                 (psel),
      .penable              (penable),
      .pwrite               (pwrite),
      .pwdata               (pwdata),
      .pstrb                (pstrb),
      .prdata               (prdata),
      .pready               (pready),
      .pslverr              (pslverr),
      .ctrl_regs_state      (state_q),
      .ctrl_regs_load_status(load_status),
      .ctrl_regs_freq_est   (freq_est_q),
      .ctrl_regs_amplitude  (amplitude_q),
      .ctrl_regs_noise_sum  (noise_sum_q),
      .ctrl_regs_gain       (gain_q),
      .ctrl_regs_count      (count_event),
      .regs_ctrl_enable_next(enable_next),
      .regs_ctrl_restart    (restart),
      .regs_ctrl_config     (regs_config),
      .regs_ctrl_det_reps   (ctrl_detect_det_reps),
      .regs_ctrl_thresh     (ctrl_detect_thresh)
  );

  // strobes and decisions of the running burst
  assign in_burst = state_q inside {STATE_PULL_IN, STATE_ESTIMATE, STATE_MARKER, STATE_PAYLOAD};
  assign detection = state_q == STATE_SEARCH && detect_ctrl_cross_s15.valid;
  assign strobe = timing_all_chip_s10.valid;
  assign first_chip = strobe && timing_all_chip_s10.chip == '0;
  assign last_chip = strobe && timing_all_chip_s10.chip == CHIP_INDEX_W'(CHIPS - 1);
  assign payload_last = state_q == STATE_PAYLOAD &&
      payload_count_q == config_q.burst_syms - burst_syms_t'(1);
  assign payload_done = state_q == STATE_PAYLOAD && payload_count_q == config_q.burst_syms;
  assign estimate_end = (REPS_W + 1)'(config_q.pull_reps) + (REPS_W + 1)'(config_q.amp_reps);

  assign marker_found = state_q == STATE_MARKER && !false_end_q && corr_ctrl_marker_c1.valid &&
      corr_ctrl_marker_c1.found;
  assign marker_timeout = state_q == STATE_MARKER && !false_end_q &&
      corr_ctrl_marker_c1.valid && !marker_found &&
      closing_rep_q >= rep_t'(config_q.pre_reps) + rep_t'(MARKER_TIMEOUT_EXTRA);
  assign test_failed = in_burst && decide_ctrl_estimate.valid && !decide_ctrl_estimate.pass;

  // The timing unit takes this level at a strobe of chip 63. When symbol 0 is
  // the last, its chip 63 has passed by the time the marker test finds it, so
  // the burst ends one repetition later.
  assign ctrl_timing_ending = false_end_q || payload_last || payload_done;
  assign burst_done = in_burst && last_chip && ctrl_timing_ending;

  // state machine
  always_comb begin
    state_next = state_q;
    case (state_q)
      STATE_IDLE: begin
        if (restart) state_next = STATE_SEARCH;
      end
      STATE_SEARCH: begin
        if (detect_ctrl_cross_s15.valid) begin
          state_next = STATE_ACQUIRE;
        end else if (!enable_next) begin
          state_next = STATE_IDLE;
        end
      end
      STATE_ACQUIRE: begin
        if (first_chip) state_next = STATE_PULL_IN;
      end
      STATE_PULL_IN: begin
        if (first_chip && rep_q == rep_t'(config_q.pull_reps)) state_next = STATE_ESTIMATE;
      end
      STATE_ESTIMATE: begin
        if (first_chip && rep_q == rep_t'(estimate_end)) state_next = STATE_MARKER;
      end
      STATE_MARKER: begin
        if (marker_found) state_next = STATE_PAYLOAD;
      end
      default: ;
    endcase
    if (burst_done) state_next = enable_next ? STATE_SEARCH : STATE_IDLE;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= STATE_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

  assign ctrl_state = state_q;
  assign ctrl_all_restart = restart;

  // configuration sampled at detection, K_det at the restart
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_q <= '0;
    end else if (detection) begin
      config_q <= regs_config;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_reps_run_q <= REPS_W'(DET_REPS_DEFAULT);
    end else if (restart) begin
      det_reps_run_q <= ctrl_detect_det_reps;
    end
  end

  assign ctrl_all_config = config_q;
  assign ctrl_decide_det_reps = det_reps_run_q;

  // repetition and payload counts, by chip strobes only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_q <= '0;
      payload_count_q <= '0;
      closing_rep_q <= '0;
    end else if (detection) begin
      rep_q <= '0;
      payload_count_q <= '0;
    end else if (in_burst && last_chip) begin
      closing_rep_q <= rep_q;
      if (state_q == STATE_PAYLOAD) begin
        payload_count_q <= payload_count_q + 1'b1;
      end else begin
        rep_q <= rep_q + 1'b1;
      end
    end else if (marker_found) begin
      rep_q <= rep_q - 1'b1;
      payload_count_q <= burst_syms_t'(1);
    end
  end

  // the marker is the two repetitions before payload symbol 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_rep_q <= '0;
    end else if (marker_found) begin
      marker_rep_q <= closing_rep_q - 1'b1;
    end
  end

  // false detection, ended at the last chip of the next repetition
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      false_end_q <= 1'b0;
      end_cause_q <= END_PAYLOAD;
    end else if (detection || burst_done) begin
      false_end_q <= 1'b0;
      end_cause_q <= END_PAYLOAD;
    end else if (test_failed && !false_end_q) begin
      false_end_q <= 1'b1;
      end_cause_q <= END_SIGNAL_TEST;
    end else if (marker_timeout) begin
      false_end_q <= 1'b1;
      end_cause_q <= END_TIMEOUT;
    end
  end

  // symbol information, handed over at the last chip and latched by the correlator at c0
  always_comb begin
    current_info.code_slot = config_q.code_slot;
    current_info.index = '0;
    current_info.last = 1'b0;
    if (payload_done) begin
      current_info.kind = SYMBOL_MARKER;
    end else if (state_q == STATE_PAYLOAD) begin
      current_info.kind  = SYMBOL_PAYLOAD;
      current_info.index = payload_count_q;
      current_info.last  = payload_last;
    end else if (rep_q < rep_t'(config_q.pull_reps)) begin
      current_info.kind = SYMBOL_PULL_IN;
    end else if (rep_q < rep_t'(estimate_end)) begin
      current_info.kind = SYMBOL_ESTIMATE;
    end else begin
      current_info.kind = SYMBOL_MARKER;
    end
  end

  assign current_marker_test = state_q == STATE_MARKER && !false_end_q &&
      rep_q > rep_t'(estimate_end);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closing_info_q <= '0;
      closing_marker_test_q <= 1'b0;
    end else if (in_burst && last_chip) begin
      closing_info_q <= current_info;
      closing_marker_test_q <= current_marker_test;
    end
  end

  assign ctrl_corr_symbol = closing_info_q;
  assign ctrl_corr_marker_test = closing_marker_test_q;

  // timing start one repetition after the peak window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_start_q <= '0;
    end else begin
      timing_start_q.valid <= state_q == STATE_ACQUIRE && detect_all_peak_s15.valid;
      if (detect_all_peak_s15.valid) begin
        timing_start_q.start_index <= detect_all_peak_s15.peak_index +
            sample_index_t'(START_OFFSET);
        timing_start_q.quarter <= detect_all_peak_s15.quarter;
      end
    end
  end

  assign ctrl_timing_start = timing_start_q;

  // detector search from the sample after the burst's last chip
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resume_index_q <= RESUME_ANY;
    end else if (restart) begin
      resume_index_q <= RESUME_ANY;
    end else if (burst_done) begin
      resume_index_q <= timing_all_chip_s10.sample;
    end
  end

  // The end of a received burst goes to the detector one cycle after the last strobe, when
  // that strobe's sample is in the detector's cycle 11.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      received_end_q <= 1'b0;
    end else begin
      received_end_q <= burst_done && !false_end_q;
    end
  end

  assign ctrl_detect_search = state_q == STATE_SEARCH;
  assign ctrl_detect_resume_index = resume_index_q;
  assign ctrl_detect_received_end = received_end_q;

  // burst values, shown in the status registers from PAYLOAD
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_est_q <= '0;
      amplitude_q <= '0;
      noise_sum_q <= '0;
      gain_q <= '0;
    end else begin
      if (decide_all_acquire.valid) freq_est_q <= decide_all_acquire.freq_est;
      if (decide_ctrl_estimate.valid) begin
        amplitude_q <= decide_ctrl_estimate.amplitude;
        noise_sum_q <= decide_ctrl_estimate.noise_sum;
        gain_q <= decide_ctrl_estimate.gain;
      end
    end
  end

  assign load_status = marker_found;
  assign ctrl_corr_amplitude = amplitude_q;

  // counter events
  assign count_event[0] = detection;
  assign count_event[1] = burst_done && false_end_q;
  assign count_event[2] = burst_done && !false_end_q;
  assign count_event[3] = out_ctrl_overflow;

  // end of burst record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_end_q <= '0;
    end else begin
      burst_end_q.valid <= burst_done;
      if (burst_done) begin
        burst_end_q.cause <= end_cause_q;
        burst_end_q.marker_rep <= state_q == STATE_PAYLOAD ? marker_rep_q : '1;
        burst_end_q.sample <= timing_all_chip_s10.sample;
      end
    end
  end

  assign ctrl_burst_end = burst_end_q;

  logic unused_inputs;
  assign unused_inputs = ^{
    detect_ctrl_cross_s15.index,
    detect_all_peak_s15.sum,
    detect_all_peak_s15.corr,
    decide_all_acquire.sum_magnitude,
    decide_all_acquire.freq,
    decide_all_acquire.phase,
    decide_all_acquire.timing_scale,
    timing_all_chip_s10.on_time,
    timing_all_chip_s10.half,
    decide_ctrl_estimate.z_i,
    decide_ctrl_estimate.z_q
  };

endmodule
