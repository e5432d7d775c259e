module fk_dm_backend_tb;

  import fk_dm_pkg::*;

  localparam int ERROR_PRINTS = 20;
  localparam int TIMING_PRODUCT_W = ROW_VALUE_W + TIMING_SUM_W + 1;

  // model states and fields, as in the model's header
  localparam int MODEL_PULL_IN = 2;
  localparam int MODEL_ESTIMATE = 3;
  localparam int SYM_STATE = 1;
  localparam int SYM_REP = 2;
  localparam int SYM_SYMBOL = 3;
  localparam int SYM_CORR_RE = 4;
  localparam int SYM_CORR_IM = 5;
  localparam int SYM_WINNER = 6;
  localparam int SYM_PHASE_ERROR = 7;
  localparam int SYM_TIMING_X = 8;
  localparam int SYM_TIMING_ERROR = 9;
  localparam int SYM_BEAT = 14;
  localparam int SYM_LAST = 15;
  localparam int SYM_SLOT = 16;
  localparam int SYM_METRIC = 17;
  localparam int BURST_FREQ_EST = 3;
  localparam int BURST_INIT_PHASE = 4;
  localparam int BURST_SUM_MAG = 5;
  localparam int BURST_TIMING_SCALE = 6;
  localparam int BURST_AMP_RE = 7;
  localparam int BURST_AMP_IM = 8;
  localparam int BURST_AMPLITUDE = 9;
  localparam int BURST_NOISE_SUM = 10;
  localparam int BURST_SIGNAL_OK = 11;
  localparam int BURST_GAIN = 12;

  import "DPI-C" function void dmd_begin(
    input int thresh,
    input int det_reps,
    input int pull_reps,
    input int amp_reps,
    input int burst_syms
  );
  import "DPI-C" function int dmd_add(
    input int  seed,
    input real ecn0_db,
    input int  noise_only,
    input real freq,
    input real ppm,
    input real start,
    input real level,
    input int  reps,
    input int  symbols,
    input int  count
  );
  import "DPI-C" function int dmd_next();
  import "DPI-C" function void dmd_peak(
    output int s_re,
    output int s_im,
    output int c_re,
    output int c_im
  );
  import "DPI-C" function int dmd_acquire_freq();
  import "DPI-C" function longint dmd_burst(input int field);
  import "DPI-C" function longint dmd_symbol(
    input int field,
    input int index
  );
  import "DPI-C" function void dmd_chips(
    output int on_re  [CHIPS],
    output int on_im  [CHIPS],
    output int half_re[CHIPS],
    output int half_im[CHIPS]
  );

  typedef struct {
    string name;
    dm_symbol_kind_e kind;
    int index;
    bit last;
    bit slot;
    int corr_re[CHIPS];
    int corr_im[CHIPS];
    int winner;
    int phase_error;
    longint timing_x;
    int timing_error;
    bit estimate;
    longint z_re;
    longint z_im;
    longint amplitude;
    longint noise_sum;
    bit pass;
    int gain;
    bit beat;
    metric_t [ROWS-1:0] metrics;
  } symbol_t;

  logic clk;
  logic rst_n;
  dm_burst_cfg_t config_in;
  logic [REPS_W-1:0] det_reps;
  dm_peak_t peak_s15;
  dm_chip_t chip_s14;
  dm_symbol_info_t symbol_info;
  dm_symbol_t symbol_c7;
  rows_t rows_c7;
  dm_timing_sum_t timing_sum_c23;
  dm_winner_t winner_c15;
  dm_marker_t marker_c1;
  logic signed [TIMING_PRODUCT_W-1:0] timing_product_c25;
  dm_loop_error_t timing_error_c26;
  dm_loop_error_t carrier_error_c33;
  dm_acquire_t acquire;
  dm_estimate_t estimate;
  logic [GAIN_W-1:0] gain;
  dm_beat_t beat_c16;
  logic overflow;
  logic m_axis_tvalid;
  logic [OUT_W-1:0] m_axis_tdata;
  logic [0:0] m_axis_tuser;
  logic m_axis_tlast;

  fk_dm_corr u_corr (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .carrier_corr_chip_s14     (chip_s14),
      .ctrl_all_config           (config_in),
      .ctrl_corr_symbol          (symbol_info),
      .ctrl_corr_marker_test     (1'b0),
      .ctrl_corr_amplitude       ('0),
      .decide_corr_winner_c15    (winner_c15),
      .corr_ctrl_marker_c1       (marker_c1),
      .corr_all_symbol_c7        (symbol_c7),
      .corr_all_rows_c7          (rows_c7),
      .corr_decide_timing_sum_c23(timing_sum_c23)
  );

  fk_dm_decide u_decide (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ctrl_all_config           (config_in),
      .ctrl_decide_det_reps      (det_reps),
      .detect_all_peak_s15       (peak_s15),
      .corr_all_symbol_c7        (symbol_c7),
      .corr_all_rows_c7          (rows_c7),
      .corr_decide_timing_sum_c23(timing_sum_c23),
      .decide_corr_winner_c15    (winner_c15),
      .decide_timing_product_c25 (timing_product_c25),
      .decide_timing_error_c26   (timing_error_c26),
      .decide_carrier_error_c33  (carrier_error_c33),
      .decide_all_acquire        (acquire),
      .decide_ctrl_estimate      (estimate),
      .decide_out_gain           (gain)
  );

  fk_dm_out u_out (
      .clk               (clk),
      .rst_n             (rst_n),
      .ports_open        (rst_n),
      .corr_all_symbol_c7(symbol_c7),
      .corr_all_rows_c7  (rows_c7),
      .decide_out_gain   (gain),
      .out_beat_c16      (beat_c16),
      .out_ctrl_overflow (overflow),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tready     (1'b1),
      .m_axis_tdata      (m_axis_tdata),
      .m_axis_tuser      (m_axis_tuser),
      .m_axis_tlast      (m_axis_tlast)
  );

  `include "fk_dm_unit_tb.svh"

  int passed = 0;
  int failed = 0;
  int symbols_fed = 0;
  int beats_out = 0;
  int beats_model = 0;
  int acquires = 0;
  longint cycle = 0;

  function automatic void fail(string name, string what);
    failed++;
    if (failed <= ERROR_PRINTS) begin
      $display("FAIL %s: %s", name, what);
    end
  endfunction

  function automatic void expect_equal(string name, string what, longint seen, longint wanted);
    if (seen != wanted) begin
      fail(name, $sformatf("%s %0d/%0d", what, seen, wanted));
    end else begin
      passed++;
    end
  endfunction

  // expected results in symbol order, and the acquisition records
  symbol_t queued[$];
  symbol_t beats[$];
  symbol_t current;
  longint c7_cycle = -1;
  int acquire_freq_est[$];
  longint acquire_sum_mag[$];
  int acquire_freq[$];
  int acquire_phase[$];
  int acquire_scale[$];

  initial begin
    forever begin
      @(negedge clk);
      cycle++;
      if (rst_n) begin
        monitor_cycle();
      end
    end
  end

  task automatic monitor_cycle();
    longint since;
    if (symbol_c7.valid) begin
      if (queued.size() == 0) begin
        fail("rows", "rows without a symbol");
      end else begin
        string what;
        current = queued.pop_front();
        c7_cycle = cycle;
        what = "";
        for (int a = 0; a < ROWS; a++) begin
          if (int'(rows_c7[a].i) != current.corr_re[a] || int'(rows_c7[a].q) != current.corr_im[a])
              begin
            what = {what, $sformatf(" row %0d", a)};
          end
        end
        if (symbol_c7.info.kind != current.kind ||
            (current.kind == SYMBOL_PAYLOAD && int'(symbol_c7.info.index) != current.index)) begin
          what = {what, " symbol information"};
        end
        if (what != "") begin
          fail(current.name, {"c(a):", what});
        end else begin
          passed++;
        end
      end
    end
    since = cycle - c7_cycle + longint'(ROWS_VALID_CYCLE);
    // the symbols come with their kinds and without the marker test
    if (marker_c1.valid || marker_c1.found) begin
      fail(current.name, "marker test without the control's request");
    end
    if (since == longint'(BEAT_WRITE_CYCLE) && current.beat) begin
      if (beat_c16.metrics != current.metrics || beat_c16.last != current.last ||
          beat_c16.user != current.slot) begin
        fail(current.name, "beat register");
      end else begin
        passed++;
      end
    end
    if (winner_c15.valid) begin
      expect_equal(current.name, "winner", longint'(winner_c15.row), longint'(current.winner));
    end
    if (c7_cycle >= 0 && since == longint'(TIMING_ERROR_CYCLE) - 1) begin
      expect_equal(current.name, "X", longint'(timing_product_c25), current.timing_x);
    end
    if (timing_error_c26.valid) begin
      expect_equal(current.name, "e_t", longint'(timing_error_c26.value),
                   longint'(current.timing_error));
      expect_equal(current.name, "timing gain set", longint'(timing_error_c26.tracking),
                   longint'(current.kind == SYMBOL_MARKER || current.kind == SYMBOL_PAYLOAD));
    end
    if (carrier_error_c33.valid) begin
      expect_equal(current.name, "e_p", longint'(carrier_error_c33.value),
                   longint'(current.phase_error));
      expect_equal(current.name, "carrier gain set", longint'(carrier_error_c33.tracking),
                   longint'(current.kind == SYMBOL_MARKER || current.kind == SYMBOL_PAYLOAD));
    end
    if (estimate.valid) begin
      if (!current.estimate) begin
        fail(current.name, "estimate record out of place");
      end else begin
        expect_equal(current.name, "signal test", longint'(estimate.pass), longint'(current.pass));
        expect_equal(current.name, "Z re", longint'(estimate.z_i), current.z_re);
        expect_equal(current.name, "Z im", longint'(estimate.z_q), current.z_im);
        expect_equal(current.name, "A_q", longint'(estimate.amplitude), current.amplitude);
        expect_equal(current.name, "S_v", longint'(estimate.noise_sum), current.noise_sum);
        expect_equal(current.name, "G_q", longint'(estimate.gain), longint'(current.gain));
      end
    end
    if (acquire.valid) begin
      if (acquire_freq_est.size() == 0) begin
        fail("acquisition", "record without a detection");
      end else begin
        expect_equal("acquisition", "theta", longint'(acquire.freq_est),
                     longint'(acquire_freq_est.pop_front()));
        expect_equal("acquisition", "M_S", longint'(acquire.sum_magnitude),
                     acquire_sum_mag.pop_front());
        expect_equal("acquisition", "F", longint'(acquire.freq),
                     longint'(acquire_freq.pop_front()));
        expect_equal("acquisition", "phase_0", longint'(acquire.phase),
                     longint'(acquire_phase.pop_front()));
        expect_equal("acquisition", "U", longint'(acquire.timing_scale),
                     longint'(acquire_scale.pop_front()));
      end
    end
    if (m_axis_tvalid) begin
      if (beats.size() == 0) begin
        fail("m_axis", "beat without a payload symbol");
      end else begin
        symbol_t b;
        b = beats.pop_front();
        beats_out++;
        if (m_axis_tdata != OUT_W'(b.metrics) || m_axis_tlast != b.last ||
            m_axis_tuser[0] != b.slot) begin
          fail(b.name, "beat");
        end else begin
          passed++;
        end
      end
    end
    if (overflow) begin
      fail(current.name, "overflow with the sink ready");
    end
  endtask

  // one chip strobe every two cycles, as at one sample a clock
  task automatic feed_symbol(symbol_t s);
    int on_re  [CHIPS];
    int on_im  [CHIPS];
    int half_re[CHIPS];
    int half_im[CHIPS];
    dmd_chips(on_re, on_im, half_re, half_im);
    for (int k = 0; k < CHIPS; k++) begin
      @(posedge clk);
      #1;
      chip_s14 = '0;
      chip_s14.valid = 1'b1;
      chip_s14.chip = CHIP_INDEX_W'(k);
      chip_s14.on_time = '{i: CHIP_W'(on_re[k]), q: CHIP_W'(on_im[k])};
      chip_s14.half = '{i: CHIP_W'(half_re[k]), q: CHIP_W'(half_im[k])};
      if (k == CHIPS - 1) begin
        symbol_info = '{
            kind: s.kind,
            index: burst_syms_t'(s.index),
            last: s.last,
            code_slot: s.slot
        };
        queued.push_back(s);
        if (s.beat) begin
          beats_model++;
          beats.push_back(s);
        end
      end
      @(posedge clk);
      #1;
      chip_s14 = '0;
    end
    symbols_fed++;
  endtask

  task automatic run_stream(string name);
    int event_kind;
    forever begin
      event_kind = dmd_next();
      if (event_kind == 0) begin
        break;
      end
      if (event_kind == 1) begin
        int s_re;
        int s_im;
        int c_re;
        int c_im;
        dmd_peak(s_re, s_im, c_re, c_im);
        if (s_re != int'(SUM_W'(s_re)) || s_im != int'(SUM_W'(s_im)) ||
            c_re != int'(DET_CORR_W'(c_re)) || c_im != int'(DET_CORR_W'(c_im))) begin
          fail("detection", "peak values beyond their widths");
        end
        acquire_freq_est.push_back(int'(dmd_burst(BURST_FREQ_EST)));
        acquire_sum_mag.push_back(dmd_burst(BURST_SUM_MAG));
        acquire_freq.push_back(dmd_acquire_freq());
        acquire_phase.push_back(int'(dmd_burst(BURST_INIT_PHASE)));
        acquire_scale.push_back(int'(dmd_burst(BURST_TIMING_SCALE)));
        acquires++;
        // a detection comes at least a repetition after the last chip of a burst
        repeat (PHASES) @(posedge clk);
        #1;
        @(posedge clk);
        #1;
        peak_s15 = '0;
        peak_s15.valid = 1'b1;
        peak_s15.sum = '{i: SUM_W'(s_re), q: SUM_W'(s_im)};
        peak_s15.corr = '{i: DET_CORR_W'(c_re), q: DET_CORR_W'(c_im)};
        @(posedge clk);
        #1;
        peak_s15 = '0;
      end else begin
        symbol_t s;
        int state;
        state   = int'(dmd_symbol(SYM_STATE, 0));
        s.kind  = dm_symbol_kind_e'(state - MODEL_PULL_IN);
        s.index = int'(dmd_symbol(SYM_SYMBOL, 0));
        if (s.index < 0) begin
          s.index = 0;
        end
        s.last = dmd_symbol(SYM_LAST, 0) != 0;
        s.slot = dmd_symbol(SYM_SLOT, 0) != 0;
        s.name = $sformatf(
            "%s rep %0d (state %0d, symbol %0d)",
            name,
            dmd_symbol(
                SYM_REP, 0
            ),
            state,
            dmd_symbol(
                SYM_SYMBOL, 0
            )
        );
        for (int a = 0; a < ROWS; a++) begin
          s.corr_re[a] = int'(dmd_symbol(SYM_CORR_RE, a));
          s.corr_im[a] = int'(dmd_symbol(SYM_CORR_IM, a));
          s.metrics[a] = metric_t'(dmd_symbol(SYM_METRIC, a));
        end
        s.winner = int'(dmd_symbol(SYM_WINNER, 0));
        s.phase_error = int'(dmd_symbol(SYM_PHASE_ERROR, 0));
        s.timing_x = dmd_symbol(SYM_TIMING_X, 0);
        s.timing_error = int'(dmd_symbol(SYM_TIMING_ERROR, 0));
        s.beat = dmd_symbol(SYM_BEAT, 0) != 0;
        s.estimate = state == MODEL_ESTIMATE && int'(dmd_symbol(SYM_REP, 0)) ==
            int'(config_in.pull_reps) + int'(config_in.amp_reps) - 1;
        if (s.estimate) begin
          s.z_re = dmd_burst(BURST_AMP_RE);
          s.z_im = dmd_burst(BURST_AMP_IM);
          s.amplitude = dmd_burst(BURST_AMPLITUDE);
          s.noise_sum = dmd_burst(BURST_NOISE_SUM);
          s.pass = dmd_burst(BURST_SIGNAL_OK) != 0;
          s.gain = int'(dmd_burst(BURST_GAIN));
        end
        feed_symbol(s);
      end
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rst_n = 1'b0;
    peak_s15 = '0;
    chip_s14 = '0;
    symbol_info = '0;
    config_in = '0;
    config_in.pull_reps = REPS_W'(PULL_REPS_DEFAULT);
    config_in.amp_reps = REPS_W'(AMP_REPS_DEFAULT);
    config_in.burst_syms = burst_syms_t'(40);
    det_reps = REPS_W'(DET_REPS_DEFAULT);
    dmd_begin(THRESH_DEFAULT, DET_REPS_DEFAULT, PULL_REPS_DEFAULT, AMP_REPS_DEFAULT, 40);
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // bursts through the model; its derotated chips go into the correlator
    void'(dmd_add(seed, 10.0, 0, 0.004, 100.0, 400.3, 0.25, 32, 40, 10200));
    void'(dmd_add(seed + 1, -8.0, 0, -0.004, -100.0, 300.7, 0.0625, 32, 40, 10500));
    void'(dmd_add(seed + 2, 2.0, 0, 0.0011, 20.0, 33.1, 0.1, 32, 40, 10200));
    run_stream("chain");
    repeat (200) @(posedge clk);

    if (queued.size() != 0 || beats.size() != 0) begin
      fail("end", $sformatf("%0d symbols and %0d beats never came out", queued.size(), beats.size()
           ));
    end
    if (beats_out != beats_model || beats_out == 0) begin
      fail("end", $sformatf("%0d beats, the model gave %0d", beats_out, beats_model));
    end
    $display("fk_dm_backend: %0d detections, %0d repetitions and symbols, %0d beats", acquires,
             symbols_fed, beats_out);
    if (beats_out != 3 * 40) begin
      $display("note: not every burst reached the payload in the model");
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "back-end chain test failed");
    end
    $finish;
  end

endmodule
