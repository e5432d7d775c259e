module fk_dm_out_formal
  import fk_dm_pkg::*;
#(
    parameter bit CHECK_ORDER = 1'b1,
    parameter bit CHECK_DATA  = 1'b1,
    parameter bit ZERO_ROWS   = 1'b0,
    parameter bit FAST_PACE   = 1'b0
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    m_axis_tready,
    input dm_symbol_t              corr_all_symbol_c7,
    input rows_t                   corr_all_rows_c7,
    input logic       [GAIN_W-1:0] decide_out_gain,
    input logic                    pick
);

  // c7 to c16 of a symbol, and the fewest cycles between two symbols' c7
  localparam int unsigned DECIDE_LAG = BEAT_WRITE_CYCLE - ROWS_VALID_CYCLE;
  localparam int unsigned SYMBOL_GAP = BEAT_WRITE_CYCLE + 2 * BEAT_WORDS;
  localparam int unsigned GAP_W = $clog2(SYMBOL_GAP + 1);
  localparam int unsigned QUEUE_W = PENDING_W + 1;
  localparam int unsigned WAIT_W = $clog2(BEAT_WORDS + 3);

  typedef logic [QUEUE_W-1:0] queue_t;

  logic ports_open;
  dm_beat_t out_beat_c16;
  logic out_ctrl_overflow;
  logic m_axis_tvalid;
  logic [OUT_W-1:0] m_axis_tdata;
  logic [0:0] m_axis_tuser;
  logic m_axis_tlast;

  fk_dm_out u_out (
      .clk               (clk),
      .rst_n             (rst_n),
      .ports_open        (ports_open),
      .corr_all_symbol_c7(corr_all_symbol_c7),
      .corr_all_rows_c7  (ZERO_ROWS ? '0 : corr_all_rows_c7),
      .decide_out_gain   (ZERO_ROWS ? '0 : decide_out_gain),
      .out_beat_c16      (out_beat_c16),
      .out_ctrl_overflow (out_ctrl_overflow),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tready     (m_axis_tready),
      .m_axis_tdata      (m_axis_tdata),
      .m_axis_tuser      (m_axis_tuser),
      .m_axis_tlast      (m_axis_tlast)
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

  // symbols from the control: payload symbols 0 to N - 1 of a burst with one code slot, and
  // no other symbol while a burst is open
  dm_symbol_info_t info;
  dm_symbol_info_t last_info;
  logic start;
  logic last_payload;
  logic burst_open;
  burst_syms_t next_index;
  logic burst_slot;
  logic [GAP_W-1:0] since_start;

  assign start = corr_all_symbol_c7.valid;
  assign info = corr_all_symbol_c7.info;

  always_comb begin
    if (!rst_n) begin
      assume (!start);
    end
    if (FAST_PACE && rst_n) begin
      assume (start == (since_start == GAP_W'(SYMBOL_GAP)));
      assume (!start || info.kind == SYMBOL_PAYLOAD);
    end
    if (start) begin
      assume (since_start == GAP_W'(SYMBOL_GAP));
      if (info.kind == SYMBOL_PAYLOAD) begin
        assume (info.index == (burst_open ? next_index : '0));
        assume (!burst_open || info.code_slot == burst_slot);
        assume (info.last || info.index != burst_syms_t'(BURST_SYMS_MAX - 1));
      end else begin
        assume (!burst_open);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_start <= GAP_W'(SYMBOL_GAP);
      last_payload <= 1'b0;
      burst_open <= 1'b0;
      next_index <= '0;
      burst_slot <= 1'b0;
    end else if (start) begin
      since_start <= GAP_W'(1);
      last_info <= info;
      last_payload <= info.kind == SYMBOL_PAYLOAD;
      if (info.kind == SYMBOL_PAYLOAD) begin
        burst_open <= !info.last;
        next_index <= info.index + 1'b1;
        burst_slot <= info.code_slot;
      end
    end else if (since_start != GAP_W'(SYMBOL_GAP)) begin
      since_start <= since_start + 1'b1;
    end
  end

  // truncation rule of the interface chapter, on this queue count
  logic accept;
  logic decide;
  logic new_burst;
  logic dropped;
  logic overflow;
  logic commit;
  logic stand_in_start;
  logic dropping;
  logic written;
  logic started;
  logic owed;
  burst_syms_t owed_index;
  logic owed_last;
  logic owed_slot;
  queue_t queued;
  logic [WAIT_W-1:0] owed_wait;

  assign accept = m_axis_tvalid && m_axis_tready;
  assign decide = rst_n && last_payload && since_start == GAP_W'(DECIDE_LAG);
  assign new_burst = last_info.index == '0;
  assign dropped = decide && dropping && !new_burst;
  assign overflow = decide && !dropped && (queued == queue_t'(BUFFER_BEATS) || owed);
  assign commit = decide && !dropped && !overflow;
  assign stand_in_start = u_out.write_start_stand_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dropping <= 1'b0;
      written <= 1'b0;
      started <= 1'b0;
      owed <= 1'b0;
      owed_index <= '0;
      owed_last <= 1'b0;
      owed_slot <= 1'b0;
      queued <= '0;
      owed_wait <= '0;
    end else begin
      if (decide && (new_burst || overflow)) begin
        dropping <= overflow;
      end
      if (decide && new_burst) begin
        written <= commit;
      end else if (commit) begin
        written <= 1'b1;
      end
      if (start) begin
        started <= 1'b1;
      end
      if (overflow && !new_burst) begin
        owed <= 1'b1;
        owed_index <= last_info.index;
        owed_last <= last_info.last;
        owed_slot <= last_info.code_slot;
      end else if (stand_in_start) begin
        owed <= 1'b0;
      end
      queued <= queued + queue_t'(commit) + queue_t'(stand_in_start) - queue_t'(accept);
      if (owed && queued < queue_t'(BUFFER_BEATS) && !stand_in_start) begin
        owed_wait <= owed_wait + 1'b1;
      end else begin
        owed_wait <= '0;
      end
    end
  end

  // one written beat, picked at random, and the beats ahead of it
  logic tracking;
  logic tracked_out;
  queue_t ahead;
  logic [OUT_W-1:0] tracked_data;
  logic tracked_last;
  logic tracked_user;
  burst_syms_t tracked_index;
  burst_syms_t out_position;
  logic tracked_accept;

  assign tracked_accept = tracking && accept && ahead == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      tracked_out <= 1'b0;
      ahead <= '0;
      out_position <= '0;
    end else begin
      if (accept) begin
        out_position <= m_axis_tlast ? '0 : out_position + 1'b1;
      end
      if (!tracking && !tracked_out && pick && (commit || stand_in_start)) begin
        tracking <= 1'b1;
        ahead <= queued - queue_t'(accept);
        tracked_data <= commit ? OUT_W'(out_beat_c16.metrics) : OUT_W'(STAND_IN_METRICS);
        tracked_last <= commit ? last_info.last : 1'b1;
        tracked_user <= commit ? last_info.code_slot : owed_slot;
        tracked_index <= commit ? last_info.index : owed_index;
      end else if (tracked_accept) begin
        tracking <= 1'b0;
        tracked_out <= 1'b1;
      end else if (tracking && accept) begin
        ahead <= ahead - 1'b1;
      end
    end
  end

  // output stream held while refused
  logic held;
  logic [OUT_W-1:0] held_data;
  logic held_user;
  logic held_last;

  always_ff @(posedge clk) begin
    held <= rst_n && m_axis_tvalid && !m_axis_tready;
    held_data <= m_axis_tdata;
    held_user <= m_axis_tuser;
    held_last <= m_axis_tlast;
  end

  always_comb begin
    if (rst_n) begin
      // truncation, as the control counts it
      assert (out_ctrl_overflow == overflow);
      assert (u_out.commit == commit);

      // stand-in only when owed, and written once fewer than BUFFER_BEATS beats are pending
      assert (!stand_in_start || (owed && queued < queue_t'(BUFFER_BEATS)));
      assert (owed_wait <= WAIT_W'(BEAT_WORDS + 1));

      // no beat without a written one, and never more than the buffer holds
      assert (!(accept && queued == '0));
      assert (queued <= queue_t'(BUFFER_BEATS));

      // valid held and data stable while refused
      assert (!held || m_axis_tvalid);
      assert (!held || (m_axis_tuser == held_user && m_axis_tlast == held_last));
      assert (!held || m_axis_tdata == held_data);
      assert (ports_open || !m_axis_tvalid);
    end
  end

  // invariants that make the proof inductive
  localparam int unsigned SLOTS_W = BUFFER_SLOT_W + 1;

  typedef logic [SLOTS_W-1:0] slots_t;
  typedef logic [BUFFER_SLOT_W-1:0] slot_t;

  slots_t complete;
  logic reading;
  logic waiting_decision;

  always_comb begin
    complete = '0;
    for (int s = 0; s < BUFFER_BEATS; s++) begin
      complete = complete + slots_t'(u_out.slot_complete_q[s]);
    end
  end

  assign reading = u_out.read_active_q || u_out.capture_q;
  assign waiting_decision = last_payload && since_start <= GAP_W'(DECIDE_LAG);

  always_comb begin
    if (rst_n) begin
      // symbol schedule and truncation state
      assert (since_start != '0 && since_start <= GAP_W'(SYMBOL_GAP));
      assert (u_out.cycle_q == (started && since_start <= GAP_W'(DECIDE_LAG) ?
          5'(since_start + GAP_W'(ROWS_VALID_CYCLE)) : 5'(0)));
      assert (!started || u_out.info_q == last_info);
      assert (started || !last_payload);
      assert (last_payload == (started && last_info.kind == SYMBOL_PAYLOAD));
      assert (dropping == u_out.dropping_q);
      assert (written == u_out.written_q);
      assert (owed == u_out.stand_in_owed_q);
      assert (!owed || owed_slot == u_out.stand_in_slot_q);
      assert (queued == queue_t'(u_out.pending_q));
      assert (!(waiting_decision && last_info.index != '0 && !dropping) || written);
      assert (!(burst_open && !waiting_decision && !dropping) || written);
      assert (!burst_open || last_payload);
      assert (!last_payload || last_info.index < burst_syms_t'(BURST_SYMS_MAX));
      assert (!burst_open || next_index < burst_syms_t'(BURST_SYMS_MAX));
      assert (!burst_open || next_index == last_info.index + 1'b1);
      assert (!burst_open || burst_slot == last_info.code_slot);
      assert (!last_payload || burst_open == !last_info.last);

      // beats in the buffer, in ring order from the read slot
      assert (queued == queue_t'(u_out.beat_waiting_q) + queue_t'(u_out.write_active_q) +
              queue_t'(complete) + queue_t'(reading) + queue_t'(u_out.assembly_full_q) +
              queue_t'(u_out.output_valid_q));
      assert (u_out.write_slot_q == slot_t'(u_out.read_slot_q + slot_t'(u_out.read_active_q) +
                                            slot_t'(complete)));
      for (int s = 0; s < BUFFER_BEATS; s++) begin
        assert (u_out.slot_complete_q[s] == (slots_t'(slot_t'(slot_t'(s) - u_out.read_slot_q -
            slot_t'(u_out.read_active_q))) < complete));
      end
      assert (!u_out.beat_waiting_q || !owed);
      assert (!owed || dropping);
      assert (u_out.write_active_q || u_out.write_word_q == '0);
      assert (u_out.write_word_q < BEAT_WORDS);
      assert (u_out.read_active_q || u_out.read_word_q == '0);
      assert (u_out.read_word_q < BEAT_WORDS);
      assert (!u_out.read_active_q || (u_out.capture_q &&
                                       u_out.capture_word_q == u_out.read_word_q - 1'b1));
      assert (u_out.read_active_q || !u_out.capture_q ||
              u_out.capture_word_q == BEAT_WORDS - 1);
      assert (!u_out.assembly_full_q || !reading);
      assert (!u_out.write_active_q || !waiting_decision || since_start >= GAP_W'(DECIDE_LAG) ||
              u_out.write_stand_in_q);
    end
  end

  // tlast and tuser of the beats in the buffer, by place from the head
  logic [BUFFER_BEATS:0] place_last;
  logic [BUFFER_BEATS:0] place_user;

  always_comb begin
    int place;
    slot_t slot;
    place = 0;
    place_last = '0;
    place_user = '0;
    if (u_out.output_valid_q) begin
      place_last[place] = u_out.output_last_q;
      place_user[place] = u_out.output_user_q;
      place++;
    end
    if (u_out.assembly_full_q || reading) begin
      place_last[place] = u_out.assembly_last_q;
      place_user[place] = u_out.assembly_user_q;
      place++;
    end
    for (int k = 0; k < BUFFER_BEATS; k++) begin
      slot = slot_t'(u_out.read_slot_q + slot_t'(u_out.read_active_q) + slot_t'(k));
      if (slots_t'(k) < complete || (slots_t'(k) == complete && u_out.write_active_q)) begin
        place_last[place] = u_out.slot_last_q[slot];
        place_user[place] = u_out.slot_user_q[slot];
        place++;
      end
    end
    if (u_out.beat_waiting_q) begin
      place_last[place] = u_out.info_q.last;
      place_user[place] = u_out.info_q.code_slot;
    end
  end

  // beats of the frame still open at the tail of the buffer
  burst_syms_t tail_open;
  burst_syms_t tail_expected;

  always_ff @(posedge clk) begin
    if (!rst_n || stand_in_start) begin
      tail_open <= '0;
    end else if (commit) begin
      tail_open <= last_info.last ? '0 : tail_open + 1'b1;
    end
  end

  always_comb begin
    if (owed) begin
      tail_expected = owed_index;
    end else if (dropping) begin
      tail_expected = '0;
    end else if (waiting_decision) begin
      tail_expected = last_info.index;
    end else if (burst_open) begin
      tail_expected = next_index;
    end else begin
      tail_expected = '0;
    end
  end

  always_comb begin
    if (rst_n && CHECK_ORDER) begin
      assert (tail_open == tail_expected);
      for (int q = 0; q < BUFFER_BEATS; q++) begin
        assert (queue_t'(q) >= queued || queue_t'(q) + queue_t'(tail_open) < queued ||
                !place_last[q]);
      end
      assert (queued <= queue_t'(tail_open) || place_last[queued-queue_t'(tail_open)-1'b1]);
      assert (queued > queue_t'(tail_open) ||
              out_position == tail_open - burst_syms_t'(queued));

      assert (!tracking || (place_last[ahead] == tracked_last &&
                            place_user[ahead] == tracked_user));
      assert (!tracking || ahead > queue_t'(tracked_index) ||
              out_position == tracked_index - burst_syms_t'(ahead));
      assert (!tracking || ahead <= queue_t'(tracked_index) ||
              place_last[ahead-queue_t'(tracked_index)-1'b1]);
      for (int q = 0; q < BUFFER_BEATS; q++) begin
        assert (!tracking || queue_t'(q) >= ahead || queue_t'(q) + queue_t'(tracked_index) < ahead ||
                !place_last[q]);
      end
    end
  end

  // where the picked beat's words are
  typedef logic [BEAT_WORDS-1:0][BUFFER_WORD_W-1:0] words_t;

  localparam int unsigned WORD_W = $clog2(SLOT_WORDS);

  words_t tracked_words;
  words_t stand_in_words;
  words_t metric_words;
  words_t output_words;
  words_t assembly_words;
  queue_t head_places;
  queue_t slot_offset;
  slot_t tracked_slot;

  assign tracked_words = words_t'(tracked_data);
  assign stand_in_words = words_t'(STAND_IN_METRICS);
  assign metric_words = words_t'(u_out.metrics_q);
  assign output_words = words_t'(u_out.output_data_q);
  assign assembly_words = words_t'(u_out.assembly_q);
  assign head_places = queue_t'(u_out.output_valid_q) +
      queue_t'(u_out.assembly_full_q || reading);
  assign slot_offset = ahead - head_places;
  assign tracked_slot = slot_t'(u_out.read_slot_q + slot_t'(u_out.read_active_q) +
                                slot_t'(slot_offset));

  always_comb begin
    if (rst_n && CHECK_DATA && tracking) begin
      if (ahead == '0 && u_out.output_valid_q) begin
        assert (output_words == tracked_words);
      end else if (ahead == queue_t'(u_out.output_valid_q) && u_out.assembly_full_q) begin
        assert (assembly_words == tracked_words);
      end else if (ahead == queue_t'(u_out.output_valid_q) && reading) begin
        for (int w = 0; w < BEAT_WORDS; w++) begin
          if (u_out.capture_q && WORD_W'(w) < u_out.capture_word_q) begin
            assert (assembly_words[w] == tracked_words[w]);
          end
          if (u_out.capture_q && WORD_W'(w) == u_out.capture_word_q) begin
            assert (u_out.u_buffer.rd_data_q == tracked_words[w]);
          end
          if (u_out.read_active_q && WORD_W'(w) >= u_out.read_word_q) begin
            assert (u_out.u_buffer.mem_q[{u_out.read_slot_q, WORD_W'(w)}] == tracked_words[w]);
          end
        end
      end else if (slot_offset < queue_t'(complete)) begin
        for (int w = 0; w < BEAT_WORDS; w++) begin
          assert (u_out.u_buffer.mem_q[{tracked_slot, WORD_W'(w)}] == tracked_words[w]);
        end
      end else if (slot_offset == queue_t'(complete) && u_out.write_active_q) begin
        assert (tracked_slot == u_out.write_slot_q);
        for (int w = 0; w < BEAT_WORDS; w++) begin
          if (WORD_W'(w) < u_out.write_word_q) begin
            assert (u_out.u_buffer.mem_q[{tracked_slot, WORD_W'(w)}] == tracked_words[w]);
          end else if (u_out.write_stand_in_q) begin
            assert (stand_in_words[w] == tracked_words[w]);
          end else begin
            assert (metric_words[w] == tracked_words[w]);
          end
        end
      end else begin
        assert (u_out.beat_waiting_q && metric_words == tracked_words);
      end
    end
  end

  // the picked beat leaves after the beats ahead of it, whole, at its index in the frame,
  // with tlast on symbol N - 1 or on the stand-in
  always_comb begin
    if (rst_n && CHECK_ORDER) begin
      assert (!CHECK_DATA || !tracked_accept || m_axis_tdata == tracked_data);
      assert (!tracked_accept || m_axis_tlast == tracked_last);
      assert (!tracked_accept || m_axis_tuser == tracked_user);
      assert (!tracked_accept || out_position == tracked_index);
      assert (!tracking || ahead < queued);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // a full buffer, a stand-in for a burst's last symbol and one that cuts a burst short
      cover (accept && queued == queue_t'(BUFFER_BEATS));
      cover (stand_in_start && owed_last);
      cover (stand_in_start && !owed_last);
    end
  end

endmodule
