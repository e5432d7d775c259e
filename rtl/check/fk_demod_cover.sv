// the checker reads parts of the ports and of the shared structs
/* verilator lint_off UNUSEDSIGNAL */
module fk_demod_cover
  import fk_dm_pkg::*;
(
    input logic                             clk,
    input logic                             rst_sync_n,
    input logic            [APB_ADDR_W-1:0] paddr,
    input logic                             psel,
    input logic                             penable,
    input logic                             pwrite,
    input logic            [APB_DATA_W-1:0] pwdata,
    input logic            [           3:0] pstrb,
    input logic                             pready,
    input logic                             pslverr,
    input dm_state_e                        ctrl_state,
    input logic                             ctrl_all_restart,
    input dm_timing_start_t                 ctrl_timing_start,
    input dm_burst_end_t                    ctrl_burst_end,
    input dm_chip_t                         timing_all_chip_s10,
    input dm_symbol_t                       corr_all_symbol_c7,
    input logic                             out_ctrl_overflow
);

  localparam int unsigned WORD_W = APB_ADDR_W - 2;
  localparam int unsigned CAUSES = 16;

  // refusal causes, one bit each
  localparam int unsigned R_UNMAPPED = 0;
  localparam int unsigned R_READ_ONLY = 1;
  localparam int unsigned R_STROBE = 2;
  localparam int unsigned R_RESERVED = 3;
  localparam int unsigned R_BURST_SYMS_ZERO = 4;
  localparam int unsigned R_BURST_SYMS_ABOVE = 5;
  localparam int unsigned R_DET_REPS_ZERO = 6;
  localparam int unsigned R_PULL_REPS_ZERO = 7;
  localparam int unsigned R_AMP_REPS_ZERO = 8;
  localparam int unsigned R_SUM_PRE = 9;
  localparam int unsigned R_SUM_DET = 10;
  localparam int unsigned R_SUM_PULL = 11;
  localparam int unsigned R_SUM_AMP = 12;
  localparam int unsigned R_DET_REPS_ENABLED = 13;
  localparam int unsigned R_ENABLE_RUNNING = 14;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [CAUSES-1:0] causes_t;

  logic in_reset;
  assign in_reset = !rst_sync_n;

  function automatic word_t word_of(logic [APB_ADDR_W-1:0] address);
    return address[APB_ADDR_W-1:2];
  endfunction

  // words of the package's register addresses
  localparam word_t W_ID = word_of(ADDR_ID);
  localparam word_t W_CTRL = word_of(ADDR_CTRL);
  localparam word_t W_BURST_SYMS = word_of(ADDR_BURST_SYMS);
  localparam word_t W_CODE_SLOT = word_of(ADDR_CODE_SLOT);
  localparam word_t W_PRE_REPS = word_of(ADDR_PRE_REPS);
  localparam word_t W_DET_REPS = word_of(ADDR_DET_REPS);
  localparam word_t W_PULL_REPS = word_of(ADDR_PULL_REPS);
  localparam word_t W_AMP_REPS = word_of(ADDR_AMP_REPS);
  localparam word_t W_THRESH = word_of(ADDR_THRESH);
  localparam word_t W_TIMING_ACQ = word_of(ADDR_TIMING_ACQ);
  localparam word_t W_TIMING_TRK = word_of(ADDR_TIMING_TRK);
  localparam word_t W_CARRIER_ACQ = word_of(ADDR_CARRIER_ACQ);
  localparam word_t W_CARRIER_TRK = word_of(ADDR_CARRIER_TRK);
  localparam word_t W_STATUS = word_of(ADDR_STATUS);
  localparam word_t W_GAIN = word_of(ADDR_GAIN);
  localparam word_t W_DETECTS = word_of(ADDR_DETECTS);
  localparam word_t W_OVERFLOWS = word_of(ADDR_OVERFLOWS);

  // register map of the interface chapter
  function automatic logic word_mapped(word_t word);
    return word <= W_CARRIER_TRK || (word >= W_STATUS && word <= W_GAIN) ||
        (word >= W_DETECTS && word <= W_OVERFLOWS);
  endfunction

  function automatic logic word_read_only(word_t word);
    return word == W_ID || word >= W_STATUS;
  endfunction

  function automatic logic [APB_DATA_W-1:0] field_mask(word_t word);
    case (word)
      W_CTRL, W_CODE_SLOT: return 32'h1;
      W_BURST_SYMS: return 32'h3FF;
      W_PRE_REPS: return 32'h3F;
      W_DET_REPS, W_PULL_REPS, W_AMP_REPS: return 32'hF;
      W_THRESH: return 32'hFFFF;
      W_TIMING_ACQ, W_TIMING_TRK, W_CARRIER_ACQ, W_CARRIER_TRK: return 32'h1F0F_1F0F;
      default: return '0;
    endcase
  endfunction

  function automatic logic sum_short(int unsigned pre, int unsigned det, int unsigned pull,
                                     int unsigned amp);
    return pre < det + pull + amp + REPS_SLACK;
  endfunction

  // APB writes as they complete
  logic write_done;
  logic write_taken;
  word_t word;
  logic [APB_DATA_W-1:0] field;

  assign write_done = psel && penable && pready && pwrite;
  assign write_taken = write_done && !pslverr;
  assign word = word_of(paddr);
  assign field = pwdata & field_mask(word);

  // copies of the registers that the rules read, from the writes taken
  logic enable_q;
  logic [PRE_REPS_W-1:0] pre_reps_q;
  logic [REPS_W-1:0] det_reps_q;
  logic [REPS_W-1:0] pull_reps_q;
  logic [REPS_W-1:0] amp_reps_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      enable_q <= 1'b0;
      pre_reps_q <= PRE_REPS_W'(PRE_REPS_DEFAULT);
      det_reps_q <= REPS_W'(DET_REPS_DEFAULT);
      pull_reps_q <= REPS_W'(PULL_REPS_DEFAULT);
      amp_reps_q <= REPS_W'(AMP_REPS_DEFAULT);
    end else if (write_taken) begin
      case (word)
        W_CTRL: enable_q <= pwdata[0];
        W_PRE_REPS: pre_reps_q <= pwdata[PRE_REPS_W-1:0];
        W_DET_REPS: det_reps_q <= pwdata[REPS_W-1:0];
        W_PULL_REPS: pull_reps_q <= pwdata[REPS_W-1:0];
        W_AMP_REPS: amp_reps_q <= pwdata[REPS_W-1:0];
        default: ;
      endcase
    end
  end

  // every rule that refuses the write in completion
  causes_t causes;
  int unsigned pre;
  int unsigned det;
  int unsigned pull;
  int unsigned amp;

  always_comb begin
    pre = (word == W_PRE_REPS) ? int'(field) : int'(pre_reps_q);
    det = (word == W_DET_REPS) ? int'(field) : int'(det_reps_q);
    pull = (word == W_PULL_REPS) ? int'(field) : int'(pull_reps_q);
    amp = (word == W_AMP_REPS) ? int'(field) : int'(amp_reps_q);

    causes = '0;
    causes[R_UNMAPPED] = !word_mapped(word);
    causes[R_READ_ONLY] = word_mapped(word) && word_read_only(word);
    causes[R_STROBE] = pstrb != 4'hF;
    causes[R_RESERVED] = word_mapped(word) && !word_read_only(word) &&
        (pwdata & ~field_mask(word)) != '0;
    causes[R_BURST_SYMS_ZERO] = word == W_BURST_SYMS && field == '0;
    causes[R_BURST_SYMS_ABOVE] = word == W_BURST_SYMS && field > BURST_SYMS_MAX;
    causes[R_DET_REPS_ZERO] = word == W_DET_REPS && field == '0;
    causes[R_PULL_REPS_ZERO] = word == W_PULL_REPS && field == '0;
    causes[R_AMP_REPS_ZERO] = word == W_AMP_REPS && field == '0;
    causes[R_SUM_PRE] = word == W_PRE_REPS && sum_short(pre, det, pull, amp);
    causes[R_SUM_DET] = word == W_DET_REPS && sum_short(pre, det, pull, amp);
    causes[R_SUM_PULL] = word == W_PULL_REPS && sum_short(pre, det, pull, amp);
    causes[R_SUM_AMP] = word == W_AMP_REPS && sum_short(pre, det, pull, amp);
    causes[R_DET_REPS_ENABLED] = word == W_DET_REPS && enable_q;
    causes[R_ENABLE_RUNNING] = word == W_CTRL && pwdata[0] && !enable_q &&
        ctrl_state != STATE_IDLE;
  end

  function automatic logic refused_for(causes_t all, int unsigned cause);
    return all == causes_t'(1) << cause;
  endfunction

  // interpolator steps between the strobes of consecutive chips
  logic strobe_run_q;
  sample_index_t strobe_sample_q;
  sample_index_t strobe_step;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      strobe_run_q <= 1'b0;
    end else if (ctrl_all_restart || ctrl_timing_start.valid) begin
      strobe_run_q <= 1'b0;
    end else if (timing_all_chip_s10.valid) begin
      strobe_run_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (timing_all_chip_s10.valid) begin
      strobe_sample_q <= timing_all_chip_s10.sample;
    end
  end

  assign strobe_step = timing_all_chip_s10.sample - strobe_sample_q;

  // the symbol whose beat is decided at c16
  dm_symbol_info_t symbol_q;

  always_ff @(posedge clk) begin
    if (corr_all_symbol_c7.valid) begin
      symbol_q <= corr_all_symbol_c7.info;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (in_reset);

  // control states
  c_state_idle :
  cover property (ctrl_state == STATE_IDLE);

  c_state_search :
  cover property (ctrl_state == STATE_SEARCH);

  c_state_acquire :
  cover property (ctrl_state == STATE_ACQUIRE);

  c_state_pull_in :
  cover property (ctrl_state == STATE_PULL_IN);

  c_state_estimate :
  cover property (ctrl_state == STATE_ESTIMATE);

  c_state_marker :
  cover property (ctrl_state == STATE_MARKER);

  c_state_payload :
  cover property (ctrl_state == STATE_PAYLOAD);

  // control transitions
  c_idle_to_search :
  cover property ($past(ctrl_state) == STATE_IDLE && ctrl_state == STATE_SEARCH);

  c_search_to_idle :
  cover property ($past(ctrl_state) == STATE_SEARCH && ctrl_state == STATE_IDLE);

  c_search_to_acquire :
  cover property ($past(ctrl_state) == STATE_SEARCH && ctrl_state == STATE_ACQUIRE);

  c_acquire_to_pull_in :
  cover property ($past(ctrl_state) == STATE_ACQUIRE && ctrl_state == STATE_PULL_IN);

  c_pull_in_to_estimate :
  cover property ($past(ctrl_state) == STATE_PULL_IN && ctrl_state == STATE_ESTIMATE);

  c_estimate_to_marker :
  cover property ($past(ctrl_state) == STATE_ESTIMATE && ctrl_state == STATE_MARKER);

  c_estimate_to_search :
  cover property ($past(ctrl_state) == STATE_ESTIMATE && ctrl_state == STATE_SEARCH);

  c_estimate_to_idle :
  cover property ($past(ctrl_state) == STATE_ESTIMATE && ctrl_state == STATE_IDLE);

  c_marker_to_payload :
  cover property ($past(ctrl_state) == STATE_MARKER && ctrl_state == STATE_PAYLOAD);

  c_marker_to_search :
  cover property ($past(ctrl_state) == STATE_MARKER && ctrl_state == STATE_SEARCH);

  c_marker_to_idle :
  cover property ($past(ctrl_state) == STATE_MARKER && ctrl_state == STATE_IDLE);

  c_payload_to_search :
  cover property ($past(ctrl_state) == STATE_PAYLOAD && ctrl_state == STATE_SEARCH);

  c_payload_to_idle :
  cover property ($past(ctrl_state) == STATE_PAYLOAD && ctrl_state == STATE_IDLE);

  // false detections
  c_false_signal_test :
  cover property (ctrl_burst_end.valid && ctrl_burst_end.cause == END_SIGNAL_TEST);

  c_false_timeout :
  cover property (ctrl_burst_end.valid && ctrl_burst_end.cause == END_TIMEOUT);

  // output overflow
  c_overflow_first :
  cover property (out_ctrl_overflow && symbol_q.index == '0);

  c_overflow_mid_burst :
  cover property (out_ctrl_overflow && symbol_q.index != '0 && !symbol_q.last);

  c_overflow_last :
  cover property (out_ctrl_overflow && symbol_q.index != '0 && symbol_q.last);

  // interpolator skips a filtered sample, or takes one of them in two windows
  c_interpolator_skip :
  cover property (timing_all_chip_s10.valid && strobe_run_q &&
                  strobe_step == sample_index_t'(SAMPLES_PER_CHIP + 1));

  c_interpolator_repeat :
  cover property (timing_all_chip_s10.valid && strobe_run_q &&
                  strobe_step == sample_index_t'(SAMPLES_PER_CHIP - 1));

  // refused writes, each with its rule the only one broken
  c_refuse_unmapped :
  cover property (write_done && pslverr && refused_for(causes, R_UNMAPPED));

  c_refuse_read_only :
  cover property (write_done && pslverr && refused_for(causes, R_READ_ONLY));

  c_refuse_strobe :
  cover property (write_done && pslverr && refused_for(causes, R_STROBE));

  c_refuse_reserved :
  cover property (write_done && pslverr && refused_for(causes, R_RESERVED));

  c_refuse_burst_syms_zero :
  cover property (write_done && pslverr && refused_for(causes, R_BURST_SYMS_ZERO));

  c_refuse_burst_syms_above :
  cover property (write_done && pslverr && refused_for(causes, R_BURST_SYMS_ABOVE));

  c_refuse_det_reps_zero :
  cover property (write_done && pslverr && refused_for(causes, R_DET_REPS_ZERO));

  c_refuse_pull_reps_zero :
  cover property (write_done && pslverr && refused_for(causes, R_PULL_REPS_ZERO));

  c_refuse_amp_reps_zero :
  cover property (write_done && pslverr && refused_for(causes, R_AMP_REPS_ZERO));

  c_refuse_sum_pre :
  cover property (write_done && pslverr && refused_for(causes, R_SUM_PRE));

  c_refuse_sum_det :
  cover property (write_done && pslverr && refused_for(causes, R_SUM_DET));

  c_refuse_sum_pull :
  cover property (write_done && pslverr && refused_for(causes, R_SUM_PULL));

  c_refuse_sum_amp :
  cover property (write_done && pslverr && refused_for(causes, R_SUM_AMP));

  c_refuse_det_reps_enabled :
  cover property (write_done && pslverr && refused_for(causes, R_DET_REPS_ENABLED));

  c_refuse_enable_running :
  cover property (write_done && pslverr && refused_for(causes, R_ENABLE_RUNNING));

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind fk_demod fk_demod_cover u_demod_cover (
    .clk                (clk),
    .rst_sync_n         (rst_sync_n),
    .paddr              (paddr),
    .psel               (psel),
    .penable            (penable),
    .pwrite             (pwrite),
    .pwdata             (pwdata),
    .pstrb              (pstrb),
    .pready             (pready),
    .pslverr            (pslverr),
    .ctrl_state         (ctrl_state),
    .ctrl_all_restart   (ctrl_all_restart),
    .ctrl_timing_start  (ctrl_timing_start),
    .ctrl_burst_end     (ctrl_burst_end),
    .timing_all_chip_s10(timing_all_chip_s10),
    .corr_all_symbol_c7 (corr_all_symbol_c7),
    .out_ctrl_overflow  (out_ctrl_overflow)
);
