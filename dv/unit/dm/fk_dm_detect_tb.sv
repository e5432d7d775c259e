module fk_dm_detect_tb;

  import fk_dm_pkg::*;

  localparam int ERROR_PRINTS = 20;
  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int BURST_SYMS = 6;
  localparam int PRE_REPS = 32;
  localparam int END_TO_S11 = 6;
  localparam int FIELDS = 19;
  localparam int F_SAMPLE = 0;
  localparam int F_C_RE = 3;
  localparam int F_C_IM = 4;
  localparam int F_D_RE = 5;
  localparam int F_D_IM = 6;
  localparam int F_S_RE = 7;
  localparam int F_S_IM = 8;
  localparam int F_ENERGY = 9;
  localparam int F_CROSSED = 10;
  localparam int F_PEAK = 11;
  localparam int F_QUARTER = 12;
  localparam int F_END_SAMPLE = 13;
  localparam int F_REFERENCE = 14;
  localparam int F_SEARCH_FROM = 15;
  localparam int F_CLEAR_SPAN = 16;
  localparam int F_RECEIVED = 17;
  localparam int F_ALIGNED = 18;
  localparam int CLEAR_GAP = 2 * PHASES - 5;
  localparam int FLAG_FILTERED = 1;
  localparam int FLAG_CROSS = 2;
  localparam int FLAG_PEAK = 4;
  localparam int FLAG_END = 8;
  localparam int FLAG_HELD = 16;

  import "DPI-C" function void dm_detect_model_restart(
    input int det_reps,
    input int thresh,
    input int burst_syms
  );
  import "DPI-C" function void dm_detect_model_thresh(input int thresh);
  import "DPI-C" function int dm_detect_model_sample(
    input int in_i,
    input int in_q,
    output longint values[FIELDS]
  );

  typedef longint record_t[FIELDS];

  typedef struct {
    longint peak;
    int quarter;
    longint s_re;
    longint s_im;
    longint c_re;
    longint c_im;
  } peak_expect_t;

  logic clk;
  logic rst_n;
  logic rst_sync_n;
  logic ports_open;
  logic ctrl_all_restart;
  logic [REPS_W-1:0] det_reps;
  logic [THRESH_W-1:0] thresh;
  logic ctrl_detect_search;
  sample_index_t ctrl_detect_resume_index;
  logic ctrl_detect_received_end;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [IN_W-1:0] s_axis_tdata;
  dm_sample_t front_all_sample_s5;
  det_corr_iq_t detect_corr_s8;
  logic [ENERGY_W-1:0] detect_energy_s9;
  diff_iq_t detect_diff_s11;
  sum_iq_t detect_sum_s12;
  dm_cross_t detect_ctrl_cross_s15;
  dm_peak_t detect_all_peak_s15;
  sum_iq_t peak_sum;
  det_corr_iq_t peak_corr;

  assign peak_sum  = detect_all_peak_s15.sum;
  assign peak_corr = detect_all_peak_s15.corr;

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

  fk_dm_detect u_dut (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .ctrl_all_restart        (ctrl_all_restart),
      .ctrl_detect_det_reps    (det_reps),
      .ctrl_detect_thresh      (thresh),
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

  int seed;
  int errors;
  int compared;
  int accepted;
  int thresholds;
  int held_tests;
  int crossings;
  int peaks;
  int ends;
  int gap_percent;
  int cycles;
  bit armed;
  int payload_symbols;
  bit end_pending;
  int end_wait;
  sample_index_t end_at;
  bit end_received;
  int end_gap;
  bit clear_check;
  int gap_expected;
  int clears;
  int inside_ends;
  int aligned_samples;
  int clear_gap;
  bit clear_seen;
  sample_index_t clear_end;
  int cleared_sums;
  int cleared_crossings;
  int cleared_peaks;
  record_t records[sample_index_t];
  longint crosses_expected[$];
  peak_expect_t peaks_expected[$];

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
      $display("fk_dm_detect_tb: mismatch at cycle %0d: %s", cycles, what);
    end
  endfunction

  function automatic bit have(sample_index_t index, string where);
    if (!records.exists(index)) begin
      mismatch($sformatf("%s of sample %0d with no model record", where, index));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // up to 128 K_det samples past the span that the last clear dropped
  function automatic bit after_clear(sample_index_t index);
    int since;
    since = int'($signed(index - clear_end));
    return clear_seen && since > clear_gap && since <= clear_gap + PHASES * int'(det_reps);
  endfunction

  // monitor, reference and control stand-in
  initial
    forever begin
      record_t values;
      int flags;
      sample_index_t index;
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) begin
        $fatal(1, "fk_dm_detect_tb: watchdog after %0d cycles", cycles);
      end

      // nothing is compared before the first restart
      if (!armed && !ctrl_all_restart) continue;

      if (u_dut.valid_s8) begin
        index = u_dut.index_s8;
        if (have(index, "C")) begin
          if ((longint'(detect_corr_s8.i) != records[index][F_C_RE]) ||
              (longint'(detect_corr_s8.q) != records[index][F_C_IM])) begin
            mismatch($sformatf(
                     "C of sample %0d (%0d, %0d), model (%0d, %0d)",
                     index,
                     detect_corr_s8.i,
                     detect_corr_s8.q,
                     records[index][F_C_RE],
                     records[index][F_C_IM]
                     ));
          end
        end
      end
      if (u_dut.valid_s9) begin
        index = u_dut.index_s9;
        if (have(index, "E") && (longint'(detect_energy_s9) != records[index][F_ENERGY])) begin
          mismatch(
              $sformatf(
              "E of sample %0d %0d, model %0d", index, detect_energy_s9, records[index][F_ENERGY]));
        end
      end
      if (u_dut.valid_s10) begin
        index = u_dut.index_s10;
        if (have(index, "reference energy") &&
            (longint'(u_dut.reference_d[10]) != records[index][F_REFERENCE])) begin
          mismatch($sformatf("reference energy of sample %0d %0d, model %0d", index,
                             u_dut.reference_d[10], records[index][F_REFERENCE]));
        end
      end
      if (u_dut.valid_s11) begin
        index = u_dut.index_s11;
        if (have(index, "aligned flag") && (u_dut.aligned_s11 != (records[index][F_ALIGNED] != 0))) begin
          mismatch($sformatf("aligned flag of sample %0d %0b, model %0d", index, u_dut.aligned_s11,
                             records[index][F_ALIGNED]));
        end
        if (u_dut.aligned_s11) aligned_samples++;
        if (have(
                index, "Dq"
            ) && ((longint'(detect_diff_s11.i) != records[index][F_D_RE]) ||
                  (longint'(detect_diff_s11.q) != records[index][F_D_IM]))) begin
          mismatch($sformatf(
                   "Dq of sample %0d (%0d, %0d), model (%0d, %0d)",
                   index,
                   detect_diff_s11.i,
                   detect_diff_s11.q,
                   records[index][F_D_RE],
                   records[index][F_D_IM]
                   ));
        end
      end
      if (u_dut.valid_s12) begin
        index = u_dut.index_s12;
        if (after_clear(index)) cleared_sums++;
        if (have(
                index, "S"
            ) && ((longint'(detect_sum_s12.i) != records[index][F_S_RE]) ||
                  (longint'(detect_sum_s12.q) != records[index][F_S_IM]))) begin
          mismatch($sformatf(
                   "S of sample %0d (%0d, %0d), model (%0d, %0d)",
                   index,
                   detect_sum_s12.i,
                   detect_sum_s12.q,
                   records[index][F_S_RE],
                   records[index][F_S_IM]
                   ));
        end
      end
      if (u_dut.valid_s14) begin
        index = u_dut.index_s14;
        if (have(index, "threshold test")) begin
          compared++;
          if (u_dut.threshold_s14 != (records[index][F_CROSSED] != 0)) begin
            mismatch($sformatf(
                     "threshold test of sample %0d %0b, model %0d",
                     index,
                     u_dut.threshold_s14,
                     records[index][F_CROSSED]
                     ));
          end
          if (u_dut.threshold_s14) thresholds++;
          records.delete(index);
        end
      end

      if (detect_ctrl_cross_s15.valid) begin
        crossings++;
        if (after_clear(detect_ctrl_cross_s15.index)) cleared_crossings++;
        ctrl_detect_search <= 1'b0;
        if (crosses_expected.size() == 0) begin
          mismatch($sformatf("crossing at %0d, none in the model", detect_ctrl_cross_s15.index));
        end else if (detect_ctrl_cross_s15.index != sample_index_t'(crosses_expected[0])) begin
          mismatch($sformatf(
                   "crossing at %0d, model at %0d", detect_ctrl_cross_s15.index, crosses_expected[0]
                   ));
          void'(crosses_expected.pop_front());
        end else begin
          void'(crosses_expected.pop_front());
        end
      end
      if (detect_all_peak_s15.valid) begin
        peak_expect_t want;
        peaks++;
        if (after_clear(detect_all_peak_s15.peak_index)) cleared_peaks++;
        if (peaks_expected.size() == 0) begin
          mismatch($sformatf("peak at %0d, none in the model", detect_all_peak_s15.peak_index));
        end else begin
          want = peaks_expected.pop_front();
          if ((detect_all_peak_s15.peak_index != sample_index_t'(want.peak)) ||
              (int'(detect_all_peak_s15.quarter) != want.quarter) ||
              (longint'(peak_sum.i) != want.s_re) ||
              (longint'(peak_sum.q) != want.s_im) ||
              (longint'(peak_corr.i) != want.c_re) ||
              (longint'(peak_corr.q) != want.c_im)) begin
            mismatch($sformatf(
                     "peak %0d q %0d S (%0d, %0d) C (%0d, %0d), model %0d q %0d S (%0d, %0d) C (%0d, %0d)",
                     detect_all_peak_s15.peak_index,
                     detect_all_peak_s15.quarter,
                     peak_sum.i,
                     peak_sum.q,
                     peak_corr.i,
                     peak_corr.q,
                     want.peak,
                     want.quarter,
                     want.s_re,
                     want.s_im,
                     want.c_re,
                     want.c_im
                     ));
          end
        end
      end

      // The control's outputs of a burst end are driven in the cycle in which the end sample is
      // in cycle 11, counted from the cycle it was offered at cycle 5. The detector's own
      // decision to clear shows in its count one cycle later.
      if (clear_check) begin
        clear_check = 1'b0;
        // the count starts at 251 less the span that the model drops
        if (int'(u_dut.since_clear_q) != CLEAR_GAP - gap_expected) begin
          mismatch($sformatf("clear count %0d after the received end %0d, model's span %0d",
                             u_dut.since_clear_q, end_at, gap_expected));
        end
      end
      if (ctrl_detect_received_end) begin
        ctrl_detect_received_end <= 1'b0;
        clear_check = 1'b1;
        gap_expected = end_gap;
        if (!u_dut.valid_s11 || (u_dut.index_s11 != end_at)) begin
          mismatch($sformatf("received end with sample %0d (valid %0b) in cycle 11, end at %0d",
                             u_dut.index_s11, u_dut.valid_s11, end_at));
        end
      end
      if (end_wait > 0) begin
        end_wait--;
        if (end_wait == 0) begin
          ctrl_detect_search <= 1'b1;
          ctrl_detect_resume_index <= end_at;
          ctrl_detect_received_end <= end_received;
          if (end_received) begin
            clears++;
            clear_seen = 1'b1;
            clear_end  = end_at;
            clear_gap  = end_gap;
            if (end_gap == 0) inside_ends++;
          end
        end
      end
      if (end_pending && front_all_sample_s5.valid && (front_all_sample_s5.index == end_at)) begin
        end_pending = 1'b0;
        end_wait = END_TO_S11 - 1;
      end

      if (ctrl_all_restart) begin
        dm_detect_model_restart(int'(det_reps), int'(thresh), payload_symbols);
        records.delete();
        crosses_expected.delete();
        peaks_expected.delete();
        end_pending = 1'b0;
        end_wait = 0;
        clear_seen = 1'b0;
        clear_check = 1'b0;
        armed = 1'b1;
        ctrl_detect_search <= 1'b1;
        ctrl_detect_resume_index <= '1;
        ctrl_detect_received_end <= 1'b0;
      end else if (s_axis_tvalid && s_axis_tready) begin
        accepted++;
        flags = dm_detect_model_sample(
            int'($signed(
                s_axis_tdata[IN_I_LSB+:SAMPLE_W]
            )),
            int'($signed(
                s_axis_tdata[IN_Q_LSB+:SAMPLE_W]
            )),
            values
        );
        if ((flags & FLAG_FILTERED) != 0) begin
          index = sample_index_t'(values[F_SAMPLE]);
          if (records.exists(index)) mismatch($sformatf("sample number %0d reused", index));
          foreach (values[field]) records[index][field] = values[field];
          if ((flags & FLAG_CROSS) != 0) crosses_expected.push_back(values[F_SAMPLE]);
          if ((flags & FLAG_HELD) != 0) held_tests++;
          if ((flags & FLAG_PEAK) != 0) begin
            peaks_expected.push_back('{values[F_PEAK], int'(values[F_QUARTER]), values[F_S_RE],
                                     values[F_S_IM], values[F_C_RE], values[F_C_IM]});
          end
          if ((flags & FLAG_END) != 0) begin
            ends++;
            if (values[F_END_SAMPLE] != values[F_SAMPLE]) begin
              mismatch($sformatf(
                       "model burst end %0d at sample %0d", values[F_END_SAMPLE], values[F_SAMPLE]
                       ));
            end
            if (values[F_SEARCH_FROM] != values[F_END_SAMPLE] + 1) begin
              mismatch($sformatf("model search from %0d after the end at %0d",
                                 values[F_SEARCH_FROM], values[F_END_SAMPLE]));
            end
            if (end_pending || (end_wait > 0)) mismatch("burst end before the last one was driven");
            end_pending = 1'b1;
            end_at = sample_index_t'(values[F_END_SAMPLE]);
            end_gap = int'(values[F_CLEAR_SPAN]);
            end_received = values[F_RECEIVED] != 0;
            if ((end_gap >= 0) != end_received ||
                (end_received && end_gap != 0 && end_gap != CLEAR_GAP)) begin
              mismatch($sformatf("model's span %0d after an end that is %sreceived", end_gap,
                                 end_received ? "" : "not "));
            end
          end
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

  task automatic restart(logic [REPS_W-1:0] reps, logic [THRESH_W-1:0] level,
                         int burst_symbols = BURST_SYMS);
    det_reps = reps;
    thresh = level;
    payload_symbols = burst_symbols;
    ctrl_all_restart = 1'b1;
    @(negedge clk);
    ctrl_all_restart = 1'b0;
  endtask

  task automatic random_samples(int count);
    for (int k = 0; k < count; k++) begin
      offer(SAMPLE_W'($urandom), SAMPLE_W'($urandom));
    end
  endtask

  task automatic wave_samples(longint wave_seed, real ecn0_db, real freq, real phase, real ppm,
                              real start, real level, int noise_only, int reps, int count,
                              int first = 0);
    logic signed [SAMPLE_W-1:0] in_i;
    logic signed [SAMPLE_W-1:0] in_q;
    wave_generate(wave_seed, ecn0_db, freq, phase, ppm, start, level, noise_only, reps,
                  payload_symbols, count);
    for (int k = first; k < count; k++) begin
      wave_read(k, in_i, in_q);
      offer(SAMPLE_W'(in_i), SAMPLE_W'(in_q));
    end
  endtask

  function automatic real uniform(real low, real high);
    return low + (high - low) * real'($urandom % 100_001) / 100_000.0;
  endfunction

  // bursts back to back, each preamble's first chip one chip after the last chip before it; the
  // first burst's samples before its preamble repetition first_rep are left out
  task automatic abutting_bursts(longint wave_seed, int bursts, real level, int first_rep = 0);
    real start;
    real ppm;
    real next;
    start = 400.5;
    for (int b = 0; b < bursts; b++) begin
      ppm  = uniform(-100.0, 100.0);
      next = start + real'((PRE_REPS + 2 + payload_symbols) * CHIPS) * 2.0 / (1.0 + ppm * 1e-6);
      wave_samples(wave_seed + longint'(b), 10.0, uniform(-0.004, 0.004), uniform(-3.1, 3.1), ppm,
                   start, level, 0, PRE_REPS, int'($floor(next)),
                   b == 0 ? first_rep * int'(PHASES) : 0);
      start = next - $floor(next);
    end
    wave_samples(wave_seed + longint'(bursts), 0.0, 0.0, 0.0, 0.0, 0.0, level, 1, 0, 1500);
  endtask

  // a burst of R = 32 takes about 4,350 filtered samples before its payload
  localparam int BURST_SAMPLES = (32 + 2 + BURST_SYMS) * 128 + 700;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    // an edge on rst_n, whatever its random start value
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    ctrl_all_restart = 1'b0;
    ctrl_detect_search = 1'b0;
    ctrl_detect_resume_index = '0;
    ctrl_detect_received_end = 1'b0;
    payload_symbols = BURST_SYMS;
    det_reps = REPS_W'(DET_REPS_DEFAULT);
    thresh = THRESH_W'(THRESH_DEFAULT);
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    release_reset(4, 4);

    // bursts at the default setting, one sample a clock and sparse
    restart(REPS_W'(DET_REPS_DEFAULT), THRESH_W'(THRESH_DEFAULT));
    gap_percent = 0;
    wave_samples(longint'(seed) + 21, 10.0, 0.0031, 1.1, 80.0, 300.3, 0.25, 0, 32,
                 BURST_SAMPLES + 300);
    gap_percent = 40;
    wave_samples(longint'(seed) + 22, -10.0, -0.0038, -2.5, -95.0, 517.7, 1.0 / 16.0, 0, 32,
                 BURST_SAMPLES + 500);
    gap_percent = 0;
    wave_samples(longint'(seed) + 23, -6.0, 0.004, 0.4, 100.0, 1000.25, 0.125, 0, 32,
                 BURST_SAMPLES + 1000);

    // Received bursts, each followed at once by the next preamble: the sum is cleared at each
    // end, at M <= K_det and at M = K_det + 1 alike.
    restart(REPS_W'(6), THRESH_W'(THRESH_DEFAULT), 6);
    gap_percent = 0;
    abutting_bursts(longint'(seed) + 31, 3, 0.25);
    restart(REPS_W'(4), THRESH_W'(THRESH_DEFAULT), 1);
    gap_percent = 30;
    abutting_bursts(longint'(seed) + 41, 3, 0.125);
    restart(REPS_W'(5), THRESH_W'(THRESH_DEFAULT), 6);
    gap_percent = 0;
    abutting_bursts(longint'(seed) + 51, 2, 0.25);

    // A restart late in the first burst's preamble: its detection comes too late for its
    // marker, its payload ends inside the next burst's preamble, and the sum takes the
    // products after that end at once.
    for (int trial = 0; trial < 4; trial++) begin
      restart(REPS_W'(DET_REPS_DEFAULT), THRESH_W'(THRESH_DEFAULT), 1 + trial);
      gap_percent = trial * 10;
      abutting_bursts(longint'(seed) + 61 + longint'(10 * trial), 2, 0.25, 13 + trial);
    end

    // noise alone at a lowered threshold forces false detections
    restart(REPS_W'(3), THRESH_W'(600));
    gap_percent = 10;
    wave_samples(longint'(seed) + 24, 0.0, 0.0, 0.0, 0.0, 0.0, 0.25, 1, 0, 12000);

    // a constant input gives equal powers at every phase once the sums are full, for the tie
    // rules of the peak pick and the quarter step; THRESH is lowered while the input is idle
    restart(REPS_W'(2), THRESH_W'(65535));
    gap_percent = 20;
    for (int k = 0; k < 700; k++) begin
      offer(SAMPLE_W'(300), SAMPLE_W'(-200));
    end
    repeat (20) @(negedge clk);
    thresh = THRESH_W'(1);
    dm_detect_model_thresh(1);
    for (int k = 0; k < 400; k++) begin
      offer(SAMPLE_W'(300), SAMPLE_W'(-200));
    end

    // K_det at its maximum, random input and a restart with samples in flight
    restart(REPS_W'(15), THRESH_W'(2800));
    gap_percent = 0;
    random_samples(3000);
    restart(REPS_W'(2), THRESH_W'(2800));
    gap_percent = 30;
    wave_samples(longint'(seed) + 25, 3.0, -0.001, 2.0, 0.0, 200.0, 0.25, 0, 32, BURST_SAMPLES);

    repeat (20) @(negedge clk);
    if (records.size() != 0) mismatch($sformatf("%0d samples never tested", records.size()));
    if (crosses_expected.size() != 0) mismatch("model crossings never seen");
    if (peaks_expected.size() != 0) mismatch("model peaks never seen");
    if (crossings < 4) mismatch($sformatf("only %0d crossings", crossings));
    if (held_tests == 0) mismatch("the held energy decided no threshold test");
    if (clears == 0) mismatch("no burst end cleared the sum");
    if (inside_ends == 0) mismatch("no received end found a preamble before it");
    if (aligned_samples == 0) mismatch("no aligned sample");
    if (inside_ends == clears) mismatch("every received end found a preamble before it");
    if (cleared_crossings == 0) mismatch("no crossing while a cleared sum filled again");
    $display(
        "fk_dm_detect_tb: seed %0d, %0d samples accepted, %0d samples compared, %0d above threshold, %0d held below it, %0d crossings, %0d peaks, %0d burst ends, %0d mismatches",
        seed, accepted, compared, thresholds, held_tests, crossings, peaks, ends, errors);
    $display(
        "fk_dm_detect_tb: %0d sum clears, %0d of them at an end inside a preamble, then %0d sums, %0d crossings and %0d peaks compared within 128 K_det samples of the cleared span; %0d aligned samples",
        clears, inside_ends, cleared_sums, cleared_crossings, cleared_peaks, aligned_samples);
    if (errors != 0) begin
      $fatal(1, "fk_dm_detect_tb: FAIL");
    end
    $display("fk_dm_detect_tb: PASS");
    $finish;
  end

endmodule
