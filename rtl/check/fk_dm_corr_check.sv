module fk_dm_corr_check
  import fk_dm_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    chip_valid,
    input logic [CHIP_INDEX_W-1:0] chip_index,
    input logic                    winner_valid,
    input logic                    rows_valid,
    input logic                    timing_sum_valid,
    input logic                    start_c0,
    input logic [             6:0] cycle_q,
    input logic                    marker_test,
    input dm_marker_t              marker,
    input dm_symbol_kind_e         kind_q
);

  default clocking cb @(posedge clk);
  endclocking

  // the design resets asynchronously and the checks sample the same net
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // chips come in order, a symbol at a time
  logic [CHIP_INDEX_W-1:0] next_chip_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_chip_q <= '0;
    end else if (chip_valid) begin
      next_chip_q <= chip_index + 1'b1;
    end
  end

  a_chip_order :
  assert property (chip_valid |-> chip_index == next_chip_q);

  // a symbol starts only after the jobs of the one before, and symbols are at least 127 cycles apart
  a_start_idle :
  assert property (start_c0 |-> cycle_q == '0);

  a_start_budget :
  assert property (start_c0 |-> ##1 !start_c0 [* SYMBOL_CYCLES_MIN - 1]);

  // schedule
  a_rows_at_c7 :
  assert property (rows_valid |-> $past(start_c0, ROWS_VALID_CYCLE));

  a_winner_at_c15 :
  assert property (winner_valid |-> cycle_q == 7'(WINNER_CYCLE));

  a_sum_at_c23 :
  assert property (timing_sum_valid |-> $past(winner_valid, 8));

  // one marker test result at c1 for each symbol sent with the test, and a
  // symbol that passes is latched as payload
  a_marker_at_c1 :
  assert property (marker.valid == ($past(start_c0) && $past(marker_test)));

  a_marker_found_valid :
  assert property (marker.found |-> marker.valid);

  a_marker_found_payload :
  assert property (marker.found |-> kind_q == SYMBOL_PAYLOAD);

endmodule

bind fk_dm_corr fk_dm_corr_check u_dm_corr_check (
    .clk             (clk),
    .rst_n           (rst_n),
    .chip_valid      (carrier_corr_chip_s14.valid),
    .chip_index      (carrier_corr_chip_s14.chip),
    .winner_valid    (decide_corr_winner_c15.valid),
    .rows_valid      (corr_all_symbol_c7.valid),
    .timing_sum_valid(corr_decide_timing_sum_c23.valid),
    .start_c0        (start_c0),
    .cycle_q         (cycle_q),
    .marker_test     (ctrl_corr_marker_test),
    .marker          (corr_ctrl_marker_c1),
    .kind_q          (info_q.kind)
);
