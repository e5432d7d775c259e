module fk_dm_decide_check
  import fk_dm_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              start_c7,
    input logic [       6:0] cycle_q,
    input logic              payload,
    input logic              peak_valid,
    input logic              winner_valid,
    input row_t              winner_row,
    input logic              timing_sum_valid,
    input logic              timing_error_valid,
    input logic              carrier_error_valid,
    input logic              cordic_start,
    input logic              cordic_busy,
    input logic              divide_start,
    input logic              divide_busy,
    input logic              estimate_done,
    input logic [GAIN_W-1:0] gain
);

  default clocking cb @(posedge clk);
  endclocking

  // the design resets asynchronously and the checks sample the same net
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // every job of a symbol ends before the next one's rows, 127 cycles on
  a_symbol_budget :
  assert property (start_c7 |-> cycle_q == '0);

  a_symbol_spacing :
  assert property (start_c7 |-> ##1 !start_c7 [* SYMBOL_CYCLES_MIN - 1]);

  // the shared CORDIC and divider take one job at a time
  a_cordic_free :
  assert property (cordic_start |-> !cordic_busy);

  a_divider_free :
  assert property (divide_start |-> !divide_busy);

  // acquisition never meets the jobs of a symbol
  a_peak_idle :
  assert property (peak_valid |-> cycle_q == '0 && !cordic_busy && !divide_busy);

  // schedule of the results
  a_winner_row_zero :
  assert property (winner_valid && !payload |-> winner_row == '0);

  a_timing_error_c26 :
  assert property (timing_error_valid |-> cycle_q == 7'(TIMING_ERROR_CYCLE) && $past(
      timing_sum_valid, TIMING_ERROR_CYCLE - WINNER_CYCLE - 8
  ));

  a_phase_error_c33 :
  assert property (carrier_error_valid |-> cycle_q == 7'(PHASE_ERROR_CYCLE));

  // G changes only with a new estimate
  a_gain_held :
  assert property (!$stable(gain) |-> estimate_done);

endmodule

bind fk_dm_decide fk_dm_decide_check u_dm_decide_check (
    .clk                (clk),
    .rst_n              (rst_n),
    .start_c7           (start_c7),
    .cycle_q            (cycle_q),
    .payload            (payload),
    .peak_valid         (detect_all_peak_s15.valid),
    .winner_valid       (decide_corr_winner_c15.valid),
    .winner_row         (decide_corr_winner_c15.row),
    .timing_sum_valid   (corr_decide_timing_sum_c23.valid),
    .timing_error_valid (decide_timing_error_c26.valid),
    .carrier_error_valid(decide_carrier_error_c33.valid),
    .cordic_start       (cordic_start),
    .cordic_busy        (cordic_busy),
    .divide_start       (divide_start),
    .divide_busy        (divide_busy),
    .estimate_done      (estimate_done_q),
    .gain               (decide_out_gain)
);
