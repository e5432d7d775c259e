module fk_dm_out_tb;

  import fk_dm_pkg::*;

  localparam int ROW_MAX = (1 << (ROW_VALUE_W - 1)) - 1;
  localparam int ERROR_PRINTS = 20;
  localparam int DRAIN_CYCLES = 40000;
  localparam int STAND_IN_WAIT_MAX = BEAT_WORDS + 1;

  import "DPI-C" function int fk_dm_metric(
    input int gain,
    input int corr
  );

  typedef struct {
    string name;
    bit stand_in;
    bit last;
    bit user;
    metric_t [ROWS-1:0] metrics;
    longint commit_cycle;
    bit empty_at_commit;
    bit ready_since_commit;
  } beat_t;

  // sink readiness: 0 always, 1 random, 2 held low
  typedef enum int {
    SINK_READY,
    SINK_RANDOM,
    SINK_STALLED
  } sink_e;

  logic clk;
  logic rst_n;
  logic ports_open;
  dm_symbol_t symbol_c7;
  rows_t rows_c7;
  logic [GAIN_W-1:0] gain;
  dm_beat_t beat_c16;
  logic overflow;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [OUT_W-1:0] m_axis_tdata;
  logic [0:0] m_axis_tuser;
  logic m_axis_tlast;

  fk_dm_out u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ports_open        (ports_open),
      .corr_all_symbol_c7(symbol_c7),
      .corr_all_rows_c7  (rows_c7),
      .decide_out_gain   (gain),
      .out_beat_c16      (beat_c16),
      .out_ctrl_overflow (overflow),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tready     (m_axis_tready),
      .m_axis_tdata      (m_axis_tdata),
      .m_axis_tuser      (m_axis_tuser),
      .m_axis_tlast      (m_axis_tlast)
  );

  `include "fk_dm_unit_tb.svh"

  int passed = 0;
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

  function automatic void fail(string name, string what);
    failed++;
    if (failed <= ERROR_PRINTS) begin
      $display("FAIL %s: %s", name, what);
    end
  endfunction

  // reference of the buffer and truncation rules of the interface chapter
  beat_t expected[$];
  int pending_ref = 0;
  bit dropping_ref = 0;
  bit written_ref = 0;
  bit owed_ref = 0;
  bit owed_slot_ref = 0;
  int owed_waiting = 0;
  int overflows_seen = 0;
  int overflows_ref = 0;
  int stand_ins = 0;
  int beats_out = 0;
  int latency_checks = 0;
  sink_e sink = SINK_READY;
  longint ready_pulse_at = -1;
  bit pulse_at_next_c15 = 0;

  // the symbol now between c7 and c16
  bit have_symbol = 0;
  longint symbol_c7_cycle;
  string symbol_name;
  bit symbol_first;
  bit symbol_last;
  bit symbol_slot;
  metric_t [ROWS-1:0] symbol_metrics;

  function automatic metric_t [ROWS-1:0] metrics_of(rows_t rows, int gain_value);
    metric_t [ROWS-1:0] m;
    for (int a = 0; a < ROWS; a++) begin
      m[a] = metric_t'(fk_dm_metric(gain_value, int'(rows[a].i)));
    end
    return m;
  endfunction

  // every cycle, in the middle of it
  initial begin
    forever begin
      @(negedge clk);
      cycle++;
      if (rst_n) begin
        monitor_cycle();
      end
    end
  end

  // inputs change just after the clock edge, and the monitor samples them at the falling one
  initial begin
    forever begin
      @(posedge clk);
      #1;
      case (sink)
        SINK_READY: m_axis_tready = 1'b1;
        SINK_RANDOM: m_axis_tready = draw(3) != 0;
        default: m_axis_tready = cycle + 1 == ready_pulse_at;
      endcase
    end
  end

  task automatic monitor_cycle();
    bit accept;
    bit stand_in_start;
    bit commit_ref;
    bit overflow_ref;
    accept = m_axis_tvalid && m_axis_tready;
    if (pending_ref != int'(u_dut.pending_q)) begin
      fail("pending", $sformatf("count %0d, expected %0d", u_dut.pending_q, pending_ref));
      pending_ref = int'(u_dut.pending_q);
    end
    stand_in_start = u_dut.write_start_stand_in;
    commit_ref = 0;
    overflow_ref = 0;

    // c16 of a payload symbol
    if (have_symbol && cycle - symbol_c7_cycle == longint'(BEAT_WRITE_CYCLE) - longint'(ROWS_VALID_CYCLE))
        begin
      have_symbol = 0;
      if (beat_c16.metrics != symbol_metrics || beat_c16.last != symbol_last ||
          beat_c16.user != symbol_slot) begin
        fail(symbol_name, "beat register at c16");
      end else begin
        passed++;
      end
      if (symbol_first) begin
        dropping_ref = 0;
        written_ref  = 0;
      end
      if (!dropping_ref) begin
        if (pending_ref == BUFFER_BEATS || owed_ref) begin
          overflow_ref = 1;
          dropping_ref = 1;
          overflows_ref++;
          if (written_ref) begin
            owed_ref = 1;
            owed_slot_ref = symbol_slot;
          end
        end else begin
          beat_t b;
          commit_ref = 1;
          written_ref = 1;
          b.name = symbol_name;
          b.stand_in = 0;
          b.last = symbol_last;
          b.user = symbol_slot;
          b.metrics = symbol_metrics;
          b.commit_cycle = cycle;
          b.empty_at_commit = pending_ref == 0;
          b.ready_since_commit = 1;
          expected.push_back(b);
        end
      end
    end
    if (overflow != overflow_ref) begin
      fail(symbol_name, $sformatf(
           "overflow %0d, expected %0d (pending %0d)", overflow, overflow_ref, pending_ref));
    end
    if (overflow) begin
      overflows_seen++;
    end

    // the stand-in is written as soon as the count and the writer allow
    if (stand_in_start) begin
      beat_t b;
      if (!owed_ref || pending_ref >= BUFFER_BEATS) begin
        fail("stand-in", $sformatf("written while not owed or with %0d pending", pending_ref));
      end
      b.name = "stand-in";
      b.stand_in = 1;
      b.last = 1;
      b.user = owed_slot_ref;
      b.metrics = STAND_IN_METRICS;
      b.commit_cycle = cycle;
      b.empty_at_commit = 0;
      b.ready_since_commit = 0;
      expected.push_back(b);
      owed_ref = 0;
      stand_ins++;
    end
    if (owed_ref && pending_ref < BUFFER_BEATS) begin
      owed_waiting++;
      if (owed_waiting > STAND_IN_WAIT_MAX) begin
        fail("stand-in", "owed with room in the buffer");
        owed_waiting = 0;
      end
    end else begin
      owed_waiting = 0;
    end

    // output stream and latency with an empty buffer and a ready sink
    foreach (expected[i]) begin
      if (!m_axis_tready) begin
        expected[i].ready_since_commit = 0;
      end
    end
    if (m_axis_tvalid) begin
      if (expected.size() == 0) begin
        fail("output", "beat without a symbol");
      end else begin
        beat_t b;
        b = expected[0];
        if (m_axis_tdata != OUT_W'(b.metrics) || m_axis_tuser[0] != b.user ||
            m_axis_tlast != b.last) begin
          fail(b.name, $sformatf(
               "beat on m_axis (last %0d/%0d, user %0d/%0d)",
               m_axis_tlast,
               b.last,
               m_axis_tuser,
               b.user
               ));
        end
        if (b.empty_at_commit && b.ready_since_commit) begin
          latency_checks++;
          if (cycle - b.commit_cycle != longint'(WRITE_LEAD)) begin
            fail(
                b.name, $sformatf(
                "valid %0d cycles after its write, expected %0d", cycle - b.commit_cycle, WRITE_LEAD
                ));
          end
        end
        expected[0].empty_at_commit = 0;
        if (accept) begin
          void'(expected.pop_front());
          beats_out++;
          passed++;
        end
      end
    end

    pending_ref = pending_ref + int'(commit_ref) + int'(stand_in_start) - int'(accept);
  endtask

  // one symbol: rows at c7, then the next c7 at least 127 cycles later
  task automatic send_symbol(string name, dm_symbol_kind_e kind, int index, bit last, bit code_slot,
                             int gain_value, int gap);
    rows_t rows;
    int scale;
    scale = draw(14);
    for (int a = 0; a < ROWS; a++) begin
      int choice;
      choice = draw(16);
      if (choice == 0) begin
        rows[a].i = ROW_VALUE_W'(ROW_MAX);
      end else if (choice == 1) begin
        rows[a].i = ROW_VALUE_W'(-ROW_MAX);
      end else if (choice == 2) begin
        rows[a].i = '0;
      end else begin
        rows[a].i = ROW_VALUE_W'((draw(2 * ROW_MAX + 1) - ROW_MAX) >>> scale);
      end
      rows[a].q = ROW_VALUE_W'(draw(2 * ROW_MAX + 1) - ROW_MAX);
    end
    @(posedge clk);
    #1;
    symbol_c7 = '0;
    symbol_c7.valid = 1'b1;
    symbol_c7.info = '{
        kind: kind,
        index: burst_syms_t'(index[BURST_SYMS_W-1:0]),
        last: last,
        code_slot: code_slot
    };
    rows_c7 = rows;
    gain = GAIN_W'(gain_value);
    if (kind == SYMBOL_PAYLOAD) begin
      have_symbol = 1;
      symbol_c7_cycle = cycle + 1;
      if (pulse_at_next_c15) begin
        ready_pulse_at = symbol_c7_cycle + longint'(WINNER_CYCLE) - longint'(ROWS_VALID_CYCLE);
        pulse_at_next_c15 = 0;
      end
      symbol_name = name;
      symbol_first = index == 0;
      symbol_last = last;
      symbol_slot = code_slot;
      symbol_metrics = metrics_of(rows, gain_value);
    end
    @(posedge clk);
    #1;
    symbol_c7.valid = 1'b0;
    repeat (gap - 2) @(posedge clk);
  endtask

  // counts of a directed case
  int mark_overflows;
  int mark_stand_ins;
  int mark_beats;

  function automatic void mark();
    mark_overflows = overflows_seen;
    mark_stand_ins = stand_ins;
    mark_beats = beats_out;
  endfunction

  function automatic void expect_counts(string name, int overflows, int stand_in_beats, int beats);
    if (overflows_seen - mark_overflows != overflows || stand_ins - mark_stand_ins !=
        stand_in_beats || beats_out - mark_beats != beats) begin
      fail(name, $sformatf(
           "%0d overflows, %0d stand-ins, %0d beats; expected %0d, %0d, %0d",
           overflows_seen - mark_overflows,
           stand_ins - mark_stand_ins,
           beats_out - mark_beats,
           overflows,
           stand_in_beats,
           beats
           ));
    end else begin
      passed++;
    end
  endfunction

  function automatic int draw_gain();
    case (draw(
        6
    ))
      0: return 0;
      1: return (1 << GAIN_W) - 1;
      default: return draw(1 << GAIN_W);
    endcase
  endfunction

  task automatic send_preamble(string name, int reps, bit code_slot);
    for (int r = 0; r < reps; r++) begin
      send_symbol($sformatf("%s repetition %0d", name, r), dm_symbol_kind_e'(draw(3)), 0, 0,
                  code_slot, draw_gain(), SYMBOL_CYCLES_MIN + draw(3));
    end
  endtask

  task automatic send_burst(string name, int symbols, bit code_slot);
    int gain_value;
    gain_value = draw_gain();
    send_preamble(name, 2 + draw(3), code_slot);
    for (int j = 0; j < symbols; j++) begin
      send_symbol($sformatf("%s symbol %0d", name, j), SYMBOL_PAYLOAD, j, j == symbols - 1,
                  code_slot, gain_value, SYMBOL_CYCLES_MIN + ((draw(4) == 0) ? draw(4) : 0));
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = 64'h9e3779b97f4a7c15 ^ word_t'(seed);
    rst_n = 1'b0;
    ports_open = 1'b0;
    symbol_c7 = '0;
    rows_c7 = '0;
    gain = '0;
    m_axis_tready = 1'b1;
    release_reset(3, 1);
    ports_open = 1'b1;
    repeat (2) @(negedge clk);

    // sink ready: every beat at the fixed latency
    sink = SINK_READY;
    send_burst("ready", 40, 1'b0);
    send_burst("ready back to back", 25, 1'b1);

    // random backpressure without overflow
    sink = SINK_RANDOM;
    send_burst("random sink", 30, 1'b1);

    // sink stalled in mid-burst: symbol 16 overflows and its stand-in ends the frame early
    sink = SINK_STALLED;
    mark();
    send_burst("overflow in mid-burst", 30, 1'b0);
    sink = SINK_READY;
    send_preamble("drain", 3, 1'b0);
    expect_counts("overflow in mid-burst", 1, 1, 17);

    // overflow on the last symbol: the frame keeps its length with an erased last symbol
    sink = SINK_STALLED;
    mark();
    send_burst("overflow on the last symbol", 17, 1'b1);
    sink = SINK_READY;
    send_preamble("drain", 3, 1'b0);
    expect_counts("overflow on the last symbol", 1, 1, 17);

    // a full buffer and no stand-in owed: the next burst loses symbol 0 and emits nothing
    sink = SINK_STALLED;
    mark();
    send_burst("buffer filled exactly", 16, 1'b0);
    send_burst("overflow on symbol 0", 6, 1'b1);
    sink = SINK_READY;
    send_preamble("drain", 3, 1'b0);
    expect_counts("overflow on symbol 0", 1, 0, 16);

    // a stand-in still owed when the next burst starts
    sink = SINK_STALLED;
    mark();
    send_burst("stand-in owed", 20, 1'b0);
    send_burst("behind an owed stand-in", 4, 1'b1);
    sink = SINK_READY;
    send_preamble("drain", 3, 1'b0);
    expect_counts("behind an owed stand-in", 2, 1, 17);

    // a stand-in owed, and one beat taken in c15 of the next burst's symbol 0, so that the
    // stand-in and that symbol meet at c16 with room for one beat
    sink = SINK_STALLED;
    mark();
    send_burst("stand-in owed", 20, 1'b1);
    pulse_at_next_c15 = 1;
    send_burst("room for the stand-in only", 3, 1'b0);
    sink = SINK_READY;
    send_preamble("drain", 3, 1'b0);
    expect_counts("room for the stand-in only", 2, 1, 17);

    // stalls of random length in random bursts
    for (int n = 0; n < 30; n++) begin
      sink = sink_e'(draw(3));
      send_burst($sformatf("random %0d", n), 1 + draw(40), draw(2) != 0);
    end

    sink = SINK_READY;
    repeat (DRAIN_CYCLES / 100) @(negedge clk);
    if (expected.size() != 0) begin
      fail("end", $sformatf("%0d beats never left", expected.size()));
    end
    if (overflows_seen != overflows_ref) begin
      fail("end", $sformatf("%0d overflows, expected %0d", overflows_seen, overflows_ref));
    end
    $display(
        "fk_dm_out: %0d beats out, %0d stand-ins, %0d overflows, %0d beats at the fixed latency",
        beats_out, stand_ins, overflows_seen, latency_checks);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "fk_dm_out unit test failed");
    end
    $finish;
  end

endmodule
