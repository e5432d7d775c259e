module fk_out_stream
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                ports_open,
    output logic                                m_axis_tvalid,
    input  logic                                m_axis_tready,
    output logic        [OUT_W-1:0]             m_axis_tdata,
    output logic        [      0:0]             m_axis_tuser,
    output logic                                m_axis_tlast,
    input  code_slot_t  [      1:0]             seq_all_code_slots,
    input  frame_info_t                         seq_term_frame,
    input  logic                                final_valid,
    input  logic                                final_tag,
    input  logic        [      1:0]             result_converged,
    input  logic        [      1:0][ITER_W-1:0] result_iters,
    input  layer_t      [      1:0]             result_layer,
    output logic                                bank_tag,
    output logic        [ NB_W-1:0]             bank_index,
    input  sym_t        [    Z-1:0]             bank_sym,
    output frame_done_t                         term_seq_done
);

  localparam int unsigned D = OUT_DECS_PER_BEAT;
  localparam int unsigned COUNT_W = $clog2(N_MAX + D + 1);

  typedef logic [COUNT_W-1:0] count_t;

  function automatic int unsigned gcd(int unsigned a, int unsigned b);
    int unsigned x;
    int unsigned y;
    int unsigned r;
    x = a;
    y = b;
    while (y != 0) begin
      r = x % y;
      x = y;
      y = r;
    end
    return x;
  endfunction

  // beat k takes D symbols from banks (k D + D - 1) / Z - 1 and (k D + D - 1) / Z
  // of the frame, and the pattern repeats every PHASES beats
  localparam int unsigned PHASES = Z / gcd(Z, D);
  localparam int unsigned PHASE_W = (PHASES > 1) ? $clog2(PHASES) : 1;

  localparam int unsigned PHASE_SLOTS = 1 << PHASE_W;

  typedef logic [PHASE_W-1:0] phase_t;

  function automatic int unsigned last_bank(int unsigned beat);
    return (beat * D + D - 1) / Z;
  endfunction

  // first symbol of a beat, counted from the start of the older bank
  function automatic int unsigned beat_pos(int unsigned beat);
    return beat * D + Z - last_bank(beat) * Z;
  endfunction

  function automatic logic [PHASE_SLOTS-1:0] phase_load_table();
    logic [PHASE_SLOTS-1:0] table_load;
    table_load = '0;
    table_load[0] = 1'b1;
    for (int unsigned p = 1; p < PHASES; p++) begin
      table_load[p] = last_bank(p) != last_bank(p - 1);
    end
    return table_load;
  endfunction

  function automatic int unsigned min_pos();
    int unsigned lowest;
    lowest = Z;
    for (int unsigned p = 0; p < PHASES; p++) begin
      if (beat_pos(p) < lowest) begin
        lowest = beat_pos(p);
      end
    end
    return lowest;
  endfunction

  localparam logic [PHASE_SLOTS-1:0] PHASE_LOAD = phase_load_table();

  // the window keeps the newest bank and the part of the one before that beats reach
  localparam int unsigned KEEP = Z - min_pos();
  localparam int unsigned WINDOW = Z + KEEP;

  // decision y_n back to x_n = y_n / h_n
  function automatic sym_t gf_div(sym_t y, sym_t h);
    if (y == '0 || h == '0) begin
      return '0;
    end
    return GF_EXP[gf_log_add(GF_LOG[y], sym_t'(Q-1)-GF_LOG[h])];
  endfunction

  // frame ring
  logic [1:0] held;
  logic [1:0] complete;
  logic [1:0] issued;
  logic [1:0] frame_slot;
  logic [1:0] frame_err_len;
  logic [1:0] frame_err_slot;
  seq_t [1:0] frame_seq;
  logic [1:0][NB_W-1:0] frame_nb;
  count_t [1:0] frame_count;

  // beat sequencing
  logic read_tag;
  logic read_ready;
  logic read_fire;
  logic read_error;
  logic read_decisions_done;
  phase_t read_phase;
  count_t read_start;
  logic [NB_W-1:0] read_bank;
  logic token_status;
  logic token_load;
  logic token_last;
  sym_t [Z-1:0] mult_bank;

  // pipeline after the bank read
  logic convert_valid;
  logic convert_free;
  logic convert_status;
  logic convert_tag;
  logic convert_load;
  phase_t convert_phase;
  sym_t [Z-1:0] convert_decision;
  sym_t [Z-1:0] convert_mult;
  sym_t [Z-1:0] convert_symbol;
  logic pack_valid;
  logic pack_free;
  logic pack_status;
  logic pack_tag;
  phase_t pack_phase;
  sym_t [WINDOW-1:0] window;
  logic [PHASE_SLOTS-1:0][D*SYM_W-1:0] phase_beat;
  status_word_t pack_status_word;
  logic [OUT_W-1:0] pack_beat;
  logic slice_ready;
  logic slice_push;
  logic skid_valid;
  logic skid_last;
  logic skid_tag;
  logic [OUT_W-1:0] skid_data;
  logic out_valid;
  logic out_take;
  logic out_last;
  logic out_tag;
  logic [OUT_W-1:0] out_data;
  logic status_accept;
  status_word_t out_status_word;

  // frame ring
  assign status_accept = out_valid && m_axis_tready && out_last;

  for (genvar tag = 0; tag < 2; tag++) begin : g_tag
    logic start;
    logic finish;

    assign start  = seq_term_frame.valid && seq_term_frame.tag == 1'(tag);
    assign finish = status_accept && out_tag == 1'(tag);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held[tag]     <= 1'b0;
        complete[tag] <= 1'b0;
        issued[tag]   <= 1'b0;
      end else if (start) begin
        held[tag]     <= 1'b1;
        complete[tag] <= seq_term_frame.err_len || seq_term_frame.err_slot;
        issued[tag]   <= 1'b0;
      end else begin
        if (finish) begin
          held[tag]     <= 1'b0;
          complete[tag] <= 1'b0;
          issued[tag]   <= 1'b0;
        end
        if (final_valid && final_tag == 1'(tag)) begin
          complete[tag] <= 1'b1;
        end
        if (read_fire && token_status && read_tag == 1'(tag)) begin
          issued[tag] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        frame_slot[tag]     <= 1'b0;
        frame_err_len[tag]  <= 1'b0;
        frame_err_slot[tag] <= 1'b0;
        frame_seq[tag]      <= '0;
        frame_nb[tag]       <= '0;
        frame_count[tag]    <= '0;
      end else if (start) begin
        frame_slot[tag]     <= seq_term_frame.code_slot;
        frame_err_len[tag]  <= seq_term_frame.err_len;
        frame_err_slot[tag] <= seq_term_frame.err_slot;
        frame_seq[tag]      <= seq_term_frame.seq_num;
        frame_nb[tag]       <= seq_term_frame.nb;
        frame_count[tag]    <= COUNT_W'(seq_term_frame.nb) * COUNT_W'(Z);
      end
    end
  end

  // next token from the oldest frame whose beats are not all sequenced; read_tag is
  // a register because it selects the bank read, which is the long path of this stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_tag <= 1'b0;
    end else if (seq_term_frame.valid && (held & ~issued) == '0) begin
      read_tag <= seq_term_frame.tag;
    end else if (read_fire && token_status) begin
      read_tag <= !read_tag;
    end
  end

  assign read_ready = ports_open && held[read_tag] && complete[read_tag] && !issued[read_tag];
  assign read_fire = read_ready && convert_free;
  assign read_error = frame_err_len[read_tag] || frame_err_slot[read_tag];
  assign token_status = read_error || read_decisions_done;
  assign token_load = PHASE_LOAD[read_phase];
  assign token_last = (COUNT_W + 1)'(read_start) + (COUNT_W + 1)'(D)
      >= (COUNT_W + 1)'(frame_count[read_tag]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_phase          <= '0;
      read_start          <= '0;
      read_bank           <= '0;
      read_decisions_done <= 1'b0;
    end else if (read_fire) begin
      if (token_status) begin
        read_phase          <= '0;
        read_start          <= '0;
        read_bank           <= '0;
        read_decisions_done <= 1'b0;
      end else begin
        read_phase <= (read_phase == phase_t'(PHASES - 1)) ? '0 : read_phase + 1'b1;
        read_start <= read_start + COUNT_W'(D);
        if (token_load) begin
          read_bank <= read_bank + 1'b1;
        end
        if (token_last) begin
          read_decisions_done <= 1'b1;
        end
      end
    end
  end

  // bank read, decisions and multipliers
  assign bank_tag   = read_tag;
  assign bank_index = read_bank;

  always_comb begin
    mult_bank = '0;
    for (int lane = 0; lane < NB_MAX; lane++) begin
      if (read_bank == NB_W'(lane)) begin
        mult_bank = seq_all_code_slots[frame_slot[read_tag]].mult[lane];
      end
    end
  end

  // inverse multiply
  assign pack_free = !pack_valid || slice_ready;
  assign convert_free = !convert_valid || pack_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      convert_valid <= 1'b0;
    end else if (read_fire) begin
      convert_valid <= 1'b1;
    end else if (pack_free) begin
      convert_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_fire) begin
      convert_status <= token_status;
      convert_tag    <= read_tag;
      convert_load   <= token_load && !token_status;
      convert_phase  <= read_phase;
      convert_mult   <= mult_bank;
      convert_decision <= (read_bank < frame_nb[read_tag]) ? bank_sym : '0;
    end
  end

  for (genvar column = 0; column < Z; column++) begin : g_column
    assign convert_symbol[column] = gf_div(convert_decision[column], convert_mult[column]);
  end

  // packing, from the newest bank and the tail of the one before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_valid <= 1'b0;
    end else if (pack_free) begin
      pack_valid <= convert_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (convert_valid && pack_free) begin
      pack_status <= convert_status;
      pack_tag    <= convert_tag;
      pack_phase  <= convert_phase;
    end
  end

  if (KEEP > 0) begin : g_window_two_banks
    always_ff @(posedge clk) begin
      if (convert_valid && pack_free && convert_load) begin
        window <= {convert_symbol, window[WINDOW-1-:KEEP]};
      end
    end
  end else begin : g_window_one_bank
    always_ff @(posedge clk) begin
      if (convert_valid && pack_free && convert_load) begin
        window <= convert_symbol;
      end
    end
  end

  for (genvar p = 0; p < PHASES; p++) begin : g_phase
    localparam int unsigned BASE = beat_pos(p) - (Z - KEEP);

    assign phase_beat[p] = window[BASE+:D];
  end

  for (genvar p = PHASES; p < PHASE_SLOTS; p++) begin : g_phase_unused
    assign phase_beat[p] = '0;
  end

  assign pack_status_word = '{
          reserved: '0,
          term_layer: result_layer[pack_tag],
          iters: result_iters[pack_tag],
          err_slot: frame_err_slot[pack_tag],
          err_len: frame_err_len[pack_tag],
          converged: result_converged[pack_tag],
          code_slot: frame_slot[pack_tag],
          seq_num: frame_seq[pack_tag]
      };

  assign pack_beat = pack_status ? OUT_W'(pack_status_word) : OUT_W'(phase_beat[pack_phase]);

  // output slice
  // m_axis_tready enables the registers below. Through status_accept it also
  // reaches the frame flags above and, by term_seq_done, one- and two-bit
  // registers of the sequencer. The stages before the slice see its skid
  // register, which is full only after a beat arrived while the output was held.
  assign slice_ready = !skid_valid;
  assign slice_push = pack_valid && slice_ready;
  assign out_take = !out_valid || m_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid <= 1'b0;
    end else if (out_take) begin
      skid_valid <= 1'b0;
    end else if (slice_push) begin
      skid_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (slice_ready) begin
      skid_data <= pack_beat;
      skid_last <= pack_status;
      skid_tag  <= pack_tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_data  <= '0;
      out_last  <= 1'b0;
      out_tag   <= 1'b0;
    end else if (out_take) begin
      out_valid <= skid_valid || slice_push;
      if (skid_valid) begin
        out_data <= skid_data;
        out_last <= skid_last;
        out_tag  <= skid_tag;
      end else if (slice_push) begin
        out_data <= pack_beat;
        out_last <= pack_status;
        out_tag  <= pack_tag;
      end
    end
  end

  assign m_axis_tvalid = out_valid && ports_open;
  assign m_axis_tdata = out_data;
  assign m_axis_tuser[0] = out_last;
  assign m_axis_tlast = out_last;

  // frame done, from the accepted status beat
  assign out_status_word = status_word_t'(out_data);

  assign term_seq_done = '{
          valid: status_accept,
          code_slot: out_status_word.code_slot,
          slot_used: !out_status_word.err_slot,
          converged: out_status_word.converged,
          error: out_status_word.err_len || out_status_word.err_slot
      };

  logic unused_frame;
  assign unused_frame = ^{
      seq_term_frame.imax,
      seq_term_frame.tau,
      seq_term_frame.mb,
      out_status_word.reserved,
      out_status_word.term_layer,
      out_status_word.iters,
      out_status_word.seq_num
  };

endmodule
