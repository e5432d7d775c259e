module fk_out_formal
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                m_axis_tready,
    input code_slot_t  [      1:0]             seq_all_code_slots,
    input frame_info_t                         seq_term_frame,
    input logic                                final_valid,
    input logic                                final_tag,
    input logic        [      1:0]             result_converged,
    input logic        [      1:0][ITER_W-1:0] result_iters,
    input layer_t      [      1:0]             result_layer,
    input sym_t        [    Z-1:0]             bank_sym
);

  // a frame's first beat leaves this many cycles after its decision write
  localparam int unsigned LAG = OUT_DELAY - STAGE_DEC_WRITE;
  localparam int unsigned AGE_W = $clog2(LAG + 1);
  localparam int unsigned BEATS_W = $clog2(N_MAX / OUT_DECS_PER_BEAT + 2);

  typedef logic [AGE_W-1:0] age_t;
  typedef logic [BEATS_W-1:0] beats_t;

  typedef struct packed {
    logic tag;
    logic decoded;
    logic code_slot;
    logic err_len;
    logic err_slot;
    seq_t seq_num;
    beats_t beats;
  } frame_t;

  logic ports_open;
  logic m_axis_tvalid;
  logic [OUT_W-1:0] m_axis_tdata;
  logic [0:0] m_axis_tuser;
  logic m_axis_tlast;
  logic bank_tag;
  logic [NB_W-1:0] bank_index;
  frame_done_t term_seq_done;

  fk_out_stream u_out_stream (
      .clk               (clk),
      .rst_n             (rst_n),
      .ports_open        (ports_open),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tready     (m_axis_tready),
      .m_axis_tdata      (m_axis_tdata),
      .m_axis_tuser      (m_axis_tuser),
      .m_axis_tlast      (m_axis_tlast),
      .seq_all_code_slots(seq_all_code_slots),
      .seq_term_frame    (seq_term_frame),
      .final_valid       (final_valid),
      .final_tag         (final_tag),
      .result_converged  (result_converged),
      .result_iters      (result_iters),
      .result_layer      (result_layer),
      .bank_tag          (bank_tag),
      .bank_index        (bank_index),
      .bank_sym          (bank_sym),
      .term_seq_done     (term_seq_done)
  );

  // reset in the first cycle, ports open from the third
  logic [1:0] init = 2'b11;

  always_ff @(posedge clk) begin
    init <= {init[0], 1'b0};
  end

  assign ports_open = !init[1];

  always_comb begin
    assume (rst_n == !init[0]);
  end

  // frames in start order, the oldest at the head
  logic status_accept;
  logic data_accept;
  logic [1:0] frames;
  frame_t [1:0] ring;
  frame_t head;
  frame_t arriving;
  logic start_tag;
  logic [1:0] final_due;
  age_t [1:0] age;

  assign status_accept = m_axis_tvalid && m_axis_tready && m_axis_tlast;
  assign data_accept = m_axis_tvalid && m_axis_tready && !m_axis_tlast;
  assign head = ring[0];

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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frames <= '0;
      start_tag <= 1'b0;
    end else begin
      frames <= frames + 2'(seq_term_frame.valid) - 2'(status_accept);
      if (status_accept) begin
        ring[0] <= ring[1];
      end
      if (seq_term_frame.valid) begin
        ring[frames-2'(status_accept)] <= arriving;
        start_tag <= !start_tag;
      end
    end
  end

  // the sequencer starts a frame only with room in the ring, on alternate tags, and the
  // termination unit ends each decoded frame once, after its start
  always_comb begin
    if (rst_n) begin
      assume (!seq_term_frame.valid || (frames != 2'd2 && seq_term_frame.tag == start_tag));
      assume (!seq_term_frame.valid || (seq_term_frame.nb >= NB_W'(NB_MIN) &&
                                        seq_term_frame.nb <= NB_W'(NB_MAX)));
      assume (!final_valid || final_due[final_tag]);
    end
  end

  // cycles since each tag's frame could first be read
  for (genvar tag = 0; tag < 2; tag++) begin : g_tag
    logic start;

    assign start = seq_term_frame.valid && seq_term_frame.tag == 1'(tag);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        final_due[tag] <= 1'b0;
        age[tag] <= '0;
      end else if (start) begin
        final_due[tag] <= arriving.decoded;
        age[tag] <= arriving.decoded ? '0 : age_t'(1);
      end else if (final_valid && final_tag == 1'(tag)) begin
        final_due[tag] <= 1'b0;
        age[tag] <= age_t'(1);
      end else if (age[tag] != '0 && age[tag] != age_t'(LAG)) begin
        age[tag] <= age[tag] + 1'b1;
      end
    end
  end

  // beats of the head frame so far
  beats_t data_beats;
  beats_t ready_cycles;
  logic streaming;
  logic due;
  status_word_t status_word;

  assign status_word = status_word_t'(m_axis_tdata);
  assign due = frames != '0 && age[head.tag] == age_t'(LAG);

  always_ff @(posedge clk) begin
    if (!rst_n || status_accept) begin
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

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // beats only for a frame in the ring, its data beats then its status beat
      assert (!m_axis_tvalid || frames != '0);
      assert (!(m_axis_tvalid && !m_axis_tlast && data_beats >= head.beats));
      assert (!(m_axis_tvalid && m_axis_tlast && data_beats != head.beats));

      // status beats in start order, with the frame's own fields
      assert (!(m_axis_tvalid && m_axis_tlast) || (status_word.seq_num == head.seq_num &&
          status_word.code_slot == head.code_slot && status_word.err_len == head.err_len &&
          status_word.err_slot == head.err_slot));

      // first beat LAG cycles after the decision write or one cycle after the previous
      // status beat, then one beat every ready cycle
      assert (!(due && !streaming && !m_axis_tvalid));
      assert (!(streaming && !m_axis_tvalid));
      assert (ready_cycles <= head.beats);

      // status beat of a decoded frame with the next one waiting
      cover (status_accept && head.decoded && frames == 2'd2);
    end
  end

endmodule
