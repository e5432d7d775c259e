module fk_dm_corr_tb;

  import fk_dm_pkg::*;

  localparam int CHIP_MAX = 1023;
  localparam int ERROR_PRINTS = 20;
  localparam int TIMEOUT_CYCLES = 400;

  import "DPI-C" function void fk_dm_fht(
    input  int in_re [CHIPS],
    input  int in_im [CHIPS],
    output int out_re[CHIPS],
    output int out_im[CHIPS]
  );
  import "DPI-C" function int fk_dm_preamble_chip(input int k);
  import "DPI-C" function void fk_dm_corr_cover(
    input  int restart,
    output int chips  [CHIPS]
  );
  import "DPI-C" function longint fk_dm_marker_corr(
    input int on_re   [CHIPS],
    input int amp_reps
  );
  import "DPI-C" function int fk_dm_marker_test(
    input longint older,
    input longint old,
    input longint now,
    input longint amplitude
  );

  typedef struct {
    string name;
    dm_symbol_kind_e kind;
    dm_symbol_kind_e sent_kind;
    int index;
    bit last;
    bit code_slot;
    bit marker_test;
    bit found;
    int amp_reps;
    int burst_syms;
    int amplitude;
    int despread[CHIPS];
    int on_re[CHIPS];
    int on_im[CHIPS];
    int half_re[CHIPS];
    int half_im[CHIPS];
    int short_chip;
    int stall_chip;
    int stall;
    int winner;
  } symbol_t;

  logic clk;
  logic rst_n;
  dm_chip_t chip_s14;
  dm_symbol_info_t symbol_info;
  dm_burst_cfg_t burst_config;
  logic marker_test;
  logic [AMPLITUDE_W-1:0] amplitude;
  dm_winner_t winner_c15;
  dm_marker_t marker_c1;
  dm_symbol_t symbol_c7;
  rows_t rows_c7;
  dm_timing_sum_t timing_sum_c23;

  fk_dm_corr u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .carrier_corr_chip_s14     (chip_s14),
      .ctrl_all_config           (burst_config),
      .ctrl_corr_symbol          (symbol_info),
      .ctrl_corr_marker_test     (marker_test),
      .ctrl_corr_amplitude       (amplitude),
      .decide_corr_winner_c15    (winner_c15),
      .corr_ctrl_marker_c1       (marker_c1),
      .corr_all_symbol_c7        (symbol_c7),
      .corr_all_rows_c7          (rows_c7),
      .corr_decide_timing_sum_c23(timing_sum_c23)
  );

  `include "fk_dm_unit_tb.svh"

  symbol_t plan[$];
  symbol_t started[$];
  int passed = 0;
  int markers_found = 0;
  int markers_tested = 0;
  // 2 K_a Re c(0) of the last two symbols planned, as the correlator keeps them
  longint marker_older = 0;
  longint marker_old = 0;
  // configuration of the burst being planned
  int plan_amp_reps = 8;
  int plan_burst_syms = 1;
  int plan_amplitude = 0;
  int failed = 0;
  longint cycle = 0;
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

  function automatic int draw_chip();
    case (draw(
        8
    ))
      0: return CHIP_MAX;
      1: return -CHIP_MAX;
      default: return draw(2 * CHIP_MAX + 1) - CHIP_MAX;
    endcase
  endfunction

  function automatic void fail(string name, string what);
    failed++;
    if (failed <= ERROR_PRINTS) begin
      $display("FAIL %s: %s", name, what);
    end
  endfunction

  // chips: 0 random, 1 despread to +full scale, 2 to -full scale, 3 all zero; returns whether
  // a symbol sent with the marker test passes it and becomes payload symbol 0
  function automatic bit add_symbol(string name, dm_symbol_kind_e kind, int index, bit last,
                                    bit code_slot, int fill, bit test = 0);
    symbol_t s;
    int cover_chips[CHIPS];
    longint marker_now;
    s.name = name;
    s.kind = kind;
    s.sent_kind = kind;
    s.index = index;
    s.last = last;
    s.code_slot = code_slot;
    s.marker_test = test;
    s.amp_reps = plan_amp_reps;
    s.burst_syms = plan_burst_syms;
    s.amplitude = plan_amplitude;
    if (kind == SYMBOL_PAYLOAD) begin
      fk_dm_corr_cover(index == 0 ? 1 : 0, cover_chips);
      s.despread = cover_chips;
    end else begin
      for (int k = 0; k < CHIPS; k++) begin
        s.despread[k] = fk_dm_preamble_chip(k);
      end
    end
    for (int k = 0; k < CHIPS; k++) begin
      case (fill)
        1: begin
          s.on_re[k]   = CHIP_MAX * s.despread[k];
          s.on_im[k]   = -CHIP_MAX * s.despread[k];
          s.half_re[k] = CHIP_MAX * ((k % 2 == 0) ? 1 : -1);
          s.half_im[k] = -CHIP_MAX * ((k % 2 == 0) ? 1 : -1);
        end
        2: begin
          s.on_re[k]   = -CHIP_MAX * s.despread[k];
          s.on_im[k]   = CHIP_MAX * s.despread[k];
          s.half_re[k] = CHIP_MAX;
          s.half_im[k] = -CHIP_MAX;
        end
        3: begin
          s.on_re[k]   = 0;
          s.on_im[k]   = 0;
          s.half_re[k] = 0;
          s.half_im[k] = 0;
        end
        default: begin
          s.on_re[k]   = draw_chip();
          s.on_im[k]   = draw_chip();
          s.half_re[k] = draw_chip();
          s.half_im[k] = draw_chip();
        end
      endcase
    end
    // the marker test on the chips despread by p
    marker_now = fk_dm_marker_corr(s.on_re, s.amp_reps);
    s.found = test && fk_dm_marker_test(marker_older, marker_old, marker_now,
                                        longint'(s.amplitude)) != 0;
    marker_older = marker_old;
    marker_old = marker_now;
    if (s.found) begin
      s.kind = SYMBOL_PAYLOAD;
      s.index = 0;
      s.last = s.burst_syms == 1;
      s.name = {s.name, ", found"};
      fk_dm_corr_cover(1, cover_chips);
      s.despread = cover_chips;
    end
    // one short chip gap gives a 127-cycle symbol
    s.short_chip = (draw(4) == 0) ? -1 : 1 + draw(CHIPS - 1);
    s.stall_chip = draw(CHIPS);
    s.stall = (draw(6) == 0) ? 1 + draw(60) : 0;
    case (draw(
        6
    ))
      0: s.winner = 0;
      1: s.winner = ROWS - 1;
      default: s.winner = draw(ROWS);
    endcase
    plan.push_back(s);
    return s.found;
  endfunction

  // Marker repetitions from the second on are sent with the test, as the control sends
  // them. A pass makes that repetition payload symbol 0 and ends the marker repetitions.
  // The payload then runs for the rest of its planned symbols, and a burst that does not
  // pass is given its planned payload from symbol 0. marker_fill sets the chips of each
  // marker repetition, and estimate_fill those of the ESTIMATE repetitions.
  function automatic void add_burst(string name, int pull, int estimate, int marker, int payload,
                                    bit code_slot, bit extremes, int amp_reps = 8,
                                    int amplitude_q = 0, int marker_fill[$] = {},
                                    int estimate_fill = 0);
    bit found;
    int first;
    plan_amp_reps = amp_reps;
    plan_burst_syms = payload;
    plan_amplitude = amplitude_q;
    for (int r = 0; r < pull; r++) begin
      void'(add_symbol($sformatf("%s pull-in %0d", name, r), SYMBOL_PULL_IN, 0, 0, code_slot,
                       extremes ? 1 + r % 3 : 0));
    end
    for (int r = 0; r < estimate; r++) begin
      void'(add_symbol($sformatf("%s estimate %0d", name, r), SYMBOL_ESTIMATE, 0, 0, code_slot,
                       estimate_fill));
    end
    found = 0;
    for (int r = 0; r < marker && !found; r++) begin
      found = add_symbol($sformatf("%s marker %0d", name, r), SYMBOL_MARKER, 0, 0, code_slot,
                         r < marker_fill.size() ? marker_fill[r] : 0, r > 0);
    end
    first = found ? 1 : 0;
    for (int j = first; j < payload; j++) begin
      void'(add_symbol($sformatf("%s payload %0d", name, j), SYMBOL_PAYLOAD, j, j == payload - 1,
                       code_slot, (extremes && j < 3) ? 1 + j : 0));
    end
  endfunction

  // marker repetition whose on-time chips despread by p sum to sum
  function automatic bit add_marker_rep(string name, int sum, bit test);
    symbol_t s;
    int cover_chips[CHIPS];
    int rest;
    longint marker_now;
    s.name = name;
    s.kind = SYMBOL_MARKER;
    s.sent_kind = SYMBOL_MARKER;
    s.index = 0;
    s.last = 0;
    s.code_slot = 0;
    s.marker_test = test;
    s.amp_reps = plan_amp_reps;
    s.burst_syms = plan_burst_syms;
    s.amplitude = plan_amplitude;
    rest = sum;
    for (int k = 0; k < CHIPS; k++) begin
      int value;
      value = rest / int'(CHIPS - k);
      if (k < CHIPS - 1) value += draw(129) - 64;
      if (value > CHIP_MAX) value = CHIP_MAX;
      if (value < -CHIP_MAX) value = -CHIP_MAX;
      rest -= value;
      s.despread[k] = fk_dm_preamble_chip(k);
      s.on_re[k] = value * s.despread[k];
      s.on_im[k] = draw_chip();
      s.half_re[k] = draw_chip();
      s.half_im[k] = draw_chip();
    end
    marker_now = fk_dm_marker_corr(s.on_re, s.amp_reps);
    if (rest != 0 || marker_now != 2 * longint'(s.amp_reps) * longint'(sum)) begin
      fail(name, $sformatf("chips give %0d, not 2 K_a times %0d", marker_now, sum));
    end
    s.found = test && fk_dm_marker_test(marker_older, marker_old, marker_now,
                                        longint'(s.amplitude)) != 0;
    marker_older = marker_old;
    marker_old = marker_now;
    if (s.found) begin
      s.kind = SYMBOL_PAYLOAD;
      s.last = s.burst_syms == 1;
      s.name = {s.name, ", found"};
      fk_dm_corr_cover(1, cover_chips);
      s.despread = cover_chips;
    end
    s.short_chip = (draw(4) == 0) ? -1 : 1 + draw(CHIPS - 1);
    s.stall_chip = draw(CHIPS);
    s.stall = 0;
    s.winner = draw(ROWS);
    plan.push_back(s);
    return s.found;
  endfunction

  int bound_cases = 0;
  int bound_found[3] = '{0, 0, 0};
  int bound_reps[3] = '{1, 8, 15};

  // Three marker repetitions v_(r-2), v_(r-1) and v_r, with A_q set so that v_r lies offset
  // away from the bound of one inequality. The other two hold by hundreds of steps of 2 K_a,
  // so that one alone decides. The expected result is the rule itself, which the model must
  // give as well.
  function automatic void add_marker_bound(int inequality, int offset, int amp_reps, int scale);
    int sums[3];
    longint older;
    longint old;
    longint now;
    longint amplitude_q;
    longint single;
    longint pair;
    bit holds[3];
    bit expected;
    bit found;
    string name;
    case (inequality)
      1: sums = '{1000, -200, 50};
      2: sums = '{1000, 200, -300};
      default: sums = '{-500, 100, 1000};
    endcase
    foreach (sums[i]) sums[i] *= scale;
    older = 2 * longint'(amp_reps) * sums[0];
    old = 2 * longint'(amp_reps) * sums[1];
    now = 2 * longint'(amp_reps) * sums[2];
    case (inequality)
      1: amplitude_q = 2 * older - now + longint'(offset);
      2: amplitude_q = 2 * (older + old) - now + longint'(offset);
      default: amplitude_q = now - longint'(offset) + 2 * (older + old);
    endcase
    name = $sformatf("marker bound %0d, offset %0d, K_a %0d, A_q %0d", inequality, offset,
                     amp_reps, amplitude_q);

    single = 2 * older - amplitude_q;
    pair = 2 * (older + old) - amplitude_q;
    holds = '{now > single, now > pair, now < -pair};
    expected = inequality == 3 ? offset < 0 : offset > 0;
    foreach (holds[i]) begin
      if (i != inequality - 1 && !holds[i]) fail(name, $sformatf("inequality %0d fails", i + 1));
    end
    if (holds[inequality-1] != expected || amplitude_q < 0 ||
        amplitude_q >= (1 << AMPLITUDE_W)) begin
      fail(name, "the case is not at the bound it names");
    end

    plan_amp_reps = amp_reps;
    plan_burst_syms = 1 + bound_cases % 2;
    plan_amplitude = int'(amplitude_q);
    void'(add_marker_rep({name, " r-2"}, sums[0], 1'b0));
    void'(add_marker_rep({name, " r-1"}, sums[1], 1'b0));
    found = add_marker_rep({name, " r"}, sums[2], 1'b1);
    if (found != expected) begin
      fail(name, $sformatf("model gives %0d, the rule %0d", found, expected));
    end
    bound_cases++;
    bound_found[inequality-1] += int'(found);
  endfunction

  // expected correlations and half-chip sum by the model's transform
  function automatic void check_rows(symbol_t s);
    int u_re[CHIPS];
    int u_im[CHIPS];
    int c_re[CHIPS];
    int c_im[CHIPS];
    string what;
    for (int k = 0; k < CHIPS; k++) begin
      u_re[k] = s.despread[k] * s.on_re[k];
      u_im[k] = s.despread[k] * s.on_im[k];
    end
    fk_dm_fht(u_re, u_im, c_re, c_im);
    what = "";
    for (int a = 0; a < ROWS; a++) begin
      if (int'(rows_c7[a].i) != c_re[a] || int'(rows_c7[a].q) != c_im[a]) begin
        what = {
          what,
          $sformatf(" row %0d (%0d %0d)/(%0d %0d)", a, rows_c7[a].i, rows_c7[a].q, c_re[a], c_im[a])
        };
      end
    end
    if (symbol_c7.info.kind != s.kind || int'(symbol_c7.info.index) != s.index
        || symbol_c7.info.last != s.last || symbol_c7.info.code_slot != s.code_slot) begin
      what = {what, " symbol information"};
    end
    if (what != "") begin
      fail(s.name, what);
    end else begin
      passed++;
    end
  endfunction

  // L - E is the winner's row of the transform of the despread differences h_k - h_(k-1)
  // with h_63 left out, which the model sums chip by chip
  function automatic void check_timing_sum(symbol_t s);
    int g_re[CHIPS];
    int g_im[CHIPS];
    int l_re[CHIPS];
    int l_im[CHIPS];
    timing_sum_iq_t value;
    int sum_re;
    int sum_im;
    for (int k = 0; k < CHIPS; k++) begin
      g_re[k] = s.despread[k] * ((k < CHIPS - 1 ? s.half_re[k] : 0) - (k > 0 ? s.half_re[k-1] : 0));
      g_im[k] = s.despread[k] * ((k < CHIPS - 1 ? s.half_im[k] : 0) - (k > 0 ? s.half_im[k-1] : 0));
    end
    fk_dm_fht(g_re, g_im, l_re, l_im);
    value  = timing_sum_c23.sum;
    sum_re = int'(value.i);
    sum_im = int'(value.q);
    if (sum_re != l_re[s.winner] || sum_im != l_im[s.winner]) begin
      fail($sformatf("%s winner %0d", s.name, s.winner), $sformatf(
           "timing sum (%0d %0d)/(%0d %0d)", sum_re, sum_im, l_re[s.winner], l_im[s.winner]));
    end else begin
      passed++;
    end
  endfunction

  // the symbol started at c0 and its schedule
  symbol_t current;
  bit have_current = 0;
  longint c0_cycle = -1;
  longint last_c0 = -1;
  int shortest = 1 << 30;

  initial begin
    forever begin
      @(negedge clk);
      cycle++;
      if (rst_n && have_current) begin
        longint since;
        since = cycle - c0_cycle;
        winner_c15 = '0;
        if (since == longint'(WINNER_CYCLE)) begin
          winner_c15 = '{valid: 1'b1, row: row_t'(current.winner)};
        end
        if (marker_c1.valid != (since == longint'(MARKER_CYCLE) && current.marker_test)) begin
          fail(current.name, $sformatf("marker test valid %0d at c%0d", marker_c1.valid, since));
        end else if (marker_c1.valid) begin
          markers_tested++;
          markers_found += marker_c1.found;
          if (marker_c1.found != current.found) begin
            fail(current.name, $sformatf("marker test %0d, expected %0d", marker_c1.found,
                                         current.found));
          end else begin
            passed++;
          end
        end
        if (symbol_c7.valid) begin
          if (since != longint'(ROWS_VALID_CYCLE)) begin
            fail(current.name, $sformatf("rows valid at c%0d", since));
          end
          check_rows(current);
        end
        if (timing_sum_c23.valid) begin
          if (since != longint'(WINNER_CYCLE) + 8) begin
            fail(current.name, $sformatf("timing sum valid at c%0d", since));
          end
          check_timing_sum(current);
        end
      end
      if (rst_n && u_dut.start_c0) begin
        if (started.size() == 0) begin
          fail("start", "symbol start without a symbol");
        end else begin
          current = started.pop_front();
          have_current = 1;
          if (last_c0 >= 0 && cycle - last_c0 < longint'(shortest)) begin
            shortest = int'(cycle - last_c0);
          end
          last_c0  = cycle;
          c0_cycle = cycle;
        end
      end
    end
  end

  task automatic send_symbol(symbol_t s);
    // a new burst's configuration, with a gap after the last symbol's c0
    if (burst_config.amp_reps != REPS_W'(s.amp_reps) ||
        int'(burst_config.burst_syms) != s.burst_syms || int'(amplitude) != s.amplitude) begin
      chip_s14 = '0;
      repeat (4) @(negedge clk);
      burst_config.amp_reps = REPS_W'(s.amp_reps);
      burst_config.burst_syms = burst_syms_t'(s.burst_syms);
      amplitude = AMPLITUDE_W'(s.amplitude);
    end
    for (int k = 0; k < CHIPS; k++) begin
      if (k == s.stall_chip && s.stall > 0) begin
        chip_s14 = '0;
        repeat (s.stall) @(negedge clk);
      end
      chip_s14 = '{
          valid: 1'b1,
          sample : sample_index_t'(draw(1 << SAMPLE_INDEX_W)),
          chip: CHIP_INDEX_W'(k),
          on_time: '{i: CHIP_W'(s.on_re[k]), q: CHIP_W'(s.on_im[k])},
          half: '{i: CHIP_W'(s.half_re[k]), q: CHIP_W'(s.half_im[k])}
      };
      if (k == CHIPS - 1) begin
        symbol_info = '{
            kind: s.sent_kind,
            index: burst_syms_t'(s.found ? 0 : s.index),
            last: s.found ? 1'b0 : s.last,
            code_slot: s.code_slot
        };
        marker_test = s.marker_test;
        started.push_back(s);
      end
      @(negedge clk);
      if (k + 1 != s.short_chip) begin
        chip_s14 = '0;
        @(negedge clk);
      end
    end
    chip_s14 = '0;
  endtask

  initial begin
    int seed;
    int symbols;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = 64'h9e3779b97f4a7c15 ^ word_t'(seed);
    rst_n = 1'b0;
    chip_s14 = '0;
    symbol_info = '0;
    burst_config = '0;
    marker_test = 1'b0;
    amplitude = '0;
    winner_c15 = '0;

    add_burst("burst 0", 6, 8, 3, 40, 1'b0, 1'b1, 8, 300_000);
    add_burst("burst 1", 1, 1, 2, 1008, 1'b1, 1'b0, 1, 0);
    add_burst("burst 2", 3, 2, 2, 5, 1'b0, 1'b1, 2, 40_000);
    add_burst("burst 3", 15, 15, 17, 20, 1'b1, 1'b0, 15, (1 << AMPLITUDE_W) - 1);
    // +p, +p, -p, -p at full scale: found on the repetition after them
    add_burst("burst 4", 6, 8, 6, 12, 1'b0, 1'b0, 8, 8 * 64 * CHIP_MAX, '{1, 1, 2, 2}, 1);
    add_burst("burst 5", 6, 8, 6, 1, 1'b1, 1'b0, 8, 8 * 64 * CHIP_MAX, '{1, 1, 2, 2}, 1);
    // the largest values: -p, -p at K_a 15 with the largest A_q, then +p
    add_burst("burst 6", 1, 15, 4, 3, 1'b0, 1'b0, 15, (1 << AMPLITUDE_W) - 1, '{2, 2, 1}, 1);

    // each inequality of the marker test alone at its bound
    foreach (bound_reps[i]) begin
      for (int inequality = 1; inequality <= 3; inequality++) begin
        for (int offset = -2; offset <= 2; offset++) begin
          add_marker_bound(inequality, offset, bound_reps[i], 1);
          add_marker_bound(inequality, offset, bound_reps[i], 20);
        end
      end
    end
    symbols = plan.size();

    release_reset(3, 2);
    while (plan.size() > 0) begin
      send_symbol(plan.pop_front());
    end
    repeat (TIMEOUT_CYCLES) @(negedge clk);
    if (started.size() != 0) begin
      fail("end", $sformatf("%0d symbols never started", started.size()));
    end
    if (shortest != SYMBOL_CYCLES_MIN) begin
      fail("end", $sformatf("shortest symbol %0d cycles, expected %0d", shortest, SYMBOL_CYCLES_MIN
           ));
    end
    if (markers_found < 3 || markers_tested - markers_found < 8) begin
      fail("end", $sformatf("marker test passed %0d times in %0d", markers_found,
                            markers_tested));
    end
    $display("fk_dm_corr: %0d symbols, shortest %0d cycles, rows and sums by c%0d", symbols,
             shortest, WINNER_CYCLE + 8);
    $display("fk_dm_corr: marker test passed %0d times in %0d", markers_found, markers_tested);
    $display("fk_dm_corr: %0d marker bound cases, found %0d, %0d and %0d times at inequalities 1, 2 and 3",
             bound_cases, bound_found[0], bound_found[1], bound_found[2]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "fk_dm_corr unit test failed");
    end
    $finish;
  end

endmodule
