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
    input logic                     decide_c16,
    input burst_syms_t              symbol_index,
    input logic                     symbol_last,
    input logic                     symbol_slot,
    input logic [        OUT_W-1:0] metrics,
    input logic                     write_start_stand_in
);

  localparam int unsigned QUEUE_W = PENDING_W + 1;
  localparam logic [OUT_W-1:0] STAND_IN_DATA = OUT_W'(STAND_IN_METRICS);

  typedef logic [QUEUE_W-1:0] queue_t;
  typedef logic [BUFFER_SLOT_W-1:0] place_t;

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

  // truncation rule on a count of written and accepted beats
  logic accept;
  logic new_burst;
  logic dropped;
  logic full;
  logic dropping;
  logic owed;
  burst_syms_t owed_index;
  logic owed_slot;
  queue_t queued;

  assign accept = m_axis_tvalid && m_axis_tready;
  assign new_burst = symbol_index == '0;
  assign dropped = decide_c16 && dropping && !new_burst;
  assign full = queued == queue_t'(BUFFER_BEATS) || owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropping <= 1'b0;
      owed <= 1'b0;
      owed_index <= '0;
      owed_slot <= 1'b0;
      queued <= '0;
    end else begin
      if (decide_c16 && (new_burst || (!dropped && full))) begin
        dropping <= !dropped && full;
      end
      if (decide_c16 && !dropped && full && !new_burst) begin
        owed <= 1'b1;
        owed_index <= symbol_index;
        owed_slot <= symbol_slot;
      end else if (write_start_stand_in) begin
        owed <= 1'b0;
      end
      queued <= queued + queue_t'(commit) + queue_t'(write_start_stand_in) - queue_t'(accept);
    end
  end

  a_overflow_rule :
  assert property (overflow == (decide_c16 && !dropped && full));

  a_commit_rule :
  assert property (commit == (decide_c16 && !dropped && !full));

  a_stand_in_owed :
  assert property (write_start_stand_in |-> owed && queued < queue_t'(BUFFER_BEATS));

  a_stand_in_prompt :
  assert property (not ((owed && queued < queue_t'(BUFFER_BEATS) && !write_start_stand_in)
                        [* BEAT_WORDS + 2]));

  a_accept_written :
  assert property (accept |-> queued != '0);

  a_queued_pending :
  assert property (queued == queue_t'(pending_q));

  // beats in the order written, each at its symbol index in the frame, tlast on symbol N - 1
  // or on the stand-in
  logic [OUT_W-1:0] expect_data[BUFFER_BEATS];
  logic [BUFFER_BEATS-1:0] expect_last;
  logic [BUFFER_BEATS-1:0] expect_user;
  burst_syms_t expect_index[BUFFER_BEATS];
  place_t head;
  place_t tail;
  burst_syms_t out_position;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      out_position <= '0;
    end else begin
      if (commit || write_start_stand_in) begin
        expect_data[tail] <= commit ? metrics : STAND_IN_DATA;
        expect_last[tail] <= commit ? symbol_last : 1'b1;
        expect_user[tail] <= commit ? symbol_slot : owed_slot;
        expect_index[tail] <= commit ? symbol_index : owed_index;
        tail <= tail + 1'b1;
      end
      if (accept) begin
        head <= head + 1'b1;
        out_position <= m_axis_tlast ? '0 : out_position + 1'b1;
      end
    end
  end

  a_beat_data :
  assert property (accept |-> m_axis_tdata == expect_data[head]);

  a_beat_last :
  assert property (accept |-> m_axis_tlast == expect_last[head]);

  a_beat_user :
  assert property (accept |-> m_axis_tuser == expect_user[head]);

  a_beat_index :
  assert property (accept |-> out_position == expect_index[head]);

endmodule

bind fk_dm_out fk_dm_out_check u_dm_out_check (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ports_open          (ports_open),
    .m_axis_tvalid       (m_axis_tvalid),
    .m_axis_tready       (m_axis_tready),
    .m_axis_tdata        (m_axis_tdata),
    .m_axis_tuser        (m_axis_tuser),
    .m_axis_tlast        (m_axis_tlast),
    .pending_q           (pending_q),
    .commit              (commit),
    .overflow            (overflow),
    .stand_in_owed_q     (stand_in_owed_q),
    .write_start         (write_start),
    .write_slot_q        (write_slot_q),
    .write_en            (write_en),
    .read_en             (read_en),
    .read_slot_q         (read_slot_q),
    .slot_complete_q     (slot_complete_q),
    .decide_c16          (decide_c16),
    .symbol_index        (info_q.index),
    .symbol_last         (info_q.last),
    .symbol_slot         (info_q.code_slot),
    .metrics             (metrics_q),
    .write_start_stand_in(write_start_stand_in)
);
