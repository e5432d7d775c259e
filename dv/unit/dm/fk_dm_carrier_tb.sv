module fk_dm_carrier_tb;

  import fk_dm_pkg::*;

  localparam int ERROR_PRINTS = 20;
  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int BURST_SYMS = 6;
  localparam int FIELDS = 16;
  localparam int F_SAMPLE = 0;
  localparam int F_PHASE = 1;
  localparam int F_FREQ = 2;
  localparam int F_CHIP = 3;
  localparam int F_IN_ON_RE = 4;
  localparam int F_IN_ON_IM = 5;
  localparam int F_IN_HALF_RE = 6;
  localparam int F_IN_HALF_IM = 7;
  localparam int F_ON_RE = 8;
  localparam int F_ON_IM = 9;
  localparam int F_HALF_RE = 10;
  localparam int F_HALF_IM = 11;
  localparam int F_ERROR = 12;
  localparam int F_TRACKING = 13;
  localparam int F_START_PHASE = 14;
  localparam int F_START_FREQ = 15;
  localparam int FLAG_START = 1;
  localparam int FLAG_STROBE = 2;
  localparam int FLAG_ERROR = 4;
  localparam logic [APB_DATA_W-1:0] GAIN_FIELDS = 32'h1F0F_1F0F;

  import "DPI-C" function void dm_carrier_model_restart(input int burst_syms);
  import "DPI-C" function int dm_carrier_model_sample(
    input int in_i,
    input int in_q,
    output longint values[FIELDS]
  );
  import "DPI-C" function int dm_carrier_derotate(
    input int re,
    input int im,
    input int phase,
    output int out_re,
    output int out_im
  );

  typedef enum {
    ITEM_ACQUIRE,
    ITEM_STROBE,
    ITEM_ERROR
  } item_kind_e;

  // one input event of the unit, in model order
  typedef struct {
    item_kind_e kind;
    longint values[FIELDS];
  } item_t;

  logic clk;
  logic rst_n;
  logic ctrl_all_restart;
  dm_burst_cfg_t ctrl_all_config;
  dm_acquire_t decide_all_acquire;
  dm_loop_error_t decide_carrier_error_c33;
  dm_chip_t timing_all_chip_s10;
  dm_chip_t carrier_corr_chip_s14;
  logic carrier_nco_valid_s10;
  logic [CARRIER_PHASE_W-1:0] carrier_nco_phase_s10;
  logic signed [CARRIER_FREQ_W-1:0] carrier_nco_freq_s10;
  chip_iq_t on_time;
  chip_iq_t half;

  assign on_time = carrier_corr_chip_s14.on_time;
  assign half = carrier_corr_chip_s14.half;

  fk_dm_carrier u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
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

  int seed;
  int errors;
  int items;
  int strobes;
  int repetitions;
  int loop_errors;
  int starts;
  int gap_percent;
  int cycles;
  item_t pending[$];
  item_t expected[$];

  function automatic dm_loop_gains_t gains_from(logic [APB_DATA_W-1:0] word);
    dm_loop_gains_t gains;
    gains.kp.mant  = word[0+:GAIN_MANT_W];
    gains.kp.shift = word[GAIN_KP_SHIFT_LSB+:GAIN_SHIFT_W];
    gains.ki.mant  = word[GAIN_KI_MANT_LSB+:GAIN_MANT_W];
    gains.ki.shift = word[GAIN_KI_SHIFT_LSB+:GAIN_SHIFT_W];
    if ((word & ~GAIN_FIELDS) != 0) $fatal(1, "fk_dm_carrier_tb: gain word %h", word);
    return gains;
  endfunction

  `include "fk_dm_unit_tb.svh"

  function automatic void mismatch(string what);
    errors++;
    if (errors <= ERROR_PRINTS) begin
      $display("fk_dm_carrier_tb: mismatch at cycle %0d: %s", cycles, what);
    end
  endfunction

  // monitor
  initial
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) begin
        $fatal(1, "fk_dm_carrier_tb: watchdog after %0d cycles", cycles);
      end
      if (carrier_nco_valid_s10) begin
        repetitions++;
        if ((carrier_nco_phase_s10 != CARRIER_PHASE_W'(expected[$].values[F_PHASE])) ||
            (longint'(carrier_nco_freq_s10) != expected[$].values[F_FREQ])) begin
          mismatch($sformatf(
                   "chip 0 at sample %0d phase %0h freq %0d, model phase %0h freq %0d",
                   timing_all_chip_s10.sample,
                   carrier_nco_phase_s10,
                   carrier_nco_freq_s10,
                   expected[$].values[F_PHASE],
                   expected[$].values[F_FREQ]
                   ));
        end
      end
      if (carrier_corr_chip_s14.valid) begin
        item_t want;
        strobes++;
        if (expected.size() == 0) begin
          mismatch($sformatf("chip at sample %0d, none in the model", carrier_corr_chip_s14.sample
                   ));
        end else begin
          want = expected.pop_front();
          if ((carrier_corr_chip_s14.sample != sample_index_t'(want.values[F_SAMPLE])) ||
              (longint'(carrier_corr_chip_s14.chip) != want.values[F_CHIP]) ||
              (longint'(on_time.i) != want.values[F_ON_RE]) ||
              (longint'(on_time.q) != want.values[F_ON_IM]) ||
              (longint'(half.i) != want.values[F_HALF_RE]) ||
              (longint'(half.q) != want.values[F_HALF_IM])) begin
            mismatch($sformatf(
                     "chip %0d of sample %0d on (%0d, %0d) half (%0d, %0d), model chip %0d of %0d on (%0d, %0d) half (%0d, %0d)",
                     carrier_corr_chip_s14.chip,
                     carrier_corr_chip_s14.sample,
                     on_time.i,
                     on_time.q,
                     half.i,
                     half.q,
                     want.values[F_CHIP],
                     want.values[F_SAMPLE],
                     want.values[F_ON_RE],
                     want.values[F_ON_IM],
                     want.values[F_HALF_RE],
                     want.values[F_HALF_IM]
                     ));
          end
        end
      end
    end

  // driver of the unit's inputs, one event a cycle at most
  int unsigned idle_noise = 32'h1234_5678;

  initial
    forever begin
      item_t item;
      @(negedge clk);
      decide_all_acquire.valid = 1'b0;
      decide_carrier_error_c33.valid = 1'b0;

      // an idle loop error carries changing fields, from a generator of its own so that
      // the gaps drawn with $urandom stay as they were
      idle_noise = idle_noise * 32'd1664525 + 32'd1013904223;
      decide_carrier_error_c33.tracking = idle_noise[31];
      decide_carrier_error_c33.value = LOOP_ERROR_W'(idle_noise[30:15]);

      timing_all_chip_s10.valid = 1'b0;
      if ((pending.size() == 0) || (($urandom % 100) < gap_percent)) continue;
      item = pending.pop_front();
      items++;
      case (item.kind)
        ITEM_ACQUIRE: begin
          starts++;
          decide_all_acquire = '0;
          decide_all_acquire.valid = 1'b1;
          decide_all_acquire.phase = CARRIER_PHASE_W'(item.values[F_START_PHASE]);
          decide_all_acquire.freq = CARRIER_FREQ_W'(item.values[F_START_FREQ]);
        end
        ITEM_STROBE: begin
          timing_all_chip_s10.valid = 1'b1;
          timing_all_chip_s10.sample = sample_index_t'(item.values[F_SAMPLE]);
          timing_all_chip_s10.chip = CHIP_INDEX_W'(item.values[F_CHIP]);
          timing_all_chip_s10.on_time.i = CHIP_W'(item.values[F_IN_ON_RE]);
          timing_all_chip_s10.on_time.q = CHIP_W'(item.values[F_IN_ON_IM]);
          timing_all_chip_s10.half.i = CHIP_W'(item.values[F_IN_HALF_RE]);
          timing_all_chip_s10.half.q = CHIP_W'(item.values[F_IN_HALF_IM]);
          expected.push_back(item);
        end
        default: begin
          loop_errors++;
          decide_carrier_error_c33.valid = 1'b1;
          decide_carrier_error_c33.tracking = item.values[F_TRACKING] != 0;
          decide_carrier_error_c33.value = LOOP_ERROR_W'(item.values[F_ERROR]);
        end
      endcase
    end

  // the model runs on the waveform, and its events are queued for the driver
  task automatic wave_samples(longint wave_seed, real ecn0_db, real freq, real phase, real ppm,
                              real start, real level, int count);
    logic signed [SAMPLE_W-1:0] in_i;
    logic signed [SAMPLE_W-1:0] in_q;
    wave_generate(wave_seed, ecn0_db, freq, phase, ppm, start, level, 0, 32, BURST_SYMS, count);
    for (int k = 0; k < count; k++) begin
      longint values[FIELDS];
      int flags;
      wave_read(k, in_i, in_q);
      flags = dm_carrier_model_sample(int'(in_i), int'(in_q), values);
      if ((flags & FLAG_START) != 0) pending.push_back('{ITEM_ACQUIRE, values});
      if ((flags & FLAG_STROBE) != 0) pending.push_back('{ITEM_STROBE, values});
      if ((flags & FLAG_ERROR) != 0) pending.push_back('{ITEM_ERROR, values});
    end
    while (pending.size() != 0) @(negedge clk);
  endtask

  // Chips at the corners of the 11-bit range, over two turns of the NCO at the largest
  // frequency word of each sign. A part derotated at 45 degrees reaches about 1447 before
  // the clamp at 1023.
  task automatic corner_chips();
    int corners[4][2] = '{'{1023, 1023}, '{-1024, -1024}, '{1023, -1024}, '{-1024, 1023}};
    int freqs[2] = '{(1 << (CARRIER_FREQ_W - 1)) - 1, -((1 << (CARRIER_FREQ_W - 1)) - 1)};
    int phase_mask = (1 << CARRIER_PHASE_W) - 1;
    int clamped_high = 0;
    int clamped_low = 0;
    int chips = 0;
    foreach (freqs[f]) begin
      item_t start;
      int phase;
      phase = (32'h12_3456 * (f + 1)) & phase_mask;
      start.kind = ITEM_ACQUIRE;
      start.values = '{default: 0};
      start.values[F_START_PHASE] = longint'(phase);
      start.values[F_START_FREQ] = longint'(freqs[f]);
      pending.push_back(start);
      for (int k = 0; k < 2 * CHIPS; k++) begin
        item_t chip;
        logic [1:0] on_corner;
        logic [1:0] half_corner;
        int out_re;
        int out_im;
        int flags;
        int chip_index;
        on_corner = 2'(k);
        half_corner = 2'(k + 1 + f);
        chip_index = k % CHIPS;
        chip.kind = ITEM_STROBE;
        chip.values = '{default: 0};
        chip.values[F_SAMPLE] = longint'(40_000 + 2 * k);
        chip.values[F_CHIP] = longint'(chip_index);
        chip.values[F_PHASE] = longint'(phase);
        chip.values[F_FREQ] = longint'(freqs[f]);
        chip.values[F_IN_ON_RE] = longint'(corners[on_corner][0]);
        chip.values[F_IN_ON_IM] = longint'(corners[on_corner][1]);
        chip.values[F_IN_HALF_RE] = longint'(corners[half_corner][0]);
        chip.values[F_IN_HALF_IM] = longint'(corners[half_corner][1]);
        flags = dm_carrier_derotate(corners[on_corner][0], corners[on_corner][1], phase, out_re,
                                    out_im);
        chip.values[F_ON_RE] = longint'(out_re);
        chip.values[F_ON_IM] = longint'(out_im);
        clamped_high += flags & 1;
        clamped_low += (flags >> 1) & 1;
        flags = dm_carrier_derotate(corners[half_corner][0], corners[half_corner][1],
                                    (phase + (freqs[f] >>> 1)) & phase_mask, out_re, out_im);
        chip.values[F_HALF_RE] = longint'(out_re);
        chip.values[F_HALF_IM] = longint'(out_im);
        clamped_high += flags & 1;
        clamped_low += (flags >> 1) & 1;
        pending.push_back(chip);
        chips++;
        phase = (phase + freqs[f]) & phase_mask;
      end
    end
    while (pending.size() != 0) @(negedge clk);
    $display("fk_dm_carrier_tb: %0d corner chips, %0d samples clamped at the top, %0d at the bottom",
             chips, clamped_high, clamped_low);
    if (clamped_high == 0 || clamped_low == 0) mismatch("the corner chips missed a clamp");
  endtask

  localparam int BURST_SAMPLES = (32 + 2 + BURST_SYMS) * 128 + 800;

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
    decide_all_acquire = '0;
    decide_carrier_error_c33 = '0;
    timing_all_chip_s10 = '0;
    release_reset(4, 4);

    dm_carrier_model_restart(BURST_SYMS);
    gap_percent = 0;
    wave_samples(longint'(seed) + 41, 10.0, 0.0039, 1.1, 100.0, 300.3, 0.25, BURST_SAMPLES);
    gap_percent = 50;
    wave_samples(longint'(seed) + 42, -4.0, -0.0039, -2.5, -100.0, 517.7, 1.0 / 16.0,
                 BURST_SAMPLES);
    gap_percent = 0;
    wave_samples(longint'(seed) + 43, 0.0, 0.002, 3.0, 60.0, 211.5, 0.125, BURST_SAMPLES);
    gap_percent = 20;
    wave_samples(longint'(seed) + 44, 10.0, -0.001, -0.7, -70.0, 150.25, 0.25, BURST_SAMPLES);
    corner_chips();

    repeat (20) @(negedge clk);
    if (expected.size() != 0) mismatch($sformatf("%0d model chips never seen", expected.size()));
    if (starts < 4) mismatch($sformatf("only %0d bursts started", starts));
    $display(
        "fk_dm_carrier_tb: seed %0d, %0d events driven, %0d bursts started, %0d chips, %0d repetitions, %0d loop errors, %0d mismatches",
        seed, items, starts, strobes, repetitions, loop_errors, errors);
    if (errors != 0) begin
      $fatal(1, "fk_dm_carrier_tb: FAIL");
    end
    $display("fk_dm_carrier_tb: PASS");
    $finish;
  end

endmodule
