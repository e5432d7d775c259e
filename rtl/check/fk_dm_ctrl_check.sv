module fk_dm_ctrl_check
  import fk_dm_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           ports_open,
    input logic                           psel,
    input logic                           penable,
    input logic                           pwrite,
    input logic          [APB_DATA_W-1:0] prdata,
    input logic                           pready,
    input logic                           pslverr,
    input dm_state_e                      state_q,
    input logic                           restart,
    input logic                           detection,
    input logic                           burst_done,
    input logic                           in_burst,
    input logic                           ending,
    input logic                           timing_start,
    input logic          [  PRE_REPS_W:0] rep_q,
    input burst_syms_t                    payload_count_q,
    input dm_burst_cfg_t                  config_q,
    input dm_burst_cfg_t                  regs_config,
    input logic          [    REPS_W-1:0] det_reps,
    input logic          [  THRESH_W-1:0] thresh,
    input logic                           last_chip
);

  localparam int unsigned SYMBOLS_W = PRE_REPS_W + BURST_SYMS_W + 1;

  typedef logic [SYMBOLS_W-1:0] symbols_t;


  default clocking cb @(posedge clk);
  endclocking

  // the design resets asynchronously and the checks sample the same net
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  function automatic logic legal_step(dm_state_e from, dm_state_e to);
    case (from)
      STATE_IDLE: return to == STATE_SEARCH;
      STATE_SEARCH: return to inside {STATE_IDLE, STATE_ACQUIRE};
      STATE_ACQUIRE: return to == STATE_PULL_IN;
      STATE_PULL_IN: return to == STATE_ESTIMATE;
      STATE_ESTIMATE: return to == STATE_MARKER;
      STATE_MARKER: return to inside {STATE_PAYLOAD, STATE_SEARCH, STATE_IDLE};
      STATE_PAYLOAD: return to inside {STATE_SEARCH, STATE_IDLE};
      default: return 1'b0;
    endcase
  endfunction

  // APB slave
  a_ready_in_access :
  assert property (pready |-> psel && penable);

  a_no_wait_state :
  assert property (psel && !penable && ports_open ##1 psel && penable && ports_open |-> pready);

  a_error_with_ready :
  assert property (pslverr |-> pready);

  a_read_data_zero :
  assert property (!pready || pwrite || pslverr |-> prdata == '0);

  a_refused_unchanged :
  assert property (pslverr && pwrite |=> $stable(
      regs_config
  ) && $stable(
      det_reps
  ) && $stable(
      thresh
  ) && !$past(
      restart
  ));

  // state machine
  a_state_legal :
  assert property (state_q != $past(state_q) |-> legal_step($past(state_q), state_q));

  a_state_encoded :
  assert property (state_q inside {STATE_IDLE, STATE_SEARCH, STATE_ACQUIRE, STATE_PULL_IN,
                                   STATE_ESTIMATE, STATE_MARKER, STATE_PAYLOAD});

  a_restart_from_idle :
  assert property (restart |-> state_q == STATE_IDLE ##1 state_q == STATE_SEARCH);

  a_detection_to_acquire :
  assert property (detection |=> state_q == STATE_ACQUIRE);

  a_detection_not_at_end :
  assert property (!(detection && burst_done));

  a_ending_in_burst :
  assert property (ending |-> in_burst);

  a_start_in_acquire :
  assert property (timing_start |-> state_q == STATE_ACQUIRE);

  // a burst not in PAYLOAD ends by the last chip of repetition R + 2
  a_marker_bound :
  assert property (in_burst && state_q != STATE_PAYLOAD |->
                   rep_q <= (PRE_REPS_W + 1)'(config_q.pre_reps) + (PRE_REPS_W + 1)'(MARKER_TIMEOUT_EXTRA + 1));

  // a burst of one symbol runs one repetition past it
  a_payload_bound :
  assert property (state_q == STATE_PAYLOAD |-> payload_count_q < config_q.burst_syms ||
                   payload_count_q == config_q.burst_syms && ending);

  a_burst_back :
  assert property (burst_done |=> state_q inside {STATE_SEARCH, STATE_IDLE});

  // configuration held through a burst
  a_config_held :
  assert property (!detection |=> $stable(config_q));

  a_config_of_detection :
  assert property (detection |=> config_q == $past(regs_config));

  // back to SEARCH or IDLE by the last chip of symbol N - 1, or of repetition R + 2 when the
  // burst never reaches PAYLOAD
  logic searching;
  symbols_t symbols;

  assign searching = state_q inside {STATE_IDLE, STATE_SEARCH};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbols <= '0;
    end else if (detection) begin
      symbols <= '0;
    end else if (in_burst && last_chip) begin
      symbols <= symbols + 1'b1;
    end
  end

  a_burst_ends :
  assert property (!searching |-> symbols < symbols_t'(config_q.pre_reps) + symbols_t'(2) +
                   symbols_t'(config_q.burst_syms));

  a_false_detection_ends :
  assert property (!searching && state_q != STATE_PAYLOAD |->
                   symbols < symbols_t'(config_q.pre_reps) + symbols_t'(3));

endmodule

bind fk_dm_ctrl fk_dm_ctrl_check u_dm_ctrl_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .ports_open     (ports_open),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .prdata         (prdata),
    .pready         (pready),
    .pslverr        (pslverr),
    .state_q        (state_q),
    .restart        (restart),
    .detection      (detection),
    .burst_done     (burst_done),
    .in_burst       (in_burst),
    .ending         (ctrl_timing_ending),
    .timing_start   (ctrl_timing_start.valid),
    .rep_q          (rep_q),
    .payload_count_q(payload_count_q),
    .config_q       (config_q),
    .regs_config    (regs_config),
    .det_reps       (ctrl_detect_det_reps),
    .thresh         (ctrl_detect_thresh),
    .last_chip      (last_chip)
);
