module fk_ingest
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      ports_open,
    input  logic                      s_axis_tvalid,
    output logic                      s_axis_tready,
    input  logic         [  IN_W-1:0] s_axis_tdata,
    input  logic         [       0:0] s_axis_tuser,
    input  logic                      s_axis_tlast,
    input  code_slot_t   [       1:0] seq_all_code_slots,
    output frame_start_t              ingest_seq_start,
    input  logic                      seq_ingest_start_ok,
    output logic                      ingest_seq_first_valid,
    output logic                      ingest_seq_first_slot,
    input  logic                      seq_ingest_release_valid,
    input  logic                      seq_ingest_release_slot,
    input  layer_desc_t               seq_ingest_desc_s0,
    output llr_vec_t     [NB_MAX-1:0] ingest_vn_llr_s2
);

  // beat counting
  localparam int unsigned BEAT_SHIFT = $clog2(IN_SYMS_PER_BEAT);
  localparam int unsigned NB_LIMIT = (1 << NB_W) - 1;
  localparam int unsigned SYM_COUNT_W = $clog2(NB_LIMIT * Z + IN_SYMS_PER_BEAT);
  localparam int unsigned BEAT_W = SYM_COUNT_W - BEAT_SHIFT;
  localparam int unsigned COL_SUM_W = ADDR_W + 1;

  // input formats
  localparam bit METRIC_INPUT = (Q == 64);
  localparam int unsigned SYM_IN_W = GF_M * BIT_LLR_W;
  localparam int unsigned USED_IN_W = METRIC_INPUT ? Q * METRIC_W : IN_SYMS_PER_BEAT * SYM_IN_W;

  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [SYM_COUNT_W-1:0] sym_count_t;
  typedef logic [NB_W-1:0] block_t;

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_LOADING,
    SLOT_LOADED
  } slot_state_e;

  typedef struct packed {
    logic  code_slot;
    logic  in_slot;
    logic  err_slot;
    seq_t  seq_num;
    beat_t last_beat;
  } frame_t;

  typedef struct packed {
    block_t block;
    addr_t  col;
  } sym_pos_t;

  logic                                        beat_accept;
  logic                                        first_beat;
  logic                                        first_accept;
  logic                                        last_accept;
  logic                                        slot_ready;
  logic                                        new_slot_valid;

  logic                                        in_frame_q;
  frame_t                                      frame_q;
  frame_t                                      frame_new;
  frame_t                                      frame_now;
  beat_t                                       beat_q;
  beat_t                                       beat_now;
  logic                                        late_q;
  logic                                        late_now;
  logic                                        at_last_beat;
  logic                                        err_len_now;
  logic                                        frame_error;
  sym_pos_t                                    pos_q;
  sym_pos_t                                    pos_now;
  sym_pos_t                                    pos_next;
  seq_t                                        seq_count_q;
  logic                                        slot_next_q;
  slot_state_e                                 slot_state_q      [2];
  slot_state_e                                 slot_state_next   [2];
  logic        [       1:0]                    slot_free;
  logic        [       1:0]                    slot_loaded;

  logic                                        store_write_valid;

  logic                                        read_valid_s0;
  logic                                        read_slot_s0;
  logic                                        read_code_slot_s0;
  logic        [NB_MAX-1:0]                    read_lane_en_s0;
  addr_t       [NB_MAX-1:0]                    read_lane_addr_s0;
  sym_t        [       1:0][NB_MAX-1:0][Z-1:0] code_mult;

  // beat count of a code, ceil(nb * Z / symbols per beat)
  function automatic beat_t beat_count(logic [NB_W-1:0] nb);
    sym_count_t symbols;
    symbols = sym_count_t'(nb) * sym_count_t'(Z) + sym_count_t'(IN_SYMS_PER_BEAT - 1);
    return beat_t'(symbols >> BEAT_SHIFT);
  endfunction

  // handshake
  assign slot_ready = in_frame_q || slot_free[slot_next_q];
  assign s_axis_tready = ports_open && slot_ready && (!s_axis_tlast || seq_ingest_start_ok);
  assign beat_accept = s_axis_tvalid && s_axis_tready;
  assign first_beat = !in_frame_q;
  assign first_accept = beat_accept && first_beat;
  assign last_accept = beat_accept && s_axis_tlast;

  // frame opened by this beat
  assign new_slot_valid = seq_all_code_slots[s_axis_tuser[0]].valid;

  always_comb begin
    frame_new.code_slot = s_axis_tuser[0];
    frame_new.in_slot   = slot_next_q;
    frame_new.err_slot  = !new_slot_valid;
    frame_new.seq_num   = seq_count_q;
    frame_new.last_beat = beat_count(seq_all_code_slots[s_axis_tuser[0]].nb) - beat_t'(1);
  end

  assign frame_now = first_beat ? frame_new : frame_q;
  assign beat_now = first_beat ? '0 : beat_q;
  assign late_now = !first_beat && late_q;
  assign pos_now = first_beat ? '0 : pos_q;

  // length check
  assign at_last_beat = !late_now && (beat_now == frame_now.last_beat);
  assign err_len_now = !at_last_beat;
  assign frame_error = err_len_now || frame_now.err_slot;

  // symbol position of the next beat
  always_comb begin
    logic [COL_SUM_W-1:0] col_sum;
    col_sum  = COL_SUM_W'(pos_now.col) + COL_SUM_W'(IN_SYMS_PER_BEAT);
    pos_next = pos_now;
    if (col_sum >= COL_SUM_W'(Z)) begin
      pos_next.col   = addr_t'(col_sum - COL_SUM_W'(Z));
      pos_next.block = pos_now.block + block_t'(1);
    end else begin
      pos_next.col = addr_t'(col_sum);
    end
  end

  // frame state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
    end else if (beat_accept) begin
      in_frame_q <= !s_axis_tlast;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= '0;
    end else if (first_accept) begin
      frame_q <= frame_new;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      pos_q  <= '0;
    end else if (beat_accept && !late_now) begin
      beat_q <= beat_now + beat_t'(1);
      pos_q  <= pos_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_q <= 1'b0;
    end else if (beat_accept) begin
      late_q <= late_now || at_last_beat;
    end
  end

  // sequence number and slot ring
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_count_q <= '0;
      slot_next_q <= 1'b0;
    end else if (first_accept) begin
      seq_count_q <= seq_count_q + seq_t'(1);
      slot_next_q <= !slot_next_q;
    end
  end

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      slot_state_next[slot] = slot_state_q[slot];
      if (first_accept && (slot_next_q == 1'(slot))) begin
        slot_state_next[slot] = SLOT_LOADING;
      end
      if (last_accept && (frame_now.in_slot == 1'(slot))) begin
        slot_state_next[slot] = frame_error ? SLOT_FREE : SLOT_LOADED;
      end
      if (seq_ingest_release_valid && (seq_ingest_release_slot == 1'(slot))) begin
        slot_state_next[slot] = SLOT_FREE;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_state_q[0] <= SLOT_FREE;
      slot_state_q[1] <= SLOT_FREE;
    end else begin
      slot_state_q[0] <= slot_state_next[0];
      slot_state_q[1] <= slot_state_next[1];
    end
  end

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      slot_free[slot]   = (slot_state_q[slot] == SLOT_FREE);
      slot_loaded[slot] = (slot_state_q[slot] == SLOT_LOADED);
    end
  end

  // sequencer handoff
  assign ingest_seq_first_valid = first_accept && new_slot_valid;
  assign ingest_seq_first_slot  = s_axis_tuser[0];

  always_comb begin
    ingest_seq_start.valid = last_accept;
    ingest_seq_start.code_slot = frame_now.code_slot;
    ingest_seq_start.in_slot = frame_now.in_slot;
    ingest_seq_start.err_len = err_len_now;
    ingest_seq_start.err_slot = frame_now.err_slot;
    ingest_seq_start.seq_num = frame_now.seq_num;
  end

  // store interface
  assign store_write_valid = beat_accept && !late_now && !frame_now.err_slot;

  assign read_valid_s0 = seq_ingest_desc_s0.valid && seq_ingest_desc_s0.first;
  assign read_slot_s0 = seq_ingest_desc_s0.in_slot;
  assign read_code_slot_s0 = seq_ingest_desc_s0.code_slot;
  assign read_lane_en_s0 = seq_ingest_desc_s0.lane_en;
  assign read_lane_addr_s0 = seq_ingest_desc_s0.lane_addr;

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      code_mult[slot] = seq_all_code_slots[slot].mult;
    end
  end

  if (METRIC_INPUT) begin : g_metric
    fk_ingest_metric_store u_store (
        .clk              (clk),
        .rst_n            (rst_n),
        .write_valid      (store_write_valid),
        .write_slot       (frame_now.in_slot),
        .write_code_slot  (frame_now.code_slot),
        .write_block      (pos_now.block),
        .write_col        (pos_now.col),
        .write_metrics    (s_axis_tdata[USED_IN_W-1:0]),
        .code_mult        (code_mult),
        .read_valid_s0    (read_valid_s0),
        .read_slot_s0     (read_slot_s0),
        .read_lane_en_s0  (read_lane_en_s0),
        .read_lane_addr_s0(read_lane_addr_s0),
        .ingest_vn_llr_s2 (ingest_vn_llr_s2)
    );

    logic unused_read_code_slot;
    assign unused_read_code_slot = read_code_slot_s0;
  end else begin : g_bit
    logic write_valid_w1;
    logic write_slot_w1;
    block_t write_block_w1;
    addr_t write_col_w1;
    logic [USED_IN_W-1:0] write_syms_w1;

    // beat register
    // The beat is written one cycle after it is accepted, so that the port's
    // handshake enables these registers alone and not the whole slot array.
    // The slot is first read START_DELAY + 1 cycles after tlast.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_valid_w1 <= 1'b0;
      end else begin
        write_valid_w1 <= store_write_valid;
      end
    end

    always_ff @(posedge clk) begin
      write_slot_w1  <= frame_now.in_slot;
      write_block_w1 <= pos_now.block;
      write_col_w1   <= pos_now.col;
      write_syms_w1  <= s_axis_tdata[USED_IN_W-1:0];
    end

    fk_ingest_bit_store u_store (
        .clk              (clk),
        .rst_n            (rst_n),
        .write_valid      (write_valid_w1),
        .write_slot       (write_slot_w1),
        .write_block      (write_block_w1),
        .write_col        (write_col_w1),
        .write_syms       (write_syms_w1),
        .code_mult        (code_mult),
        .read_valid_s0    (read_valid_s0),
        .read_slot_s0     (read_slot_s0),
        .read_code_slot_s0(read_code_slot_s0),
        .read_lane_en_s0  (read_lane_en_s0),
        .read_lane_addr_s0(read_lane_addr_s0),
        .ingest_vn_llr_s2 (ingest_vn_llr_s2)
    );
  end

  // observed by the bound checker
  logic unused_slot_loaded;
  assign unused_slot_loaded = ^slot_loaded;

  // fields read elsewhere
  if (IN_W > USED_IN_W) begin : g_unused_tdata
    logic unused_tdata;
    assign unused_tdata = ^s_axis_tdata[IN_W-1:USED_IN_W];
  end

  logic unused_fields;
  always_comb begin
    unused_fields = ^{seq_ingest_desc_s0.tag, seq_ingest_desc_s0.layer,
                      seq_ingest_desc_s0.iter, seq_ingest_desc_s0.brow,
                      seq_ingest_desc_s0.row, seq_ingest_desc_s0.cn_row,
                      seq_ingest_desc_s0.last};
    for (int slot = 0; slot < 2; slot++) begin
      unused_fields = unused_fields ^ (^{seq_all_code_slots[slot].shift,
                                          seq_all_code_slots[slot].mb});
    end
  end

endmodule
