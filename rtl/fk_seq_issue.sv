module fk_seq_issue
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic         [       1:0][  NB_W-1:0]             slot_nb,
    input  logic         [       1:0][  MB_W-1:0]             slot_mb,
    input  addr_t        [       1:0][MB_MAX-1:0][NB_MAX-1:0] slot_shift,
    input  logic         [ITER_W-1:0]                         imax,
    input  logic         [ TAU_W-1:0]                         tau,
    input  frame_start_t                                      ingest_seq_start,
    output logic                                              seq_ingest_start_ok,
    output logic                                              seq_ingest_release_valid,
    output logic                                              seq_ingest_release_slot,
    output frame_info_t                                       seq_term_frame,
    input  logic                                              frame_done,
    input  logic         [       1:0]                         tag_stopped,
    output layer_desc_t                                       seq_pipe_desc_s0,
    output store_read_t                                       seq_store_read_ahead
);

  localparam int unsigned RING_W = 2;
  localparam int unsigned ROWS_W = MB_W + ADDR_W;
  localparam int unsigned WAIT_W = START_DELAY - 1;

  typedef logic [RING_W-1:0] ring_count_t;
  typedef logic [ROWS_W-1:0] rows_t;

  typedef struct packed {
    logic [NB_MAX-1:0]  lane_en;
    addr_t [NB_MAX-1:0] lane_addr;
  } lane_set_t;

  // frame start and ring
  logic started;
  logic decoded_start;
  ring_count_t ring_count;
  ring_count_t ring_count_up;
  ring_count_t ring_count_down;
  ring_count_t ring_count_next;
  logic ring_room;
  logic head_tag;
  rows_t start_rows;
  logic [TAU_W-1:0] start_tau;
  logic [WAIT_W-1:0] start_wait;
  logic start_load;
  logic issuing;
  logic issuing_next;
  logic issuing_on;

  // frame being started or issued
  logic frame_info_valid;
  logic frame_tag;
  logic frame_code_slot;
  logic frame_in_slot;
  logic frame_err_len;
  logic frame_err_slot;
  seq_t frame_seq_num;
  logic [ITER_W-1:0] frame_imax;
  logic [TAU_W-1:0] frame_tau;
  logic [NB_W-1:0] frame_nb;
  logic [MB_W-1:0] frame_mb;
  addr_t [MB_MAX-1:0][NB_MAX-1:0] frame_shift;
  addr_t [MB_MAX-1:0][NB_MAX-1:0] frame_start_addr;

  // candidate layer, the next one to issue
  logic cand_valid;
  logic cand_valid_next;
  layer_t cand_layer;
  logic [ITER_W-1:0] cand_iter;
  logic [BROW_W-1:0] cand_brow;
  addr_t cand_row;
  cn_row_t cand_cn_row;
  cn_row_t cand_cn_row_next;
  logic cand_first;
  logic cand_last;
  logic [NB_MAX-1:0] cand_lane_en;
  addr_t [NB_MAX-1:0] cand_lane_addr;
  logic cand_stop;
  logic cand_done;

  // layer after the candidate
  logic row_wrap;
  logic brow_wrap;
  logic iter_wrap;
  addr_t next_row;
  logic [BROW_W-1:0] next_brow;
  logic [ITER_W-1:0] next_iter;
  addr_t [NB_MAX-1:0] next_lane_addr;

  // scoreboard
  logic [HAZARD_SPAN:1] hist_valid;
  lane_set_t [HAZARD_SPAN:1] hist;
  logic [HAZARD_SPAN:1][NB_MAX-1:0] lane_conflict;
  logic hazard;
  logic hold;
  logic issue;

  // input slot release
  logic release_s1;
  logic release_slot_s1;

  function automatic logic layer_is_last(logic [ITER_W-1:0] iter, logic [BROW_W-1:0] brow,
                                         addr_t row, logic [ITER_W-1:0] iters,
                                         logic [MB_W-1:0] block_rows);
    return iter == iters - 1'b1 && MB_W'(brow) == block_rows - 1'b1 && row == addr_t'(Z - 1);
  endfunction

  assign started = ingest_seq_start.valid;
  assign decoded_start = started && !ingest_seq_start.err_len && !ingest_seq_start.err_slot;

  // tau capped at the frame's row count, M = mb x Z
  assign start_rows = rows_t'(slot_mb[ingest_seq_start.code_slot]) * rows_t'(Z);
  assign start_tau = (rows_t'(tau) > start_rows) ? TAU_W'(start_rows) : tau;

  // frame ring
  // started and frame_done come from the stream handshakes, so they only select
  // among values prepared from the registers
  assign ring_count_up   = ring_count + 1'b1;
  assign ring_count_down = ring_count - 1'b1;

  always_comb begin
    case ({started, frame_done})
      2'b10:   ring_count_next = ring_count_up;
      2'b01:   ring_count_next = ring_count_down;
      default: ring_count_next = ring_count;
    endcase
  end

  // ring_count_next < 2
  always_comb begin
    case ({started, frame_done})
      2'b10:   ring_room = ring_count_up < ring_count_t'(2);
      2'b01:   ring_room = ring_count_down < ring_count_t'(2);
      default: ring_room = ring_count < ring_count_t'(2);
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_count <= '0;
      head_tag <= 1'b0;
      frame_info_valid <= 1'b0;
    end else begin
      ring_count <= ring_count_next;
      if (started) begin
        head_tag <= !head_tag;
      end
      frame_info_valid <= started;
    end
  end

  // values sampled at the start, held for the issue
  always_ff @(posedge clk) begin
    if (started) begin
      frame_tag <= head_tag;
      frame_code_slot <= ingest_seq_start.code_slot;
      frame_in_slot <= ingest_seq_start.in_slot;
      frame_err_len <= ingest_seq_start.err_len;
      frame_err_slot <= ingest_seq_start.err_slot;
      frame_seq_num <= ingest_seq_start.seq_num;
      frame_imax <= imax;
      frame_tau <= start_tau;
      frame_nb <= slot_nb[ingest_seq_start.code_slot];
      frame_mb <= slot_mb[ingest_seq_start.code_slot];
    end
  end

  always_comb begin
    seq_term_frame.valid = frame_info_valid;
    seq_term_frame.tag = frame_tag;
    seq_term_frame.code_slot = frame_code_slot;
    seq_term_frame.err_len = frame_err_len;
    seq_term_frame.err_slot = frame_err_slot;
    seq_term_frame.seq_num = frame_seq_num;
    seq_term_frame.imax = frame_imax;
    seq_term_frame.tau = frame_tau;
    seq_term_frame.nb = frame_nb;
    seq_term_frame.mb = frame_mb;
  end

  assign frame_shift = slot_shift[frame_code_slot];

  // first layer loads START_DELAY - 1 cycles after the start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_wait <= '0;
    end else begin
      start_wait <= WAIT_W'({start_wait, decoded_start});
    end
  end

  assign start_load   = start_wait[WAIT_W-1];

  // issuing from the start until the last layer issues or the stop is seen
  assign issuing_on   = issuing && !cand_done;
  assign issuing_next = decoded_start || issuing_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing <= 1'b0;
      seq_ingest_start_ok <= 1'b0;
    end else begin
      issuing <= issuing_next;
      seq_ingest_start_ok <= !decoded_start && !issuing_on && ring_room;
    end
  end

  // scoreboard against the layers in S1 to S6
  for (genvar k = 1; k <= HAZARD_SPAN; k++) begin : g_hist
    for (genvar j = 0; j < NB_MAX; j++) begin : g_lane
      assign lane_conflict[k][j] = hist_valid[k] && hist[k].lane_en[j] && cand_lane_en[j] &&
          hist[k].lane_addr[j] == cand_lane_addr[j];
    end
  end

  assign hazard = |lane_conflict;
  assign hold = !cand_first && hazard;

  // the stop state of the tag is clear by the first issue cycle
  assign cand_stop = cand_valid && tag_stopped[frame_tag];
  assign issue = cand_valid && !cand_stop && !hold;
  assign cand_done = cand_stop || (issue && cand_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid <= '0;
    end else begin
      hist_valid <= {hist_valid[HAZARD_SPAN-1:1], issue};
    end
  end

  always_ff @(posedge clk) begin
    hist <= {hist[HAZARD_SPAN-1:1], cand_lane_en, cand_lane_addr};
  end

  // next layer: row, then block row, then iteration
  assign row_wrap  = cand_row == addr_t'(Z - 1);
  assign brow_wrap = MB_W'(cand_brow) == frame_mb - 1'b1;
  assign iter_wrap = row_wrap && brow_wrap;
  assign next_row  = row_wrap ? '0 : cand_row + 1'b1;
  assign next_iter = iter_wrap ? cand_iter + 1'b1 : cand_iter;

  always_comb begin
    next_brow = cand_brow;
    if (row_wrap) begin
      next_brow = brow_wrap ? '0 : cand_brow + 1'b1;
    end
  end

  // A shift that was never written can hold Z or more. It is reduced modulo Z here, so the
  // lane address stays inside the circulant whatever the table holds.
  for (genvar b = 0; b < MB_MAX; b++) begin : g_start_brow
    for (genvar j = 0; j < NB_MAX; j++) begin : g_start_lane
      assign frame_start_addr[b][j] = frame_shift[b][j] >= addr_t'(Z) ?
          frame_shift[b][j] - addr_t'(Z) : frame_shift[b][j];
    end
  end

  // lane address (row + s[b][j]) mod Z, stepped by one within a block row
  for (genvar j = 0; j < NB_MAX; j++) begin : g_next_lane
    always_comb begin
      if (row_wrap) begin
        next_lane_addr[j] = frame_start_addr[next_brow][j];
      end else if (cand_lane_addr[j] == addr_t'(Z - 1)) begin
        next_lane_addr[j] = '0;
      end else begin
        next_lane_addr[j] = cand_lane_addr[j] + 1'b1;
      end
    end
  end

  assign cand_valid_next = start_load || (cand_valid && !cand_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid <= 1'b0;
    end else begin
      cand_valid <= cand_valid_next;
    end
  end

  always_comb begin
    if (start_load) begin
      cand_cn_row_next = '0;
    end else if (issue) begin
      cand_cn_row_next = iter_wrap ? '0 : cand_cn_row + 1'b1;
    end else begin
      cand_cn_row_next = cand_cn_row;
    end
  end

  always_ff @(posedge clk) begin
    cand_cn_row <= cand_cn_row_next;
  end

  always_ff @(posedge clk) begin
    if (start_load) begin
      cand_layer <= '0;
      cand_iter <= '0;
      cand_brow <= '0;
      cand_row <= '0;
      cand_first <= 1'b1;
      cand_last <= layer_is_last('0, '0, '0, frame_imax, frame_mb);
      for (int j = 0; j < NB_MAX; j++) begin
        cand_lane_en[j] <= NB_W'(j) < frame_nb;
      end
      cand_lane_addr <= frame_start_addr[0];
    end else if (issue) begin
      cand_layer <= cand_layer + 1'b1;
      cand_iter <= next_iter;
      cand_brow <= next_brow;
      cand_row <= next_row;
      cand_first <= next_iter == '0 && next_brow == '0;
      cand_last <= layer_is_last(next_iter, next_brow, next_row, frame_imax, frame_mb);
      cand_lane_addr <= next_lane_addr;
    end
  end

  always_comb begin
    seq_pipe_desc_s0.valid = issue;
    seq_pipe_desc_s0.tag = frame_tag;
    seq_pipe_desc_s0.code_slot = frame_code_slot;
    seq_pipe_desc_s0.in_slot = frame_in_slot;
    seq_pipe_desc_s0.layer = cand_layer;
    seq_pipe_desc_s0.iter = cand_iter;
    seq_pipe_desc_s0.brow = cand_brow;
    seq_pipe_desc_s0.row = cand_row;
    seq_pipe_desc_s0.cn_row = cand_cn_row;
    seq_pipe_desc_s0.first = cand_first;
    seq_pipe_desc_s0.last = cand_last;
    seq_pipe_desc_s0.lane_en = cand_lane_en;
    seq_pipe_desc_s0.lane_addr = cand_lane_addr;
  end

  // The CN store reads the next candidate's row one cycle early and registers
  // the data at the end of S0, because the macro's access time leaves too
  // little of S1 for the recovery. A held candidate is read again.
  assign seq_store_read_ahead.valid  = cand_valid_next;
  assign seq_store_read_ahead.cn_row = cand_cn_row_next;

  // input slot free once the last first-touch layer has read it in S1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_s1 <= 1'b0;
      seq_ingest_release_valid <= 1'b0;
    end else begin
      release_s1 <= issue && cand_first && cand_row == addr_t'(Z - 1);
      seq_ingest_release_valid <= release_s1;
    end
  end

  always_ff @(posedge clk) begin
    release_slot_s1 <= frame_in_slot;
    seq_ingest_release_slot <= release_slot_s1;
  end

endmodule
