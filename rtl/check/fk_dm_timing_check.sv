module fk_dm_timing_check
  import fk_dm_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    running_q,
    input logic                    strobe_s5,
    input logic                    update_valid_q,
    input logic                    decide_valid,
    input logic [CHIP_INDEX_W-1:0] chip_q,
    input logic                    sample_valid
);

  default clocking cb @(posedge clk);
  endclocking

  // the disable condition samples the asynchronous reset on purpose
  // verilator lint_off SYNCASYNCNET

  a_strobe_running :
  assert property (disable iff (!rst_n) strobe_s5 |-> running_q && sample_valid);

  // an error arrives once a repetition, between two chip 63 strobes
  a_error_once :
  assert property (disable iff (!rst_n) decide_valid |-> !update_valid_q);

  a_error_not_at_boundary :
  assert property (disable iff (!rst_n) decide_valid |-> !(strobe_s5 && (chip_q == CHIP_INDEX_W'(CHIPS - 1))));

endmodule

bind fk_dm_timing fk_dm_timing_check u_dm_timing_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .running_q     (running_q),
    .strobe_s5     (strobe_s5),
    .update_valid_q(update_valid_q),
    .decide_valid  (decide_timing_error_c26.valid),
    .chip_q        (chip_q),
    .sample_valid  (front_all_sample_s5.valid)
);
