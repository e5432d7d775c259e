module fk_dm_timing_tb;

  import fk_dm_pkg::*;

  localparam int ERROR_PRINTS = 20;
  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int BURST_SYMS = 6;
  localparam int ERROR_DELAY = 16;
  localparam int TAU_W = SAMPLE_INDEX_W + NCO_FRAC_W;
  localparam int FIELDS = 12;
  localparam int F_SAMPLE = 0;
  localparam int F_START = 1;
  localparam int F_QUARTER = 2;
  localparam int F_CHIP = 3;
  localparam int F_ON_RE = 4;
  localparam int F_ON_IM = 5;
  localparam int F_HALF_RE = 6;
  localparam int F_HALF_IM = 7;
  localparam int F_TAU = 8;
  localparam int F_NU = 9;
  localparam int F_ERROR = 10;
  localparam int F_TRACKING = 11;
  localparam int FLAG_START = 2;
  localparam int FLAG_STROBE = 4;
  localparam int FLAG_ERROR = 8;
  localparam int FLAG_END = 16;

  import "DPI-C" function void dm_timing_model_restart(input int burst_syms);
  import "DPI-C" function void dm_timing_model_start(input int start, input int quarter);
  import "DPI-C" function int dm_timing_model_sample(
    input int in_i,
    input int in_q,
    output longint values[FIELDS]
  );

  typedef struct {
    longint sample;
    int chip;
    int on_re;
    int on_im;
    int half_re;
    int half_im;
    longint tau;
    int nu;
  } strobe_t;

  typedef struct {
    int value;
    bit tracking;
  } error_t;

  logic clk;
  logic rst_n;
  logic rst_sync_n;
  logic ports_open;
  logic ctrl_all_restart;
  dm_burst_cfg_t ctrl_all_config;
  dm_timing_start_t ctrl_timing_start;
  logic ctrl_timing_ending;
  dm_loop_error_t decide_timing_error_c26;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [IN_W-1:0] s_axis_tdata;
  dm_sample_t front_all_sample_s5;
  dm_chip_t timing_all_chip_s10;
  logic timing_nco_valid_s10;
  logic [TAU_W-1:0] timing_nco_tau_s10;
  logic signed [TIMING_RATE_W-1:0] timing_nco_rate_s10;
  chip_iq_t on_time;
  chip_iq_t half;

  assign on_time = timing_all_chip_s10.on_time;
  assign half = timing_all_chip_s10.half;

  fk_reset_sync u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n),
      .ports_open(ports_open)
  );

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

  fk_dm_timing u_dut (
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

  int seed;
  int errors;
  int accepted;
  int strobes;
  int repetitions;
  int loop_errors;
  int starts;
  int ends;
  int gap_percent;
  int cycles;
  int error_countdown;
  int early_strobes;
  bit armed;
  bit start_pending;
  sample_index_t start_at;
  sample_index_t start_index;
  logic signed [1:0] start_quarter;
  strobe_t strobes_expected[$];
  error_t errors_expected[$];
  error_t error_next;

  localparam logic [APB_DATA_W-1:0] GAIN_FIELDS = 32'h1F0F_1F0F;

  function automatic dm_loop_gains_t gains_from(logic [APB_DATA_W-1:0] word);
    dm_loop_gains_t gains;
    gains.kp.mant  = word[0+:GAIN_MANT_W];
    gains.kp.shift = word[GAIN_KP_SHIFT_LSB+:GAIN_SHIFT_W];
    gains.ki.mant  = word[GAIN_KI_MANT_LSB+:GAIN_MANT_W];
    gains.ki.shift = word[GAIN_KI_SHIFT_LSB+:GAIN_SHIFT_W];
    if ((word & ~GAIN_FIELDS) != 0) $fatal(1, "fk_dm_timing_tb: gain word %h", word);
    return gains;
  endfunction

  `include "fk_dm_unit_tb.svh"

  function automatic logic [IN_W-1:0] pack_sample(logic [SAMPLE_W-1:0] in_i,
                                                  logic [SAMPLE_W-1:0] in_q);
    logic [IN_W-1:0] word;
    word = '0;
    word[IN_I_LSB+:SAMPLE_W] = in_i;
    word[IN_Q_LSB+:SAMPLE_W] = in_q;
    return word;
  endfunction

  function automatic void mismatch(string what);
    errors++;
    if (errors <= ERROR_PRINTS) begin
      $display("fk_dm_timing_tb: mismatch at cycle %0d: %s", cycles, what);
    end
  endfunction

  // monitor, reference, and control and decision stand-ins
  initial
    forever begin
      longint values[FIELDS];
      int flags;
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) begin
        $fatal(1, "fk_dm_timing_tb: watchdog after %0d cycles", cycles);
      end
      ctrl_timing_start.valid <= 1'b0;
      decide_timing_error_c26.valid <= 1'b0;
      if (!armed && (timing_all_chip_s10.valid || timing_nco_valid_s10)) begin
        mismatch("strobe from reset to the first restart");
      end
      if (!armed && !ctrl_all_restart) continue;

      if (timing_all_chip_s10.valid) begin
        strobe_t want;
        strobes++;
        if (strobes_expected.size() == 0) begin
          mismatch($sformatf("strobe at sample %0d, none in the model", timing_all_chip_s10.sample
                   ));
        end else begin
          want = strobes_expected.pop_front();
          if ((timing_all_chip_s10.sample != sample_index_t'(want.sample)) ||
              (int'(timing_all_chip_s10.chip) != want.chip) || (int'(on_time.i) != want.on_re) ||
              (int'(on_time.q) != want.on_im) || (int'(half.i) != want.half_re) ||
              (int'(half.q) != want.half_im)) begin
            mismatch($sformatf(
                     "strobe sample %0d chip %0d on (%0d, %0d) half (%0d, %0d), model %0d chip %0d on (%0d, %0d) half (%0d, %0d)",
                     timing_all_chip_s10.sample,
                     timing_all_chip_s10.chip,
                     on_time.i,
                     on_time.q,
                     half.i,
                     half.q,
                     want.sample,
                     want.chip,
                     want.on_re,
                     want.on_im,
                     want.half_re,
                     want.half_im
                     ));
          end
          if (timing_nco_valid_s10) begin
            repetitions++;
            if ((timing_nco_tau_s10 != TAU_W'(want.tau)) ||
                (int'(timing_nco_rate_s10) != want.nu)) begin
              mismatch($sformatf(
                       "chip 0 at sample %0d tau %0h nu %0d, model tau %0h nu %0d",
                       timing_all_chip_s10.sample,
                       timing_nco_tau_s10,
                       timing_nco_rate_s10,
                       TAU_W'(want.tau),
                       want.nu
                       ));
            end
          end
        end
        if (timing_all_chip_s10.chip == CHIP_INDEX_W'(CHIPS - 1)) begin
          if (errors_expected.size() == 0) begin
            mismatch(
                $sformatf(
                "repetition end at sample %0d without a model error", timing_all_chip_s10.sample));
          end else begin
            error_next = errors_expected.pop_front();
            error_countdown = ERROR_DELAY;
          end
        end
      end

      if (error_countdown > 0) begin
        error_countdown--;
        if (error_countdown == 0) begin
          loop_errors++;
          decide_timing_error_c26.valid <= 1'b1;
          decide_timing_error_c26.tracking <= error_next.tracking;
          decide_timing_error_c26.value <= LOOP_ERROR_W'(error_next.value);
        end
      end

      if (start_pending && front_all_sample_s5.valid &&
          (front_all_sample_s5.index == start_at)) begin
        start_pending = 1'b0;
        starts++;
        ctrl_timing_ending <= 1'b0;
        ctrl_timing_start.valid <= 1'b1;
        ctrl_timing_start.start_index <= start_index;
        ctrl_timing_start.quarter <= start_quarter;
      end

      if (ctrl_all_restart) begin
        dm_timing_model_restart(BURST_SYMS);
        strobes_expected.delete();
        errors_expected.delete();
        start_pending = 1'b0;
        error_countdown = 0;
        armed = 1'b1;
        ctrl_timing_ending <= 1'b0;
      end else if (s_axis_tvalid && s_axis_tready) begin
        accepted++;
        flags = dm_timing_model_sample(
            int'($signed(
                s_axis_tdata[IN_I_LSB+:SAMPLE_W]
            )),
            int'($signed(
                s_axis_tdata[IN_Q_LSB+:SAMPLE_W]
            )),
            values
        );
        if ((flags & FLAG_START) != 0) begin
          start_pending = 1'b1;
          start_at = sample_index_t'(values[F_SAMPLE]);
          start_index = sample_index_t'(values[F_START]);
          start_quarter = 2'(values[F_QUARTER]);
        end
        if ((flags & FLAG_STROBE) != 0) begin
          strobes_expected.push_back('{values[F_SAMPLE], int'(values[F_CHIP]),
                                     int'(values[F_ON_RE]), int'(values[F_ON_IM]),
                                     int'(values[F_HALF_RE]), int'(values[F_HALF_IM]),
                                     values[F_TAU], int'(values[F_NU])});
        end
        if ((flags & FLAG_ERROR) != 0) begin
          errors_expected.push_back('{int'(values[F_ERROR]), values[F_TRACKING] != 0});
        end
        if ((flags & FLAG_END) != 0) begin
          ends++;
          ctrl_timing_ending <= 1'b1;
        end
      end
    end

  // one beat offered until taken, after a random gap
  task automatic offer(logic [SAMPLE_W-1:0] in_i, logic [SAMPLE_W-1:0] in_q);
    int gap;
    gap = 0;
    if (($urandom % 100) < gap_percent) begin
      gap = 1 + ($urandom % 6);
    end
    repeat (gap) begin
      s_axis_tvalid = 1'b0;
      s_axis_tdata  = $urandom;
      @(negedge clk);
    end
    s_axis_tvalid = 1'b1;
    s_axis_tdata  = pack_sample(in_i, in_q);
    @(posedge clk);
    while (!s_axis_tready) begin
      @(posedge clk);
    end
    @(negedge clk);
    s_axis_tvalid = 1'b0;
  endtask

  task automatic restart();
    ctrl_all_restart = 1'b1;
    @(negedge clk);
    ctrl_all_restart = 1'b0;
  endtask

  // A start right after a restart, so that the first strobes take samples from before the
  // restart into their window. The unit must see them as zero, like the model.
  task automatic early_start(longint wave_seed, int start, int quarter);
    int seen;
    restart();
    dm_timing_model_start(start, quarter);
    ctrl_timing_start.valid = 1'b1;
    ctrl_timing_start.start_index = sample_index_t'(start);
    ctrl_timing_start.quarter = 2'(quarter);
    seen = strobes;
    wave_samples(wave_seed, 0.0, 0.002, 0.4, 60.0, 0.0, 0.25, EARLY_SAMPLES);
    repeat (40) @(negedge clk);
    if (strobes_expected.size() != 0) begin
      mismatch($sformatf("early start %0d quarter %0d: %0d model strobes never seen", start,
                         quarter, strobes_expected.size()));
    end
    if (strobes == seen) mismatch($sformatf("early start %0d quarter %0d: no strobe", start, quarter));
    early_strobes += strobes - seen;
  endtask

  task automatic wave_samples(longint wave_seed, real ecn0_db, real freq, real phase, real ppm,
                              real start, real level, int count);
    logic signed [SAMPLE_W-1:0] in_i;
    logic signed [SAMPLE_W-1:0] in_q;
    wave_generate(wave_seed, ecn0_db, freq, phase, ppm, start, level, 0, 32, BURST_SYMS, count);
    for (int k = 0; k < count; k++) begin
      wave_read(k, in_i, in_q);
      offer(SAMPLE_W'(in_i), SAMPLE_W'(in_q));
    end
  endtask

  localparam int BURST_SAMPLES = (32 + 2 + BURST_SYMS) * 128 + 800;
  localparam int EARLY_SAMPLES = 64;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    // an edge on rst_n, whatever its random start value
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    ctrl_all_restart = 1'b0;
    ctrl_all_config = '0;
    ctrl_all_config.timing_acq = gains_from(TIMING_ACQ_DEFAULT);
    ctrl_all_config.timing_trk = gains_from(TIMING_TRK_DEFAULT);
    ctrl_all_config.carrier_acq = gains_from(CARRIER_ACQ_DEFAULT);
    ctrl_all_config.carrier_trk = gains_from(CARRIER_TRK_DEFAULT);
    ctrl_timing_start = '0;
    ctrl_timing_ending = 1'b0;
    decide_timing_error_c26 = '0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    release_reset(4, 4);

    restart();
    gap_percent = 0;
    wave_samples(longint'(seed) + 31, 10.0, 0.0031, 1.1, 100.0, 300.3, 0.25, BURST_SAMPLES);
    gap_percent = 40;
    wave_samples(longint'(seed) + 32, -4.0, -0.0038, -2.5, -100.0, 517.7, 1.0 / 16.0,
                 BURST_SAMPLES + 200);
    gap_percent = 0;
    wave_samples(longint'(seed) + 33, 0.0, 0.002, 0.4, 60.0, 211.5, 0.125, BURST_SAMPLES);
    restart();
    gap_percent = 20;
    wave_samples(longint'(seed) + 34, 10.0, -0.001, 2.0, -70.0, 150.25, 0.25, BURST_SAMPLES);

    repeat (40) @(negedge clk);
    if (strobes_expected.size() != 0) begin
      mismatch($sformatf("%0d model strobes never seen", strobes_expected.size()));
    end
    if (starts < 3) mismatch($sformatf("only %0d bursts started", starts));

    // a start that puts the first strobe before sample 0 gives no strobe at all
    gap_percent = 0;
    for (int start = -3; start <= 0; start++) begin
      for (int quarter = -1; quarter <= 1; quarter++) begin
        if (start == -3 && quarter < 0) continue;
        early_start(longint'(seed) + 50 + 3 * longint'(start) + longint'(quarter), start, quarter);
      end
    end
    $display("fk_dm_timing_tb: %0d strobes after early starts", early_strobes);
    $display(
        "fk_dm_timing_tb: seed %0d, %0d samples accepted, %0d bursts started, %0d ended, %0d strobes, %0d repetitions, %0d loop errors, %0d mismatches",
        seed, accepted, starts, ends, strobes, repetitions, loop_errors, errors);
    if (errors != 0) begin
      $fatal(1, "fk_dm_timing_tb: FAIL");
    end
    $display("fk_dm_timing_tb: PASS");
    $finish;
  end

endmodule
