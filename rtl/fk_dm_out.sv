module fk_dm_out
  import fk_dm_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    ports_open,
    input  dm_symbol_t              corr_all_symbol_c7,
    input  rows_t                   corr_all_rows_c7,
    input  logic       [GAIN_W-1:0] decide_out_gain,
    output dm_beat_t                out_beat_c16,
    output logic                    out_ctrl_overflow,
    output logic                    m_axis_tvalid,
    input  logic                    m_axis_tready,
    output logic       [ OUT_W-1:0] m_axis_tdata,
    output logic       [       0:0] m_axis_tuser,
    output logic                    m_axis_tlast
);

  localparam int unsigned CYCLE_W = 5;
  localparam int unsigned PRODUCT_W = GAIN_W + ROW_VALUE_W + 1;
  localparam int unsigned ROUNDED_W = PRODUCT_W - GAIN_FRAC;
  localparam int unsigned WORD_INDEX_W = $clog2(SLOT_WORDS);
  localparam int unsigned SCALE_LAST = ROWS_VALID_CYCLE + ROWS / ROWS_PER_CYCLE;

  typedef logic [CYCLE_W-1:0] cycle_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic [WORD_INDEX_W-1:0] word_index_t;
  typedef logic [BUFFER_SLOT_W-1:0] slot_t;
  typedef logic [PENDING_W-1:0] pending_t;
  typedef logic [BEAT_WORDS-1:0][BUFFER_WORD_W-1:0] beat_words_t;
  typedef logic [SLOT_WORDS-1:0][BUFFER_WORD_W-1:0] slot_words_t;

  // the writer's word select spans the slot, and the words past the beat read as zero
  localparam slot_words_t STAND_IN_WORDS = slot_words_t'(STAND_IN_METRICS);

  // symbol schedule
  cycle_t cycle_q;
  logic start_c7;
  dm_symbol_info_t info_q;

  // metric scaling, products in c7 to c14 and clamps in c8 to c15
  logic [2:0] product_group;
  logic product_valid;
  logic [2:0] clamp_group_q;
  logic clamp_valid_q;
  product_t [ROWS_PER_CYCLE-1:0] product_q;
  metric_t [ROWS-1:0] metrics_q;

  // truncation
  logic decide_c16;
  logic new_burst;
  logic dropping_q;
  logic written_q;
  logic stand_in_owed_q;
  logic stand_in_slot_q;
  logic overflow;
  logic commit;
  pending_t pending_q;
  logic accept;

  // writer
  logic beat_waiting_q;
  logic write_active_q;
  logic write_stand_in_q;
  word_index_t write_word_q;
  slot_t write_slot_q;
  logic write_start_beat;
  logic write_start_stand_in;
  logic write_start;
  word_index_t write_word;
  logic write_en;
  slot_words_t metric_words;
  logic [BUFFER_WORD_W-1:0] write_data;
  logic [BUFFER_BEATS-1:0] slot_complete_q;
  logic [BUFFER_BEATS-1:0] slot_last_q;
  logic [BUFFER_BEATS-1:0] slot_user_q;

  // reader, assembly and output registers
  logic read_active_q;
  word_index_t read_word_q;
  slot_t read_slot_q;
  logic read_start;
  logic read_en;
  logic capture_q;
  word_index_t capture_word_q;
  logic [BUFFER_WORD_W-1:0] read_data;
  beat_words_t assembly_q;
  logic assembly_full_q;
  logic assembly_last_q;
  logic assembly_user_q;
  logic output_valid_q;
  logic output_load;
  beat_words_t output_data_q;
  logic output_last_q;
  logic output_user_q;

  // cycle count from c7, idle at zero
  assign start_c7 = corr_all_symbol_c7.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else if (start_c7) begin
      cycle_q <= cycle_t'(ROWS_VALID_CYCLE + 1);
    end else if (cycle_q == cycle_t'(BEAT_WRITE_CYCLE)) begin
      cycle_q <= '0;
    end else if (cycle_q != '0) begin
      cycle_q <= cycle_q + cycle_t'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (start_c7) begin
      info_q <= corr_all_symbol_c7.info;
    end
  end

  // G Re c(a) for eight rows a cycle
  assign product_group = start_c7 ? 3'd0 : 3'(cycle_q - cycle_t'(ROWS_VALID_CYCLE));

  assign product_valid = start_c7 || (cycle_q != '0 && cycle_q < cycle_t'(SCALE_LAST));

  always_ff @(posedge clk) begin
    if (product_valid) begin
      for (int j = 0; j < ROWS_PER_CYCLE; j++) begin
        product_q[j] <= $signed({1'b0, decide_out_gain}) *
            corr_all_rows_c7[{product_group, 3'(j)}].i;
      end
      clamp_group_q <= product_group;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clamp_valid_q <= 1'b0;
    end else begin
      clamp_valid_q <= product_valid;
    end
  end

  // round half up, offset and clamp into the beat register
  always_ff @(posedge clk) begin
    if (clamp_valid_q) begin
      for (int j = 0; j < ROWS_PER_CYCLE; j++) begin
        logic signed [ROUNDED_W-1:0] rounded;
        rounded = ROUNDED_W'((product_q[j] + product_t'(1 << (GAIN_FRAC - 1))) >>> GAIN_FRAC) +
            ROUNDED_W'(METRIC_OFFSET);
        if (rounded < 0) begin
          metrics_q[{clamp_group_q, 3'(j)}] <= '0;
        end else if (rounded > ROUNDED_W'(METRIC_MAX)) begin
          metrics_q[{clamp_group_q, 3'(j)}] <= metric_t'(METRIC_MAX);
        end else begin
          metrics_q[{clamp_group_q, 3'(j)}] <= metric_t'(rounded);
        end
      end
    end
  end

  assign out_beat_c16.last = info_q.last;
  assign out_beat_c16.user = info_q.code_slot;
  assign out_beat_c16.metrics = metrics_q;

  // c16: the beat takes a place in the buffer, or the burst is truncated
  assign decide_c16 = cycle_q == cycle_t'(BEAT_WRITE_CYCLE) && info_q.kind == SYMBOL_PAYLOAD;
  assign new_burst = info_q.index == '0;
  assign overflow = decide_c16 && !(dropping_q && !new_burst) &&
      (pending_q == pending_t'(BUFFER_BEATS) || stand_in_owed_q);
  assign commit = decide_c16 && !(dropping_q && !new_burst) && !overflow;
  assign accept = m_axis_tvalid && m_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropping_q <= 1'b0;
      written_q <= 1'b0;
      stand_in_owed_q <= 1'b0;
      stand_in_slot_q <= 1'b0;
    end else begin
      if (decide_c16) begin
        if (new_burst) begin
          dropping_q <= overflow;
          written_q  <= commit;
        end else if (overflow) begin
          dropping_q <= 1'b1;
        end else if (commit) begin
          written_q <= 1'b1;
        end
      end
      if (overflow && written_q && !new_burst) begin
        stand_in_owed_q <= 1'b1;
        stand_in_slot_q <= info_q.code_slot;
      end else if (write_start_stand_in) begin
        stand_in_owed_q <= 1'b0;
      end
    end
  end

  assign out_ctrl_overflow = overflow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + pending_t'(commit) + pending_t'(write_start_stand_in) -
          pending_t'(accept);
    end
  end

  // writer: twelve words a beat from c16, a beat waits while a stand-in is being written
  assign write_start_beat = (commit || beat_waiting_q) && !write_active_q;
  assign write_start_stand_in = stand_in_owed_q && !write_active_q && !beat_waiting_q &&
      pending_q < pending_t'(BUFFER_BEATS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_waiting_q <= 1'b0;
      write_active_q <= 1'b0;
      write_stand_in_q <= 1'b0;
      write_word_q <= '0;
      write_slot_q <= '0;
      slot_complete_q <= '0;
    end else begin
      beat_waiting_q <= (commit || beat_waiting_q) && write_active_q;
      if (write_start_beat || write_start_stand_in) begin
        write_active_q <= 1'b1;
        write_stand_in_q <= write_start_stand_in;
        write_word_q <= word_index_t'(1);
      end else if (write_active_q) begin
        if (write_word_q == word_index_t'(BEAT_WORDS - 1)) begin
          write_active_q <= 1'b0;
          write_word_q   <= '0;
          write_slot_q   <= write_slot_q + 1'b1;
        end else begin
          write_word_q <= write_word_q + 1'b1;
        end
      end
      if (write_active_q && write_word_q == word_index_t'(BEAT_WORDS - 1)) begin
        slot_complete_q[write_slot_q] <= 1'b1;
      end
      if (read_start) begin
        slot_complete_q[read_slot_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_start_beat) begin
      slot_last_q[write_slot_q] <= info_q.last;
      slot_user_q[write_slot_q] <= info_q.code_slot;
    end else if (write_start_stand_in) begin
      slot_last_q[write_slot_q] <= 1'b1;
      slot_user_q[write_slot_q] <= stand_in_slot_q;
    end
  end

  assign metric_words = slot_words_t'(metrics_q);
  assign write_start = write_start_beat || write_start_stand_in;
  assign write_en = write_start || write_active_q;
  assign write_word = write_start ? '0 : write_word_q;
  assign write_data = (write_start ? write_start_stand_in : write_stand_in_q) ?
      STAND_IN_WORDS[write_word] : metric_words[write_word];

  fk_ram_1r1w #(
      .WIDTH(BUFFER_WORD_W),
      .DEPTH(BUFFER_DEPTH)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (write_en),
      .wr_addr({write_slot_q, write_word}),
      .wr_data(write_data),
      .rd_en  (read_en),
      .rd_addr({read_slot_q, read_word_q}),
      .rd_data(read_data)
  );

  // reader: a complete slot into the free assembly register, one word a cycle
  assign read_start = !read_active_q && !capture_q && !assembly_full_q &&
      slot_complete_q[read_slot_q];
  assign read_en = read_start || read_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active_q <= 1'b0;
      read_word_q <= '0;
      read_slot_q <= '0;
      capture_q <= 1'b0;
      assembly_full_q <= 1'b0;
    end else begin
      capture_q <= read_en;
      if (read_start) begin
        read_active_q <= 1'b1;
        read_word_q   <= word_index_t'(1);
      end else if (read_active_q) begin
        if (read_word_q == word_index_t'(BEAT_WORDS - 1)) begin
          read_active_q <= 1'b0;
          read_word_q   <= '0;
          read_slot_q   <= read_slot_q + 1'b1;
        end else begin
          read_word_q <= read_word_q + 1'b1;
        end
      end
      if (capture_q && capture_word_q == word_index_t'(BEAT_WORDS - 1)) begin
        assembly_full_q <= 1'b1;
      end else if (output_load) begin
        assembly_full_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_en) begin
      capture_word_q <= read_start ? '0 : read_word_q;
    end
    if (read_start) begin
      assembly_last_q <= slot_last_q[read_slot_q];
      assembly_user_q <= slot_user_q[read_slot_q];
    end
    if (capture_q) begin
      assembly_q[capture_word_q] <= read_data;
    end
  end

  // output register, loaded when empty or when its beat is taken
  assign output_load = assembly_full_q && (!output_valid_q || accept);

  // tlast and tuser are reset with the valid, so every control output is known
  // from the first edge in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_valid_q <= 1'b0;
      output_last_q  <= 1'b0;
      output_user_q  <= 1'b0;
    end else if (output_load) begin
      output_valid_q <= 1'b1;
      output_last_q  <= assembly_last_q;
      output_user_q  <= assembly_user_q;
    end else if (accept) begin
      output_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (output_load) begin
      output_data_q <= assembly_q;
    end
  end

  assign m_axis_tvalid = output_valid_q && ports_open;
  assign m_axis_tdata  = output_data_q;
  assign m_axis_tuser  = output_user_q;
  assign m_axis_tlast  = output_last_q;

endmodule
