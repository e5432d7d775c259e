module fk_dm_carrier_check
  import fk_dm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic restart,
    input logic strobe_s10,
    input logic last_chip_s10,
    input logic update_valid_q,
    input logic error_valid,
    input logic acquire_valid
);

  default clocking cb @(posedge clk);
  endclocking

  // the disable condition samples the asynchronous reset on purpose
  // verilator lint_off SYNCASYNCNET

  // an error arrives once a repetition, between two chip 63 strobes
  a_error_once :
  assert property (disable iff (!rst_n) error_valid |-> !update_valid_q);

  a_error_not_at_boundary :
  assert property (disable iff (!rst_n) error_valid |-> !(strobe_s10 && last_chip_s10));

  // the pipeline keeps its chips through a restart, so none may enter with it
  a_restart_no_strobe :
  assert property (disable iff (!rst_n) restart |-> !strobe_s10);

  a_acquire_alone :
  assert property (disable iff (!rst_n) acquire_valid |-> !strobe_s10 && !error_valid);

endmodule

bind fk_dm_carrier fk_dm_carrier_check u_dm_carrier_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .restart       (restart),
    .strobe_s10    (strobe_s10),
    .last_chip_s10 (last_chip_s10),
    .update_valid_q(update_valid_q),
    .error_valid   (decide_carrier_error_c33.valid),
    .acquire_valid (decide_all_acquire.valid)
);
