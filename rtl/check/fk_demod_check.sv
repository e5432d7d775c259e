// the checker sees the ports only; the testbench hands it the last input sample of each beat
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module fk_demod_check
  import fk_dm_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  s_axis_tvalid,
    input logic                  s_axis_tready,
    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic [OUT_W-1:0]      m_axis_tdata,
    input logic [0:0]            m_axis_tuser,
    input logic                  m_axis_tlast
);

  localparam int unsigned CLOSED_CYCLES = 3;
  localparam int unsigned HISTORY = 1024;

  // cycles from the first edge, and closed cycles after release
  longint now;
  int unsigned released;
  logic open_expected;

  // sample numbers from the last restart and the cycle each was accepted
  logic enable_shadow;
  int sample_count;
  longint accept_cycle[HISTORY];

  // beats in order, each with its last input sample (-1 for a stand-in)
  int beat_k_last[$];
  longint last_taken_cycle;
  logic beat_held;
  logic beat_taken_before;
  int latency_checked;
  int latency_late;

  logic ctrl_write;
  logic in_taken;
  logic out_taken;
  logic beat_start;

  assign ctrl_write = psel && penable && pready && pwrite && !pslverr &&
      paddr[APB_ADDR_W-1:2] == ADDR_CTRL[APB_ADDR_W-1:2];
  assign in_taken = s_axis_tvalid && s_axis_tready;
  assign out_taken = m_axis_tvalid && m_axis_tready;
  assign beat_start = m_axis_tvalid && (!beat_held || beat_taken_before);
  assign open_expected = rst_n && released >= CLOSED_CYCLES;

  function automatic void expect_beat(int k_last);
    beat_k_last.push_back(k_last);
  endfunction

  function automatic int beats_waiting();
    return beat_k_last.size();
  endfunction

  // first valid cycle of a beat against the accept of its last sample
  function automatic void check_beat(int k_last);
    longint due;
    if (k_last < 0 || k_last >= sample_count || k_last + HISTORY <= sample_count) return;
    due = accept_cycle[k_last%HISTORY] + longint'(LATENCY);
    latency_checked++;
    a_beat_not_early :
    assert (now >= due)
    else $error("fk_demod_check: beat of sample %0d valid at cycle %0d, before %0d", k_last, now, due);
    if (last_taken_cycle < due - longint'(WRITE_LEAD)) begin
      a_beat_latency :
      assert (now == due)
      else $error("fk_demod_check: beat of sample %0d valid at cycle %0d, due at %0d", k_last, now,
                  due);
    end else begin
      latency_late++;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      released <= 0;
      last_taken_cycle <= -1;
      latency_checked <= 0;
      latency_late <= 0;
      enable_shadow <= 1'b0;
      sample_count <= 0;
      beat_k_last.delete();
      beat_held <= 1'b0;
      beat_taken_before <= 1'b0;
    end else begin
      if (released < CLOSED_CYCLES) released <= released + 1;

      // sample numbering restarts after the write that sets ENABLE from clear
      if (ctrl_write) enable_shadow <= pwdata[0];
      if (ctrl_write && pwdata[0] && !enable_shadow) begin
        sample_count <= 0;
      end else if (in_taken) begin
        accept_cycle[sample_count%HISTORY] <= now;
        sample_count <= sample_count + 1;
      end

      if (beat_start && beat_k_last.size() != 0) check_beat(beat_k_last.pop_front());
      beat_held <= m_axis_tvalid;
      beat_taken_before <= out_taken;
      if (out_taken) last_taken_cycle <= now;
    end
    now <= now + 1;
  end

  // closed in reset and for three cycles from the release, at both clock edges
  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready && !m_axis_tvalid && !pready);
  a_closed_mid_cycle :
  assert property (@(negedge clk) !rst_n |-> !s_axis_tready && !m_axis_tvalid && !pready);
  a_closed_after_release :
  assert property (@(posedge clk) rst_n && released < CLOSED_CYCLES |->
                   !s_axis_tready && !m_axis_tvalid && !pready);
  a_open_after_release :
  assert property (@(posedge clk) open_expected |-> s_axis_tready);
  a_pready_in_access :
  assert property (@(posedge clk) open_expected && psel && penable |-> pready);
  a_read_error_zero :
  assert property (@(posedge clk) psel && penable && pready && pslverr |-> prdata == '0);

  // output handshake
  fk_stream_check #(
      .DATA_W(OUT_W),
      .PORT  ("fk_demod m_axis")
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

bind fk_demod fk_demod_check u_demod_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .paddr        (paddr),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .pwdata       (pwdata),
    .prdata       (prdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tuser (m_axis_tuser),
    .m_axis_tlast (m_axis_tlast)
);
