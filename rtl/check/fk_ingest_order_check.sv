// the checker reads parts of the shared structs, and disable iff samples the reset
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module fk_ingest_order_check
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    s_axis_tvalid,
    input logic                    s_axis_tready,
    input logic       [       0:0] s_axis_tuser,
    input logic                    s_axis_tlast,
    input code_slot_t [       1:0] seq_all_code_slots,
    input frame_start_t            ingest_seq_start,
    input logic                    seq_ingest_release_valid,
    input logic                    seq_ingest_release_slot,
    input logic                    write_valid,
    input logic                    write_slot,
    input logic       [  NB_W-1:0] write_block,
    input addr_t                   write_col
);

  localparam int unsigned SYMS = IN_SYMS_PER_BEAT;
  localparam int unsigned POS_W = $clog2((NB_MAX + 1) * Z + SYMS);

  typedef logic [POS_W-1:0] pos_t;

  typedef enum logic [1:0] {
    FREE,
    LOADING,
    LOADED
  } slot_e;

  // frames as seen at the ports
  logic beat_accept;
  logic first_accept;
  logic last_accept;
  logic start_error;
  logic in_frame;
  seq_t opened;
  seq_t started;
  logic next_slot;
  logic frame_slot;
  logic current_slot;
  logic [NB_W-1:0] frame_nb;
  slot_e [1:0] slot_state;

  assign beat_accept = s_axis_tvalid && s_axis_tready;
  assign first_accept = beat_accept && !in_frame;
  assign last_accept = beat_accept && s_axis_tlast;
  assign start_error = ingest_seq_start.err_len || ingest_seq_start.err_slot;
  assign current_slot = first_accept ? next_slot : frame_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
      opened <= '0;
      started <= '0;
      next_slot <= 1'b0;
      frame_slot <= 1'b0;
      frame_nb <= '0;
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
        slot_state[ingest_seq_start.in_slot] <= start_error ? FREE : LOADED;
      end
      if (seq_ingest_release_valid) begin
        slot_state[seq_ingest_release_slot] <= FREE;
      end
    end
  end

  // write seen by the store, which on gf32 takes each beat from its beat register a cycle
  // after the beat is accepted
  logic store_valid;
  logic store_slot;
  logic [NB_W-1:0] store_block;
  addr_t store_col;
  logic taken;
  logic taken_slot;
  logic [NB_W-1:0] current_nb;
  logic check_valid;
  logic check_slot;
  logic [NB_W-1:0] check_nb;

  assign current_nb = first_accept ? seq_all_code_slots[s_axis_tuser[0]].nb : frame_nb;

  if (Q == 64) begin : g_direct
    assign store_valid = write_valid;
    assign store_slot = write_slot;
    assign store_block = write_block;
    assign store_col = write_col;
    assign taken = beat_accept;
    assign taken_slot = current_slot;
    assign check_valid = ingest_seq_start.valid && !start_error;
    assign check_slot = current_slot;
    assign check_nb = current_nb;
  end else begin : g_registered
    assign store_valid = fk_ingest.g_bit.write_valid_w1;
    assign store_slot = fk_ingest.g_bit.write_slot_w1;
    assign store_block = fk_ingest.g_bit.write_block_w1;
    assign store_col = fk_ingest.g_bit.write_col_w1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        taken <= 1'b0;
        taken_slot <= 1'b0;
        check_valid <= 1'b0;
        check_slot <= 1'b0;
        check_nb <= '0;
      end else begin
        taken <= beat_accept;
        taken_slot <= current_slot;
        check_valid <= ingest_seq_start.valid && !start_error;
        check_slot <= current_slot;
        check_nb <= current_nb;
      end
    end
  end

  // symbol positions written into each slot since its frame opened
  logic [1:0][N_MAX-1:0] written;
  logic [N_MAX-1:0] covered;
  logic opening;
  logic rewrite;
  logic missing;
  pos_t write_pos;

  assign write_pos = pos_t'(store_block) * pos_t'(Z) + pos_t'(store_col);
  assign opening = first_accept && store_slot == next_slot;

  always_comb begin
    covered = '0;
    for (int r = 0; r < SYMS; r++) begin
      if (store_valid && int'(write_pos) + r < N_MAX) begin
        covered[int'(write_pos)+r] = 1'b1;
      end
    end
    rewrite = |(covered & written[store_slot]) && !opening;
    missing = 1'b0;
    for (int n = 0; n < N_MAX; n++) begin
      if (n < int'(check_nb) * Z && !written[check_slot][n] &&
          !(covered[n] && store_slot == check_slot)) begin
        missing = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
    end else begin
      if (first_accept) begin
        written[next_slot] <= '0;
      end
      if (store_valid) begin
        written[store_slot] <= (opening ? '0 : written[store_slot]) | covered;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // one start a frame, at its tlast, in arrival order and slot order
  a_start_at_tlast :
  assert property (ingest_seq_start.valid == last_accept);

  a_start_in_order :
  assert property (ingest_seq_start.valid |-> ingest_seq_start.seq_num == started &&
                   ingest_seq_start.in_slot == started[0]);

  a_frames_open :
  assert property (opened == started + seq_t'(in_frame));

  // a frame takes a free slot, and the store writes each accepted beat into its frame's slot
  a_first_free_slot :
  assert property (first_accept |-> slot_state[next_slot] == FREE);

  a_write_own_slot :
  assert property (store_valid |-> taken && store_slot == taken_slot);

  // each symbol once, and every symbol of a good frame once its last beat is in the store
  a_write_once :
  assert property (store_valid |-> !rewrite);

  a_good_frame_whole :
  assert property (check_valid |-> !missing);

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind fk_ingest fk_ingest_order_check u_ingest_order_check (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .s_axis_tvalid           (s_axis_tvalid),
    .s_axis_tready           (s_axis_tready),
    .s_axis_tuser            (s_axis_tuser),
    .s_axis_tlast            (s_axis_tlast),
    .seq_all_code_slots      (seq_all_code_slots),
    .ingest_seq_start        (ingest_seq_start),
    .seq_ingest_release_valid(seq_ingest_release_valid),
    .seq_ingest_release_slot (seq_ingest_release_slot),
    .write_valid             (store_write_valid),
    .write_slot              (frame_now.in_slot),
    .write_block             (pos_now.block),
    .write_col               (pos_now.col)
);
