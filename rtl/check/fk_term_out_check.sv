module fk_term_out_check
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               ports_open,
    input logic                               m_axis_tvalid,
    input logic                               m_axis_tready,
    input logic        [OUT_W-1:0]            m_axis_tdata,
    input logic        [      0:0]            m_axis_tuser,
    input logic                               m_axis_tlast,
    input frame_info_t                        seq_term_frame,
    input layer_desc_t                        desc_s5,
    input stop_table_t                        term_all_stops,
    input frame_done_t                        term_seq_done,
    input logic        [      1:0][TAU_W-1:0] valid_count,
    input logic        [      1:0][TAU_W-1:0] frame_tau,
    input logic        [      1:0]            held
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

  a_last_with_user :
  assert property (m_axis_tvalid && m_axis_tlast |-> m_axis_tuser[0]);

  a_user_with_last :
  assert property (m_axis_tvalid && m_axis_tuser[0] |-> m_axis_tlast);

  a_closed :
  assert property (!ports_open |-> !m_axis_tvalid);

  a_done_on_status :
  assert property (term_seq_done.valid == (m_axis_tvalid && m_axis_tready && m_axis_tlast));

  // frames in the ring, and their sequence numbers in arrival order
  logic status_accept;
  logic [1:0] frames;
  seq_t [1:0] ring_seq;
  status_word_t status_word;

  assign status_accept = m_axis_tvalid && m_axis_tready && m_axis_tlast;
  assign status_word   = status_word_t'(m_axis_tdata);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frames   <= '0;
      ring_seq <= '0;
    end else begin
      frames <= frames + 2'(seq_term_frame.valid) - 2'(status_accept);
      if (status_accept) begin
        ring_seq[0] <= ring_seq[1];
      end
      if (seq_term_frame.valid) begin
        ring_seq[frames-2'(status_accept)] <= seq_term_frame.seq_num;
      end
    end
  end

  a_done_fields :
  assert property (term_seq_done.valid |-> term_seq_done.code_slot == status_word.code_slot
      && term_seq_done.slot_used == !status_word.err_slot
      && term_seq_done.converged == status_word.converged
      && term_seq_done.error == (status_word.err_len || status_word.err_slot));

  a_status_reserved :
  assert property (m_axis_tvalid && m_axis_tlast |-> status_word.reserved == '0);

  a_error_status :
  assert property (m_axis_tvalid && m_axis_tlast && (status_word.err_len || status_word.err_slot)
      |-> !status_word.converged && status_word.iters == '0 && status_word.term_layer == '0);

  a_ring_two :
  assert property (frames <= 2'd2);

  a_start_free :
  assert property (seq_term_frame.valid |-> frames < 2'd2 && !held[seq_term_frame.tag]);

  a_status_frame :
  assert property (m_axis_tvalid && m_axis_tlast |-> frames != '0);

  a_status_order :
  assert property (m_axis_tvalid && m_axis_tlast |-> status_word.seq_num == ring_seq[0]);

  // stop table and counters per tag
  for (genvar tag = 0; tag < 2; tag++) begin : g_tag
    logic start;
    logic writer;
    logic last_start;
    logic last_writer;
    layer_t last_layer;
    stop_state_t last_stop;

    assign start = seq_term_frame.valid && seq_term_frame.tag == 1'(tag);
    assign writer = layer_live(desc_s5, term_all_stops) && desc_s5.tag == 1'(tag);

    always_ff @(posedge clk) begin
      last_start  <= start;
      last_writer <= writer;
      last_layer  <= desc_s5.layer;
      last_stop   <= term_all_stops[tag];
    end

    a_stop_clear :
    assert property (last_start |-> term_all_stops[tag] == '0);

    a_stop_live :
    assert property (!last_start && term_all_stops[tag] != last_stop |-> last_writer
        && term_all_stops[tag].stopped && term_all_stops[tag].layer == last_layer);

    a_count_tau :
    assert property (valid_count[tag] <= frame_tau[tag]);
  end

  logic unused_frame;
  assign unused_frame = ^{
      seq_term_frame.code_slot,
      seq_term_frame.err_len,
      seq_term_frame.err_slot,
      seq_term_frame.imax,
      seq_term_frame.tau,
      seq_term_frame.nb,
      seq_term_frame.mb
  };

endmodule

bind fk_term_out fk_term_out_check u_term_out_check (
    .clk              (clk),
    .rst_n            (rst_n),
    .ports_open       (ports_open),
    .m_axis_tvalid    (m_axis_tvalid),
    .m_axis_tready    (m_axis_tready),
    .m_axis_tdata     (m_axis_tdata),
    .m_axis_tuser     (m_axis_tuser),
    .m_axis_tlast     (m_axis_tlast),
    .seq_term_frame   (seq_term_frame),
    .desc_s5          (u_term_valid.desc_s5),
    .term_all_stops   (term_all_stops),
    .term_seq_done    (term_seq_done),
    .valid_count      (u_term_valid.valid_count),
    .frame_tau        (u_term_valid.frame_tau),
    .held             (u_out_stream.held)
);
