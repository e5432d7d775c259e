// the checker sees the ports only, reads parts of the APB word, and disable iff samples the reset
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module fk_nbldpc_check
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  s_axis_tvalid,
    input logic                  s_axis_tready,
    input logic [IN_W-1:0]       s_axis_tdata,
    input logic [0:0]            s_axis_tuser,
    input logic                  s_axis_tlast,
    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic [OUT_W-1:0]      m_axis_tdata,
    input logic [0:0]            m_axis_tuser,
    input logic                  m_axis_tlast
);

  localparam int unsigned LATENCY_TARGET = (Q == 32) ? 1300 : 2400;
  localparam int unsigned LATENCY_IMAX = 8;
  localparam logic [APB_ADDR_W-1:0] ADDR_IMAX = 'h8;

  logic [31:0] now;
  logic        write_taken;
  logic        in_taken;
  logic        out_taken;
  logic [APB_ADDR_W-1:0] word_addr;
  logic        slot_write;
  logic        slot_of_write;
  logic [12:0] slot_offset;

  // register shadows from the writes the block took
  logic [ITER_W-1:0] imax;
  logic [1:0]        slot_valid;
  logic [NB_W-1:0]   slot_nb [2];

  // input frame in progress
  logic        in_open;
  logic        in_slot_valid;
  logic [10:0] in_beats;
  logic [10:0] in_expected;
  logic [10:0] beats_of_slot;
  logic        in_checked;

  // frames from tlast to status beat, oldest first
  logic [31:0] frame_tlast [4];
  logic [3:0]  frame_checked;
  logic [1:0]  head;
  logic [1:0]  tail;
  logic [2:0]  frames;
  logic        head_started;
  logic        head_late;

  always_comb begin
    write_taken = psel && penable && pready && pwrite && !pslverr;
    in_taken = s_axis_tvalid && s_axis_tready;
    out_taken = m_axis_tvalid && m_axis_tready;
    word_addr = {paddr[APB_ADDR_W-1:2], 2'b00};
    // slot 0 at 0x2000, slot 1 at 0x4000, 8 KiB each
    slot_write = word_addr[15:13] == 3'b001 || word_addr[15:13] == 3'b010;
    slot_of_write = word_addr[14];
    slot_offset = word_addr[12:0];
    beats_of_slot = (IN_SYMS_PER_BEAT > 1)
        ? 11'((32'(slot_nb[s_axis_tuser]) * Z + IN_SYMS_PER_BEAT - 1) / IN_SYMS_PER_BEAT)
        : 11'(32'(slot_nb[s_axis_tuser]) * Z);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
      imax <= ITER_W'(IMAX_DEFAULT);
      slot_valid <= '0;
      slot_nb[0] <= NB_W'(NB_MAX);
      slot_nb[1] <= NB_W'(NB_MAX);
    end else begin
      now <= now + 1;
      if (write_taken && word_addr == ADDR_IMAX) begin
        imax <= pwdata[ITER_W-1:0];
      end
      if (write_taken && slot_write && slot_offset == '0) begin
        slot_valid[slot_of_write] <= pwdata[0];
      end
      if (write_taken && slot_write && slot_offset == 'h4) begin
        slot_nb[slot_of_write] <= pwdata[NB_W-1:0];
      end
    end
  end

  // decoded or not, from VALID and GEOM as the first beat found them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_open <= 1'b0;
      in_slot_valid <= 1'b0;
      in_beats <= '0;
      in_expected <= '0;
    end else if (in_taken) begin
      in_open <= !s_axis_tlast;
      if (!in_open) begin
        in_slot_valid <= slot_valid[s_axis_tuser];
        in_expected <= beats_of_slot;
        in_beats <= 11'd1;
      end else begin
        in_beats <= in_beats + 1;
      end
    end
  end

  always_comb begin
    if (in_open) begin
      in_checked = in_slot_valid && in_beats + 1 == in_expected;
    end else begin
      in_checked = slot_valid[s_axis_tuser] && beats_of_slot == 11'd1;
    end
    in_checked = in_checked && 32'(imax) <= LATENCY_IMAX;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      frames <= '0;
      frame_checked <= '0;
      head_started <= 1'b0;
      for (int i = 0; i < 4; i++) frame_tlast[i] <= '0;
    end else begin
      if (in_taken && s_axis_tlast) begin
        frame_tlast[tail] <= now;
        frame_checked[tail] <= in_checked;
        tail <= tail + 1;
      end
      if (out_taken && m_axis_tlast) begin
        head <= head + 1;
        head_started <= 1'b0;
      end else if (m_axis_tvalid) begin
        head_started <= 1'b1;
      end
      frames <= frames + 3'(in_taken && s_axis_tlast) - 3'(out_taken && m_axis_tlast);
    end
  end

  // The first beat of a decoded frame is due by T_L + target, or in the cycle after the
  // previous frame's status beat if that is later. A frame is checked only once it is the
  // head, that is from the cycle after that status beat, so the target alone is left.
  assign head_late = frames != '0 && frame_checked[head] && !head_started && !m_axis_tvalid
      && now - frame_tlast[head] >= LATENCY_TARGET;

  a_latency: assert property (@(posedge clk) disable iff (!rst_n) !head_late)
    else $error("first output beat later than %0d cycles after tlast", LATENCY_TARGET);

  a_frames_bound: assert property (@(posedge clk) disable iff (!rst_n) frames <= 3'd3);

  // AXI4-Stream handshakes
  fk_stream_check #(
      .DATA_W(IN_W),
      .PORT  ("fk_nbldpc s_axis")
  ) u_s_axis (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready),
      .tdata (s_axis_tdata),
      .tuser (s_axis_tuser),
      .tlast (s_axis_tlast)
  );

  fk_stream_check #(
      .DATA_W(OUT_W),
      .PORT  ("fk_nbldpc m_axis")
  ) u_m_axis (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready),
      .tdata (m_axis_tdata),
      .tuser (m_axis_tuser),
      .tlast (m_axis_tlast)
  );

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind fk_nbldpc fk_nbldpc_check u_nbldpc_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .paddr        (paddr),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .pwdata       (pwdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tuser (s_axis_tuser),
    .s_axis_tlast (s_axis_tlast),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tuser (m_axis_tuser),
    .m_axis_tlast (m_axis_tlast)
);
