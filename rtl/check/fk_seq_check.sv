// the checker reads parts of the shared structs, and disable iff samples the reset
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module fk_seq_check
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          ports_open,
    input logic         [APB_ADDR_W-1:0] paddr,
    input logic                          psel,
    input logic                          penable,
    input logic                          pwrite,
    input logic         [APB_DATA_W-1:0] pwdata,
    input logic         [           3:0] pstrb,
    input logic         [APB_DATA_W-1:0] prdata,
    input logic                          pready,
    input logic                          pslverr,
    input code_slot_t   [           1:0] seq_all_code_slots,
    input frame_start_t                  ingest_seq_start,
    input logic                          seq_ingest_start_ok,
    input logic                          ingest_seq_first_valid,
    input logic                          ingest_seq_first_slot,
    input logic                          seq_ingest_release_valid,
    input logic                          seq_ingest_release_slot,
    input frame_info_t                   seq_term_frame,
    input frame_done_t                   term_seq_done,
    input stop_table_t                   term_all_stops,
    input layer_desc_t                   seq_pipe_desc_s0
);

  localparam int unsigned RING_W = 2;
  localparam int unsigned BUSY_W = 3;
  localparam int unsigned STALL_W = 4;
  localparam int unsigned ROWS_W = MB_W + ADDR_W;

  localparam int unsigned TABLE_W = (ADDR_W > SYM_W) ? ADDR_W : SYM_W;

  typedef logic [BUSY_W-1:0] busy_t;
  typedef logic [STALL_W-1:0] stall_t;
  typedef addr_t [MB_MAX-1:0][NB_MAX-1:0] shift_table_t;
  typedef sym_t [N_MAX-1:0] mult_table_t;

  layer_desc_t desc;
  logic apb_access;
  logic table_address;
  logic decoded_start;

  // reference state kept from the ports
  logic [RING_W-1:0] ring_count;
  busy_t [1:0] busy_count;
  logic [START_DELAY:1] first_due;
  logic pending;
  layer_desc_t previous;
  logic [ITER_W-1:0] frame_imax;
  layer_desc_t [HAZARD_SPAN:1] history;
  stall_t stall_run;
  stall_t stall_total;

  // expected layer after the previous one
  code_slot_t code;
  logic [ROWS_W-1:0] rows;
  logic row_wrap;
  addr_t next_row;
  logic [BROW_W-1:0] next_brow;
  logic next_first;
  addr_t [NB_MAX-1:0] next_lane_addr;
  logic [HAZARD_SPAN:1][NB_MAX-1:0] issue_meet;
  logic [HAZARD_SPAN:1][NB_MAX-1:0] next_meet;
  logic issue_hazard;
  logic next_hazard;
  logic stopped;
  logic stall;

  assign desc = seq_pipe_desc_s0;
  assign apb_access = psel && penable;
  assign decoded_start = ingest_seq_start.valid && !ingest_seq_start.err_len &&
      !ingest_seq_start.err_slot;

  // SHIFT and MULT are not reset, so their reads may be unknown
  assign table_address = paddr[APB_ADDR_W-1:13] inside {3'd1, 3'd2} &&
      (paddr[12:9] == 4'b0010 || paddr[12]);

  function automatic logic lanes_meet(layer_desc_t a, layer_desc_t b);
    logic meet;
    meet = 1'b0;
    for (int j = 0; j < NB_MAX; j++) begin
      if (a.lane_en[j] && b.lane_en[j] && a.lane_addr[j] == b.lane_addr[j]) begin
        meet = 1'b1;
      end
    end
    return a.valid && b.valid && meet;
  endfunction

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // APB, slave side
  a_pready_in_access :
  assert property (pready |-> apb_access);

  a_pslverr_with_pready :
  assert property (pslverr |-> pready);

  a_zero_wait :
  assert property (apb_access && ports_open |-> pready);

  a_closed :
  assert property (!ports_open |-> !pready);

  a_prdata_known :
  assert property (apb_access && pready && !pwrite && !table_address |-> !$isunknown(prdata));

  a_prdata_zero_on_error :
  assert property (pslverr |-> prdata == '0);

  a_response_known :
  assert property (!$isunknown({pready, pslverr}));

  // APB, master side as the slave relies on it
  a_master_known :
  assert property (!$isunknown(
      {psel, penable}
  ) && (!psel || !$isunknown(
      {paddr, pwrite}
  )) && (!(psel && pwrite) || !$isunknown(
      {pwdata, pstrb}
  )));

  a_master_enable_after_setup :
  assert property (psel && !penable |=> psel && penable);

  a_master_enable_in_select :
  assert property (penable |-> psel);

  a_master_hold :
  assert property (apb_access |-> $stable(paddr) && $stable(pwrite));

  a_master_hold_write :
  assert property (apb_access && pwrite |-> $stable(pwdata) && $stable(pstrb));

  a_master_end :
  assert property (apb_access && pready |=> !penable);

  // code slot tables
  // SHIFT and MULT keep their contents through reset, so these checks stay on across it and
  // their flops have no reset. A write posted from the power-up state can land at the first
  // edge, so the checks start two edges after the first edge in reset.
  /* verilator lint_off PROCASSINIT */
  logic table_reset_seen = 1'b0;
  logic table_armed = 1'b0;
  /* verilator lint_on PROCASSINIT */

  logic table_write;
  logic table_accept;
  logic table_met;
  logic post_accept;
  logic post_met;
  logic land_accept;
  logic land_met;
  logic post_mult;
  logic post_slot;
  logic [9:0] post_word;
  logic [TABLE_W-1:0] post_data;
  logic [1:0] land_shift;
  logic [1:0] land_mult;
  shift_table_t [1:0] shift_now;
  mult_table_t [1:0] mult_now;
  shift_table_t [1:0] shift_seen;
  mult_table_t [1:0] mult_seen;
  shift_table_t [1:0] shift_want;
  mult_table_t [1:0] mult_want;

  // An accepted write lands at the end of the cycle after its access phase. One whose access
  // phase rst_n meets may land there as well, with the value written.
  assign table_write = apb_access && pwrite && table_address;
  assign table_accept = table_write && pready && !pslverr;
  assign table_met = table_write && !rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_reset_seen <= 1'b1;
    end
    table_armed <= table_reset_seen;
    post_accept <= table_accept;
    post_met <= table_met;
    land_accept <= post_accept;
    land_met <= post_met;
    if (table_accept || table_met) begin
      post_mult <= paddr[12];
      post_slot <= paddr[14];
      post_word <= paddr[11:2];
      post_data <= pwdata[TABLE_W-1:0];
    end
    shift_seen <= shift_now;
    mult_seen <= mult_now;
  end

  for (genvar s = 0; s < 2; s++) begin : g_table
    assign shift_now[s] = seq_all_code_slots[s].shift;
    assign mult_now[s] = seq_all_code_slots[s].mult;
    assign land_shift[s] = (land_accept || land_met) && !post_mult && post_slot == 1'(s);
    assign land_mult[s] = (land_accept || land_met) && post_mult && post_slot == 1'(s);
  end

  // tables of the cycle before, with the landing entry at the value written
  always_comb begin
    shift_want = shift_seen;
    mult_want = mult_seen;
    if (!post_mult && 32'(post_word[4:0]) < NB_MAX) begin
      shift_want[post_slot][post_word[6:5]][lane_t'(post_word[4:0])] = post_data[ADDR_W-1:0];
    end
    if (post_mult && 32'(post_word) < N_MAX) begin
      mult_want[post_slot][post_word] = post_data[SYM_W-1:0];
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_table_check
    a_shift_stable :
    assert property (@(posedge clk) disable iff (!table_armed)
                     !land_shift[s] |-> shift_now[s] === shift_seen[s]);

    a_mult_stable :
    assert property (@(posedge clk) disable iff (!table_armed)
                     !land_mult[s] |-> mult_now[s] === mult_seen[s]);

    a_shift_write :
    assert property (@(posedge clk) disable iff (!table_armed)
                     land_shift[s] |-> shift_now[s] === shift_want[s] ||
                     (land_met && shift_now[s] === shift_seen[s]));

    a_mult_write :
    assert property (@(posedge clk) disable iff (!table_armed)
                     land_mult[s] |-> mult_now[s] === mult_want[s] ||
                     (land_met && mult_now[s] === mult_seen[s]));
  end

  // frame ring
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_count <= '0;
    end else begin
      ring_count <= ring_count + RING_W'(ingest_seq_start.valid) - RING_W'(term_seq_done.valid);
    end
  end

  a_start_allowed :
  assert property (ingest_seq_start.valid |-> seq_ingest_start_ok);

  a_ring_bound :
  assert property (ring_count <= 2'd2);

  a_ring_room :
  assert property (seq_ingest_start_ok |-> ring_count < 2'd2);

  a_done_has_frame :
  assert property (term_seq_done.valid |-> ring_count != '0);

  a_start_ok_drops :
  assert property (decoded_start |=> !seq_ingest_start_ok);

  a_start_ok_known :
  assert property (!$isunknown(seq_ingest_start_ok));

  a_frame_info :
  assert property (ingest_seq_start.valid |=> seq_term_frame.valid);

  a_frame_info_only :
  assert property (seq_term_frame.valid |-> $past(ingest_seq_start.valid));

  a_frame_tau :
  assert property (seq_term_frame.valid |-> seq_term_frame.tau != '0 &&
                   ROWS_W'(seq_term_frame.tau) <= ROWS_W'(seq_term_frame.mb) * ROWS_W'(Z));

  // busy counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_count <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        busy_count[s] <= busy_count[s] +
            BUSY_W'(ingest_seq_first_valid && ingest_seq_first_slot == 1'(s)) -
            BUSY_W'(term_seq_done.valid && term_seq_done.slot_used &&
                    term_seq_done.code_slot == 1'(s));
      end
    end
  end

  a_busy_no_underflow :
  assert property (term_seq_done.valid && term_seq_done.slot_used |->
                   busy_count[term_seq_done.code_slot] != '0);

  a_busy_no_underflow_expr :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(term_seq_done.valid && term_seq_done.slot_used &&
                     busy_count[term_seq_done.code_slot] == '0));

  // issue timing and order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_due <= '0;
    end else begin
      first_due <= {first_due[START_DELAY-1:1], decoded_start};
    end
  end

  always_ff @(posedge clk) begin
    if (seq_term_frame.valid) begin
      frame_imax <= seq_term_frame.imax;
    end
  end

  assign code = seq_all_code_slots[desc.code_slot];
  assign rows = ROWS_W'(code.mb) * ROWS_W'(Z);

  a_first_issue :
  assert property (first_due[START_DELAY] |-> desc.valid && desc.layer == '0 && desc.first);

  a_issue_expected :
  assert property (desc.valid |-> first_due[START_DELAY] || pending);

  a_desc_valid_known :
  assert property (!$isunknown(desc.valid));

  a_desc_known :
  assert property (desc.valid |-> !$isunknown(
      {
        desc.tag,
        desc.code_slot,
        desc.in_slot,
        desc.layer,
        desc.iter,
        desc.brow,
        desc.row,
        desc.cn_row,
        desc.first,
        desc.last,
        desc.lane_en
      }
  ));

  a_desc_fields :
  assert property (desc.valid |->
                   MB_W'(desc.brow) < code.mb && desc.row < addr_t'(Z) &&
                   desc.iter < frame_imax &&
                   desc.layer == LAYER_W'(desc.iter) * LAYER_W'(rows) +
                   LAYER_W'(desc.brow) * LAYER_W'(Z) + LAYER_W'(desc.row) &&
                   desc.cn_row == CN_ROW_W'(desc.brow) * CN_ROW_W'(Z) +
                   CN_ROW_W'(desc.row) &&
                   desc.first == (desc.iter == '0 && desc.brow == '0) &&
                   desc.last == (desc.layer + 1'b1 ==
                                 LAYER_W'(frame_imax) * LAYER_W'(rows)));

  for (genvar j = 0; j < NB_MAX; j++) begin : g_lane_check
    a_lane_en :
    assert property (desc.valid |-> desc.lane_en[j] == (NB_W'(j) < code.nb));

    a_lane_addr :
    assert property (desc.valid && desc.lane_en[j] |->
                     desc.lane_addr[j] ==
                     addr_t'((32'(desc.row) + 32'(code.shift[desc.brow][j])) % Z));
  end

  a_next_layer :
  assert property (desc.valid && pending |->
                   desc.layer == previous.layer + 1'b1 && desc.tag == previous.tag &&
                   desc.code_slot == previous.code_slot && desc.in_slot == previous.in_slot);

  a_no_issue_when_stopped :
  assert property (desc.valid |-> !term_all_stops[desc.tag].stopped);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else if (desc.valid) begin
      pending <= !desc.last;
    end else if (stopped) begin
      pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (desc.valid) begin
      previous <= desc;
    end
  end

  // scoreboard: layers issued one to six cycles earlier
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= '0;
    end else begin
      history <= {history[HAZARD_SPAN-1:1], desc};
    end
  end

  assign row_wrap = previous.row == addr_t'(Z - 1);
  assign next_row = row_wrap ? '0 : previous.row + 1'b1;
  assign next_brow = !row_wrap ? previous.brow :
      (MB_W'(previous.brow) == seq_all_code_slots[previous.code_slot].mb - 1'b1) ? '0 :
      previous.brow + 1'b1;
  assign next_first = previous.first && !(row_wrap && next_brow != '0);

  // A shift that was never written can be Z or more, and the sequencer takes it modulo Z.
  // The field holds less than 2Z, so one subtraction does.
  for (genvar j = 0; j < NB_MAX; j++) begin : g_next_lane
    addr_t next_shift;
    assign next_shift = seq_all_code_slots[previous.code_slot].shift[next_brow][j];
    assign next_lane_addr[j] = !row_wrap ? addr_t'((32'(previous.lane_addr[j]) + 1) % Z) :
        (next_shift >= addr_t'(Z)) ? next_shift - addr_t'(Z) : next_shift;
  end

  for (genvar k = 1; k <= HAZARD_SPAN; k++) begin : g_meet
    for (genvar j = 0; j < NB_MAX; j++) begin : g_lane
      assign issue_meet[k][j] = history[k].valid && history[k].lane_en[j] && desc.lane_en[j] &&
          history[k].lane_addr[j] == desc.lane_addr[j];
      assign next_meet[k][j] = history[k].valid && history[k].lane_en[j] &&
          previous.lane_en[j] && history[k].lane_addr[j] == next_lane_addr[j];
    end
  end

  assign issue_hazard = |issue_meet;
  assign next_hazard = |next_meet;
  assign stopped = term_all_stops[previous.tag].stopped;
  assign stall = pending && !stopped && !desc.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_run   <= '0;
      stall_total <= '0;
    end else begin
      stall_run <= stall ? stall_run + 1'b1 : '0;
      if (desc.valid && (desc.row == addr_t'(Z - 1) || desc.layer == '0)) begin
        stall_total <= '0;
      end else if (stall) begin
        stall_total <= stall_total + 1'b1;
      end
    end
  end

  for (genvar k = 1; k <= HAZARD_SPAN; k++) begin : g_scoreboard
    a_no_raw :
    assert property (desc.valid && !desc.first |-> !lanes_meet(desc, $past(desc, k)));
  end

  a_no_raw_expr :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(desc.valid && !desc.first && issue_hazard));

  a_stall_on_hazard :
  assert property (stall |-> !next_first && next_hazard);

  a_stall_on_hazard_expr :
  assert property (@(posedge clk) disable iff (!rst_n) !(stall && (next_first || !next_hazard)));

  a_stall_run :
  assert property (not (stall [* HAZARD_SPAN + 1]));

  a_stall_run_expr :
  assert property (@(posedge clk) disable iff (!rst_n) stall_run <= stall_t'(HAZARD_SPAN));

  a_stall_boundary :
  assert property (stall |-> next_row < addr_t'(HAZARD_SPAN));

  a_stall_boundary_expr :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(stall && next_row >= addr_t'(HAZARD_SPAN)));

  a_stall_total_expr :
  assert property (@(posedge clk) disable iff (!rst_n) stall_total <= stall_t'(HAZARD_SPAN));

  // input slot release two cycles after the last first-touch layer issues
  a_release :
  assert property (seq_ingest_release_valid |-> $past(
      desc.valid && desc.first && desc.row == addr_t'(Z - 1), 2
  ) && seq_ingest_release_slot == $past(
      desc.in_slot, 2
  ));

  a_release_due :
  assert property (desc.valid && desc.first && desc.row == addr_t'(Z - 1) |->
                   ##2 seq_ingest_release_valid);

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind fk_seq fk_seq_check u_seq_check (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .ports_open              (ports_open),
    .paddr                   (paddr),
    .psel                    (psel),
    .penable                 (penable),
    .pwrite                  (pwrite),
    .pwdata                  (pwdata),
    .pstrb                   (pstrb),
    .prdata                  (prdata),
    .pready                  (pready),
    .pslverr                 (pslverr),
    .seq_all_code_slots      (seq_all_code_slots),
    .ingest_seq_start        (ingest_seq_start),
    .seq_ingest_start_ok     (seq_ingest_start_ok),
    .ingest_seq_first_valid  (ingest_seq_first_valid),
    .ingest_seq_first_slot   (ingest_seq_first_slot),
    .seq_ingest_release_valid(seq_ingest_release_valid),
    .seq_ingest_release_slot (seq_ingest_release_slot),
    .seq_term_frame          (seq_term_frame),
    .term_seq_done           (term_seq_done),
    .term_all_stops          (term_all_stops),
    .seq_pipe_desc_s0        (seq_pipe_desc_s0)
);
