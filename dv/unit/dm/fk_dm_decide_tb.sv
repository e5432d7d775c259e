module fk_dm_decide_tb;

  import fk_dm_pkg::*;

  localparam int CHIP_MAX = 1023;
  localparam int ERROR_PRINTS = 20;
  localparam int ACQUIRE_CYCLES = 100;
  localparam int DIRECT_SYMBOLS = 3000;
  localparam int DIRECT_PEAKS = 2000;
  localparam int TIMING_PRODUCT_W = ROW_VALUE_W + TIMING_SUM_W + 1;

  // model states and fields, as in the model's header
  localparam int MODEL_PULL_IN = 2;
  localparam int MODEL_ESTIMATE = 3;
  localparam int SYM_STATE = 1;
  localparam int SYM_SYMBOL = 3;
  localparam int SYM_CORR_RE = 4;
  localparam int SYM_CORR_IM = 5;
  localparam int SYM_WINNER = 6;
  localparam int SYM_PHASE_ERROR = 7;
  localparam int SYM_TIMING_X = 8;
  localparam int SYM_TIMING_ERROR = 9;
  localparam int SYM_REP = 2;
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
  import "DPI-C" function void dmd_symbol_timing_sum(
    output int le_re,
    output int le_im
  );
  import "DPI-C" function void dmd_acquire_direct(
    input int s_re,
    input int s_im,
    input int c_re,
    input int c_im,
    input int det_reps,
    output int freq_est,
    output longint sum_mag,
    output int freq,
    output int phase,
    output int scale
  );
  import "DPI-C" function void dmd_payload_direct(
    input int u_re[CHIPS],
    input int u_im[CHIPS],
    input int half_re[CHIPS],
    input int half_im[CHIPS],
    input int scale,
    input int gain,
    output int corr_re[CHIPS],
    output int corr_im[CHIPS],
    output int winner,
    output int phase_error,
    output longint timing_x,
    output int timing_error,
    output int le_re,
    output int le_im,
    output int metric[CHIPS]
  );

  import "DPI-C" function void dmd_estimate_direct(
    input int rep,
    input int pull_reps,
    input int amp_reps,
    input int scale,
    input int u_re[CHIPS],
    input int u_im[CHIPS],
    input int half_re[CHIPS],
    input int half_im[CHIPS],
    output int corr_re[CHIPS],
    output int corr_im[CHIPS],
    output int phase_error,
    output longint timing_x,
    output int timing_error,
    output int le_re,
    output int le_im,
    output longint z_re,
    output longint z_im,
    output longint amplitude,
    output longint noise_sum,
    output int pass,
    output int gain
  );

  typedef struct {
    string name;
    dm_symbol_kind_e kind;
    int corr_re[CHIPS];
    int corr_im[CHIPS];
    int winner;
    int phase_error;
    longint timing_x;
    int timing_error;
    int le_re;
    int le_im;
    bit estimate;
    longint z_re;
    longint z_im;
    longint amplitude;
    longint noise_sum;
    bit pass;
    int gain;
  } symbol_t;

  typedef struct {
    string name;
    int s_re;
    int s_im;
    int c_re;
    int c_im;
    int freq_est;
    longint sum_mag;
    int freq;
    int phase;
    int scale;
  } peak_t;

  logic clk;
  logic rst_n;
  dm_burst_cfg_t config_in;
  logic [REPS_W-1:0] det_reps;
  dm_peak_t peak_s15;
  dm_symbol_t symbol_c7;
  rows_t rows_c7;
  dm_timing_sum_t timing_sum_c23;
  dm_winner_t winner_c15;
  logic signed [TIMING_PRODUCT_W-1:0] timing_product_c25;
  dm_loop_error_t timing_error_c26;
  dm_loop_error_t carrier_error_c33;
  dm_acquire_t acquire;
  dm_estimate_t estimate;
  logic [GAIN_W-1:0] gain;

  fk_dm_decide u_dut (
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

  `include "fk_dm_unit_tb.svh"

  int passed = 0;
  int failed = 0;
  int symbols_run = 0;
  int peaks_run = 0;
  int estimates_run = 0;
  int estimates_failed_test = 0;
  int longest_job = 0;
  int exact_divisions = 0;
  int gains_plain = 0;
  int gains_saturated = 0;
  int noise_free = 0;
  int gains_capped = 0;
  typedef longint unsigned word_t;
  word_t rng_state;

  // xorshift64*
  function automatic int draw(int range);
    word_t mixed;
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    mixed = rng_state * 64'h2545f4914f6cdd1d;
    return int'((mixed >> 32) % word_t'(range));
  endfunction

  function automatic int draw_signed(int high);
    return draw(2 * high + 1) - high;
  endfunction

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

  // one peak event and the acquisition record it gives
  task automatic run_peak(peak_t p);
    int waited;
    @(negedge clk);
    peak_s15 = '0;
    peak_s15.valid = 1'b1;
    peak_s15.sum = '{i: SUM_W'(p.s_re), q: SUM_W'(p.s_im)};
    peak_s15.corr.i = DET_CORR_W'(p.c_re);
    peak_s15.corr.q = DET_CORR_W'(p.c_im);
    waited = 0;
    @(negedge clk);
    peak_s15 = '0;
    while (!acquire.valid && waited < ACQUIRE_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    peaks_run++;
    if (!acquire.valid) begin
      fail(p.name, "no acquisition record");
      return;
    end
    if (waited + 1 > longest_job) begin
      longest_job = waited + 1;
    end
    expect_equal(p.name, "theta", longint'(acquire.freq_est), longint'(p.freq_est));
    expect_equal(p.name, "M_S", longint'(acquire.sum_magnitude), longint'(p.sum_mag));
    expect_equal(p.name, "F", longint'(acquire.freq), longint'(p.freq));
    expect_equal(p.name, "phase_0", longint'(acquire.phase), longint'(p.phase));
    expect_equal(p.name, "U", longint'(acquire.timing_scale), longint'(p.scale));
  endtask

  // one symbol from c7 to the earliest next c7, 127 cycles later
  task automatic run_symbol(symbol_t s);
    bit seen_winner;
    bit seen_product;
    bit seen_timing;
    bit seen_phase;
    bit seen_estimate;
    seen_winner = 0;
    seen_product = 0;
    seen_timing = 0;
    seen_phase = 0;
    seen_estimate = 0;
    for (int c = ROWS_VALID_CYCLE; c < ROWS_VALID_CYCLE + SYMBOL_CYCLES_MIN; c++) begin
      @(negedge clk);
      symbol_c7 = '0;
      timing_sum_c23 = '0;
      if (c == ROWS_VALID_CYCLE) begin
        symbol_c7.valid = 1'b1;
        symbol_c7.info.kind = s.kind;
        for (int a = 0; a < ROWS; a++) begin
          rows_c7[a].i = ROW_VALUE_W'(s.corr_re[a]);
          rows_c7[a].q = ROW_VALUE_W'(s.corr_im[a]);
        end
      end
      if (c == WINNER_CYCLE + 8) begin
        timing_sum_c23.valid = 1'b1;
        timing_sum_c23.sum   = '{i: TIMING_SUM_W'(s.le_re), q: TIMING_SUM_W'(s.le_im)};
      end
      if (winner_c15.valid) begin
        seen_winner = 1;
        expect_equal(s.name, "winner cycle", longint'(c), longint'(WINNER_CYCLE));
        expect_equal(s.name, "winner", longint'(winner_c15.row), longint'(s.winner));
      end
      if (c == WINNER_CYCLE + 10) begin
        seen_product = 1;
        expect_equal(s.name, "X", longint'(timing_product_c25), longint'(s.timing_x));
      end
      if (timing_error_c26.valid) begin
        seen_timing = 1;
        expect_equal(s.name, "timing error cycle", longint'(c), longint'(TIMING_ERROR_CYCLE));
        expect_equal(s.name, "e_t", longint'(timing_error_c26.value), longint'(s.timing_error));
        expect_equal(s.name, "timing gain set", longint'(timing_error_c26.tracking),
                     longint'(s.kind == SYMBOL_MARKER || s.kind == SYMBOL_PAYLOAD));
      end
      if (carrier_error_c33.valid) begin
        seen_phase = 1;
        expect_equal(s.name, "phase error cycle", longint'(c), longint'(PHASE_ERROR_CYCLE));
        expect_equal(s.name, "e_p", longint'(carrier_error_c33.value), longint'(s.phase_error));
        expect_equal(s.name, "carrier gain set", longint'(carrier_error_c33.tracking),
                     longint'(s.kind == SYMBOL_MARKER || s.kind == SYMBOL_PAYLOAD));
      end
      if (estimate.valid) begin
        seen_estimate = 1;
        if (!s.estimate) begin
          fail(s.name, "estimate record outside the last ESTIMATE repetition");
        end else begin
          estimates_run++;
          if (c > longest_job) begin
            longest_job = c;
          end
          expect_equal(s.name, "signal test", longint'(estimate.pass), longint'(s.pass));
          expect_equal(s.name, "Z re", longint'(estimate.z_i), longint'(s.z_re));
          expect_equal(s.name, "Z im", longint'(estimate.z_q), longint'(s.z_im));
          expect_equal(s.name, "A_q", longint'(estimate.amplitude), longint'(s.amplitude));
          expect_equal(s.name, "S_v", longint'(estimate.noise_sum), longint'(s.noise_sum));
          expect_equal(s.name, "G_q", longint'(estimate.gain), longint'(s.gain));
          expect_equal(s.name, "out gain", longint'(gain), longint'(s.gain));
          if (!s.pass) begin
            estimates_failed_test++;
          end else if (u_dut.plain_gain_q) begin
            gains_plain++;
          end else begin
            gains_capped++;
          end
        end
      end
      if (acquire.valid) begin
        fail(s.name, "acquisition record during a symbol");
      end
    end
    symbols_run++;
    if (!seen_winner || !seen_product || !seen_timing || !seen_phase) begin
      fail(s.name, "a per-symbol result missing within 127 cycles");
    end
    if (seen_estimate != s.estimate) begin
      fail(s.name, "estimate record missing within 127 cycles");
    end
  endtask

  // model-driven: bursts through the whole model, each detection and symbol replayed
  task automatic run_stream(string name);
    int event_kind;
    int rep_count;
    rep_count = 0;
    forever begin
      event_kind = dmd_next();
      if (event_kind == 0) begin
        break;
      end
      if (event_kind == 1) begin
        peak_t p;
        p.name = $sformatf("%s detection %0d", name, peaks_run);
        dmd_peak(p.s_re, p.s_im, p.c_re, p.c_im);
        p.freq_est = int'(dmd_burst(BURST_FREQ_EST));
        p.sum_mag = dmd_burst(BURST_SUM_MAG);
        p.freq = dmd_acquire_freq();
        p.phase = int'(dmd_burst(BURST_INIT_PHASE));
        p.scale = int'(dmd_burst(BURST_TIMING_SCALE));
        run_peak(p);
      end else begin
        symbol_t s;
        int state;
        state = int'(dmd_symbol(SYM_STATE, 0));
        s.kind = dm_symbol_kind_e'(state - MODEL_PULL_IN);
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
        end
        s.winner = int'(dmd_symbol(SYM_WINNER, 0));
        s.phase_error = int'(dmd_symbol(SYM_PHASE_ERROR, 0));
        s.timing_x = dmd_symbol(SYM_TIMING_X, 0);
        s.timing_error = int'(dmd_symbol(SYM_TIMING_ERROR, 0));
        dmd_symbol_timing_sum(s.le_re, s.le_im);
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
        run_symbol(s);
        rep_count++;
      end
    end
    $display("%s: %0d repetitions and symbols", name, rep_count);
  endtask

  task automatic set_config(int thresh, int det, int pull, int amp, int syms);
    config_in = '0;
    config_in.pull_reps = REPS_W'(pull);
    config_in.amp_reps = REPS_W'(amp);
    config_in.burst_syms = burst_syms_t'(syms);
    det_reps = REPS_W'(det);
    dmd_begin(thresh, det, pull, amp, syms);
  endtask

  // direct cases on the model's own steps
  function automatic int draw_sum_part();
    case (draw(
        6
    ))
      0: return (1 << (SUM_W - 1)) - 1;
      1: return -((1 << (SUM_W - 1)) - 1);
      2: return 0;
      3: return draw_signed(100);
      default: return draw_signed((1 << (SUM_W - 1)) - 1) >>> draw(20);
    endcase
  endfunction

  function automatic int draw_corr_part();
    case (draw(
        5
    ))
      0: return 32767;
      1: return -32767;
      2: return 0;
      default: return draw_signed(32767) >>> draw(12);
    endcase
  endfunction

  task automatic direct_peak(string name, output int scale);
    peak_t p;
    p.name = name;
    p.s_re = draw_sum_part();
    p.s_im = draw_sum_part();
    p.c_re = draw_corr_part();
    p.c_im = draw_corr_part();
    dmd_acquire_direct(p.s_re, p.s_im, p.c_re, p.c_im, int'(det_reps), p.freq_est, p.sum_mag,
                       p.freq, p.phase, p.scale);
    run_peak(p);
    scale = p.scale;
  endtask

  task automatic direct_symbol(string name, int scale);
    symbol_t s;
    int u_re[CHIPS];
    int u_im[CHIPS];
    int half_re[CHIPS];
    int half_im[CHIPS];
    int metric[CHIPS];
    int unused_metric;
    int pattern;
    int row_a;
    int row_b;
    int level;
    pattern = draw(8);
    row_a   = draw(ROWS);
    row_b   = draw(ROWS);
    level   = draw_signed(CHIP_MAX / 2);
    for (int k = 0; k < CHIPS; k++) begin
      int sign_a;
      int sign_b;
      sign_a = ($countones(row_a & k) % 2 == 0) ? 1 : -1;
      sign_b = ($countones(row_b & k) % 2 == 0) ? 1 : -1;
      case (pattern)
        // two rows of equal Re c(a), the lower one wins
        0: begin
          u_re[k] = level * (sign_a + sign_b);
          u_im[k] = draw_signed(CHIP_MAX);
        end
        1: begin
          u_re[k] = level;
          u_im[k] = level;
        end
        2: begin
          u_re[k] = 0;
          u_im[k] = 0;
        end
        3: begin
          u_re[k] = CHIP_MAX * sign_a;
          u_im[k] = -CHIP_MAX * sign_a;
        end
        default: begin
          u_re[k] = draw_signed(CHIP_MAX);
          u_im[k] = draw_signed(CHIP_MAX);
        end
      endcase
      half_re[k] = (pattern == 3) ? CHIP_MAX * (k % 2 == 0 ? 1 : -1) : draw_signed(CHIP_MAX);
      half_im[k] = (pattern == 3) ? -CHIP_MAX * (k % 2 == 0 ? 1 : -1) : draw_signed(CHIP_MAX);
    end
    dmd_payload_direct(u_re, u_im, half_re, half_im, scale, 0, s.corr_re, s.corr_im, s.winner,
                       s.phase_error, s.timing_x, s.timing_error, s.le_re, s.le_im, metric);
    unused_metric = metric[0];
    s.name = $sformatf("%s pattern %0d", name, pattern);
    s.kind = SYMBOL_PAYLOAD;
    s.estimate = 0;
    run_symbol(s);
  endtask

  // ESTIMATE repetitions on picked chips: zero, noise-free constant and noisy signals
  task automatic direct_estimate(string name, int pattern);
    int pull;
    int amp;
    int scale;
    int level;
    pull = 1 + draw(REPS_MAX);
    amp = 1 + draw(REPS_MAX);
    config_in.pull_reps = REPS_W'(pull);
    config_in.amp_reps = REPS_W'(amp);
    direct_peak($sformatf("%s peak", name), scale);
    level = (pattern == 1) ? 1 + draw(4) : 300 + draw(700);
    for (int r = 0; r < amp; r++) begin
      symbol_t s;
      int u_re[CHIPS];
      int u_im[CHIPS];
      int half_re[CHIPS];
      int half_im[CHIPS];
      int pass;
      for (int k = 0; k < CHIPS; k++) begin
        case (pattern)
          0: begin
            u_re[k] = 0;
            u_im[k] = 0;
          end
          1, 2: begin
            u_re[k] = level;
            u_im[k] = -level / 2;
          end
          3: begin
            u_re[k] = draw_signed(CHIP_MAX);
            u_im[k] = draw_signed(CHIP_MAX);
          end
          default: begin
            u_re[k] = level / 2 + draw_signed(2 * level);
            u_im[k] = draw_signed(2 * level);
          end
        endcase
        // despread chips keep the 11 bits of the chip words
        u_re[k] = (u_re[k] > CHIP_MAX) ? CHIP_MAX : ((u_re[k] < -CHIP_MAX) ? -CHIP_MAX : u_re[k]);
        u_im[k] = (u_im[k] > CHIP_MAX) ? CHIP_MAX : ((u_im[k] < -CHIP_MAX) ? -CHIP_MAX : u_im[k]);
        half_re[k] = draw_signed(CHIP_MAX);
        half_im[k] = draw_signed(CHIP_MAX);
      end
      dmd_estimate_direct(pull + r, pull, amp, scale, u_re, u_im, half_re, half_im, s.corr_re,
                          s.corr_im, s.phase_error, s.timing_x, s.timing_error, s.le_re, s.le_im,
                          s.z_re, s.z_im, s.amplitude, s.noise_sum, pass, s.gain);
      s.name = $sformatf("%s pattern %0d K_a %0d rep %0d", name, pattern, amp, r);
      s.kind = SYMBOL_ESTIMATE;
      s.winner = 0;
      s.estimate = r == amp - 1;
      s.pass = pass != 0;
      if (s.estimate && s.pass && s.gain == (1 << GAIN_W) - 1) begin
        gains_saturated++;
      end
      if (s.estimate && s.pass && s.noise_sum == 0) begin
        noise_free++;
      end
      run_symbol(s);
    end
  endtask

  // S on the negative real axis and one or two steps beside it, at magnitudes from 2^7
  // to 2^23. Most give theta = -2^15, whose F = 4 theta is clamped to -(2^17 - 1).
  task automatic freq_floor_peaks();
    int clamped;
    clamped = 0;
    for (int n = 0; n < 64; n++) begin
      peak_t p;
      p.s_re = -((1 << (SUM_W - 1)) - 1) >>> (n % 17);
      p.s_im = (n / 17) * ((n % 2 == 0) ? 1 : -1);
      p.c_re = draw_corr_part();
      p.c_im = draw_corr_part();
      p.name = $sformatf("S (%0d, %0d) on the negative axis", p.s_re, p.s_im);
      dmd_acquire_direct(p.s_re, p.s_im, p.c_re, p.c_im, int'(det_reps), p.freq_est, p.sum_mag,
                         p.freq, p.phase, p.scale);
      if (p.freq == -((1 << (CARRIER_FREQ_W - 1)) - 1)) begin
        clamped++;
      end
      run_peak(p);
    end
    $display("F at its lower bound on %0d of 64 peaks beside the negative axis", clamped);
    if (clamped == 0) begin
      fail("frequency word", "no peak reached the lower bound of F");
    end
  endtask

  initial begin
    int seed;
    int scale;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = 64'h9e3779b97f4a7c15 ^ word_t'(seed);
    rst_n = 1'b0;
    peak_s15 = '0;
    symbol_c7 = '0;
    rows_c7 = '0;
    timing_sum_c23 = '0;
    set_config(THRESH_DEFAULT, 8, 6, 8, 24);
    repeat (3) @(negedge clk);
    expect_equal("reset", "valid outputs in reset",
                 longint'({acquire.valid, estimate.valid, winner_c15.valid,
                           timing_error_c26.valid, carrier_error_c33.valid}), 0);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // strong and weak bursts at the corners of frequency and clock offset, back to back
    void'(dmd_add(seed, 10.0, 0, 0.004, 100.0, 400.3, 0.25, 32, 24, 8600));
    void'(dmd_add(seed + 1, -9.9, 0, -0.004, -100.0, 0.7, 0.0625, 32, 24, 8200));
    void'(dmd_add(seed + 2, 0.0, 0, 0.0013, 37.0, 120.5, 0.12, 32, 24, 9000));
    run_stream("defaults");

    // other repetition counts
    set_config(THRESH_DEFAULT, 4, 3, 15, 10);
    void'(dmd_add(seed + 3, 3.0, 0, -0.0021, -60.0, 300.25, 0.18, 32, 10, 7200));
    void'(dmd_add(seed + 4, -9.0, 0, 0.0035, 90.0, 50.0, 0.07, 32, 10, 7000));
    run_stream("K_det 4, P 3, K_a 15");

    // noise alone at a third of the threshold: detections that fail the signal test
    set_config(THRESH_DEFAULT / 3, 8, 6, 8, 24);
    void'(dmd_add(seed + 5, 0.0, 1, 0.0, 0.0, 0.0, 0.0625, 0, 0, 400000));
    run_stream("noise");

    // the model's steps on picked values: acquisition, then payload symbols
    set_config(THRESH_DEFAULT, 8, 6, 8, 24);
    for (int n = 0; n < DIRECT_PEAKS; n++) begin
      det_reps = REPS_W'(1 + draw(REPS_MAX));
      direct_peak($sformatf("direct peak %0d", n), scale);
      if (n % 20 == 0) begin
        for (int j = 0; j < DIRECT_SYMBOLS / (DIRECT_PEAKS / 20); j++) begin
          direct_symbol($sformatf("direct symbol %0d.%0d", n, j), scale);
        end
      end
    end

    // estimates on picked repetitions
    for (int n = 0; n < 100; n++) begin
      direct_estimate($sformatf("direct estimate %0d", n), n % 5);
    end
    config_in.pull_reps = REPS_W'(PULL_REPS_DEFAULT);
    config_in.amp_reps  = REPS_W'(AMP_REPS_DEFAULT);

    // magnitudes of S that are powers of two, so that the divider meets remainders equal to
    // the divisor
    for (int k = 4; k < SUM_W + 1; k++) begin
      int centre;
      centre = int'(real'(longint'(1) << k) / 1.6467603);
      for (int v = centre - 8; v <= centre + 8; v++) begin
        peak_t p;
        if (v <= 0 || v >= (1 << (SUM_W - 1))) begin
          continue;
        end
        p.name = $sformatf("power-of-two magnitude, S %0d", v);
        p.s_re = v;
        p.s_im = 0;
        p.c_re = draw_corr_part();
        p.c_im = draw_corr_part();
        dmd_acquire_direct(p.s_re, p.s_im, p.c_re, p.c_im, int'(det_reps), p.freq_est, p.sum_mag,
                           p.freq, p.phase, p.scale);
        if (p.sum_mag == longint'(1) << k) begin
          exact_divisions++;
          run_peak(p);
        end
      end
    end

    freq_floor_peaks();

    $display(
        "fk_dm_decide: %0d detections (%0d exact divisions), %0d symbols, %0d estimates (%0d failing the signal test), longest job %0d cycles",
        peaks_run, exact_divisions, symbols_run, estimates_run, estimates_failed_test, longest_job);
    $display("G: %0d as A / sigma^2, %0d as 43 / A, %0d saturated, %0d with S_v = 0", gains_plain,
             gains_capped, gains_saturated, noise_free);
    if (gains_saturated == 0 || noise_free == 0) begin
      fail("gain", "no saturated G or no noise-free estimate");
    end
    if (gains_plain == 0 || gains_capped == 0) begin
      fail("gain", "one of the two quotients of G was never taken");
    end
    if (exact_divisions == 0) begin
      fail("divider", "no power-of-two magnitude found");
    end
    if (estimates_failed_test == 0) begin
      fail("noise", "no detection failed the signal test");
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "fk_dm_decide unit test failed");
    end
    $finish;
  end

endmodule
