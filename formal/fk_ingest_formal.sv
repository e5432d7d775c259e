module fk_ingest_formal
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     ports_open,
    input logic                     s_axis_tvalid,
    input logic        [  IN_W-1:0] s_axis_tdata,
    input logic        [       0:0] s_axis_tuser,
    input logic                     s_axis_tlast,
    input code_slot_t  [       1:0] seq_all_code_slots,
    input logic                     seq_ingest_start_ok,
    input logic                     seq_ingest_release_valid,
    input logic                     seq_ingest_release_slot,
    input layer_desc_t              seq_ingest_desc_s0
);

  localparam bit METRIC_INPUT = (Q == 64);
  localparam int unsigned SYMS = IN_SYMS_PER_BEAT;
  localparam int unsigned SYM_IN_W = METRIC_INPUT ? Q * METRIC_W : GF_M * BIT_LLR_W;
  localparam int unsigned POS_W = $clog2((1 << NB_W) * Z + SYMS) + 2;
  localparam int unsigned POS_LIMIT = (1 << NB_W) * Z + SYMS;
  localparam int unsigned AGE_MAX = START_DELAY - 1;
  localparam int unsigned AGE_W = $clog2(START_DELAY);

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [SYM_IN_W-1:0] sym_in_t;
  typedef logic [AGE_W-1:0] age_t;

  typedef enum logic [1:0] {
    FREE,
    LOADING,
    LOADED
  } slot_e;

  logic s_axis_tready;
  frame_start_t ingest_seq_start;
  logic ingest_seq_first_valid;
  logic ingest_seq_first_slot;
  llr_vec_t [NB_MAX-1:0] ingest_vn_llr_s2;

  fk_ingest u_ingest (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ports_open              (ports_open),
      .s_axis_tvalid           (s_axis_tvalid),
      .s_axis_tready           (s_axis_tready),
      .s_axis_tdata            (s_axis_tdata),
      .s_axis_tuser            (s_axis_tuser),
      .s_axis_tlast            (s_axis_tlast),
      .seq_all_code_slots      (seq_all_code_slots),
      .ingest_seq_start        (ingest_seq_start),
      .seq_ingest_start_ok     (seq_ingest_start_ok),
      .ingest_seq_first_valid  (ingest_seq_first_valid),
      .ingest_seq_first_slot   (ingest_seq_first_slot),
      .seq_ingest_release_valid(seq_ingest_release_valid),
      .seq_ingest_release_slot (seq_ingest_release_slot),
      .seq_ingest_desc_s0      (seq_ingest_desc_s0),
      .ingest_vn_llr_s2        (ingest_vn_llr_s2)
  );

  // store write port, a cycle after the beat is accepted: the beat register on
  // gf32, W1 of the metric pipeline on gf64
  logic write_valid;
  logic write_slot;
  logic [NB_W-1:0] write_block;
  addr_t write_col;
  sym_in_t [SYMS-1:0] write_syms;

  if (METRIC_INPUT) begin : g_metric_port
    assign write_valid = u_ingest.g_metric.u_store.ctrl_w1.valid;
    assign write_slot = u_ingest.g_metric.u_store.ctrl_w1.slot;
    assign write_block = NB_W'(u_ingest.g_metric.u_store.ctrl_w1.block);
    assign write_col = u_ingest.g_metric.u_store.ctrl_w1.col;
    assign write_syms = u_ingest.g_metric.u_store.metrics_w1;
  end else begin : g_bit_port
    assign write_valid = u_ingest.g_bit.u_store.write_valid;
    assign write_slot = u_ingest.g_bit.u_store.write_slot;
    assign write_block = u_ingest.g_bit.u_store.write_block;
    assign write_col = u_ingest.g_bit.u_store.write_col;
    assign write_syms = u_ingest.g_bit.u_store.write_syms;
  end

  // reset in the first cycle only
  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init);
  end

  // one symbol of the input slots, anywhere in the banks, chosen by the initial state
  logic [NB_W-1:0] probe_block;
  addr_t probe_col;
  pos_t probe_pos;

  always_ff @(posedge clk) begin
    probe_block <= probe_block;
    probe_col <= probe_col;
  end

  assign probe_pos = pos_t'(probe_block) * pos_t'(Z) + pos_t'(probe_col);

  always_comb begin
    assume (probe_block < NB_W'(NB_MAX) && probe_col < addr_t'(Z));
  end

  // frames as seen at the ports
  logic beat_accept;
  logic first_accept;
  logic last_accept;
  logic in_frame;
  seq_t opened;
  seq_t started;
  logic next_slot;
  logic frame_slot;
  logic [NB_W-1:0] frame_nb;
  logic frame_good;
  slot_e [1:0] slot_state;
  logic [1:0] slot_code;
  logic [1:0][NB_W-1:0] slot_nb;
  age_t [1:0] slot_age;

  assign beat_accept = s_axis_tvalid && s_axis_tready;
  assign first_accept = beat_accept && !in_frame;
  assign last_accept = beat_accept && s_axis_tlast;

  // the sequencer frees only a slot that holds a decoded frame, and code slots hold legal sizes
  always_comb begin
    if (rst_n) begin
      assume (!seq_ingest_release_valid || slot_state[seq_ingest_release_slot] == LOADED);
    end
    for (int s = 0; s < 2; s++) begin
      assume (seq_all_code_slots[s].nb >= NB_W'(NB_MIN) && seq_all_code_slots[s].nb <= NB_W'(NB_MAX));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
      opened <= '0;
      started <= '0;
      next_slot <= 1'b0;
      slot_state <= {FREE, FREE};
      slot_age <= {age_t'(AGE_MAX), age_t'(AGE_MAX)};
    end else begin
      if (beat_accept) begin
        in_frame <= !s_axis_tlast;
      end
      if (first_accept) begin
        opened <= opened + 1'b1;
        next_slot <= !next_slot;
        frame_slot <= next_slot;
        frame_nb <= seq_all_code_slots[s_axis_tuser[0]].nb;
        frame_good <= seq_all_code_slots[s_axis_tuser[0]].valid;
        slot_state[next_slot] <= LOADING;
        slot_code[next_slot] <= s_axis_tuser[0];
        slot_nb[next_slot] <= seq_all_code_slots[s_axis_tuser[0]].nb;
      end
      for (int s = 0; s < 2; s++) begin
        if (slot_age[s] != age_t'(AGE_MAX)) begin
          slot_age[s] <= slot_age[s] + 1'b1;
        end
      end
      if (ingest_seq_start.valid) begin
        started <= started + 1'b1;
        slot_state[ingest_seq_start.in_slot] <= (ingest_seq_start.err_len ||
            ingest_seq_start.err_slot) ? FREE : LOADED;
        slot_age[ingest_seq_start.in_slot] <= '0;
      end
      if (seq_ingest_release_valid) begin
        slot_state[seq_ingest_release_slot] <= FREE;
      end
    end
  end

  // beat accepted in the cycle before, which the store write port writes now
  logic current_slot;
  logic taken;
  logic taken_slot;

  assign current_slot = first_accept ? next_slot : frame_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken <= 1'b0;
    end else begin
      taken <= beat_accept;
    end
    taken_slot <= current_slot;
  end

  // multiplier of the probed column
  // MULT of a code slot is written only while no frame that found the slot
  // VALID is in the block, so it holds from such a frame's first beat to the
  // cycle after its input slot is freed.
  sym_t [1:0] probe_mult;
  sym_t [1:0] probe_mult_q;
  logic [1:0] code_busy;
  logic [1:0] code_busy_q;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      probe_mult[c] = seq_all_code_slots[c].mult[probe_block][probe_col];
      code_busy[c] = first_accept && s_axis_tuser[0] == 1'(c) && seq_all_code_slots[c].valid;
      for (int s = 0; s < 2; s++) begin
        if (slot_state[s] == LOADED && slot_code[s] == 1'(c)) begin
          code_busy[c] = 1'b1;
        end
        if (slot_state[s] == LOADING && slot_code[s] == 1'(c) && frame_good) begin
          code_busy[c] = 1'b1;
        end
      end
      if (rst_n && code_busy_q[c]) begin
        assume (probe_mult[c] == probe_mult_q[c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_busy_q <= '0;
    end else begin
      code_busy_q <= code_busy;
    end
    probe_mult_q <= probe_mult;
  end

  // the probed symbol as it enters at s_axis_tdata, with a symbol position
  // counted from the ports
  logic frame_good_now;
  logic [NB_W-1:0] frame_nb_now;
  pos_t port_pos;
  pos_t port_pos_now;
  pos_t port_pos_next;
  logic port_hit;
  sym_in_t port_sym;
  logic [1:0] probe_taken;
  sym_in_t [1:0] probe_in;
  logic [1:0] probe_last;

  assign frame_good_now = first_accept ? seq_all_code_slots[s_axis_tuser[0]].valid : frame_good;
  assign frame_nb_now = first_accept ? seq_all_code_slots[s_axis_tuser[0]].nb : frame_nb;
  assign port_pos_now = first_accept ? '0 : port_pos;
  assign port_pos_next = (port_pos_now >= pos_t'(POS_LIMIT)) ? port_pos_now : port_pos_now + pos_t'(SYMS);
  assign port_hit = beat_accept && frame_good_now && probe_pos >= port_pos_now &&
      probe_pos < port_pos_now + pos_t'(SYMS) && probe_pos < pos_t'(frame_nb_now) * pos_t'(Z);

  always_comb begin
    port_sym = '0;
    for (int i = 0; i < SYMS; i++) begin
      if (probe_pos == port_pos_now + pos_t'(i)) begin
        port_sym = s_axis_tdata[i*SYM_IN_W+:SYM_IN_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_pos <= '0;
      probe_taken <= '0;
    end else begin
      if (beat_accept) begin
        port_pos <= port_pos_next;
      end
      if (first_accept) begin
        probe_taken[next_slot] <= 1'b0;
      end
      if (port_hit) begin
        probe_taken[current_slot] <= 1'b1;
        probe_in[current_slot] <= port_sym;
        probe_last[current_slot] <= s_axis_tlast;
      end
    end
  end

  // writes that cover the probed symbol, per slot since its frame opened
  pos_t write_pos;
  logic probe_hit;
  sym_in_t probe_sym;
  logic [1:0] probe_written;

  assign write_pos = pos_t'(write_block) * pos_t'(Z) + pos_t'(write_col);
  assign probe_hit = write_valid && probe_pos >= write_pos && probe_pos < write_pos + pos_t'(SYMS);
  assign probe_sym = write_syms[probe_pos-write_pos];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_written <= '0;
    end else begin
      if (first_accept) begin
        probe_written[next_slot] <= 1'b0;
      end
      if (probe_hit) begin
        probe_written[write_slot] <= 1'b1;
      end
    end
  end

  // frame end, checked when the last beat has reached the store
  logic start_error;
  logic frame_covers_probe;
  logic good_start;
  logic good_start_q;
  logic good_slot_q;
  logic frame_written;

  assign start_error = ingest_seq_start.err_len || ingest_seq_start.err_slot;
  assign frame_covers_probe = probe_pos < pos_t'(frame_nb) * pos_t'(Z);
  assign good_start = ingest_seq_start.valid && !start_error && frame_covers_probe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      good_start_q <= 1'b0;
    end else begin
      good_start_q <= good_start;
    end
    good_slot_q <= ingest_seq_start.in_slot;
  end

  assign frame_written = probe_written[good_slot_q] || (probe_hit && write_slot == good_slot_q);

  pos_t queued_pos;

  assign queued_pos = pos_t'(u_ingest.pos_q.block) * pos_t'(Z) + pos_t'(u_ingest.pos_q.col);

  // first-touch read of the probed symbol, from the interface's start delay
  // after tlast, followed to S2
  logic read_probe;
  logic [2:1] read_probe_s;
  logic [2:1] read_last_s;
  sym_t [2:1] read_mult_s;

  always_comb begin
    logic slot;
    slot = seq_ingest_desc_s0.in_slot;
    read_probe = rst_n && seq_ingest_desc_s0.valid && seq_ingest_desc_s0.first &&
        seq_ingest_desc_s0.lane_en[probe_block] && seq_ingest_desc_s0.lane_addr[probe_block] == probe_col &&
        slot_state[slot] == LOADED && slot_age[slot] == age_t'(AGE_MAX) && probe_taken[slot] &&
        seq_ingest_desc_s0.code_slot == slot_code[slot] && probe_mult[slot_code[slot]] != '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_probe_s <= '0;
    end else begin
      read_probe_s <= {read_probe_s[1], read_probe};
    end
    read_last_s <= {read_last_s[1], probe_last[seq_ingest_desc_s0.in_slot]};
    read_mult_s <= {read_mult_s[1], probe_mult[slot_code[seq_ingest_desc_s0.in_slot]]};
  end

  // field product by shift and add, apart from the package's log tables
  function automatic sym_t field_mul(sym_t a, sym_t b);
    logic [SYM_W:0] product;
    product = '0;
    for (int k = SYM_W - 1; k >= 0; k--) begin
      product = {product[SYM_W-1:0], 1'b0};
      if (product[SYM_W]) begin
        product = product ^ (SYM_W + 1)'(GF_POLY);
      end
      if (b[k]) begin
        product = product ^ {1'b0, a};
      end
    end
    return product[SYM_W-1:0];
  endfunction

  // L_y(h a) = L_x(a) for every a
  function automatic logic scaled_by(llr_vec_t llr_y, llr_vec_t llr_x, sym_t h);
    logic match;
    match = 1'b1;
    for (int a = 0; a < Q; a++) begin
      match = match && (llr_y[field_mul(h, sym_t'(a))] == llr_x[a]);
    end
    return match;
  endfunction

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // one start a frame, at its tlast, in arrival order and slot order
      assert (ingest_seq_start.valid == last_accept);
      assert (!ingest_seq_start.valid || ingest_seq_start.seq_num == started);
      assert (!ingest_seq_start.valid || ingest_seq_start.in_slot == started[0]);
      assert (!in_frame || opened == started + 1'b1);
      assert (in_frame || opened == started);

      // a frame takes a free slot, and each beat is written a cycle later into its own
      assert (!first_accept || slot_state[next_slot] == FREE);
      assert (!write_valid || (taken && write_slot == taken_slot));

      // each symbol once, as it came in at the port, and every symbol of a good frame
      assert (!(probe_hit && probe_written[write_slot]));
      assert (!probe_hit || probe_pos >= pos_t'(slot_nb[write_slot]) * pos_t'(Z) ||
          (probe_taken[write_slot] && probe_sym == probe_in[write_slot]));
      assert (!(good_start_q && !frame_written));

      // the unit's own frame state agrees with the ports, which makes the above inductive
      assert (u_ingest.in_frame_q == in_frame);
      assert (u_ingest.slot_next_q == next_slot);
      assert (u_ingest.seq_count_q == opened && next_slot == opened[0]);
      assert (!in_frame || (frame_slot == started[0] && u_ingest.frame_q.seq_num == started));
      assert (u_ingest.slot_state_q[0] == slot_state[0] && slot_state[0] inside {FREE, LOADING, LOADED});
      assert (u_ingest.slot_state_q[1] == slot_state[1] && slot_state[1] inside {FREE, LOADING, LOADED});
      assert (!in_frame || (u_ingest.frame_q.in_slot == frame_slot &&
          u_ingest.frame_q.code_slot == slot_code[frame_slot] && frame_nb == slot_nb[frame_slot] &&
          u_ingest.frame_q.err_slot == !frame_good &&
          u_ingest.frame_q.last_beat == u_ingest.beat_count(frame_nb) - 1'b1));
      assert (u_ingest.pos_q.col < addr_t'(Z));
      assert (!in_frame || (slot_state[frame_slot] == LOADING && slot_state[!frame_slot] != LOADING
          && frame_nb >= NB_W'(NB_MIN) && frame_nb <= NB_W'(NB_MAX)
          && u_ingest.pos_q.block <= frame_nb));
      assert (in_frame || (slot_state[0] != LOADING && slot_state[1] != LOADING));
      assert (!in_frame || u_ingest.late_q || (u_ingest.beat_q <= u_ingest.frame_q.last_beat &&
          queued_pos == pos_t'(u_ingest.beat_q) * pos_t'(SYMS)));
      assert (!in_frame || !u_ingest.late_q ||
          queued_pos == (pos_t'(u_ingest.frame_q.last_beat) + 1'b1) * pos_t'(SYMS));
      assert (!in_frame || u_ingest.frame_q.err_slot ||
          (probe_written[frame_slot] || probe_hit) == (probe_pos < queued_pos));
      assert (!(in_frame && write_valid) || (!u_ingest.frame_q.err_slot &&
          write_pos + pos_t'(SYMS) == queued_pos));
      assert (!write_valid || probe_written[write_slot] == (probe_pos < write_pos));
      assert (!in_frame || (u_ingest.late_q ? port_pos >= queued_pos : port_pos == queued_pos));
      assert (!in_frame || (frame_good ?
          probe_taken[frame_slot] == (probe_pos < port_pos && frame_covers_probe) : !probe_taken[frame_slot]));
      for (int s = 0; s < 2; s++) begin
        assert (!probe_taken[s] || probe_pos < pos_t'(slot_nb[s]) * pos_t'(Z));
        if (slot_state[s] == LOADED && probe_taken[s]) begin
          assert (probe_written[s] || (slot_age[s] == '0 && probe_hit && write_slot == 1'(s)));
        end
      end

      // a whole good frame, and a slot used again
      cover (good_start_q);
      cover (first_accept && started == seq_t'(2) && probe_written == 2'b11);
    end
  end

  if (METRIC_INPUT) begin : g_metric_data
    typedef logic [METRIC_W-1:0] metric_t;
    typedef metric_t [Q-1:0] metric_vec_t;

    function automatic sym_t alpha_power(sym_t exponent);
      sym_t power;
      sym_t result;
      power = sym_t'(2);
      result = sym_t'(1);
      for (int i = 0; i < SYM_W; i++) begin
        if (exponent[i]) begin
          result = field_mul(result, power);
        end
        power = field_mul(power, power);
      end
      return result;
    endfunction

    function automatic llr_vec_t widen(metric_vec_t row);
      llr_vec_t llr;
      for (int a = 0; a < Q; a++) begin
        llr[a] = llr_t'(row[a]);
      end
      return llr;
    endfunction

    // probe writes followed to the memory write at the end of W3, with a flag
    // that drops when the slot's next frame opens
    logic [3:2] hit_w;
    logic [3:2] fresh_w;
    logic [3:2] slot_w;
    sym_in_t [3:2] sym_w;
    sym_t [3:2] mult_w;
    logic [1:0] stored;
    logic [1:0] stored_fresh;
    sym_in_t [1:0] stored_sym;
    sym_t [1:0] stored_mult;
    metric_vec_t [1:0] stored_row;
    metric_vec_t [1:0] probe_row;
    metric_vec_t [2:1] read_row_s;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        hit_w <= '0;
        stored <= '0;
        stored_fresh <= '0;
      end else begin
        hit_w <= {hit_w[2], probe_hit};
        if (first_accept) begin
          stored_fresh[next_slot] <= 1'b0;
        end
        if (hit_w[3]) begin
          stored[slot_w[3]] <= 1'b1;
          stored_fresh[slot_w[3]] <= fresh_w[3] && !(first_accept && next_slot == slot_w[3]);
        end
      end
      fresh_w <= {fresh_w[2] && !(first_accept && next_slot == slot_w[2]), 1'b1};
      slot_w <= {slot_w[2], write_slot};
      sym_w <= {sym_w[2], probe_in[write_slot]};
      mult_w <= {mult_w[2], probe_mult[slot_code[write_slot]]};
      if (hit_w[3]) begin
        stored_sym[slot_w[3]] <= sym_w[3];
        stored_mult[slot_w[3]] <= mult_w[3];
        stored_row[slot_w[3]] <= u_ingest.g_metric.u_store.row_w3;
      end
      read_row_s <= {read_row_s[1], stored_row[seq_ingest_desc_s0.in_slot]};
    end

    for (genvar s = 0; s < 2; s++) begin : g_slot
      metric_vec_t [NB_MAX-1:0] rows;

      for (genvar j = 0; j < NB_MAX; j++) begin : g_block
        assign rows[j] = u_ingest.g_metric.u_store.g_slot[s].g_block[j].u_ram.mem_q[probe_col];
      end

      assign probe_row[s] = rows[probe_block];
    end

    // the sequencer issues no address of Z or more
    always_comb begin
      if (rst_n && seq_ingest_desc_s0.valid && seq_ingest_desc_s0.first) begin
        for (int j = 0; j < NB_MAX; j++) begin
          if (seq_ingest_desc_s0.lane_en[j]) begin
            assume (seq_ingest_desc_s0.lane_addr[j] < addr_t'(Z));
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        // W1 looks up the multiplier of the probe's column in its frame's code slot
        if (probe_hit && probe_mult[slot_code[write_slot]] != '0) begin
          assert (u_ingest.g_metric.u_store.code_slot_w1 == slot_code[write_slot]);
          assert (alpha_power(u_ingest.g_metric.u_store.log_h_w1) == probe_mult[slot_code[write_slot]]);
        end

        // the probe's metrics and row down the stages
        if (hit_w[2]) begin
          assert (u_ingest.g_metric.u_store.ctrl_w2.valid &&
              u_ingest.g_metric.u_store.ctrl_w2.slot == slot_w[2] &&
              NB_W'(u_ingest.g_metric.u_store.ctrl_w2.block) == probe_block &&
              u_ingest.g_metric.u_store.ctrl_w2.col == probe_col);
          assert (u_ingest.g_metric.u_store.metrics_w2 == sym_w[2]);
        end
        if (hit_w[3]) begin
          assert (u_ingest.g_metric.u_store.ctrl_w3.valid &&
              u_ingest.g_metric.u_store.ctrl_w3.slot == slot_w[3] &&
              NB_W'(u_ingest.g_metric.u_store.ctrl_w3.block) == probe_block &&
              u_ingest.g_metric.u_store.ctrl_w3.col == probe_col);
        end
        for (int k = 2; k <= 3; k++) begin
          if (hit_w[k] && fresh_w[k] && slot_state[slot_w[k]] != FREE) begin
            assert (probe_written[slot_w[k]] && probe_taken[slot_w[k]] &&
                sym_w[k] == probe_in[slot_w[k]] && mult_w[k] == probe_mult[slot_code[slot_w[k]]]);
          end
        end

        // the row stays in the memory, and a slot read from the start delay on holds its own frame's
        for (int s = 0; s < 2; s++) begin
          assert (!stored[s] || probe_row[s] == stored_row[s]);
          if (slot_state[s] != FREE && probe_written[s] && !stored_fresh[s]) begin
            assert ((hit_w[2] && fresh_w[2] && slot_w[2] == 1'(s)) ||
                (hit_w[3] && fresh_w[3] && slot_w[3] == 1'(s)));
          end
          if (stored_fresh[s] && slot_state[s] != FREE) begin
            assert (stored[s] && probe_written[s] && probe_taken[s] && stored_sym[s] == probe_in[s] &&
                stored_mult[s] == probe_mult[slot_code[s]]);
          end

          // writes of a loaded slot's frame leave the stages one a cycle after tlast
          if (slot_state[s] == LOADED) begin
            assert (!(u_ingest.g_metric.u_store.ctrl_w1.valid && u_ingest.g_metric.u_store.ctrl_w1.slot == 1'(s)) ||
                slot_age[s] == age_t'(0));
            assert (!(u_ingest.g_metric.u_store.ctrl_w2.valid && u_ingest.g_metric.u_store.ctrl_w2.slot == 1'(s)) ||
                slot_age[s] <= age_t'(1));
            assert (!(u_ingest.g_metric.u_store.ctrl_w3.valid && u_ingest.g_metric.u_store.ctrl_w3.slot == 1'(s)) ||
                slot_age[s] <= age_t'(2));
          end
        end

        // what the first-touch read gives the lane
        if (read_probe_s[2]) begin
          assert (ingest_vn_llr_s2[probe_block] == widen(read_row_s[2]));
        end
        cover (read_probe_s[2] && read_last_s[2]);
      end
    end
  end else begin : g_bit_data
    localparam int unsigned MAG_MAX = (1 << (BIT_LLR_W - 1)) - 1;
    localparam int unsigned SUM_W = $clog2(GF_M * MAG_MAX + 1);

    // gf32 channel LLR from the bit LLRs, -32 taken as -31
    function automatic llr_vec_t channel_llr(sym_in_t bit_llrs);
      logic [BIT_LLR_W-1:0] lambda;
      logic [BIT_LLR_W-1:0] magnitude;
      logic [SUM_W-1:0] sum;
      llr_vec_t llr;
      for (int a = 0; a < Q; a++) begin
        sum = '0;
        for (int k = 0; k < GF_M; k++) begin
          lambda = bit_llrs[k*BIT_LLR_W+:BIT_LLR_W];
          magnitude = lambda[BIT_LLR_W-1] ? -lambda : lambda;
          if (magnitude > BIT_LLR_W'(MAG_MAX)) begin
            magnitude = BIT_LLR_W'(MAG_MAX);
          end
          if (a[k] != lambda[BIT_LLR_W-1]) begin
            sum = sum + SUM_W'(magnitude);
          end
        end
        llr[a] = (sum > SUM_W'(LLR_MAX)) ? llr_t'(LLR_MAX) : llr_t'(sum);
      end
      return llr;
    endfunction

    // The read is checked in two steps, because the solver does not finish
    // when one assertion holds both the LLR forming and the multiply. S1
    // reads the symbol that came in and forms its channel LLR, and S2 holds
    // the vector formed in S1 multiplied by h.
    sym_in_t bank_entry;
    sym_in_t read_sym_s1;
    llr_vec_t read_llr_s2;

    assign bank_entry = u_ingest.g_bit.u_store.bank_entry_s1[probe_block];

    always_ff @(posedge clk) begin
      read_sym_s1 <= probe_in[seq_ingest_desc_s0.in_slot];
      read_llr_s2 <= u_ingest.g_bit.u_store.llr_x_s1[probe_block];
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        // the stored bit LLRs stay until the slot is freed
        for (int s = 0; s < 2; s++) begin
          if (slot_state[s] != FREE && probe_written[s] && probe_pos < pos_t'(slot_nb[s]) * pos_t'(Z)) begin
            assert (u_ingest.g_bit.u_store.bank_q[s][probe_block][probe_col] == probe_in[s]);
          end
        end

        // what the first-touch read gives the lane
        if (read_probe_s[1]) begin
          assert (bank_entry == read_sym_s1);
          assert (u_ingest.g_bit.u_store.llr_x_s1[probe_block] == channel_llr(bank_entry));
        end
        if (read_probe_s[2]) begin
          assert (scaled_by(ingest_vn_llr_s2[probe_block], read_llr_s2, read_mult_s[2]));
        end
        cover (read_probe_s[2] && read_last_s[2]);
      end
    end
  end

endmodule
