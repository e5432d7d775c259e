// the checker reads parts of the ports and of the shared structs
/* verilator lint_off UNUSEDSIGNAL */
module fk_nbldpc_cover
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic              [APB_ADDR_W-1:0] paddr,
    input logic                               psel,
    input logic                               penable,
    input logic                               pwrite,
    input logic              [APB_DATA_W-1:0] pwdata,
    input logic                               pready,
    input logic                               pslverr,
    input logic                               s_axis_tvalid,
    input logic                               s_axis_tready,
    input logic              [      IN_W-1:0] s_axis_tdata,
    input logic              [           0:0] s_axis_tuser,
    input logic                               s_axis_tlast,
    input logic                               m_axis_tvalid,
    input logic                               m_axis_tready,
    input logic              [     OUT_W-1:0] m_axis_tdata,
    input logic                               m_axis_tlast,
    input code_slot_t        [           1:0] seq_all_code_slots,
    input frame_start_t                       ingest_seq_start,
    input layer_desc_t                        seq_pipe_desc_s0,
    input layer_desc_t                        pipe_all_desc_s4,
    input llr_vec_t          [     NB_MAX-1:0] vn_llr_v2c_s4,
    input logic              [     NB_MAX-1:0] update_write_s8,
    input llr_vec_t          [     NB_MAX-1:0] update_v2c_s8
);

  localparam int unsigned COUNT_W = 16;
  localparam int unsigned FLIGHT_W = 4;
  localparam int unsigned IDLE_W = 4;
  localparam int unsigned VALUE_W = 6;
  localparam int unsigned VALUES = (Q == 32) ? GF_M : Q;
  localparam int unsigned SYMBOL_W = VALUES * VALUE_W;

  // global register word addresses
  localparam int unsigned WORD_IMAX = 'h08 >> 2;
  localparam int unsigned WORD_TAU = 'h0C >> 2;
  localparam int unsigned WORD_ERROR = 'h10 >> 2;
  localparam int unsigned WORD_FRAMES_IN = 'h14 >> 2;
  localparam int unsigned WORD_FRAMES_OUT = 'h18 >> 2;
  localparam int unsigned WORD_FRAMES_CONV = 'h1C >> 2;
  localparam int unsigned WORD_FRAMES_ERR = 'h20 >> 2;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [FLIGHT_W-1:0] flight_t;
  typedef logic [IDLE_W-1:0] idle_t;

  logic in_reset;
  assign in_reset = !rst_n;

  function automatic count_t beats_of(logic [NB_W-1:0] nb);
    return count_t'((32'(nb) * Z + IN_SYMS_PER_BEAT - 1) / IN_SYMS_PER_BEAT);
  endfunction

  // APB accesses as they complete
  logic apb_done;
  logic apb_write;
  logic apb_read;
  logic global_area;
  logic [1:0] slot_area;
  logic [10:0] global_word;
  logic [1:0] ctrl_write;

  assign apb_done = psel && penable && pready;
  assign apb_write = apb_done && pwrite;
  assign apb_read = apb_done && !pwrite;
  assign global_area = paddr[APB_ADDR_W-1:13] == 3'd0;
  assign global_word = paddr[12:2];

  for (genvar s = 0; s < 2; s++) begin : g_area
    assign slot_area[s] = paddr[APB_ADDR_W-1:13] == 3'(s + 1);
    assign ctrl_write[s] = apb_write && !pslverr && slot_area[s] && paddr[12:2] == '0;
  end

  // input frames at the port
  logic in_beat;
  logic in_last;
  logic in_frame;
  logic first_beat;
  count_t beat_count;
  count_t beat_index;
  count_t frame_beats;
  count_t expected_beats;
  logic [NB_W-1:0] frame_nb;
  logic [NB_W-1:0] beat_nb;

  assign in_beat = s_axis_tvalid && s_axis_tready;
  assign in_last = in_beat && s_axis_tlast;
  assign first_beat = in_beat && !in_frame;
  assign beat_index = first_beat ? '0 : beat_count;
  assign beat_nb = first_beat ? seq_all_code_slots[s_axis_tuser].nb : frame_nb;
  assign frame_beats = beat_index + 1'b1;
  assign expected_beats = beats_of(beat_nb);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
      beat_count <= '0;
    end else if (in_beat) begin
      in_frame <= !s_axis_tlast;
      beat_count <= (beat_index == '1) ? beat_index : frame_beats;
    end
  end

  always_ff @(posedge clk) begin
    if (first_beat) begin
      frame_nb <= seq_all_code_slots[s_axis_tuser].nb;
    end
  end

  // channel values at a rail, all of them or all toward the zero word
  logic beat_rail;
  logic beat_zero;
  logic frame_rail;
  logic frame_zero;

  // gf32 bit LLRs are signed, gf64 metrics unsigned with symbol 0 first
  function automatic logic value_rail(logic [VALUE_W-1:0] value);
    if (Q == 32) begin
      return value == 6'h1F || value == 6'h20;
    end
    return value == '0 || value == '1;
  endfunction

  function automatic logic value_zero(logic [VALUE_W-1:0] value, int unsigned a);
    if (Q == 32) begin
      return value == 6'h1F;
    end
    return value == ((a == 0) ? '0 : '1);
  endfunction

  always_comb begin
    beat_rail = 1'b1;
    beat_zero = 1'b1;
    for (int unsigned i = 0; i < IN_SYMS_PER_BEAT; i++) begin
      if (32'(beat_index) * IN_SYMS_PER_BEAT + i < 32'(beat_nb) * Z) begin
        for (int unsigned a = 0; a < VALUES; a++) begin
          beat_rail = beat_rail && value_rail(s_axis_tdata[i*SYMBOL_W+a*VALUE_W+:VALUE_W]);
          beat_zero = beat_zero && value_zero(s_axis_tdata[i*SYMBOL_W+a*VALUE_W+:VALUE_W], a);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_beat) begin
      frame_rail <= (first_beat || frame_rail) && beat_rail;
      frame_zero <= (first_beat || frame_zero) && beat_zero;
    end
  end

  // error frames, as the ingest reports them in the tlast cycle
  logic decoded_last;
  logic error_early;
  logic error_late;

  assign decoded_last = in_last && ingest_seq_start.valid && !ingest_seq_start.err_len &&
      !ingest_seq_start.err_slot;
  assign error_early = in_last && ingest_seq_start.valid && ingest_seq_start.err_len &&
      frame_beats < expected_beats;
  assign error_late = in_last && ingest_seq_start.valid && ingest_seq_start.err_len &&
      frame_beats > expected_beats;

  // output frames and the codes in the block
  status_word_t status;
  logic status_done;
  logic [1:0] slot_valid;
  flight_t [1:0] in_block;
  flight_t [1:0] busy;

  assign status = status_word_t'(m_axis_tdata);
  assign status_done = m_axis_tvalid && m_axis_tready && m_axis_tlast;

  for (genvar s = 0; s < 2; s++) begin : g_slot
    logic enter;
    logic leave;
    logic busy_enter;
    logic busy_leave;

    assign enter = first_beat && s_axis_tuser == 1'(s);
    assign leave = status_done && status.code_slot == 1'(s);
    assign busy_enter = enter && slot_valid[s];
    assign busy_leave = leave && !status.err_slot;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_valid[s] <= 1'b0;
        in_block[s] <= '0;
        busy[s] <= '0;
      end else begin
        if (ctrl_write[s]) begin
          slot_valid[s] <= pwdata[0];
        end
        in_block[s] <= in_block[s] + flight_t'(enter) - flight_t'(leave);
        busy[s] <= busy[s] + flight_t'(busy_enter) - flight_t'(busy_leave);
      end
    end
  end

  // cycles since the last layer issue
  layer_desc_t desc;
  idle_t idle;
  logic boundary;

  assign desc = seq_pipe_desc_s0;
  assign boundary = desc.valid && !desc.first && desc.row == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle <= '0;
    end else if (desc.valid) begin
      idle <= '0;
    end else if (idle != '1) begin
      idle <= idle + 1'b1;
    end
  end

  // Q' of 7 bits, clipped toward the check node and added in S8
  logic lane_clip;
  logic update_above_clip;
  logic update_clamp;

  always_comb begin
    lane_clip = 1'b0;
    update_above_clip = 1'b0;
    for (int lane = 0; lane < NB_MAX; lane++) begin
      for (int x = 0; x < Q; x++) begin
        lane_clip = lane_clip || (pipe_all_desc_s4.valid && pipe_all_desc_s4.lane_en[lane] &&
                                  vn_llr_v2c_s4[lane][x] > llr_t'(MSG_MAX));
        update_above_clip = update_above_clip ||
            (update_write_s8[lane] && update_v2c_s8[lane][x] > llr_t'(MSG_MAX));
      end
    end
  end

  // The S8 sums are in generate blocks of the update, which a bind cannot pass
  // as one port, so they are read here by name.
  logic [NB_MAX-1:0][Q-1:0] sum_clamped;

  for (genvar lane = 0; lane < NB_MAX; lane++) begin : g_sum_lane
    for (genvar x = 0; x < Q; x++) begin : g_sum_symbol
      assign sum_clamped[lane][x] = u_llr_update.g_lane[lane].g_sum[x].sum > (LLR_W + 1)'(LLR_MAX);
    end
  end

  always_comb begin
    update_clamp = 1'b0;
    for (int lane = 0; lane < NB_MAX; lane++) begin
      update_clamp = update_clamp || (update_write_s8[lane] && |sum_clamped[lane]);
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (in_reset);

  // scoreboard stall before the first layer of a block row
  c_stall_0 :
  cover property (boundary && idle == idle_t'(0));

  c_stall_1 :
  cover property (boundary && idle == idle_t'(1));

  c_stall_2 :
  cover property (boundary && idle == idle_t'(2));

  c_stall_3 :
  cover property (boundary && idle == idle_t'(3));

  c_stall_4 :
  cover property (boundary && idle == idle_t'(4));

  c_stall_5 :
  cover property (boundary && idle == idle_t'(5));

  c_stall_6 :
  cover property (boundary && idle == idle_t'(6));

  // frames that are not decoded
  c_error_early_tlast :
  cover property (error_early);

  c_error_late_tlast :
  cover property (error_late);

  c_error_invalid_slot :
  cover property (in_last && ingest_seq_start.valid && ingest_seq_start.err_slot &&
                  !ingest_seq_start.err_len);

  c_error_slot_and_length :
  cover property (in_last && ingest_seq_start.valid && ingest_seq_start.err_slot &&
                  ingest_seq_start.err_len);

  // saturated channel values
  c_saturated_zero_word :
  cover property (decoded_last && (first_beat || frame_zero) && beat_zero);

  c_saturated_mixed :
  cover property (decoded_last && (first_beat || frame_rail) && beat_rail &&
                  !((first_beat || frame_zero) && beat_zero));

  // frames of both codes in the block while the sink holds the output
  c_switch_under_backpressure :
  cover property (in_block[0] != '0 && in_block[1] != '0 && m_axis_tvalid && !m_axis_tready);

  // requests in the same cycle
  c_ctrl_write_first_beat :
  cover property (first_beat && ctrl_write[s_axis_tuser]);

  c_slot_write_last_status :
  cover property (apb_write && status_done && !status.err_slot &&
                  slot_area[status.code_slot] && busy[status.code_slot] == flight_t'(1));

  c_limit_write_tlast :
  cover property (apb_write && !pslverr && global_area && in_last &&
                  (global_word == 11'(WORD_IMAX) || global_word == 11'(WORD_TAU)));

  c_error_clear_as_set :
  cover property (apb_write && global_area && global_word == 11'(WORD_ERROR) &&
                  in_last && ingest_seq_start.valid &&
                  ((pwdata[0] && ingest_seq_start.err_len) ||
                   (pwdata[1] && ingest_seq_start.err_slot)));

  c_read_frames_in_counting :
  cover property (apb_read && global_area && global_word == 11'(WORD_FRAMES_IN) && in_last);

  c_read_frames_out_counting :
  cover property (apb_read && global_area && global_word == 11'(WORD_FRAMES_OUT) &&
                  status_done);

  c_read_frames_conv_counting :
  cover property (apb_read && global_area && global_word == 11'(WORD_FRAMES_CONV) &&
                  status_done && status.converged);

  c_read_frames_err_counting :
  cover property (apb_read && global_area && global_word == 11'(WORD_FRAMES_ERR) &&
                  status_done && (status.err_len || status.err_slot));

  // Q' above MSG_MAX at the lane output and at the S8 adder, and the S8 clamp
  c_vn_clip_63 :
  cover property (lane_clip);

  c_update_q_above_63 :
  cover property (update_above_clip);

  c_update_clamp :
  cover property (update_clamp);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind fk_nbldpc fk_nbldpc_cover u_nbldpc_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .paddr             (paddr),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .pwdata            (pwdata),
    .pready            (pready),
    .pslverr           (pslverr),
    .s_axis_tvalid     (s_axis_tvalid),
    .s_axis_tready     (s_axis_tready),
    .s_axis_tdata      (s_axis_tdata),
    .s_axis_tuser      (s_axis_tuser),
    .s_axis_tlast      (s_axis_tlast),
    .m_axis_tvalid     (m_axis_tvalid),
    .m_axis_tready     (m_axis_tready),
    .m_axis_tdata      (m_axis_tdata),
    .m_axis_tlast      (m_axis_tlast),
    .seq_all_code_slots(seq_all_code_slots),
    .ingest_seq_start  (ingest_seq_start),
    .seq_pipe_desc_s0  (seq_pipe_desc_s0),
    .pipe_all_desc_s4  (pipe_all_desc_s4),
    .vn_llr_v2c_s4     (vn_llr_v2c_s4),
    .update_write_s8   (u_llr_update.lane_write_s8),
    .update_v2c_s8     (u_llr_update.v2c_s8)
);
