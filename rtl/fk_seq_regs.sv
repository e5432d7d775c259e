module fk_seq_regs
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         ports_open,
    input  logic        [APB_ADDR_W-1:2] word_addr,
    input  logic                         psel,
    input  logic                         penable,
    input  logic                         pwrite,
    input  logic        [APB_DATA_W-1:0] pwdata,
    input  logic        [           3:0] pstrb,
    output logic        [APB_DATA_W-1:0] prdata,
    output logic                         pready,
    output logic                         pslverr,
    output code_slot_t  [           1:0] code_slots,
    output logic        [    ITER_W-1:0] imax,
    output logic        [     TAU_W-1:0] tau,
    input  logic                         frame_start,
    input  logic        [           1:0] frame_errors,
    input  logic                         ingest_seq_first_valid,
    input  logic                         ingest_seq_first_slot,
    input  frame_done_t                  term_seq_done
);

  // address map
  localparam int unsigned WORD_W = APB_ADDR_W - 2;
  localparam int unsigned REGION_W = 3;
  localparam int unsigned OFFSET_W = WORD_W - REGION_W;
  localparam logic [REGION_W-1:0] REGION_GLOBAL = 3'd0;
  localparam logic [REGION_W-1:0] REGION_SLOT0 = 3'd1;
  localparam logic [REGION_W-1:0] REGION_SLOT1 = 3'd2;

  localparam logic [OFFSET_W-1:0] WORD_ID = 'h0;
  localparam logic [OFFSET_W-1:0] WORD_PARAM = 'h1;
  localparam logic [OFFSET_W-1:0] WORD_IMAX = 'h2;
  localparam logic [OFFSET_W-1:0] WORD_TAU = 'h3;
  localparam logic [OFFSET_W-1:0] WORD_ERROR = 'h4;
  localparam logic [OFFSET_W-1:0] WORD_FRAMES_IN = 'h5;
  localparam logic [OFFSET_W-1:0] WORD_FRAMES_OUT = 'h6;
  localparam logic [OFFSET_W-1:0] WORD_FRAMES_CONV = 'h7;
  localparam logic [OFFSET_W-1:0] WORD_FRAMES_ERR = 'h8;
  localparam logic [OFFSET_W-1:0] WORD_CTRL = 'h0;
  localparam logic [OFFSET_W-1:0] WORD_GEOM = 'h1;
  localparam logic [OFFSET_W-1:0] WORD_RECOVER = 'h2;

  // SHIFT words 0x100 + 32b + j, MULT words 0x400 + n
  localparam int unsigned SHIFT_COL_W = 5;
  localparam int unsigned SHIFT_TAG_W = OFFSET_W - SHIFT_COL_W - BROW_W;
  localparam logic [SHIFT_TAG_W-1:0] SHIFT_TAG = 'h2;
  localparam int unsigned MULT_INDEX_W = OFFSET_W - 1;

  // register fields
  localparam int unsigned GEOM_MB_LSB = 8;
  localparam int unsigned CTRL_BUSY_BIT = 8;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = {8'h46, 8'h4B, 8'h01, VARIANT_CODE};
  localparam logic [APB_DATA_W-1:0] PARAM_VALUE = {
    4'd0, 4'(MB_MAX), 4'(GF_M), 4'(L), 8'(NB_MAX), 8'(Z)
  };

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned TABLE_W = (ADDR_W > SYM_W) ? ADDR_W : SYM_W;
  localparam int unsigned BUSY_W = 3;

  // counter index
  localparam int unsigned COUNT_IN = 0;
  localparam int unsigned COUNT_OUT = 1;
  localparam int unsigned COUNT_CONV = 2;
  localparam int unsigned COUNT_ERR = 3;

  typedef enum logic [3:0] {
    SEL_NONE,
    SEL_ID,
    SEL_PARAM,
    SEL_IMAX,
    SEL_TAU,
    SEL_ERROR,
    SEL_FRAMES_IN,
    SEL_FRAMES_OUT,
    SEL_FRAMES_CONV,
    SEL_FRAMES_ERR,
    SEL_CTRL,
    SEL_GEOM,
    SEL_RECOVER,
    SEL_SHIFT,
    SEL_MULT
  } reg_sel_e;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [BUSY_W-1:0] busy_t;
  typedef sym_t [N_MAX-1:0] mult_flat_t;
  typedef sym_t [2**MULT_INDEX_W-1:0] mult_window_t;
  typedef addr_t [2**SHIFT_COL_W-1:0] shift_window_t;

  // request decode
  logic [REGION_W-1:0] region;
  logic [OFFSET_W-1:0] offset;
  logic [SHIFT_COL_W-1:0] shift_col;
  logic [MULT_INDEX_W-1:0] mult_index;
  reg_sel_e sel;
  logic slot;
  logic [BROW_W-1:0] shift_brow;
  lane_t shift_lane;
  logic wdata_ok;
  logic read_only;
  logic bad_request;
  logic guarded;
  logic [APB_DATA_W-1:0] table_rdata;

  // request registered for the access phase
  reg_sel_e sel_q;
  logic slot_q;
  logic write_q;
  logic bad_request_q;
  logic guarded_q;
  logic [BROW_W-1:0] shift_brow_q;
  lane_t shift_lane_q;
  logic [MULT_INDEX_W-1:0] mult_index_q;
  logic [APB_DATA_W-1:0] table_rdata_q;
  logic [TABLE_W-1:0] wdata_q;
  logic table_forward;
  logic table_forward_q;

  // table write posted from the request registers
  logic table_write_q;
  logic table_shift_q;
  logic table_slot_q;
  logic [BROW_W-1:0] table_brow_q;
  lane_t table_lane_q;
  logic [MULT_INDEX_W-1:0] table_index_q;
  logic [TABLE_W-1:0] table_data_q;

  // access phase
  logic access_q;
  logic [1:0] slot_locked;
  logic refused;
  logic access_error;
  logic write_fire;
  logic [APB_DATA_W-1:0] live_rdata;

  // state
  logic [1:0] slot_valid;
  logic [1:0][NB_W-1:0] slot_nb;
  logic [1:0][MB_W-1:0] slot_mb;
  recover_t [1:0] slot_recover;
  addr_t [1:0][MB_MAX-1:0][NB_MAX-1:0] shift_table;
  mult_flat_t [1:0] mult_table;
  mult_window_t mult_window;
  shift_window_t shift_window;
  busy_t [1:0] busy_count;
  busy_t [1:0] busy_now;
  logic [1:0] busy_up_q;
  logic [1:0] busy_down_q;
  logic [1:0] error_flags;
  logic [1:0] error_clear;
  logic [1:0] error_set;
  logic [3:0] count_event;
  count_t [3:0] count_value;
  count_t frames_in;
  count_t frames_out;
  count_t frames_conv;
  count_t frames_err;

  assign region = word_addr[APB_ADDR_W-1-:REGION_W];
  assign offset = word_addr[OFFSET_W+1:2];
  assign shift_col = offset[SHIFT_COL_W-1:0];
  assign mult_index = offset[MULT_INDEX_W-1:0];
  assign slot = region == REGION_SLOT1;
  assign shift_brow = offset[SHIFT_COL_W+:BROW_W];
  assign shift_lane = lane_t'(shift_col);

  // register select
  always_comb begin
    sel = SEL_NONE;
    if (region == REGION_GLOBAL) begin
      case (offset)
        WORD_ID: sel = SEL_ID;
        WORD_PARAM: sel = SEL_PARAM;
        WORD_IMAX: sel = SEL_IMAX;
        WORD_TAU: sel = SEL_TAU;
        WORD_ERROR: sel = SEL_ERROR;
        WORD_FRAMES_IN: sel = SEL_FRAMES_IN;
        WORD_FRAMES_OUT: sel = SEL_FRAMES_OUT;
        WORD_FRAMES_CONV: sel = SEL_FRAMES_CONV;
        WORD_FRAMES_ERR: sel = SEL_FRAMES_ERR;
        default: sel = SEL_NONE;
      endcase
    end else if (region == REGION_SLOT0 || region == REGION_SLOT1) begin
      if (offset == WORD_CTRL) begin
        sel = SEL_CTRL;
      end else if (offset == WORD_GEOM) begin
        sel = SEL_GEOM;
      end else if (offset == WORD_RECOVER) begin
        sel = SEL_RECOVER;
      end else if (offset[OFFSET_W-1-:SHIFT_TAG_W] == SHIFT_TAG) begin
        if (shift_col < SHIFT_COL_W'(NB_MAX)) begin
          sel = SEL_SHIFT;
        end
      end else if (offset[OFFSET_W-1]) begin
        if (mult_index < MULT_INDEX_W'(N_MAX)) begin
          sel = SEL_MULT;
        end
      end
    end
  end

  // write value and range checks
  always_comb begin
    wdata_ok = 1'b1;
    case (sel)
      SEL_IMAX: begin
        wdata_ok = pwdata[APB_DATA_W-1:ITER_W] == '0 && pwdata[ITER_W-1:0] != '0;
      end
      SEL_TAU: begin
        wdata_ok = pwdata != '0 && pwdata <= M_MAX;
      end
      SEL_ERROR: begin
        wdata_ok = pwdata[APB_DATA_W-1:2] == '0;
      end
      SEL_CTRL: begin
        wdata_ok = pwdata[APB_DATA_W-1:1] == '0;
      end
      SEL_GEOM: begin
        wdata_ok = pwdata[APB_DATA_W-1:GEOM_MB_LSB+MB_W] == '0 &&
            pwdata[GEOM_MB_LSB-1:NB_W] == '0 &&
            pwdata[NB_W-1:0] >= NB_W'(NB_MIN) && pwdata[NB_W-1:0] <= NB_W'(NB_MAX) &&
            pwdata[GEOM_MB_LSB+:MB_W] >= MB_W'(MB_MIN) &&
            pwdata[GEOM_MB_LSB+:MB_W] <= MB_W'(MB_MAX);
      end
      SEL_RECOVER: begin
        wdata_ok = pwdata[APB_DATA_W-1:RECOVER_W] == '0;
      end
      SEL_SHIFT: begin
        wdata_ok = pwdata < Z;
      end
      SEL_MULT: begin
        wdata_ok = pwdata != '0 && pwdata < Q;
      end
      default: begin
        wdata_ok = 1'b1;
      end
    endcase
  end

  assign read_only = sel inside {SEL_ID, SEL_PARAM, SEL_FRAMES_IN, SEL_FRAMES_OUT,
                                 SEL_FRAMES_CONV, SEL_FRAMES_ERR};
  assign bad_request = sel == SEL_NONE || (pwrite && (read_only || pstrb != 4'hF || !wdata_ok));

  // these writes also need the slot neither VALID nor busy
  assign guarded = pwrite && (sel inside {SEL_GEOM, SEL_RECOVER, SEL_SHIFT, SEL_MULT} ||
                              (sel == SEL_CTRL && pwdata[0]));

  // read windows are padded to a power of two so that no index falls off the end
  assign shift_window = shift_window_t'(shift_table[slot][shift_brow]);
  assign mult_window = mult_window_t'(mult_table[slot]);

  // registers that change only by APB are read in the setup phase
  always_comb begin
    case (sel)
      SEL_ID: table_rdata = ID_VALUE;
      SEL_PARAM: table_rdata = PARAM_VALUE;
      SEL_IMAX: table_rdata = APB_DATA_W'(imax);
      SEL_TAU: table_rdata = APB_DATA_W'(tau);
      SEL_GEOM: begin
        table_rdata = APB_DATA_W'({slot_mb[slot], {(GEOM_MB_LSB - NB_W) {1'b0}}, slot_nb[slot]});
      end
      SEL_RECOVER: table_rdata = APB_DATA_W'(slot_recover[slot]);
      SEL_SHIFT: table_rdata = APB_DATA_W'(shift_window[shift_col]);
      SEL_MULT: table_rdata = APB_DATA_W'(mult_window[mult_index]);
      default: table_rdata = '0;
    endcase
  end

  // paddr, pwrite and pwdata are held from setup to the end of access
  always_ff @(posedge clk) begin
    if (psel) begin
      sel_q <= sel;
      slot_q <= slot;
      write_q <= pwrite;
      bad_request_q <= bad_request;
      guarded_q <= guarded;
      shift_brow_q <= shift_brow;
      shift_lane_q <= shift_lane;
      mult_index_q <= mult_index;
      table_rdata_q <= table_rdata;
      table_forward_q <= table_forward;
    end
    if (psel && pwrite) begin
      wdata_q <= pwdata[TABLE_W-1:0];
    end
  end

  // access phase, with the response from flops only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_q <= 1'b0;
    end else begin
      access_q <= psel && !(penable && pready);
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_lock
    assign slot_locked[s] = slot_valid[s] || busy_now[s] != '0;
  end

  assign pready = access_q && ports_open;
  assign refused = guarded_q && slot_locked[slot_q];
  assign access_error = bad_request_q || refused;
  assign pslverr = pready && access_error;
  assign write_fire = pready && psel && penable && write_q && !access_error;

  // SHIFT and MULT keep their contents through reset, so nothing that reset
  // changes may reach their write enable or data. The accepted write is posted
  // with copies of the request registers as they stood before the accepting
  // edge, which a reset or a master reset at that edge cannot disturb.
  always_ff @(posedge clk) begin
    table_write_q <= write_fire && sel_q inside {SEL_SHIFT, SEL_MULT};
    table_shift_q <= sel_q == SEL_SHIFT;
    table_slot_q  <= slot_q;
    table_brow_q  <= shift_brow_q;
    table_lane_q  <= shift_lane_q;
    table_index_q <= mult_index_q;
    table_data_q  <= wdata_q;
  end

  // a read set up while the write is posted returns the value written
  assign table_forward = table_write_q && slot == table_slot_q && (table_shift_q ?
      sel == SEL_SHIFT && shift_brow == table_brow_q && shift_lane == table_lane_q :
      sel == SEL_MULT && mult_index == table_index_q);

  always_comb begin
    case (sel_q)
      SEL_ERROR: live_rdata = APB_DATA_W'(error_flags);
      SEL_FRAMES_IN: live_rdata = frames_in;
      SEL_FRAMES_OUT: live_rdata = frames_out;
      SEL_FRAMES_CONV: live_rdata = frames_conv;
      SEL_FRAMES_ERR: live_rdata = frames_err;
      SEL_CTRL: begin
        live_rdata = '0;
        live_rdata[0] = slot_valid[slot_q];
        live_rdata[CTRL_BUSY_BIT] = busy_now[slot_q] != '0;
      end
      SEL_SHIFT, SEL_MULT: begin
        live_rdata = table_forward_q ? APB_DATA_W'(table_data_q) : table_rdata_q;
      end
      default: live_rdata = table_rdata_q;
    endcase
  end

  assign prdata = (pready && !write_q && !access_error) ? live_rdata : '0;

  // global registers
  assign error_clear = (write_fire && sel_q == SEL_ERROR) ? pwdata[1:0] : 2'b00;
  assign error_set = frame_start ? frame_errors : 2'b00;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      imax <= ITER_W'(IMAX_DEFAULT);
      tau <= TAU_W'(TAU_DEFAULT);
      error_flags <= '0;
    end else begin
      if (write_fire && sel_q == SEL_IMAX) begin
        imax <= pwdata[ITER_W-1:0];
      end
      if (write_fire && sel_q == SEL_TAU) begin
        tau <= pwdata[TAU_W-1:0];
      end
      error_flags <= (error_flags & ~error_clear) | error_set;
    end
  end

  // frame counters
  // The stream handshakes only set a counter's step, so no carry chain hangs
  // on a port. The value read over APB still changes in the cycle after the
  // event.
  assign count_event[COUNT_IN] = frame_start;
  assign count_event[COUNT_OUT] = term_seq_done.valid;
  assign count_event[COUNT_CONV] = term_seq_done.valid && term_seq_done.converged;
  assign count_event[COUNT_ERR] = term_seq_done.valid && term_seq_done.error;

  for (genvar k = 0; k < 4; k++) begin : g_count
    fk_event_counter #(
        .WIDTH(COUNT_W)
    ) u_counter (
        .clk        (clk),
        .rst_n      (rst_n),
        .count_event(count_event[k]),
        .count_value(count_value[k])
    );
  end

  assign frames_in   = count_value[COUNT_IN];
  assign frames_out  = count_value[COUNT_OUT];
  assign frames_conv = count_value[COUNT_CONV];
  assign frames_err  = count_value[COUNT_ERR];

  // code slots
  for (genvar s = 0; s < 2; s++) begin : g_slot
    logic slot_write;
    logic busy_up;
    logic busy_down;

    assign slot_write = write_fire && slot_q == 1'(s);
    assign busy_up = ingest_seq_first_valid && ingest_seq_first_slot == 1'(s);
    assign busy_down = term_seq_done.valid && term_seq_done.slot_used &&
        term_seq_done.code_slot == 1'(s);

    // busy_count lags the handshakes by one cycle, busy_now does not
    always_comb begin
      busy_now[s] = busy_count[s];
      if (busy_up_q[s] && !busy_down_q[s]) begin
        busy_now[s] = busy_count[s] + 1'b1;
      end else if (busy_down_q[s] && !busy_up_q[s]) begin
        busy_now[s] = busy_count[s] - 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_valid[s] <= 1'b0;
        slot_nb[s] <= NB_W'(NB_MAX);
        slot_mb[s] <= MB_W'(MB_MAX);
        slot_recover[s] <= '0;
        busy_count[s] <= '0;
        busy_up_q[s] <= 1'b0;
        busy_down_q[s] <= 1'b0;
      end else begin
        if (slot_write && sel_q == SEL_CTRL) begin
          slot_valid[s] <= pwdata[0];
        end
        if (slot_write && sel_q == SEL_GEOM) begin
          slot_nb[s] <= pwdata[NB_W-1:0];
          slot_mb[s] <= pwdata[GEOM_MB_LSB+:MB_W];
        end
        if (slot_write && sel_q == SEL_RECOVER) begin
          slot_recover[s] <= pwdata[RECOVER_W-1:0];
        end
        busy_up_q[s] <= busy_up;
        busy_down_q[s] <= busy_down;
        busy_count[s] <= busy_now[s];
      end
    end

    // tables, not reset, written from flops only
    always_ff @(posedge clk) begin
      if (table_write_q && table_slot_q == 1'(s) && table_shift_q) begin
        shift_table[s][table_brow_q][table_lane_q] <= table_data_q[ADDR_W-1:0];
      end
      if (table_write_q && table_slot_q == 1'(s) && !table_shift_q) begin
        mult_table[s][table_index_q] <= table_data_q[SYM_W-1:0];
      end
    end

    assign code_slots[s].valid = slot_valid[s];
    assign code_slots[s].nb = slot_nb[s];
    assign code_slots[s].mb = slot_mb[s];
    assign code_slots[s].recover = slot_recover[s];
    assign code_slots[s].shift = shift_table[s];
    assign code_slots[s].mult = mult_table[s];
  end

endmodule
