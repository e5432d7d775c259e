module fk_dm_out_check
  import fk_dm_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     ports_open,
    input logic                     m_axis_tvalid,
    input logic                     m_axis_tready,
    input logic [        OUT_W-1:0] m_axis_tdata,
    input logic [              0:0] m_axis_tuser,
    input logic                     m_axis_tlast,
    input logic [    PENDING_W-1:0] pending_q,
    input logic                     commit,
    input logic                     overflow,
    input logic                     stand_in_owed_q,
    input logic                     write_start,
    input logic [BUFFER_SLOT_W-1:0] write_slot_q,
    input logic                     write_en,
    input logic                     read_en,
    input logic [BUFFER_SLOT_W-1:0] read_slot_q,
    input logic [ BUFFER_BEATS-1:0] slot_complete_q,
    input logic                     decide_c16
);

  default clocking cb @(posedge clk);
  endclocking

  // the design resets asynchronously and the checks sample the same net
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // output stream
  a_valid_held :
  assert property (m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);

  a_data_stable :
  assert property (m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tlast
  ));

  a_closed :
  assert property (!ports_open |-> !m_axis_tvalid);

  // buffer occupancy
  a_pending_range :
  assert property (pending_q <= PENDING_W'(BUFFER_BEATS));

  a_pending_not_empty_on_accept :
  assert property (m_axis_tvalid |-> pending_q != '0);

  a_overflow_when_full :
  assert property (overflow |-> decide_c16 && (pending_q == PENDING_W'(BUFFER_BEATS) ||
                                                stand_in_owed_q));

  a_no_commit_while_owed :
  assert property (commit |-> !stand_in_owed_q);

  // a slot is written only after its last read, and the two ports never share a slot
  a_write_free_slot :
  assert property (write_start |-> !slot_complete_q[write_slot_q]);

  a_ports_apart :
  assert property (write_en && read_en |-> write_slot_q != read_slot_q);

endmodule

bind fk_dm_out fk_dm_out_check u_dm_out_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .ports_open     (ports_open),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready),
    .m_axis_tdata   (m_axis_tdata),
    .m_axis_tuser   (m_axis_tuser),
    .m_axis_tlast   (m_axis_tlast),
    .pending_q      (pending_q),
    .commit         (commit),
    .overflow       (overflow),
    .stand_in_owed_q(stand_in_owed_q),
    .write_start    (write_start),
    .write_slot_q   (write_slot_q),
    .write_en       (write_en),
    .read_en        (read_en),
    .read_slot_q    (read_slot_q),
    .slot_complete_q(slot_complete_q),
    .decide_c16     (decide_c16)
);
