// the checker reads parts of the shared structs, and disable iff samples the reset
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module fk_out_order_check
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    m_axis_tvalid,
    input logic                    m_axis_tready,
    input logic       [ OUT_W-1:0] m_axis_tdata,
    input logic                    m_axis_tlast,
    input frame_info_t             seq_term_frame,
    input layer_desc_t             pipe_term_desc_s4,
    input stop_table_t             term_all_stops
);

  // the descriptor port is S4, and a frame that is not decoded is ready at its start
  localparam int unsigned TERM_STAGE = 4;
  localparam int unsigned LAG = OUT_DELAY - STAGE_DEC_WRITE;
  localparam int unsigned BEATS_W = $clog2(N_MAX / OUT_DECS_PER_BEAT + 2);
  localparam int unsigned STAMP_W = 3;

  typedef logic [BEATS_W-1:0] beats_t;
  typedef logic [63:0] cycle_t;

  typedef struct packed {
    logic tag;
    logic decoded;
    logic code_slot;
    logic err_len;
    logic err_slot;
    seq_t seq_num;
    beats_t beats;
  } frame_t;

  logic status_accept;
  logic data_accept;
  logic [1:0] frames;
  frame_t [1:0] ring;
  frame_t head;
  frame_t arriving;
  status_word_t status_word;
  cycle_t now;

  assign status_accept = m_axis_tvalid && m_axis_tready && m_axis_tlast;
  assign data_accept = m_axis_tvalid && m_axis_tready && !m_axis_tlast;
  assign head = ring[0];
  assign status_word = status_word_t'(m_axis_tdata);

  always_comb begin
    arriving.tag = seq_term_frame.tag;
    arriving.decoded = !seq_term_frame.err_len && !seq_term_frame.err_slot;
    arriving.code_slot = seq_term_frame.code_slot;
    arriving.err_len = seq_term_frame.err_len;
    arriving.err_slot = seq_term_frame.err_slot;
    arriving.seq_num = seq_term_frame.seq_num;
    arriving.beats = beats_t'((int'(seq_term_frame.nb) * Z + OUT_DECS_PER_BEAT - 1) /
                              OUT_DECS_PER_BEAT);
    if (!arriving.decoded) begin
      arriving.beats = '0;
    end
  end

  // frames in start order, the oldest at the head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames <= '0;
      ring <= '0;
      now <= '0;
    end else begin
      now <= now + 1'b1;
      frames <= frames + 2'(seq_term_frame.valid) - 2'(status_accept);
      if (status_accept) begin
        ring[0] <= ring[1];
      end
      if (seq_term_frame.valid) begin
        ring[frames-2'(status_accept)] <= arriving;
      end
    end
  end

  // cycle from which each tag's first beat is due, c_t + OUT_DELAY for a decoded frame
  logic [1:0] ready_known;
  cycle_t [1:0] ready_at;

  for (genvar tag = 0; tag < 2; tag++) begin : g_tag
    cycle_t [(1 << STAMP_W)-1:0] stamp;
    logic stopped_q;
    logic start;
    logic stop_rise;

    assign start = seq_term_frame.valid && seq_term_frame.tag == 1'(tag);
    assign stop_rise = term_all_stops[tag].stopped && !stopped_q;

    always_ff @(posedge clk) begin
      if (pipe_term_desc_s4.valid && pipe_term_desc_s4.tag == 1'(tag)) begin
        stamp[pipe_term_desc_s4.layer[STAMP_W-1:0]] <= now;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stopped_q <= 1'b0;
        ready_known[tag] <= 1'b0;
        ready_at[tag] <= '0;
      end else begin
        stopped_q <= term_all_stops[tag].stopped;
        if (start) begin
          ready_known[tag] <= !arriving.decoded;
          ready_at[tag] <= now + cycle_t'(LAG);
        end else if (stop_rise) begin
          ready_known[tag] <= 1'b1;
          ready_at[tag] <= stamp[term_all_stops[tag].layer[STAMP_W-1:0]] - cycle_t'(TERM_STAGE) +
              cycle_t'(OUT_DELAY);
        end
      end
    end
  end

  // beats of the head frame so far
  beats_t data_beats;
  beats_t ready_cycles;
  logic streaming;
  logic due;

  assign due = frames != '0 && ready_known[head.tag] && now >= ready_at[head.tag];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_beats <= '0;
      ready_cycles <= '0;
      streaming <= 1'b0;
    end else if (status_accept) begin
      data_beats <= '0;
      ready_cycles <= '0;
      streaming <= 1'b0;
    end else begin
      if (data_accept) begin
        data_beats <= data_beats + 1'b1;
      end
      if ((due || streaming) && m_axis_tready) begin
        ready_cycles <= ready_cycles + 1'b1;
      end
      if (m_axis_tvalid) begin
        streaming <= 1'b1;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // beats only for a frame in the ring, its data beats then its status beat
  a_beat_has_frame :
  assert property (m_axis_tvalid |-> frames != '0);

  a_data_beats :
  assert property (m_axis_tvalid && !m_axis_tlast |-> data_beats < head.beats);

  a_status_after_data :
  assert property (m_axis_tvalid && m_axis_tlast |-> data_beats == head.beats);

  // status beats in start order, with the frame's own fields
  a_status_in_order :
  assert property (m_axis_tvalid && m_axis_tlast |-> status_word.seq_num == head.seq_num &&
                   status_word.code_slot == head.code_slot &&
                   status_word.err_len == head.err_len && status_word.err_slot == head.err_slot);

  // first beat by max(c_t + X, S_p + 1), then one beat every ready cycle
  a_first_beat_due :
  assert property (due && !streaming |-> m_axis_tvalid);

  a_no_gap :
  assert property (m_axis_tvalid && !(m_axis_tready && m_axis_tlast) |=> m_axis_tvalid);

  a_status_in_time :
  assert property (ready_cycles <= head.beats);

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind fk_term_out fk_out_order_check u_out_order_check (
    .clk              (clk),
    .rst_n            (rst_n),
    .m_axis_tvalid    (m_axis_tvalid),
    .m_axis_tready    (m_axis_tready),
    .m_axis_tdata     (m_axis_tdata),
    .m_axis_tlast     (m_axis_tlast),
    .seq_term_frame   (seq_term_frame),
    .pipe_term_desc_s4(pipe_term_desc_s4),
    .term_all_stops   (term_all_stops)
);
