module fk_demod_tb;
  import fk_dm_pkg::*;

  import "DPI-C" function void dmt_model_reset();
  import "DPI-C" function void dmt_model_restart();
  import "DPI-C" function void dmt_model_config(input int field, input int value);
  import "DPI-C" function int dmt_model_step(input int in_i, input int in_q);
  import "DPI-C" function int dmt_model_state();
  import "DPI-C" function longint dmt_model_samples();
  import "DPI-C" function longint dmt_symbol(input int field, input int index);
  import "DPI-C" function longint dmt_burst(input int field);
  import "DPI-C" function void dmt_wave_clear();
  import "DPI-C" function int dmt_wave_length();
  import "DPI-C" function int dmt_wave_burst(
    input int  seed,
    input real ecn0_db,
    input real freq,
    input real phase,
    input real ppm,
    input real start,
    input real level,
    input int  reps,
    input int  symbols,
    input int  count
  );
  import "DPI-C" function int dmt_burst_samples(input int reps, input int symbols, input real ppm);
  import "DPI-C" function int dmt_wave_noise(input int seed, input real level, input int count);
  import "DPI-C" function void dmt_wave_sample(input int k, output int in_i, output int in_q);
  import "DPI-C" function int dmt_sent_symbol(input int index);
  import "DPI-C" function int dmt_preview(input int from, input int to, input int events);
  import "DPI-C" function void dmt_rng_seed(input int seed);
  import "DPI-C" function real dmt_uniform(input real low, input real high);

  // model record fields and codes
  localparam int SYM_STATE = 1;
  localparam int SYM_SYMBOL = 3;
  localparam int SYM_CORR_RE = 4;
  localparam int SYM_CORR_IM = 5;
  localparam int SYM_WINNER = 6;
  localparam int SYM_PHASE_ERROR = 7;
  localparam int SYM_TIMING_X = 8;
  localparam int SYM_TIMING_ERROR = 9;
  localparam int SYM_TAU = 10;
  localparam int SYM_NU = 11;
  localparam int SYM_PHASE = 12;
  localparam int SYM_FREQ = 13;
  localparam int SYM_BEAT = 14;
  localparam int SYM_LAST = 15;
  localparam int SYM_SLOT = 16;
  localparam int SYM_METRIC = 17;

  localparam int BURST_CROSS = 0;
  localparam int BURST_PEAK = 1;
  localparam int BURST_QUARTER = 2;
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
  localparam int BURST_MARKER_REP = 13;
  localparam int BURST_END = 14;
  localparam int BURST_END_SAMPLE = 15;

  localparam int MODEL_SEARCH = 0;
  localparam int MODEL_PULL_IN = 2;
  localparam int MODEL_ESTIMATE = 3;
  localparam int MODEL_MARKER = 4;
  localparam int MODEL_PAYLOAD = 5;
  localparam int END_BY_PAYLOAD = 0;

  localparam int EV_SYMBOL = 1;
  localparam int EV_BURST = 2;
  localparam int EV_DETECT = 4;

  localparam int FIELD_THRESH = 0;
  localparam int FIELD_PRE_REPS = 1;
  localparam int FIELD_DET_REPS = 2;
  localparam int FIELD_PULL_REPS = 3;
  localparam int FIELD_AMP_REPS = 4;
  localparam int FIELD_BURST_SYMS = 5;
  localparam int FIELD_CODE_SLOT = 6;
  localparam int FIELD_GAINS = 7;

  // the model steps a sample in its detection cycle, so that register writes line up
  localparam int MODEL_DELAY = DETECT_EVENT_CYCLE;
  localparam int WRITE_DELAY = LATENCY - WRITE_LEAD;
  localparam int ERROR_PRINTS = 12;
  localparam longint SAMPLE_MASK = (64'sd1 <<< SAMPLE_INDEX_W) - 1;
  localparam longint TAU_MASK = (64'sd1 <<< (SAMPLE_INDEX_W + NCO_FRAC_W)) - 1;
  localparam real TWO_PI = 6.283185307179586;

  // both start at their level, so that time zero holds no edge of either
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [APB_ADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [IN_W-1:0] s_axis_tdata;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [OUT_W-1:0] m_axis_tdata;
  logic [0:0] m_axis_tuser;
  logic m_axis_tlast;

`ifdef FK_DEMOD_TB_NETLIST
  // A flat netlist keeps none of the inner signals that the tests name. The design sits one
  // level down, beside stand-ins for those signals, held unknown, and an instance of the port
  // checker for the tests to call. The copy bound into the netlist also runs.
  if (1) begin : dut
    dm_state_e ctrl_state;
    logic rst_sync_n;
    logic ports_open;

    fk_demod u_netlist (.*);
    fk_demod_check u_demod_check (.*);
  end
`else
  fk_demod dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast)
  );
`endif

  // records compared between the model and the design
  typedef struct {
    int kind;
    int index;
    bit last;
    bit slot;
    int corr_re[ROWS];
    int corr_im[ROWS];
    int winner;
    longint timing_x;
    int timing_error;
    int phase_error;
    bit tracking;
    longint tau;
    int nu;
    int phase;
    int freq;
    int seen;
    longint cycle;
  } symbol_t;

  typedef struct {
    longint detect_sample;
    longint peak;
    int quarter;
    int freq_est;
    longint sum_mag;
    int init_phase;
    longint timing_scale;
    longint amp_re;
    longint amp_im;
    longint amplitude;
    longint noise_sum;
    int pass;
    int gain;
    int marker_rep;
    int cause;
    longint end_sample;
    int seen;
  } burst_t;

  typedef struct {
    int in_i;
    int in_q;
    longint cycle;
  } sample_t;

  typedef struct {
    longint write_cycle;
    int k_last;
    int burst;
    int symbol;
    bit last;
    bit slot;
    bit stand_in;
    logic [OUT_W-1:0] data;
  } beat_t;

  localparam int SEEN_WINNER = 1;
  localparam int SEEN_X = 2;
  localparam int SEEN_TIMING = 4;
  localparam int SEEN_PHASE = 8;
  localparam int SEEN_ALL = 15;
  localparam int SEEN_PEAK = 1;
  localparam int SEEN_ACQUIRE = 2;
  localparam int SEEN_ESTIMATE = 4;

  string test_name;
  longint cycle = 0;
  longint watchdog_cycles = 400_000;
  int errors = 0;

  // model side
  sample_t model_pipe[$];
  bit model_active = 1'b0;
  symbol_t model_symbols[$];
  burst_t model_bursts[$];
  beat_t beat_writes[$];
  int model_beats = 0;
  int model_bursts_seen = 0;
  int model_burst_id = 0;
  longint detect_cycles[$];

  // expected register contents
  logic [APB_DATA_W-1:0] regs[int];
  bit enable_ref = 1'b0;
  int count_detects = 0;
  int count_false = 0;
  int count_bursts = 0;
  int count_overflows = 0;
  burst_t status_burst;
  bit status_loaded = 1'b0;

  // output buffer as the interface chapter gives it
  int pending = 0;
  bit stand_in_owed = 1'b0;
  bit stand_in_slot = 1'b0;
  int truncated_burst = -1;
  beat_t expected_beats[$];
  int beats_out = 0;
  int stand_ins = 0;
  int symbols_dropped = 0;

  // design side
  longint timing_nco_tau[$];
  int timing_nco_rate[$];
  int carrier_nco_phase[$];
  int carrier_nco_freq[$];
  symbol_t rtl_symbol;
  bit rtl_symbol_open = 1'b0;
  bit symbol_valid_q = 1'b0;
  symbol_t rtl_symbols[$];
  burst_t rtl_burst;
  bit rtl_burst_open = 1'b0;
  burst_t rtl_bursts[$];
  longint rtl_detect_cycles[$];
  int symbols_compared = 0;
  int bursts_compared = 0;
  int status_reads = 0;
  int status_change_reads = 0;
  longint status_read_cycle = -1;
  int status_read_state = 0;
  logic [APB_DATA_W-1:0] apb_rdata;
  logic apb_error;
  longint apb_cycle = -1;
  int drive_index = -1;
  int watch_index = -1;
  longint watch_cycle = -1;
  longint symbol_start_last = -1;
  longint symbol_gap_min = 0;
  int counter_reads = 0;

  // event cycles of the burst sequence, counted from the acceptance of the deciding sample
  localparam int ACCEPT_HISTORY = 4096;
  localparam int STROBE_CYCLE = FRONT_DEPTH + TIMING_DEPTH;
  localparam int PAYLOAD_CYCLE = SYMBOL_START_CYCLE + MARKER_CYCLE;
  longint accept_history[ACCEPT_HISTORY];
  int accept_count = 0;
  longint detect_cycle = -1;
  longint first_chip_cycle = -1;
  longint last_chip_cycle = -1;
  longint enable_write_cycle = -1;
  longint load_cycle = -1;
  dm_state_e state_before = STATE_IDLE;
  int event_checks = 0;

  // stimulus
  int wave_next = 0;
  int ready_mode = 0;
  int ready_percent = 100;
  int valid_mode = 0;

  initial begin
    forever #5 clk = !clk;
  end

  function automatic void fail(string what);
    errors++;
    if (errors <= ERROR_PRINTS) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  function automatic void expect_equal(string what, longint seen, longint want);
    if (seen != want) fail($sformatf("%s is %0d, model %0d", what, seen, want));
  endfunction

  function automatic string kind_name(int kind);
    case (kind)
      SYMBOL_PULL_IN: return "pull-in";
      SYMBOL_ESTIMATE: return "estimate";
      SYMBOL_MARKER: return "marker";
      default: return "payload";
    endcase
  endfunction

  // register map
  function automatic bit mapped(int word);
    return word inside {[0 : 12], [16 : 20], [24 : 27]};
  endfunction

  function automatic bit read_only(int word);
    return word == 0 || word >= 16;
  endfunction

  function automatic logic [APB_DATA_W-1:0] field_mask(int word);
    case (word)
      1: return 32'h1;
      2: return 32'h3FF;
      3: return 32'h1;
      4: return 32'h3F;
      5, 6, 7: return 32'hF;
      8: return 32'hFFFF;
      9, 10, 11, 12: return 32'h1F0F_1F0F;
      default: return '0;
    endcase
  endfunction

  function automatic void regs_reset();
    regs.delete();
    regs[0] = ID_VALUE;
    regs[1] = '0;
    regs[2] = BURST_SYMS_DEFAULT;
    regs[3] = '0;
    regs[4] = PRE_REPS_DEFAULT;
    regs[5] = DET_REPS_DEFAULT;
    regs[6] = PULL_REPS_DEFAULT;
    regs[7] = AMP_REPS_DEFAULT;
    regs[8] = THRESH_DEFAULT;
    regs[9] = TIMING_ACQ_DEFAULT;
    regs[10] = TIMING_TRK_DEFAULT;
    regs[11] = CARRIER_ACQ_DEFAULT;
    regs[12] = CARRIER_TRK_DEFAULT;
  endfunction

  // the interface chapter's refusals, against the registers and state before the write
  function automatic bit refused(int word, logic [APB_DATA_W-1:0] data, logic [3:0] strobes,
                                 int state);
    int pre;
    int det;
    int pull;
    int amp;
    if (!mapped(word) || read_only(word) || strobes != 4'hF) return 1'b1;
    if ((data & ~field_mask(word)) != '0) return 1'b1;
    if (word == 2 && (data == 0 || data > BURST_SYMS_MAX)) return 1'b1;
    if (word inside {[5 : 7]} && data == 0) return 1'b1;
    if (word == 5 && enable_ref) return 1'b1;
    if (word == 1 && data[0] && !enable_ref && state != STATE_IDLE) return 1'b1;
    if (word inside {[4 : 7]}) begin
      pre = word == 4 ? int'(data) : int'(regs[4]);
      det = word == 5 ? int'(data) : int'(regs[5]);
      pull = word == 6 ? int'(data) : int'(regs[6]);
      amp = word == 7 ? int'(data) : int'(regs[7]);
      if (pre < det + pull + amp + int'(REPS_SLACK)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void model_field(int word, logic [APB_DATA_W-1:0] data);
    case (word)
      2: dmt_model_config(FIELD_BURST_SYMS, int'(data));
      3: dmt_model_config(FIELD_CODE_SLOT, int'(data));
      4: dmt_model_config(FIELD_PRE_REPS, int'(data));
      5: dmt_model_config(FIELD_DET_REPS, int'(data));
      6: dmt_model_config(FIELD_PULL_REPS, int'(data));
      7: dmt_model_config(FIELD_AMP_REPS, int'(data));
      8: dmt_model_config(FIELD_THRESH, int'(data));
      9, 10, 11, 12: begin
        // register order timing, carrier; the model's gain g is loop, acq/trk, kp/ki
        int base;
        base = (word == 9) ? 0 : (word == 10) ? 2 : (word == 11) ? 4 : 6;
        dmt_model_config(FIELD_GAINS + 2 * base, int'(data[3:0]));
        dmt_model_config(FIELD_GAINS + 2 * base + 1, int'(data[12:8]));
        dmt_model_config(FIELD_GAINS + 2 * (base + 1), int'(data[19:16]));
        dmt_model_config(FIELD_GAINS + 2 * (base + 1) + 1, int'(data[28:24]));
      end
      default: ;
    endcase
  endfunction

  function automatic void flush_model_pipe();
    model_pipe.delete();
  endfunction

  // everything a reset clears
  function automatic void reset_references();
    model_pipe.delete();
    model_active = 1'b0;
    model_symbols.delete();
    model_bursts.delete();
    beat_writes.delete();
    detect_cycles.delete();
    dmt_model_reset();
    regs_reset();
    enable_ref = 1'b0;
    count_detects = 0;
    count_false = 0;
    count_bursts = 0;
    count_overflows = 0;
    status_loaded = 1'b0;
    pending = 0;
    stand_in_owed = 1'b0;
    truncated_burst = -1;
    expected_beats.delete();
    timing_nco_tau.delete();
    timing_nco_rate.delete();
    carrier_nco_phase.delete();
    carrier_nco_freq.delete();
    rtl_symbol_open = 1'b0;
    symbol_valid_q = 1'b0;
    rtl_symbols.delete();
    rtl_burst_open = 1'b0;
    rtl_bursts.delete();
    rtl_detect_cycles.delete();
    accept_count = 0;
    state_before = STATE_IDLE;
  endfunction

  // model side, one sample in its detection cycle
  function automatic void model_sample(sample_t sample);
    int events;
    int k_last;
    events = dmt_model_step(sample.in_i, sample.in_q);
    k_last = int'(dmt_model_samples()) - 1;
    if ((events & EV_DETECT) != 0) begin
      count_detects++;
      detect_cycles.push_back(cycle);
    end
    if ((events & EV_SYMBOL) != 0) begin
      symbol_t s;
      int state;
      state = int'(dmt_symbol(SYM_STATE, 0));
      s.kind = state == MODEL_PULL_IN ? SYMBOL_PULL_IN : state == MODEL_ESTIMATE ? SYMBOL_ESTIMATE :
          state == MODEL_MARKER ? SYMBOL_MARKER : SYMBOL_PAYLOAD;
      s.index = int'(dmt_symbol(SYM_SYMBOL, 0));
      s.last = dmt_symbol(SYM_LAST, 0) != 0;
      s.slot = dmt_symbol(SYM_SLOT, 0) != 0;
      for (int row = 0; row < ROWS; row++) begin
        s.corr_re[row] = int'(dmt_symbol(SYM_CORR_RE, row));
        s.corr_im[row] = int'(dmt_symbol(SYM_CORR_IM, row));
      end
      s.winner = int'(dmt_symbol(SYM_WINNER, 0));
      s.timing_x = dmt_symbol(SYM_TIMING_X, 0);
      s.timing_error = int'(dmt_symbol(SYM_TIMING_ERROR, 0));
      s.phase_error = int'(dmt_symbol(SYM_PHASE_ERROR, 0));
      s.tracking = state == MODEL_MARKER || state == MODEL_PAYLOAD;
      s.tau = dmt_symbol(SYM_TAU, 0);
      s.nu = int'(dmt_symbol(SYM_NU, 0));
      s.phase = int'(dmt_symbol(SYM_PHASE, 0));
      s.freq = int'(dmt_symbol(SYM_FREQ, 0));
      s.cycle = cycle;
      model_symbols.push_back(s);

      // the status registers hold the last burst that entered PAYLOAD
      if (s.kind == SYMBOL_PAYLOAD && s.index == 0) begin
        status_burst.freq_est = int'(dmt_burst(BURST_FREQ_EST));
        status_burst.amplitude = dmt_burst(BURST_AMPLITUDE);
        status_burst.noise_sum = dmt_burst(BURST_NOISE_SUM);
        status_burst.gain = int'(dmt_burst(BURST_GAIN));
        status_loaded = 1'b1;
      end
      if (dmt_symbol(SYM_BEAT, 0) != 0) begin
        beat_t beat;
        if (s.index == 0) model_burst_id++;
        beat.write_cycle = sample.cycle + WRITE_DELAY;
        beat.k_last = k_last;
        beat.burst = model_burst_id;
        beat.symbol = s.index;
        beat.last = s.last;
        beat.slot = s.slot;
        beat.stand_in = 1'b0;
        for (int row = 0; row < ROWS; row++) begin
          beat.data[row*METRIC_W+:METRIC_W] = METRIC_W'(dmt_symbol(SYM_METRIC, row));
        end
        beat_writes.push_back(beat);
        model_beats++;
      end
    end
    if ((events & EV_BURST) != 0) begin
      burst_t b;
      b.detect_sample = dmt_burst(BURST_CROSS);
      b.peak = dmt_burst(BURST_PEAK);
      b.quarter = int'(dmt_burst(BURST_QUARTER));
      b.freq_est = int'(dmt_burst(BURST_FREQ_EST));
      b.sum_mag = dmt_burst(BURST_SUM_MAG);
      b.init_phase = int'(dmt_burst(BURST_INIT_PHASE));
      b.timing_scale = dmt_burst(BURST_TIMING_SCALE);
      b.amp_re = dmt_burst(BURST_AMP_RE);
      b.amp_im = dmt_burst(BURST_AMP_IM);
      b.amplitude = dmt_burst(BURST_AMPLITUDE);
      b.noise_sum = dmt_burst(BURST_NOISE_SUM);
      b.pass = int'(dmt_burst(BURST_SIGNAL_OK));
      b.gain = int'(dmt_burst(BURST_GAIN));
      b.marker_rep = int'(dmt_burst(BURST_MARKER_REP));
      b.cause = int'(dmt_burst(BURST_END));
      b.end_sample = dmt_burst(BURST_END_SAMPLE);
      model_bursts.push_back(b);
      model_bursts_seen++;
      $display("cycle %0d: burst detected at sample %0d, peak %0d, signal test %0d, marker repetition %0d, end %0d at sample %0d",
               cycle, b.detect_sample, b.peak, b.pass, b.marker_rep, b.cause, b.end_sample);
      if (b.cause == END_BY_PAYLOAD) begin
        count_bursts++;
      end else begin
        count_false++;
      end
      if (!enable_ref) begin
        model_active = 1'b0;
        flush_model_pipe();
      end
    end
  endfunction

  // output buffer: writes start WRITE_LEAD cycles before the beat would be valid
  function automatic void buffer_cycle(bit taken);
    while (beat_writes.size() != 0 && beat_writes[0].write_cycle <= cycle) begin
      beat_t beat;
      beat = beat_writes.pop_front();
      if (beat.write_cycle != cycle) fail("beat write missed its cycle in the testbench");
      if (truncated_burst == beat.burst) begin
        symbols_dropped++;
      end else if (stand_in_owed || pending >= int'(BUFFER_BEATS)) begin
        symbols_dropped++;
        truncated_burst = beat.burst;
        count_overflows++;
        $display("cycle %0d: symbol %0d of burst %0d overflows, %0d pending%s", cycle, beat.symbol,
                 beat.burst, pending, stand_in_owed ? ", stand-in waiting" : "");
        if (beat.symbol > 0 && !stand_in_owed) begin
          stand_in_owed = 1'b1;
          stand_in_slot = beat.slot;
        end
      end else begin
        pending++;
        expected_beats.push_back(beat);
        dut.u_demod_check.expect_beat(beat.k_last);
      end
    end
    if (stand_in_owed && pending < int'(BUFFER_BEATS)) begin
      beat_t beat;
      beat.write_cycle = cycle;
      beat.k_last = -1;
      beat.burst = truncated_burst;
      beat.symbol = -1;
      beat.last = 1'b1;
      beat.slot = stand_in_slot;
      beat.stand_in = 1'b1;
      beat.data = STAND_IN_METRICS;
      pending++;
      stand_ins++;
      stand_in_owed = 1'b0;
      expected_beats.push_back(beat);
      dut.u_demod_check.expect_beat(-1);
    end
    if (taken) pending--;
  endfunction

  function automatic void compare_symbols();
    while (model_symbols.size() != 0 && rtl_symbols.size() != 0) begin
      symbol_t want;
      symbol_t seen;
      string name;
      int rows_wrong;
      want = model_symbols.pop_front();
      seen = rtl_symbols.pop_front();
      name = $sformatf("%s symbol %0d (c7 at cycle %0d)", kind_name(want.kind), want.index,
                       seen.cycle);
      symbols_compared++;
      expect_equal({name, " kind"}, seen.kind, want.kind);
      if (want.kind == SYMBOL_PAYLOAD) begin
        expect_equal({name, " index"}, seen.index, want.index);
        expect_equal({name, " last"}, seen.last, want.last);
        expect_equal({name, " code slot"}, seen.slot, want.slot);
      end
      rows_wrong = 0;
      for (int row = 0; row < ROWS; row++) begin
        if (seen.corr_re[row] != want.corr_re[row] || seen.corr_im[row] != want.corr_im[row]) begin
          if (rows_wrong == 0) begin
            fail($sformatf("%s c(%0d) is (%0d, %0d), model (%0d, %0d)", name, row,
                           seen.corr_re[row], seen.corr_im[row], want.corr_re[row],
                           want.corr_im[row]));
          end
          rows_wrong++;
        end
      end
      if (seen.seen != SEEN_ALL) fail($sformatf("%s: only results %b came out", name, seen.seen));
      expect_equal({name, " winner"}, seen.winner, want.winner);
      expect_equal({name, " X"}, seen.timing_x, want.timing_x);
      expect_equal({name, " e_t"}, seen.timing_error, want.timing_error);
      expect_equal({name, " e_p"}, seen.phase_error, want.phase_error);
      expect_equal({name, " tracking gains"}, seen.tracking, want.tracking);
      expect_equal({name, " tau"}, seen.tau, want.tau & TAU_MASK);
      expect_equal({name, " nu"}, seen.nu, want.nu);
      expect_equal({name, " phase"}, seen.phase, want.phase);
      expect_equal({name, " freq"}, seen.freq, want.freq);
    end
  endfunction

  function automatic void compare_bursts();
    while (model_bursts.size() != 0 && rtl_bursts.size() != 0) begin
      burst_t want;
      burst_t seen;
      string name;
      want = model_bursts.pop_front();
      seen = rtl_bursts.pop_front();
      name = $sformatf("burst detected at sample %0d", want.detect_sample);
      bursts_compared++;
      expect_equal({name, " detection sample"}, seen.detect_sample, want.detect_sample & SAMPLE_MASK);
      expect_equal({name, " peak sample"}, seen.peak, want.peak & SAMPLE_MASK);
      expect_equal({name, " quarter"}, seen.quarter, want.quarter);
      expect_equal({name, " frequency estimate"}, seen.freq_est, want.freq_est);
      expect_equal({name, " M_S"}, seen.sum_mag, want.sum_mag);
      expect_equal({name, " initial phase"}, seen.init_phase, want.init_phase);
      expect_equal({name, " timing scale"}, seen.timing_scale, want.timing_scale);
      expect_equal({name, " Z re"}, seen.amp_re, want.amp_re);
      expect_equal({name, " Z im"}, seen.amp_im, want.amp_im);
      expect_equal({name, " A_q"}, seen.amplitude, want.amplitude);
      expect_equal({name, " S_v"}, seen.noise_sum, want.noise_sum);
      expect_equal({name, " signal test"}, seen.pass, want.pass);
      if (want.pass != 0) expect_equal({name, " G"}, seen.gain, want.gain);
      expect_equal({name, " end"}, seen.cause, want.cause);
      if (want.cause == END_BY_PAYLOAD) begin
        expect_equal({name, " marker repetition"}, seen.marker_rep, want.marker_rep);
      end
      expect_equal({name, " end sample"}, seen.end_sample,
                   want.end_sample & SAMPLE_MASK);
      if ((seen.seen & (SEEN_PEAK | SEEN_ACQUIRE | SEEN_ESTIMATE)) !=
          (SEEN_PEAK | SEEN_ACQUIRE | SEEN_ESTIMATE)) begin
        fail($sformatf("%s: only results %b came out", name, seen.seen));
      end
    end
  endfunction

`ifndef FK_DEMOD_TB_NETLIST
  // design observation points
  function automatic void observe();
    if (dut.timing_nco_valid_s10) begin
      timing_nco_tau.push_back(longint'(dut.timing_nco_tau_s10));
      timing_nco_rate.push_back(int'(dut.timing_nco_rate_s10));
    end
    if (dut.carrier_nco_valid_s10) begin
      carrier_nco_phase.push_back(int'(dut.carrier_nco_phase_s10));
      carrier_nco_freq.push_back(int'(dut.carrier_nco_freq_s10));
    end

    if (rtl_symbol_open) begin
      if (dut.decide_corr_winner_c15.valid) begin
        rtl_symbol.winner = int'(dut.decide_corr_winner_c15.row);
        rtl_symbol.seen |= SEEN_WINNER;
      end
      if (cycle == rtl_symbol.cycle + longint'(TIMING_ERROR_CYCLE - 1 - ROWS_VALID_CYCLE)) begin
        rtl_symbol.timing_x = longint'(dut.decide_timing_product_c25);
        rtl_symbol.seen |= SEEN_X;
      end
      if (dut.decide_timing_error_c26.valid) begin
        rtl_symbol.timing_error = int'(dut.decide_timing_error_c26.value);
        rtl_symbol.tracking = dut.decide_timing_error_c26.tracking;
        rtl_symbol.seen |= SEEN_TIMING;
      end
      if (dut.decide_carrier_error_c33.valid) begin
        rtl_symbol.phase_error = int'(dut.decide_carrier_error_c33.value);
        if (dut.decide_carrier_error_c33.tracking != rtl_symbol.tracking) begin
          fail("the two loop errors of one symbol carry different gain sets");
        end
        rtl_symbol.seen |= SEEN_PHASE;
      end
      if (cycle == rtl_symbol.cycle + longint'(PHASE_ERROR_CYCLE + 1 - ROWS_VALID_CYCLE)) begin
        rtl_symbols.push_back(rtl_symbol);
        rtl_symbol_open = 1'b0;
      end
    end

    if (dut.corr_all_symbol_c7.valid && !symbol_valid_q) begin
      if (rtl_symbol_open) begin
        fail("a symbol started before the one before it finished");
        rtl_symbols.push_back(rtl_symbol);
      end
      rtl_symbol_open = 1'b1;
      if (symbol_start_last >= 0 &&
          (symbol_gap_min == 0 || cycle - symbol_start_last < symbol_gap_min)) begin
        symbol_gap_min = cycle - symbol_start_last;
      end
      symbol_start_last = cycle;
      rtl_symbol.cycle = cycle;
      rtl_symbol.seen = 0;
      rtl_symbol.kind = int'(dut.corr_all_symbol_c7.info.kind);
      rtl_symbol.index = int'(dut.corr_all_symbol_c7.info.index);
      rtl_symbol.last = dut.corr_all_symbol_c7.info.last;
      rtl_symbol.slot = dut.corr_all_symbol_c7.info.code_slot;
      for (int row = 0; row < ROWS; row++) begin
        rtl_symbol.corr_re[row] = int'(dut.corr_all_rows_c7[row].i);
        rtl_symbol.corr_im[row] = int'(dut.corr_all_rows_c7[row].q);
      end
      if (timing_nco_tau.size() == 0 || carrier_nco_phase.size() == 0) begin
        fail("a symbol without NCO words at its chip 0");
        rtl_symbol.tau = -1;
        rtl_symbol.nu = 0;
        rtl_symbol.phase = -1;
        rtl_symbol.freq = 0;
      end else begin
        rtl_symbol.tau = timing_nco_tau.pop_front();
        rtl_symbol.nu = timing_nco_rate.pop_front();
        rtl_symbol.phase = carrier_nco_phase.pop_front();
        rtl_symbol.freq = carrier_nco_freq.pop_front();
      end
    end
    symbol_valid_q = dut.corr_all_symbol_c7.valid;

    if (dut.detect_ctrl_cross_s15.valid && dut.ctrl_state == STATE_SEARCH) begin
      if (rtl_burst_open) fail("a detection while a burst is open");
      rtl_burst_open = 1'b1;
      rtl_burst.seen = 0;
      rtl_burst.detect_sample = longint'(dut.detect_ctrl_cross_s15.index);
      rtl_detect_cycles.push_back(cycle);
    end
    if (rtl_burst_open && dut.detect_all_peak_s15.valid) begin
      rtl_burst.peak = longint'(dut.detect_all_peak_s15.peak_index);
      rtl_burst.quarter = int'(dut.detect_all_peak_s15.quarter);
      rtl_burst.seen |= SEEN_PEAK;
    end
    if (rtl_burst_open && dut.decide_all_acquire.valid) begin
      rtl_burst.freq_est = int'(dut.decide_all_acquire.freq_est);
      rtl_burst.sum_mag = longint'(dut.decide_all_acquire.sum_magnitude);
      rtl_burst.init_phase = int'(dut.decide_all_acquire.phase);
      rtl_burst.timing_scale = longint'(dut.decide_all_acquire.timing_scale);
      rtl_burst.seen |= SEEN_ACQUIRE;
    end
    if (rtl_burst_open && dut.decide_ctrl_estimate.valid) begin
      rtl_burst.pass = int'(dut.decide_ctrl_estimate.pass);
      rtl_burst.amp_re = longint'(dut.decide_ctrl_estimate.z_i);
      rtl_burst.amp_im = longint'(dut.decide_ctrl_estimate.z_q);
      rtl_burst.amplitude = longint'(dut.decide_ctrl_estimate.amplitude);
      rtl_burst.noise_sum = longint'(dut.decide_ctrl_estimate.noise_sum);
      rtl_burst.gain = int'(dut.decide_ctrl_estimate.gain);
      rtl_burst.seen |= SEEN_ESTIMATE;
    end
    if (dut.ctrl_burst_end.valid) begin
      if (!rtl_burst_open) begin
        fail("the end of a burst that was not detected");
      end else begin
        rtl_burst.cause = int'(dut.ctrl_burst_end.cause);
        rtl_burst.marker_rep = int'(dut.ctrl_burst_end.marker_rep);
        rtl_burst.end_sample = longint'(dut.ctrl_burst_end.sample);
        rtl_bursts.push_back(rtl_burst);
        rtl_burst_open = 1'b0;
      end
    end
  endfunction
`endif

`ifndef FK_DEMOD_TB_NETLIST
  function automatic longint accepted_at(sample_index_t index);
    return accept_history[int'(index) % ACCEPT_HISTORY];
  endfunction

  function automatic void expect_event(string what, longint seen, longint want);
    event_checks++;
    if (seen != want) fail($sformatf("%s in cycle %0d, expected %0d", what, seen, want));
  endfunction

  // each state change against the cycle of the strobe, crossing or write that decides it
  function automatic void check_event_cycles();
    dm_state_e state;
    longint change;
    state = dut.ctrl_state;
    change = cycle - 1;
    if (state != state_before) begin
      case (state_before)
        STATE_IDLE: expect_event("IDLE to SEARCH", change, enable_write_cycle);
        STATE_SEARCH: begin
          if (state == STATE_ACQUIRE) expect_event("SEARCH to ACQUIRE", change, detect_cycle);
          else expect_event("SEARCH to IDLE", change, enable_write_cycle);
        end
        STATE_ACQUIRE, STATE_PULL_IN, STATE_ESTIMATE: begin
          expect_event($sformatf("state %0d to %0d", state_before, state), change,
                       first_chip_cycle);
        end
        STATE_MARKER: begin
          if (state == STATE_PAYLOAD) begin
            expect_event("MARKER to PAYLOAD", change,
                         last_chip_cycle + longint'(PAYLOAD_CYCLE - STROBE_CYCLE));
            expect_event("status load", load_cycle, change);
          end else begin
            expect_event("end of a false detection", change, last_chip_cycle);
          end
        end
        default: expect_event("end of a burst", change, last_chip_cycle);
      endcase
    end
    state_before = state;

    if (dut.u_ctrl.load_status) load_cycle = cycle;
    if (dut.detect_ctrl_cross_s15.valid && state == STATE_SEARCH) begin
      detect_cycle = cycle;
      expect_event("detection", cycle,
                   accepted_at(dut.detect_ctrl_cross_s15.index + sample_index_t'(MF_HALF)) +
                   longint'(DETECT_EVENT_CYCLE));
    end
    if (dut.timing_all_chip_s10.valid) begin
      if (dut.timing_all_chip_s10.chip == '0) first_chip_cycle = cycle;
      if (dut.timing_all_chip_s10.chip == CHIP_INDEX_W'(CHIPS - 1)) last_chip_cycle = cycle;
      expect_event("chip strobe", cycle,
                   accepted_at(dut.timing_all_chip_s10.sample + sample_index_t'(MF_HALF)) +
                   longint'(STROBE_CYCLE));
    end
    if (psel && penable && pready && pwrite && !pslverr && paddr[APB_ADDR_W-1:2] ==
        ADDR_CTRL[APB_ADDR_W-1:2]) begin
      enable_write_cycle = cycle;
    end

    // the sample accepted in the cycle of a restart is dropped
    if (dut.ctrl_all_restart) begin
      accept_count = 0;
    end else if (s_axis_tvalid && s_axis_tready) begin
      accept_history[accept_count % ACCEPT_HISTORY] = cycle;
      accept_count++;
    end
  endfunction
`endif

  // APB accesses as they complete, checked against the reference
  function automatic void apb_complete();
    int word;
    word = int'(paddr[APB_ADDR_W-1:2]);
    apb_rdata = prdata;
    apb_error = pslverr;
    apb_cycle = cycle;
    if (!pwrite) begin
      if (!pslverr && word == int'(ADDR_STATUS[APB_ADDR_W-1:2])) begin
        status_reads++;
`ifndef FK_DEMOD_TB_NETLIST
        status_read_cycle = cycle;
        status_read_state = int'(dut.ctrl_state);
        if (prdata != APB_DATA_W'(dut.ctrl_state)) begin
          fail($sformatf("STATUS reads %0d in a cycle of state %0d", prdata, dut.ctrl_state));
        end
`endif
      end
      if (!pslverr && word == int'(ADDR_DETECTS[APB_ADDR_W-1:2])) begin
        int earlier;
        earlier = 0;
`ifdef FK_DEMOD_TB_NETLIST
        foreach (detect_cycles[i]) if (detect_cycles[i] < cycle) earlier++;
`else
        foreach (rtl_detect_cycles[i]) if (rtl_detect_cycles[i] < cycle) earlier++;
`endif
        counter_reads++;
        if (prdata != APB_DATA_W'(earlier)) begin
          fail($sformatf("DETECTS reads %0d after %0d detections", prdata, earlier));
        end
      end
      return;
    end
    begin
      bit want_error;
`ifdef FK_DEMOD_TB_NETLIST
      // a burst that the model still runs after ENABLE was cleared stands in for a state out
      // of IDLE, which can differ from the design's by a few cycles at the end of the burst
      want_error = refused(word, pwdata, pstrb, model_active ? STATE_PAYLOAD : STATE_IDLE);
`else
      want_error = refused(word, pwdata, pstrb, int'(dut.ctrl_state));
`endif
      if (pslverr != want_error) begin
        fail($sformatf("write of %h to %h: PSLVERR %0d, expected %0d", pwdata, paddr, pslverr,
                       want_error));
      end
      if (want_error) return;
      regs[word] = pwdata & field_mask(word);
      model_field(word, pwdata);
      if (word == 1) begin
        if (pwdata[0] && !enable_ref) begin
          // samples taken before the write still finish a burst that ran on
          while (model_active && model_pipe.size() != 0) model_sample(model_pipe.pop_front());
          flush_model_pipe();
          dmt_model_restart();
          model_active = 1'b1;
        end else if (!pwdata[0] && enable_ref && dmt_model_state() == MODEL_SEARCH) begin
          model_active = 1'b0;
          flush_model_pipe();
        end
        enable_ref = pwdata[0];
      end
    end
  endfunction

  // monitor
  always @(posedge clk) begin
    if (cycle > watchdog_cycles) begin
      $display("ERROR cycle %0d: watchdog", cycle);
      $display("TEST %s FAILED", test_name);
      $fatal(1, "fk_demod_tb: watchdog");
    end
    if (!rst_n) begin
      reset_references();
    end else begin
      bit taken;
      taken = m_axis_tvalid && m_axis_tready;
`ifndef FK_DEMOD_TB_NETLIST
      observe();
      check_event_cycles();
      if (status_read_cycle == cycle - 1 && int'(dut.ctrl_state) != status_read_state) begin
        status_change_reads++;
      end
`endif
      if (s_axis_tvalid && s_axis_tready && drive_index == watch_index) watch_cycle = cycle;

      if (s_axis_tvalid && s_axis_tready && model_active) begin
        sample_t sample;
        sample.in_i = int'($signed(s_axis_tdata[IN_I_LSB+:SAMPLE_W]));
        sample.in_q = int'($signed(s_axis_tdata[IN_Q_LSB+:SAMPLE_W]));
        sample.cycle = cycle;
        model_pipe.push_back(sample);
      end
      while (model_active && model_pipe.size() != 0 &&
             model_pipe[0].cycle + longint'(MODEL_DELAY) <= cycle) begin
        model_sample(model_pipe.pop_front());
      end

      buffer_cycle(taken);
      if (taken) begin
        beats_out++;
        if (expected_beats.size() == 0) begin
          fail("a beat the model did not emit");
        end else begin
          beat_t want;
          want = expected_beats.pop_front();
          if (m_axis_tdata != want.data || m_axis_tlast != want.last ||
              m_axis_tuser[0] != want.slot) begin
            int row;
            row = 0;
            while (row < ROWS - 1 &&
                   m_axis_tdata[row*METRIC_W+:METRIC_W] == want.data[row*METRIC_W+:METRIC_W]) begin
              row++;
            end
            fail($sformatf(
                 "%s beat of burst %0d symbol %0d: tlast %0d tuser %0d mu(%0d) %0d, expected %0d %0d %0d",
                 want.stand_in ? "stand-in" : "symbol", want.burst, want.symbol, m_axis_tlast,
                 m_axis_tuser, row, m_axis_tdata[row*METRIC_W+:METRIC_W], want.last, want.slot,
                 want.data[row*METRIC_W+:METRIC_W]));
          end
        end
      end

      if (psel && penable && pready) apb_complete();
`ifdef FK_DEMOD_TB_NETLIST
      // symbols and bursts have no design side here; the ports must stay known
      model_symbols.delete();
      model_bursts.delete();
      if ($isunknown({s_axis_tready, m_axis_tvalid, pready})) begin
        fail($sformatf("handshake output unknown: s_axis_tready %b m_axis_tvalid %b pready %b",
                       s_axis_tready, m_axis_tvalid, pready));
      end
      if (taken && $isunknown({m_axis_tdata, m_axis_tuser, m_axis_tlast})) begin
        fail("a beat taken with unknown bits");
      end
      if (psel && penable && pready && $isunknown({prdata, pslverr})) begin
        fail($sformatf("an access ends with unknown bits: prdata %h pslverr %b", prdata, pslverr));
      end
`else
      compare_symbols();
      compare_bursts();
`endif
    end
    cycle <= cycle + 1;
  end

`ifdef FK_DEMOD_TB_NETLIST
  // control outputs known on every edge from the first in reset to the first handshake
  int known_in_reset = 0;
  int known_after_release = 0;

  initial begin
    string name;
    bit handshake;
    if ($value$plusargs("TEST=%s", name) &&
        name inside {"back_to_back", "requests", "enable_at_end"}) begin
      $fatal(1, "fk_demod_tb: test %s reads inner signals of the design, which a netlist lacks",
             name);
    end
    $display("NETLIST compared with the model: output beats (tdata, tuser, tlast), PSLVERR of every write, register reads, and DETECTS against the model's detections; port checker on (handshakes, closed ports, beat latency). Not compared: symbols, bursts, NCO words, and STATUS against the control state, which the netlist does not keep by name");
    handshake = 1'b0;
    while (!handshake) begin
      @(posedge clk);
      if ($isunknown({s_axis_tready, m_axis_tvalid, m_axis_tlast, m_axis_tuser, pready, pslverr}))
      begin
        fail($sformatf(
             "control output unknown %s: s_axis_tready %b m_axis_tvalid %b m_axis_tlast %b m_axis_tuser %b pready %b pslverr %b",
             rst_n ? "after release" : "in reset", s_axis_tready, m_axis_tvalid, m_axis_tlast,
             m_axis_tuser, pready, pslverr));
      end else if (!rst_n) begin
        known_in_reset++;
      end else begin
        known_after_release++;
      end
      handshake = (s_axis_tvalid && s_axis_tready) || (m_axis_tvalid && m_axis_tready) ||
          (psel && penable && pready);
    end
    if (known_in_reset == 0 || known_after_release == 0) begin
      fail("control outputs not seen known both in reset and after release");
    end
    $display("RESULT %s control_known_in_reset=%0d control_known_after_release=%0d", test_name,
             known_in_reset, known_after_release);
  end
`endif

  `include "fk_demod_tests.svh"

endmodule
