module fk_dm_ctrl_formal
  import fk_dm_pkg::*;
#(
    parameter bit ENABLE_ONLY = 1'b0
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic            [APB_ADDR_W-1:2] word_addr,
    input logic                             psel,
    input logic                             penable,
    input logic                             pwrite,
    input logic            [APB_DATA_W-1:0] pwdata,
    input logic            [           3:0] pstrb,
    input dm_cross_t                        detect_ctrl_cross_s15,
    input dm_peak_t                         detect_all_peak_s15,
    input dm_acquire_t                      decide_all_acquire,
    input logic                             strobe,
    input logic                             marker_valid,
    input logic                             marker_found,
    input dm_estimate_t                     decide_ctrl_estimate,
    input logic                             out_ctrl_overflow,
    input sample_index_t                    strobe_sample
);

  localparam int unsigned REP_W = PRE_REPS_W + 1;
  localparam int unsigned STROBES_W = CHIP_INDEX_W + REP_W + BURST_SYMS_W + 1;

  typedef logic [STROBES_W-1:0] strobes_t;

  logic ports_open;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  dm_chip_t timing_all_chip_s10;
  dm_marker_t corr_ctrl_marker_c1;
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

  fk_dm_ctrl u_ctrl (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ports_open              (ports_open),
      .word_addr               (word_addr),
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

  // reset in the first cycle, ports open from the third
  logic [1:0] init = 2'b11;

  always_ff @(posedge clk) begin
    init <= {init[0], 1'b0};
  end

  assign ports_open = !init[1];

  always_comb begin
    assume (rst_n == !init[0]);
  end

  // APB: a setup phase, then an access phase held until pready, with the same request
  logic apb_open;
  logic [APB_ADDR_W-1:2] held_addr;
  logic held_write;
  logic [APB_DATA_W-1:0] held_wdata;
  logic [3:0] held_strb;

  always_ff @(posedge clk) begin
    apb_open <= rst_n && psel && !(penable && pready);
    held_addr <= word_addr;
    held_write <= pwrite;
    held_wdata <= pwdata;
    held_strb <= pstrb;
  end

  always_comb begin
    if (rst_n) begin
      assume (penable == apb_open);
      assume (!ENABLE_ONLY || !psel || (pwrite && word_addr == ADDR_CTRL[APB_ADDR_W-1:2] &&
                                        pwdata == APB_DATA_W'(1)));
      assume (!apb_open || (psel && word_addr == held_addr && pwrite == held_write &&
                            pwdata == held_wdata && pstrb == held_strb));
    end
  end

  // chip strobes only in a burst, chips 0 to CHIPS - 1 in turn from ACQUIRE
  logic searching;
  logic detection;
  logic [CHIP_INDEX_W-1:0] next_chip;
  logic last_chip;

  assign searching = ctrl_state inside {STATE_IDLE, STATE_SEARCH};
  assign detection = ctrl_state == STATE_SEARCH && detect_ctrl_cross_s15.valid;
  assign last_chip = strobe && next_chip == CHIP_INDEX_W'(CHIPS - 1);

  always_comb begin
    timing_all_chip_s10.valid = strobe;
    timing_all_chip_s10.sample = strobe_sample;
    timing_all_chip_s10.chip = next_chip;
    timing_all_chip_s10.on_time = '0;
    timing_all_chip_s10.half = '0;
    corr_ctrl_marker_c1.valid = marker_valid;
    corr_ctrl_marker_c1.found = marker_found;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || detection) begin
      next_chip <= '0;
    end else if (strobe) begin
      next_chip <= next_chip + 1'b1;
    end
  end

  // one marker test result for each symbol handed over with the test, before the next
  // symbol's last chip
  logic closed;
  logic marker_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closed <= 1'b0;
      marker_owed <= 1'b0;
    end else begin
      closed <= last_chip;
      if (closed && ctrl_corr_marker_test) begin
        marker_owed <= 1'b1;
      end else if (marker_valid) begin
        marker_owed <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!strobe || !searching);
      assume (!marker_valid || marker_owed);
      assume (!(marker_owed && last_chip));
    end
  end

  // strobes since the detection and since a false detection was decided, and the
  // configuration sampled at the detection
  strobes_t strobes;
  strobes_t ending_strobes;
  dm_burst_cfg_t sampled;
  strobes_t burst_strobes;
  strobes_t false_strobes;

  always_ff @(posedge clk) begin
    if (!rst_n || detection) begin
      strobes <= '0;
    end else if (strobe) begin
      strobes <= strobes + 1'b1;
    end
    if (!rst_n || !u_ctrl.false_end_q) begin
      ending_strobes <= '0;
    end else if (strobe) begin
      ending_strobes <= ending_strobes + 1'b1;
    end
    if (detection) begin
      sampled <= u_ctrl.regs_config;
    end
  end

  assign burst_strobes = strobes_t'(CHIPS) *
      (strobes_t'(sampled.pre_reps) + strobes_t'(2) + strobes_t'(sampled.burst_syms));
  assign false_strobes = strobes_t'(CHIPS) * (strobes_t'(sampled.pre_reps) + strobes_t'(3));

  always_comb begin
    if (rst_n) begin
      // back to SEARCH or IDLE by the last chip of symbol N - 1, or of repetition R + 2 when
      // the burst never reaches PAYLOAD
      assert (searching || strobes < burst_strobes);
      assert (searching || ctrl_state == STATE_PAYLOAD || strobes < false_strobes);

      // the configuration of the detection, held to the end of the burst
      assert (searching || ctrl_all_config == sampled);

      // a false detection, by the signal test or the marker time-out, ends at the next last
      // chip
      assert (searching || !u_ctrl.false_end_q || ending_strobes < strobes_t'(CHIPS));
      assert (searching || !u_ctrl.false_end_q || ending_strobes <= strobes_t'(next_chip));
    end
  end

  // invariants that make the bounds inductive
  typedef logic [REP_W-1:0] rep_t;

  rep_t rep;
  rep_t pull_end;
  rep_t estimate_end;
  rep_t timeout_rep;
  dm_burst_cfg_t config_q;

  assign config_q = u_ctrl.config_q;
  assign rep = u_ctrl.rep_q;
  assign pull_end = rep_t'(config_q.pull_reps);
  assign estimate_end = pull_end + rep_t'(config_q.amp_reps);
  assign timeout_rep = rep_t'(config_q.pre_reps) + rep_t'(MARKER_TIMEOUT_EXTRA + 1);

  always_comb begin
    if (rst_n) begin
      assert (ctrl_state <= STATE_PAYLOAD);

      // register values within the write rules
      assert (u_ctrl.u_regs.burst_syms_q != '0 &&
              u_ctrl.u_regs.burst_syms_q <= burst_syms_t'(BURST_SYMS_MAX));
      assert (u_ctrl.u_regs.det_reps_q != '0 && u_ctrl.u_regs.pull_reps_q != '0 &&
              u_ctrl.u_regs.amp_reps_q != '0);
      assert (reps_ok(u_ctrl.u_regs.pre_reps_q, u_ctrl.u_regs.det_reps_q,
                      u_ctrl.u_regs.pull_reps_q, u_ctrl.u_regs.amp_reps_q));

      // the burst's own configuration
      assert (searching || (config_q.burst_syms != '0 &&
                            config_q.burst_syms <= burst_syms_t'(BURST_SYMS_MAX)));
      assert (searching || (config_q.pull_reps != '0 && config_q.amp_reps != '0 &&
                            rep_t'(config_q.pre_reps) >= estimate_end + rep_t'(2)));

      // strobe count in chips and repetitions
      assert (searching || strobes == strobes_t'(CHIPS) * (strobes_t'(rep) +
          strobes_t'(u_ctrl.payload_count_q)) + strobes_t'(next_chip));

      // repetitions of each state
      assert (ctrl_state != STATE_ACQUIRE || (strobes == '0 && rep == '0 &&
                                              u_ctrl.payload_count_q == '0));
      assert (ctrl_state != STATE_PULL_IN || (rep <= pull_end &&
                                              u_ctrl.payload_count_q == '0));
      assert (ctrl_state != STATE_PULL_IN || rep != pull_end || next_chip == '0);
      assert (ctrl_state != STATE_ESTIMATE || (rep >= pull_end && rep <= estimate_end &&
                                               u_ctrl.payload_count_q == '0));
      assert (ctrl_state != STATE_ESTIMATE || rep != estimate_end || next_chip == '0);
      assert (ctrl_state != STATE_MARKER || (rep >= estimate_end && rep <= timeout_rep &&
                                             u_ctrl.payload_count_q == '0));
      assert (ctrl_state != STATE_PAYLOAD || (rep <= timeout_rep &&
          (u_ctrl.payload_count_q < config_q.burst_syms ||
           (u_ctrl.payload_count_q == config_q.burst_syms && ctrl_timing_ending))));
      assert (!(ctrl_state inside {STATE_PULL_IN, STATE_ESTIMATE, STATE_MARKER}) || rep == '0 ||
              u_ctrl.closing_rep_q == rep - 1'b1);

      // the last marker repetition has its test result on the way or has ended the burst
      assert (ctrl_state != STATE_MARKER || rep != timeout_rep || u_ctrl.false_end_q ||
              marker_owed || (closed && ctrl_corr_marker_test));
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // a burst of N symbols, and a false detection by the marker time-out
      cover (ctrl_burst_end.valid && ctrl_burst_end.cause == END_PAYLOAD);
      cover (ctrl_burst_end.valid && ctrl_burst_end.cause == END_TIMEOUT);
      cover (ctrl_burst_end.valid && ctrl_burst_end.cause == END_SIGNAL_TEST);
    end
  end

endmodule
