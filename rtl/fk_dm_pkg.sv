package fk_dm_pkg;

  // bus widths
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned IN_W = 32;
  localparam int unsigned IN_I_LSB = 0;
  localparam int unsigned IN_Q_LSB = 16;

  // waveform
  localparam int unsigned CHIPS = 64;
  localparam int unsigned ROWS = 64;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned CHIP_INDEX_W = $clog2(CHIPS);
  localparam int unsigned SAMPLES_PER_CHIP = 2;
  localparam int unsigned PHASES = CHIPS * SAMPLES_PER_CHIP;
  localparam int unsigned PHASE_W = $clog2(PHASES);
  localparam int unsigned CORR_SPAN = PHASES - 1;

  // datapath widths
  localparam int unsigned SAMPLE_W = 12;
  localparam int unsigned MF_HALF = 7;
  localparam int unsigned MF_TAPS = 2 * MF_HALF + 1;
  localparam int unsigned MF_TAP_W = 8;
  localparam int unsigned FILT_W = 10;
  localparam int unsigned DET_CORR_W = FILT_W + CHIP_INDEX_W;
  localparam int unsigned CQ_W = 12;
  localparam int unsigned DIFF_W = 20;
  localparam int unsigned DET_REPS_MAX = 15;
  localparam int unsigned SUM_W = 24;
  localparam int unsigned POWER_W = 2 * SUM_W;
  localparam int unsigned ENERGY_W = 30;
  localparam int unsigned SQUARE_W = 2 * FILT_W - 1;
  localparam int unsigned RING_DEPTH = 2048;
  localparam int unsigned RING_ADDR_W = $clog2(RING_DEPTH);
  localparam int unsigned CHIP_W = 11;
  localparam int unsigned ROW_VALUE_W = CHIP_W + ROW_W;
  localparam int unsigned TIMING_SUM_W = CHIP_W + 1 + CHIP_INDEX_W;
  localparam int unsigned LOOP_ERROR_W = 16;
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned CORDIC_STEPS = 16;
  localparam int unsigned NCO_FRAC_W = 24;
  localparam int unsigned MU_W = 8;
  localparam int unsigned CARRIER_PHASE_W = NCO_FRAC_W;
  localparam int unsigned CARRIER_FREQ_W = 18;
  localparam int unsigned TIMING_RATE_W = 16;
  localparam int unsigned TIMING_SCALE_W = 24;
  localparam int unsigned COS_TABLE_W = 10;
  localparam int unsigned SAMPLE_INDEX_W = 16;

  // metrics and output beat
  localparam int unsigned METRIC_W = 6;
  localparam int unsigned METRIC_MAX = (1 << METRIC_W) - 1;
  localparam int unsigned METRIC_OFFSET = 20;
  localparam int unsigned OUT_W = ROWS * METRIC_W;

  // burst parameters and register fields
  localparam int unsigned BURST_SYMS_MAX = 1008;
  localparam int unsigned BURST_SYMS_W = 10;
  localparam int unsigned PRE_REPS_W = 6;
  localparam int unsigned REPS_W = 4;
  localparam int unsigned REPS_MAX = 15;
  localparam int unsigned REPS_SLACK = 10;
  localparam int unsigned THRESH_W = 16;
  localparam int unsigned GAIN_MANT_W = 4;
  localparam int unsigned GAIN_SHIFT_W = 5;
  localparam int unsigned GAIN_KP_SHIFT_LSB = 8;
  localparam int unsigned GAIN_KI_MANT_LSB = 16;
  localparam int unsigned GAIN_KI_SHIFT_LSB = 24;
  localparam int unsigned STATE_W = 3;
  localparam int unsigned FREQ_EST_W = ANGLE_W;
  localparam int unsigned AMPLITUDE_W = 22;
  localparam int unsigned MARKER_CORR_W = CHIP_W + REPS_W + 1 + CHIP_INDEX_W + 1;
  localparam int unsigned MARKER_BOUND_W = MARKER_CORR_W + 3;
  localparam int unsigned Z_SUM_W = ROW_VALUE_W + REPS_W;
  localparam int unsigned NOISE_W = 42;
  localparam int unsigned MAGNITUDE_W = 28;
  localparam int unsigned CORDIC_GAIN_INVERSE = 39797;
  localparam int unsigned NOISE_SUM_SHIFT = 10;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned GAIN_FRAC = 20;
  localparam int unsigned COUNT_W = 32;

  // reset values
  localparam int unsigned BURST_SYMS_DEFAULT = BURST_SYMS_MAX;
  localparam int unsigned PRE_REPS_DEFAULT = 32;
  localparam int unsigned DET_REPS_DEFAULT = 8;
  localparam int unsigned PULL_REPS_DEFAULT = 6;
  localparam int unsigned AMP_REPS_DEFAULT = 8;
  localparam int unsigned THRESH_DEFAULT = 2800;
  localparam logic [APB_DATA_W-1:0] TIMING_ACQ_DEFAULT = 32'h110A_0407;
  localparam logic [APB_DATA_W-1:0] TIMING_TRK_DEFAULT = 32'h110C_0609;
  localparam logic [APB_DATA_W-1:0] CARRIER_ACQ_DEFAULT = 32'h0E0D_0405;
  localparam logic [APB_DATA_W-1:0] CARRIER_TRK_DEFAULT = 32'h0F0A_060D;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h464B_0240;

  // waveform constants of the algorithm chapter
  localparam logic [CHIPS-1:0] PREAMBLE_NEGATIVE = 64'h0FBB_19AA_1852_D068;
  typedef logic signed [MF_TAP_W-1:0] mf_tap_t;
  localparam mf_tap_t [MF_HALF:0] MF_COEFFS = {
    8'sd1, -8'sd3, 8'sd3, 8'sd7, -8'sd16, -8'sd10, 8'sd70, 8'sd127
  };
  localparam int unsigned COVER_LEN = 17;
  localparam int unsigned COVER_TAP = 14;
  localparam int unsigned SIGNAL_S2_X16 = 64;
  localparam int unsigned GAIN_CAP = 43;

  // CORDIC angles atan(2^-i) in 2^-20 cycle
  localparam int unsigned CORDIC_ANGLE_W = 20;
  localparam logic [CORDIC_STEPS-1:0][CORDIC_ANGLE_W-1:0] CORDIC_ANGLES = {
    20'd5,
    20'd10,
    20'd20,
    20'd41,
    20'd81,
    20'd163,
    20'd326,
    20'd652,
    20'd1304,
    20'd2607,
    20'd5213,
    20'd10417,
    20'd20753,
    20'd40884,
    20'd77376,
    20'd131072
  };

  // register byte addresses
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_BURST_SYMS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_CODE_SLOT = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_PRE_REPS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_DET_REPS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_PULL_REPS = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_AMP_REPS = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_THRESH = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_TIMING_ACQ = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_TIMING_TRK = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_CARRIER_ACQ = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CARRIER_TRK = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_FREQ_EST = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_AMPLITUDE = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_NOISE_SUM = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_GAIN = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_DETECTS = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_FALSE_DETECTS = 12'h064;
  localparam logic [APB_ADDR_W-1:0] ADDR_BURSTS = 12'h068;
  localparam logic [APB_ADDR_W-1:0] ADDR_OVERFLOWS = 12'h06C;

  // detector timing, in filtered samples
  localparam int unsigned PEAK_WINDOW = PHASES;
  localparam int unsigned START_OFFSET = 2 * PHASES + SAMPLES_PER_CHIP;

  // the marker test runs on repetitions up to R + 1
  localparam int unsigned MARKER_TIMEOUT_EXTRA = 1;

  // output buffer
  localparam int unsigned BUFFER_WORD_W = 32;
  localparam int unsigned BEAT_WORDS = OUT_W / BUFFER_WORD_W;
  localparam int unsigned SLOT_WORDS = 16;
  localparam int unsigned BUFFER_BEATS = 16;
  localparam int unsigned BUFFER_DEPTH = SLOT_WORDS * BUFFER_BEATS;
  localparam int unsigned BUFFER_SLOT_W = $clog2(BUFFER_BEATS);
  localparam int unsigned PENDING_W = $clog2(BUFFER_BEATS + 1);

  // fixed timing in cycles
  localparam int unsigned FRONT_DEPTH = 5;
  localparam int unsigned TIMING_DEPTH = 5;
  localparam int unsigned CARRIER_DEPTH = 4;
  localparam int unsigned THRESH_TEST_CYCLE = 14;
  localparam int unsigned DETECT_EVENT_CYCLE = 15;
  localparam int unsigned SYMBOL_START_CYCLE = 15;
  localparam int unsigned ROWS_VALID_CYCLE = 7;
  localparam int unsigned ROWS_PER_CYCLE = 8;
  localparam int unsigned WINNER_CYCLE = 15;
  localparam int unsigned BEAT_WRITE_CYCLE = 16;
  localparam int unsigned TIMING_ERROR_CYCLE = 26;
  localparam int unsigned PHASE_ERROR_CYCLE = 33;
  localparam int unsigned LOOP_READY_CYCLE = 40;
  localparam int unsigned MARKER_CYCLE = 1;
  localparam int unsigned SIGNAL_TEST_CYCLE = 75;
  localparam int unsigned SYMBOL_CYCLES_MIN = 127;
  localparam int unsigned LATENCY = 57;
  localparam int unsigned WRITE_LEAD = 26;

  // scalar types
  typedef logic [METRIC_W-1:0] metric_t;
  typedef logic [SAMPLE_INDEX_W-1:0] sample_index_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [BURST_SYMS_W-1:0] burst_syms_t;

  // complex values, one type per width
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] q;
    logic signed [SAMPLE_W-1:0] i;
  } input_iq_t;

  typedef struct packed {
    logic signed [FILT_W-1:0] q;
    logic signed [FILT_W-1:0] i;
  } filt_iq_t;

  typedef struct packed {
    logic signed [DET_CORR_W-1:0] q;
    logic signed [DET_CORR_W-1:0] i;
  } det_corr_iq_t;

  typedef struct packed {
    logic signed [CQ_W-1:0] q;
    logic signed [CQ_W-1:0] i;
  } cq_iq_t;

  typedef struct packed {
    logic signed [DIFF_W-1:0] q;
    logic signed [DIFF_W-1:0] i;
  } diff_iq_t;

  typedef struct packed {
    logic signed [SUM_W-1:0] q;
    logic signed [SUM_W-1:0] i;
  } sum_iq_t;

  typedef struct packed {
    logic signed [CHIP_W-1:0] q;
    logic signed [CHIP_W-1:0] i;
  } chip_iq_t;

  typedef struct packed {
    logic signed [ROW_VALUE_W-1:0] q;
    logic signed [ROW_VALUE_W-1:0] i;
  } row_iq_t;

  typedef struct packed {
    logic signed [TIMING_SUM_W-1:0] q;
    logic signed [TIMING_SUM_W-1:0] i;
  } timing_sum_iq_t;

  typedef row_iq_t [ROWS-1:0] rows_t;
  typedef chip_iq_t [CHIPS-1:0] chip_block_t;

  // ring word, one per filtered sample
  typedef struct packed {
    cq_iq_t cq;
    logic [SQUARE_W-1:0] square;
  } ring_word_t;

  // phase memory word
  typedef struct packed {
    cq_iq_t  last;
    cq_iq_t  ring_old;
    sum_iq_t sum;
  } phase_word_t;

  // control states, as read in STATUS
  typedef enum logic [STATE_W-1:0] {
    STATE_IDLE     = 3'd0,
    STATE_SEARCH   = 3'd1,
    STATE_ACQUIRE  = 3'd2,
    STATE_PULL_IN  = 3'd3,
    STATE_ESTIMATE = 3'd4,
    STATE_MARKER   = 3'd5,
    STATE_PAYLOAD  = 3'd6
  } dm_state_e;

  typedef enum logic [1:0] {
    SYMBOL_PULL_IN,
    SYMBOL_ESTIMATE,
    SYMBOL_MARKER,
    SYMBOL_PAYLOAD
  } dm_symbol_kind_e;

  // one gain m / 2^s
  typedef struct packed {
    logic [GAIN_SHIFT_W-1:0] shift;
    logic [GAIN_MANT_W-1:0]  mant;
  } dm_gain_t;

  typedef struct packed {
    dm_gain_t ki;
    dm_gain_t kp;
  } dm_loop_gains_t;

  // configuration sampled at detection
  typedef struct packed {
    burst_syms_t burst_syms;
    logic code_slot;
    logic [PRE_REPS_W-1:0] pre_reps;
    logic [REPS_W-1:0] pull_reps;
    logic [REPS_W-1:0] amp_reps;
    dm_loop_gains_t timing_acq;
    dm_loop_gains_t timing_trk;
    dm_loop_gains_t carrier_acq;
    dm_loop_gains_t carrier_trk;
  } dm_burst_cfg_t;

  // front end to detector and timing, one filtered sample
  typedef struct packed {
    logic valid;
    sample_index_t index;
    filt_iq_t value;
  } dm_sample_t;

  // detector to control, a crossing in SEARCH
  typedef struct packed {
    logic valid;
    sample_index_t index;
  } dm_cross_t;

  // detector to control, at the end of a peak window
  typedef struct packed {
    logic valid;
    sample_index_t peak_index;
    logic signed [1:0] quarter;
    sum_iq_t sum;
    det_corr_iq_t corr;
  } dm_peak_t;

  // control to timing, on-time instant of the first PULL_IN chip
  typedef struct packed {
    logic valid;
    sample_index_t start_index;
    logic signed [1:0] quarter;
  } dm_timing_start_t;

  // one chip strobe, on-time and half-chip samples
  typedef struct packed {
    logic valid;
    sample_index_t sample;
    logic [CHIP_INDEX_W-1:0] chip;
    chip_iq_t on_time;
    chip_iq_t half;
  } dm_chip_t;

  // control to correlator at c0, carried with the symbol
  typedef struct packed {
    dm_symbol_kind_e kind;
    burst_syms_t index;
    logic last;
    logic code_slot;
  } dm_symbol_info_t;

  // correlator to decision and output, rows held from c7
  typedef struct packed {
    logic valid;
    dm_symbol_info_t info;
  } dm_symbol_t;

  typedef struct packed {
    logic valid;
    row_t row;
  } dm_winner_t;

  typedef struct packed {
    logic valid;
    timing_sum_iq_t sum;
  } dm_timing_sum_t;

  // error of one symbol, tracking gains from MARKER on
  typedef struct packed {
    logic valid;
    logic tracking;
    logic signed [LOOP_ERROR_W-1:0] value;
  } dm_loop_error_t;

  // decision to carrier and timing, end of ACQUIRE's jobs
  typedef struct packed {
    logic valid;
    logic signed [FREQ_EST_W-1:0] freq_est;
    logic [MAGNITUDE_W-1:0] sum_magnitude;
    logic signed [CARRIER_FREQ_W-1:0] freq;
    logic [CARRIER_PHASE_W-1:0] phase;
    logic [TIMING_SCALE_W-1:0] timing_scale;
  } dm_acquire_t;

  // decision to control, after the last ESTIMATE repetition
  typedef struct packed {
    logic valid;
    logic pass;
    logic signed [Z_SUM_W-1:0] z_i;
    logic signed [Z_SUM_W-1:0] z_q;
    logic [AMPLITUDE_W-1:0] amplitude;
    logic [NOISE_W-1:0] noise_sum;
    logic [GAIN_W-1:0] gain;
  } dm_estimate_t;

  // control observation, the end of a burst
  typedef enum logic [1:0] {
    END_PAYLOAD,
    END_SIGNAL_TEST,
    END_TIMEOUT
  } dm_end_e;

  typedef struct packed {
    logic valid;
    dm_end_e cause;
    logic [PRE_REPS_W:0] marker_rep;
    sample_index_t sample;
  } dm_burst_end_t;

  // correlator to control, the marker test of a MARKER repetition
  typedef struct packed {
    logic valid;
    logic found;
  } dm_marker_t;

  // output beat
  typedef struct packed {
    logic last;
    logic user;
    metric_t [ROWS-1:0] metrics;
  } dm_beat_t;

  localparam metric_t [ROWS-1:0] STAND_IN_METRICS = {ROWS{METRIC_W'(METRIC_OFFSET)}};

  // entry of the Sylvester Hadamard matrix, 1 for -1
  function automatic logic hadamard_negative(row_t row, logic [CHIP_INDEX_W-1:0] chip);
    return ^(row & chip);
  endfunction

  // repetition sum rule of the four repetition registers
  function automatic logic reps_ok(logic [PRE_REPS_W-1:0] pre_reps, logic [REPS_W-1:0] det_reps,
                                   logic [REPS_W-1:0] pull_reps, logic [REPS_W-1:0] amp_reps);
    return 32'(pre_reps) >= 32'(det_reps) + 32'(pull_reps) + 32'(amp_reps) + REPS_SLACK;
  endfunction

endpackage
