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

  localparam int unsigned SYMS = IN_SYMS_PER_BEAT;
  localparam int unsigned POS_W = $clog2((1 << NB_W) * Z + SYMS) + 2;

  typedef logic [POS_W-1:0] pos_t;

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

  // store write port, after the beat register
  logic write_valid;
  logic write_slot;
  logic [NB_W-1:0] write_block;
  addr_t write_col;
  bit_llr_vec_t [SYMS-1:0] write_syms;

  assign write_valid = u_ingest.g_bit.u_store.write_valid;
  assign write_slot = u_ingest.g_bit.u_store.write_slot;
  assign write_block = u_ingest.g_bit.u_store.write_block;
  assign write_col = u_ingest.g_bit.u_store.write_col;
  assign write_syms = u_ingest.g_bit.u_store.write_syms;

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
  slot_e [1:0] slot_state;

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
    end else begin
      if (beat_accept) begin
        in_frame <= !s_axis_tlast;
      end
      if (first_accept) begin
        opened <= opened + 1'b1;
        next_slot <= !next_slot;
        frame_slot <= next_slot;
        frame_nb <= seq_all_code_slots[s_axis_tuser[0]].nb;
        slot_state[next_slot] <= LOADING;
      end
      if (ingest_seq_start.valid) begin
        started <= started + 1'b1;
        slot_state[ingest_seq_start.in_slot] <= (ingest_seq_start.err_len ||
            ingest_seq_start.err_slot) ? FREE : LOADED;
      end
      if (seq_ingest_release_valid) begin
        slot_state[seq_ingest_release_slot] <= FREE;
      end
    end
  end

  // beat accepted in the cycle before, which the beat register writes now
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

  // writes that cover the probed symbol, per slot since its frame opened
  pos_t write_pos;
  logic probe_hit;
  bit_llr_vec_t probe_sym;
  logic [1:0] probe_written;
  bit_llr_vec_t [1:0] probe_value;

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
        probe_value[write_slot] <= probe_sym;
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

      // each symbol once, and every symbol of a good frame
      assert (!(probe_hit && probe_written[write_slot]));
      assert (!(good_start_q && !frame_written));

      // the unit's own frame state agrees with the ports, which makes the above inductive
      assert (u_ingest.in_frame_q == in_frame);
      assert (u_ingest.slot_next_q == next_slot);
      assert (u_ingest.seq_count_q == opened && next_slot == opened[0]);
      assert (!in_frame || (frame_slot == started[0] && u_ingest.frame_q.seq_num == started));
      assert (u_ingest.slot_state_q[0] == slot_state[0]);
      assert (u_ingest.slot_state_q[1] == slot_state[1]);
      assert (!in_frame || (u_ingest.frame_q.in_slot == frame_slot &&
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

      // the stored symbol stays until the slot is freed
      for (int s = 0; s < 2; s++) begin
        if (slot_state[s] != FREE && probe_written[s]) begin
          assert (u_ingest.g_bit.u_store.bank_q[s][probe_block][probe_col] == probe_value[s]);
        end
      end

      // a whole good frame, and a slot used again
      cover (good_start_q);
      cover (first_accept && started == seq_t'(2) && probe_written == 2'b11);
    end
  end

endmodule
