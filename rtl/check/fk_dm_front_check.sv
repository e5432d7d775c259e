module fk_dm_front_check
  import fk_dm_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             ports_open,
    input logic             ctrl_all_restart,
    input logic             s_axis_tvalid,
    input logic             s_axis_tready,
    input logic       [2:0] fill_q,
    input dm_sample_t       front_all_sample_s5
);

  localparam int signed FILT_MAX = (1 << (FILT_W - 1)) - 1;

  logic accept;
  logic produce;
  logic seen_q;
  sample_index_t last_index_q;

  assign accept  = s_axis_tvalid && s_axis_tready && !ctrl_all_restart;
  assign produce = accept && (fill_q == 3'(MF_HALF));

  // numbering since the last restart
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
      last_index_q <= '0;
    end else begin
      if (front_all_sample_s5.valid) begin
        a_index_step :
        assert (front_all_sample_s5.index == (seen_q ? last_index_q + sample_index_t'(1) : '0));
        last_index_q <= front_all_sample_s5.index;
      end
      if (ctrl_all_restart) begin
        seen_q <= 1'b0;
      end else if (front_all_sample_s5.valid) begin
        seen_q <= 1'b1;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // the disable condition samples the asynchronous reset on purpose
  // verilator lint_off SYNCASYNCNET

  a_ready_open :
  assert property (s_axis_tready == ports_open);

  a_sample_from_input :
  assert property (disable iff (!rst_n) front_all_sample_s5.valid |-> $past(produce, FRONT_DEPTH));

  a_sample_delivered :
  assert property (disable iff (!rst_n)
    produce ##1 !ctrl_all_restart [* FRONT_DEPTH - 1] |=> front_all_sample_s5.valid);

  a_value_range :
  assert property (disable iff (!rst_n) front_all_sample_s5.valid |->
    (int'(front_all_sample_s5.value.i) >= -FILT_MAX) && (int'(front_all_sample_s5.value.q) >= -FILT_MAX));

endmodule

bind fk_dm_front fk_dm_front_check u_dm_front_check (
    .clk                (clk),
    .rst_n              (rst_n),
    .ports_open         (ports_open),
    .ctrl_all_restart   (ctrl_all_restart),
    .s_axis_tvalid      (s_axis_tvalid),
    .s_axis_tready      (s_axis_tready),
    .fill_q             (fill_q),
    .front_all_sample_s5(front_all_sample_s5)
);
