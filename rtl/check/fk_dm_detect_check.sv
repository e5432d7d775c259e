module fk_dm_detect_check
  import fk_dm_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            ctrl_all_restart,
    input logic                            ctrl_detect_search,
    input logic                            ctrl_detect_received_end,
    input logic                            valid_s7,
    input logic                            valid_s9,
    input logic                            valid_s11,
    input logic                            valid_s14,
    input logic                            threshold_s14,
    input sample_index_t                   index_s7,
    input logic          [RING_ADDR_W-1:0] ring_wr_addr,
    input logic          [     REPS_W-1:0] det_reps_q,
    input dm_cross_t                       detect_ctrl_cross_s15,
    input logic                            peak_valid_s15,
    input sample_index_t                   peak_index_s15
);

  logic open_q;
  sample_index_t cross_index_q;
  sample_index_t peak_offset;

  assign peak_offset = peak_index_s15 - cross_index_q;

  // detection to estimates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      cross_index_q <= '0;
    end else if (ctrl_all_restart) begin
      open_q <= 1'b0;
    end else begin
      if (detect_ctrl_cross_s15.valid) begin
        a_cross_closed : assert (!open_q);
        open_q <= 1'b1;
        cross_index_q <= detect_ctrl_cross_s15.index;
      end
      if (peak_valid_s15) begin
        a_peak_open : assert (open_q && !detect_ctrl_cross_s15.valid);
        a_peak_in_window : assert (32'(peak_offset) < PEAK_WINDOW);
        open_q <= 1'b0;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // the disable condition samples the asynchronous reset on purpose
  // verilator lint_off SYNCASYNCNET

  a_cross_tested :
  assert property (disable iff (!rst_n) detect_ctrl_cross_s15.valid |-> $past(
      valid_s14 && threshold_s14 && ctrl_detect_search
  ));

  // the end sample is in cycle 11 at a received end
  a_end_on_sample :
  assert property (disable iff (!rst_n) ctrl_detect_received_end |-> valid_s11);

  a_det_reps_range :
  assert property (disable iff (!rst_n) det_reps_q != '0);

  // the two-port macros have no collision logic
  a_ring_no_collision :
  assert property (disable iff (!rst_n) (valid_s7 && valid_s9) |->
    (RING_ADDR_W'(index_s7 - sample_index_t'(PHASES * 32'(det_reps_q))) != ring_wr_addr));

endmodule

bind fk_dm_detect fk_dm_detect_check u_dm_detect_check (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .ctrl_all_restart        (ctrl_all_restart),
    .ctrl_detect_search      (ctrl_detect_search),
    .ctrl_detect_received_end(ctrl_detect_received_end),
    .valid_s7                (valid_s7),
    .valid_s9                (valid_s9),
    .valid_s11               (valid_s11),
    .valid_s14               (valid_s14),
    .threshold_s14           (threshold_s14),
    .index_s7                (index_s7),
    .ring_wr_addr            (index_s9[RING_ADDR_W-1:0]),
    .det_reps_q              (det_reps_q),
    .detect_ctrl_cross_s15   (detect_ctrl_cross_s15),
    .peak_valid_s15          (peak_valid_s15),
    .peak_index_s15          (peak_index_s15)
);
