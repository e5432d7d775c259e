module fk_tb;

  import fk_cfg_pkg::*;
  import fk_pkg::*;
  import fk_tb_pkg::*;

  // 96 MHz
  localparam int CLK_HALF_PS = 5208;
  localparam real CLK_MHZ = 96.0;

  localparam int LATENCY_TARGET = (Q == 32) ? 1300 : 2400;

  // constants A and X of the latency formula, as the interface specification gives them
  localparam int FORMULA_A = (Q == 32) ? 2 : 4;
  localparam int FORMULA_X = 14;

  // the cycle in which rst_n rises and the two after it keep the ports closed
  localparam int RESET_CLOSED_CYCLES = 3;
  localparam real RATE_TARGET_MBPS = 330.0;
  localparam int ERROR_PRINTS = 25;
  localparam int STALL_LIMIT = 40000;

  // ports
  logic clk;
  logic rst_n;
  logic [APB_ADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [IN_W-1:0] s_axis_tdata;
  logic [0:0] s_axis_tuser;
  logic s_axis_tlast;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [OUT_W-1:0] m_axis_tdata;
  logic [0:0] m_axis_tuser;
  logic m_axis_tlast;

  // frame id riding along with the input beat
  int s_frame_id;

  fk_nbldpc u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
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

  // clock and cycle count
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_PS) clk = ~clk;
  end

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // run state
  string test_name;
  string code_dir;
  string out_dir;
  int seed;
  int errors;
  longint cycle_limit;
  longint last_progress;
  bit test_done;
  bit trace;

  function automatic void fail(string msg);
    errors++;
    if (errors <= ERROR_PRINTS) begin
      $display("ERROR %s cycle=%0d %s", test_name, cycle, msg);
    end else if (errors == ERROR_PRINTS + 1) begin
      $display("ERROR %s further errors not printed", test_name);
    end
  endfunction

  function automatic void mismatch(tb_frame fr, int layer, int lane, string field, longint expected,
                                   longint seen);
    fail($sformatf(
         "frame=%0d layer=%0d lane=%0d field=%s expected=%0d seen=%0d",
         fr.index,
         layer,
         lane,
         field,
         expected,
         seen
         ));
  endfunction

  // register shadows, as the decoder sees them
  int imax_reg;
  int tau_reg;
  bit slot_valid[2];
  int slot_code[2];
  int slot_next_code[2];
  int geom_nb[2];
  int geom_mb[2];
  int slot_recover[2];
  bit tlast_now;
  int limit_same_cycle;
  logic [1:0] error_flags;
  logic [1:0] error_set_now;
  int out_count;
  int conv_count;
  int err_count;

  // slots with table entries never written, and the shifts read back from them
  bit slot_undefined[2];
  int slot_shift[2][4][32];
  bit offsets_crosscheck;

  // scoreboard state
  tb_frame frame_by_id[int];
  tb_frame out_q[$];
  tb_frame tag_frame[2];
  tb_frame in_frame;
  tb_frame out_frame;
  tb_frame done_q[$];
  tb_frame started_q[$];
  int in_beats;
  int in_count;
  int start_count;
  int out_beat;
  bit status_seen;
  longint status_cycle;
  int reset_closed_left;
  bit out_held;
  logic [OUT_W-1:0] out_held_data;
  logic out_held_user;
  logic out_held_last;

  // results
  int frames_out;
  int frames_decoded;
  int worst_latency;
  int worst_formula;
  int busy_terms;
  int cn_checked;
  int llr_checked;
  int beats_checked;
  bit corners_on;
  int corners[4][2];
  int corners_built[4];
  int apb_back_to_back;
  bit apb_prev_done;

  // apb driver

  // The driver changes its signals 1 ps after the clock edge with blocking assignments.
  // Back-to-back transfers with nonblocking assignments put two updates of psel in one
  // time step, and the simulator committed them out of order.
  longint apb_last_cycle;
  bit apb_prot_junk;

  // The first access after a reset may see wait states, because pready stays low for
  // three cycles after rst_n rises. The test resetwait checks that access on its own.
  bit apb_wait_after_reset;
  bit apb_reset_strict;

  task automatic apb_align();
    if (($time - CLK_HALF_PS) % (2 * CLK_HALF_PS) == 0) #1;
  endtask

  // one transfer, starting its setup phase in the current cycle; reads drive pstrb low
  task automatic apb_transfer(input bit write, input int addr, input int data,
                              input logic [3:0] strb, output int rdata, output bit err);
    apb_align();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr[APB_ADDR_W-1:0];
    pwdata = data;
    pstrb = write ? strb : 4'h0;
    pprot = apb_prot_junk ? 3'($urandom) : 3'b000;
    @(posedge clk);
    #1 penable = 1'b1;
    do @(posedge clk); while (!pready);
    apb_last_cycle = cycle;
    rdata = prdata;
    err = pslverr;
    #1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic apb_write(input int addr, input int data, output bit err);
    apb_write_strb(addr, data, 4'hf, err);
  endtask

  task automatic apb_write_strb(input int addr, input int data, input logic [3:0] strb,
                                output bit err);
    int unused;
    apb_transfer(1'b1, addr, data, strb, unused, err);
  endtask

  task automatic apb_read(input int addr, output int data, output bit err);
    apb_transfer(1'b0, addr, 0, 4'h0, data, err);
  endtask

  // read with pwdata set to a value that a write would take
  task automatic apb_read_carrying(input int addr, input int wdata, output int data,
                                   output bit err);
    apb_transfer(1'b0, addr, wdata, 4'h0, data, err);
  endtask

  task automatic reg_write(input int addr, input int data);
    bit err;
    apb_write(addr, data, err);
    if (err) begin
      fail($sformatf("apb write addr=0x%04h data=0x%0h returned PSLVERR", addr, data));
    end
  endtask

  task automatic reg_read(input int addr, output int data);
    bit err;
    apb_read(addr, data, err);
    if (err) begin
      fail($sformatf("apb read addr=0x%04h returned PSLVERR", addr));
    end
  endtask

  // slot tables from a code, then VALID
  task automatic configure_slot(input int slot, input int code);
    int base;
    int data;
    int nb;
    int mb;
    base = SLOT_BASE + slot * SLOT_SPAN;
    nb   = dv_code_param(code, CODE_NB);
    mb   = dv_code_param(code, CODE_MB);
    reg_write(base + SLOT_CTRL, 0);
    do begin
      reg_read(base + SLOT_CTRL, data);
    end while (data[8]);
    reg_write(base + SLOT_GEOM, nb | (mb << 8));
    reg_write(base + SLOT_RECOVER, dv_code_param(code, CODE_RECOVER));
    for (int b = 0; b < mb; b++) begin
      for (int j = 0; j < nb; j++) begin
        reg_write(base + SLOT_SHIFT + 4 * (32 * b + j), dv_code_shift(code, b, j));
      end
    end
    for (int n = 0; n < nb * int'(Z); n++) begin
      reg_write(base + SLOT_MULT + 4 * n, dv_code_mult(code, n));
    end
    slot_next_code[slot] = code;
    reg_write(base + SLOT_CTRL, 1);
  endtask

  // input source with random gaps

  tb_frame src_q[$];
  tb_frame src_frame;
  int src_beat;
  int src_wait;
  int src_gap_pct;
  bit src_early;
  bit src_tuser_flip;
  bit src_pad_junk;

  function automatic tb_frame new_frame(int code, int slot, frame_kind_e kind, int ebn0_mdb);
    tb_frame fr;
    int id;
    id = dv_frame_new(code, kind, ebn0_mdb, dv_rand(1 << 30));
    fr = new(id, code, slot);
    frame_by_id[id] = fr;
    return fr;
  endfunction

  function automatic void send(tb_frame fr);
    src_q.push_back(fr);
  endfunction

  // idle cycles carry junk
  function automatic void source_idle();
    logic [IN_W-1:0] junk;
    for (int w = 0; w < IN_W / 32; w++) begin
      junk[w*32+:32] = $urandom;
    end
    s_axis_tvalid <= 1'b0;
    s_axis_tdata  <= junk;
    s_axis_tuser  <= 1'($urandom);
    s_axis_tlast  <= 1'($urandom);
  endfunction

  // bits that the decoder ignores: gf32 bits 127:120 and the unused symbols of a last beat
  function automatic void pad_junk(inout bit [383:0] beat, input int code, input int index);
    int symbols;
    if (Q != 32) return;
    beat[127:120] = 8'($urandom);
    symbols = dv_code_param(code, CODE_N) - int'(IN_SYMS_PER_BEAT) * index;
    for (int i = 0; i < int'(IN_SYMS_PER_BEAT); i++) begin
      if (i >= symbols) beat[30*i+:30] = 30'($urandom);
    end
  endfunction

  task automatic source_step();
    bit [383:0] beat;
    // src_early drives a beat from the last reset cycle on, to meet the first cycle after it
    if (!rst_n && !src_early) begin
      s_axis_tvalid <= 1'b0;
      src_frame = null;
      return;
    end
    if (s_axis_tvalid && s_axis_tready) begin
      src_beat++;
      last_progress = cycle;
      if (src_beat == src_frame.send_beats) begin
        src_frame = null;
      end
    end else if (s_axis_tvalid) begin
      return;
    end
    if (src_frame == null && src_q.size() > 0) begin
      src_frame = src_q.pop_front();
      src_beat  = 0;
      src_wait  = src_frame.pre_gap;
    end
    if (src_frame == null) begin
      source_idle();
    end else if (src_wait > 0) begin
      src_wait--;
      source_idle();
    end else if (src_frame.hold_beat == src_beat && cycle < src_frame.hold_until) begin
      source_idle();
    end else if (dv_rand(100) < src_gap_pct) begin
      source_idle();
    end else begin
      dv_frame_beat(src_frame.id, src_beat, beat);
      if (src_pad_junk) pad_junk(beat, src_frame.code, src_beat);
      s_axis_tvalid <= 1'b1;
      s_axis_tdata <= beat[IN_W-1:0];
      s_axis_tuser <= 1'(src_frame.slot) ^ 1'(src_tuser_flip && src_beat != 0);
      s_axis_tlast <= src_beat == src_frame.send_beats - 1;
      s_frame_id <= src_frame.id;
    end
  endtask

  initial begin
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tuser = '0;
    s_axis_tlast = 1'b0;
    s_frame_id = -1;
    src_frame = null;
    src_gap_pct = 0;
    src_early = 1'b0;
    src_tuser_flip = 1'b0;
    src_pad_junk = 1'b0;
    forever begin
      @(posedge clk);
      source_step();
    end
  end

  // output sink with random backpressure

  int sink_ready_pct;

  // held mode: tready high only in cycle sink_pulse_at
  bit sink_held;
  longint sink_pulse_at;

  initial begin
    m_axis_tready  = 1'b0;
    sink_ready_pct = 100;
    sink_held = 1'b0;
    sink_pulse_at = -1;
    forever begin
      @(posedge clk);
      if (sink_held) begin
        m_axis_tready <= cycle + 1 == sink_pulse_at;
      end else begin
        m_axis_tready <= dv_rand(100) < sink_ready_pct;
      end
    end
  end

  // scoreboard

  // beat count from the slot's GEOM, whether VALID or not
  function automatic int code_of_slot_beats(int slot);
    int symbols;
    symbols = geom_nb[slot] * int'(Z);
    return (Q == 32) ? (symbols + int'(IN_SYMS_PER_BEAT) - 1) / int'(IN_SYMS_PER_BEAT) : symbols;
  endfunction

  function automatic void scoreboard_reset();
    in_frame = null;
    out_frame = null;
    tag_frame[0] = null;
    tag_frame[1] = null;
    while (out_q.size() > 0) begin
      tb_frame fr;
      fr = out_q.pop_front();
      fr.dropped = 1'b1;
      dv_frame_free(fr.id);
    end
    in_count = 0;
    start_count = 0;
    out_count = 0;
    conv_count = 0;
    err_count = 0;
    error_flags = '0;
    started_q.delete();
    status_seen = 1'b0;
    out_held = 1'b0;
    imax_reg = int'(IMAX_DEFAULT);
    tau_reg = int'(TAU_DEFAULT);
    slot_valid[0] = 1'b0;
    slot_valid[1] = 1'b0;
    for (int slot = 0; slot < 2; slot++) begin
      geom_nb[slot] = int'(NB_MAX);
      geom_mb[slot] = int'(MB_MAX);
      slot_recover[slot] = 0;
    end
  endfunction

  // a first beat needs a free input slot, so the frame two earlier must have read its own
  function automatic void check_first_beat(tb_frame fr);
    tb_frame ahead;
    if (fr.index < 2) begin
      return;
    end
    ahead = started_q[fr.index-2];
    if (cycle <= ahead.slot_free) begin
      fail($sformatf(
           "frame=%0d first beat at T=%0d, input slot of frame %0d busy until %0d",
           fr.index,
           cycle,
           ahead.index,
           ahead.slot_free
           ));
    end
  endfunction

  // a frame starts after the previous one issued its last layer, and with one frame at most
  // waiting for or in output
  function automatic void check_start(tb_frame fr);
    tb_frame previous;
    if (fr.index >= 1) begin
      previous = started_q[fr.index-1];
      if (previous.decoded && previous.term_offset >= 0 && cycle <= previous.t_last + FORMULA_A + previous.term_offset) begin
        fail($sformatf(
             "frame=%0d tlast accepted at %0d, frame %0d issues its last layer at %0d",
             fr.index,
             cycle,
             previous.index,
             previous.t_last + FORMULA_A + previous.term_offset
             ));
      end
    end
    if (fr.index >= 2) begin
      previous = started_q[fr.index-2];
      if (!previous.done) begin
        fail($sformatf(
             "frame=%0d tlast accepted with frames %0d and %0d waiting for output",
             fr.index,
             previous.index,
             previous.index + 1
             ));
      end
    end
  endfunction

  // check-node corner cases in the model's layers, by iteration 0 and later
  function automatic void count_corners(tb_frame fr);
    int flags;
    int m;
    m = fr.mb * int'(Z);
    for (int k = 0; k < fr.layers; k++) begin
      flags = dv_model_corner(fr.handle, k, fr.nb, fr.recover);
      if (flags < 0) begin
        fail($sformatf("frame=%0d model trace does not rebuild the CN message of layer %0d",
                       fr.index, k));
        return;
      end
      for (int b = 0; b < 4; b++) begin
        if (flags[b]) corners[b][k>=m]++;
        if (flags[b] && fr.built && k < 5) corners_built[b]++;
      end
    end
  endfunction

  // the second term of the latency formula, d_w + 7
  localparam int FORMULA_SPAN = 7;

  // d_k of the latency formula from the frame's shifts, given d of the layers before k
  function automatic int own_offset(tb_frame fr, int k);
    int d;
    int z;
    int row_k;
    int row_w;
    bit shared;
    z = int'(Z);
    if (k == 0) return 0;
    d = fr.offsets[k-1] + 1;
    if (k < z) return d;
    row_k = (k / z) % fr.mb;
    for (int w = k - 1; w >= 0 && w >= k - FORMULA_SPAN + 1; w--) begin
      row_w = (w / z) % fr.mb;
      shared = 1'b0;
      for (int j = 0; j < fr.nb; j++) begin
        shared |= (k % z + fr.shift[row_k][j]) % z == (w % z + fr.shift[row_w][j]) % z;
      end
      if (shared && fr.offsets[w] + FORMULA_SPAN > d) d = fr.offsets[w] + FORMULA_SPAN;
    end
    return d;
  endfunction

  // the testbench's own d_k against the model's, on a good frame
  function automatic void crosscheck_offsets(tb_frame fr);
    for (int b = 0; b < fr.mb; b++) begin
      for (int j = 0; j < fr.nb; j++) begin
        fr.shift[b][j] = dv_code_shift(fr.code, b, j);
      end
    end
    fr.offsets.delete();
    for (int k = 0; k < fr.layers; k++) begin
      fr.offsets.push_back(own_offset(fr, k));
      if (fr.offsets[k] != dv_model_offset(fr.handle, k)) begin
        mismatch(fr, k, -1, "testbench d_k against the model", dv_model_offset(fr.handle, k),
                 fr.offsets[k]);
        return;
      end
    end
  endfunction

  // a frame from a slot with unwritten entries runs with no model; its layers are counted
  // and timed, and its status is checked at the ports
  function automatic void start_undefined(tb_frame fr);
    fr.nb = geom_nb[fr.slot];
    fr.mb = geom_mb[fr.slot];
    fr.n = fr.nb * int'(Z);
    fr.dec_beats = (fr.n + int'(OUT_DECS_PER_BEAT) - 1) / int'(OUT_DECS_PER_BEAT);
    fr.shift = slot_shift[fr.slot];
    fr.offsets.delete();
    fr.layers = -1;
    fr.term_offset = -1;
    fr.slot_free = fr.t_last + FORMULA_A + int'(Z) - 1;
  endfunction

  // issue cycle of a layer of such a frame, by the formula on the shifts read back
  function automatic void undefined_layer(tb_frame fr, int k, int stage, string point);
    longint when;
    if (stage == int'(STAGE_CN_WRITE)) begin
      if (k != fr.offsets.size()) begin
        mismatch(fr, k, -1, {point, " layer of a frame with unwritten entries"},
                 fr.offsets.size(), k);
        return;
      end
      fr.offsets.push_back(own_offset(fr, k));
      fr.cn_cycle_last = cycle;
    end else if (k >= fr.offsets.size()) begin
      fail($sformatf("frame=%0d %s write of layer %0d before its CN write", fr.index, point, k));
      return;
    end
    when = fr.t_last + FORMULA_A + fr.offsets[k] + stage;
    if (cycle != when) begin
      mismatch(fr, k, -1, {point, " write cycle - T_L, unwritten entries"}, when - fr.t_last,
               cycle - fr.t_last);
    end
  endfunction

  // the frame after one with unwritten entries starts once that one has issued its last layer
  function automatic void check_after_undefined(tb_frame fr);
    tb_frame next;
    if (started_q.size() <= fr.index + 1) return;
    next = started_q[fr.index+1];
    if (next.t_last <= fr.t_last + FORMULA_A + fr.term_offset) begin
      fail($sformatf(
           "frame=%0d tlast accepted at %0d, frame %0d issues its last layer at %0d",
           next.index,
           next.t_last,
           fr.index,
           fr.t_last + FORMULA_A + fr.term_offset
           ));
    end
  endfunction

  // first output beat of such a frame: every layer is in, so the terminating one is known
  function automatic void end_undefined(tb_frame fr);
    fr.layers = fr.cn_next;
    if (fr.layers == 0 || fr.offsets.size() != fr.layers) begin
      fail($sformatf("frame=%0d with unwritten entries: %0d CN writes, %0d timed", fr.index,
                     fr.cn_next, fr.offsets.size()));
      fr.term_offset = 0;
      return;
    end
    fr.term_offset = fr.offsets[fr.layers-1];
    check_after_undefined(fr);
  endfunction

  // decisions are undefined, the bits past the last symbol are not
  function automatic void check_undefined_beat(tb_frame fr, int beat);
    int n;
    for (int i = 0; i < OUT_W / SYM_W; i++) begin
      n = beat * int'(OUT_DECS_PER_BEAT) + i;
      if (n >= fr.n && m_axis_tdata[i*SYM_W+:SYM_W] != '0) begin
        mismatch(fr, -1, -1, $sformatf("unused bits of beat %0d", beat), 0, 1);
        return;
      end
    end
    if ((m_axis_tdata >> (SYM_W * (OUT_W / SYM_W))) != '0) begin
      mismatch(fr, -1, -1, $sformatf("unused top bits of beat %0d", beat), 0, 1);
    end
  endfunction

  // status of such a frame: CONVERGED is undefined, the rest follows from the layers seen
  function automatic void check_undefined_status(tb_frame fr);
    status_word_t seen;
    int m;
    int t;
    seen = m_axis_tdata;
    m = fr.mb * int'(Z);
    t = fr.layers - 1;
    if (seen.seq_num != seq_t'(fr.seq)) mismatch(fr, -1, -1, "SEQ", fr.seq, seen.seq_num);
    if (seen.code_slot != 1'(fr.slot)) mismatch(fr, -1, -1, "SLOT", fr.slot, seen.code_slot);
    if (seen.err_len || seen.err_slot) begin
      mismatch(fr, -1, -1, "ERR_LEN,ERR_SLOT", 0, {seen.err_len, seen.err_slot});
    end
    if (seen.reserved != '0) mismatch(fr, -1, -1, "status reserved", 0, 1);
    if (int'(seen.term_layer) != t) mismatch(fr, -1, -1, "LAYER against layers issued", t,
                                             seen.term_layer);
    if (int'(seen.iters) != t / m + 1) mismatch(fr, -1, -1, "ITERS against LAYER", t / m + 1,
                                                seen.iters);
    if (t >= fr.imax * m) mismatch(fr, -1, -1, "layers past IMAX", fr.imax * m - 1, t);
    if (!seen.converged && t != fr.imax * m - 1) begin
      mismatch(fr, -1, -1, "LAYER of a frame not converged", fr.imax * m - 1, t);
    end
    if (fr.llr_next != fr.layers) mismatch(fr, -1, -1, "LLR writes", fr.layers, fr.llr_next);
    fr.converged = int'(seen.converged);
    fr.iters = int'(seen.iters);
    fr.term_layer = int'(seen.term_layer);
  endfunction

  // first beat and tlast acceptance
  function automatic void watch_input();
    tb_frame fr;
    int term;
    int iters;
    int conv;
    int m;
    if (!(s_axis_tvalid && s_axis_tready)) begin
      return;
    end
    if (in_frame == null) begin
      if (!frame_by_id.exists(s_frame_id)) begin
        fail($sformatf("input beat of unknown frame id %0d", s_frame_id));
        return;
      end
      fr = frame_by_id[s_frame_id];
      fr.index = in_count;
      fr.seq = in_count % 65536;
      in_count++;
      fr.t_first = cycle;
      check_first_beat(fr);
      fr.slot_valid = slot_valid[s_axis_tuser];
      fr.code_beats = code_of_slot_beats(int'(s_axis_tuser));
      fr.undefined = fr.slot_valid && slot_undefined[s_axis_tuser];
      if (fr.slot_valid) begin
        if (slot_code[fr.slot] != fr.code) begin
          fail($sformatf(
               "test sent frame %0d of code %0d to slot %0d holding code %0d",
               fr.index,
               fr.code,
               fr.slot,
               slot_code[fr.slot]
               ));
        end
      end
      in_frame = fr;
      in_beats = 0;
    end
    fr = in_frame;
    in_beats++;
    if (!s_axis_tlast) begin
      return;
    end

    // frame start
    fr.t_last = cycle;
    tlast_now = 1'b1;
    fr.err_slot = !fr.slot_valid;
    fr.err_len = in_beats != fr.code_beats;
    fr.decoded = !fr.err_slot && !fr.err_len;
    error_set_now = {fr.err_slot, fr.err_len};
    error_flags |= error_set_now;
    fr.imax = imax_reg;
    fr.tau = tau_reg;
    fr.slot_free = fr.t_last;
    fr.tag = start_count % 2;
    start_count++;
    tag_frame[fr.tag] = fr;
    in_frame = null;
    if (fr.decoded && fr.undefined) begin
      start_undefined(fr);
    end else if (fr.decoded) begin
      fr.nb = dv_code_param(fr.code, CODE_NB);
      fr.mb = dv_code_param(fr.code, CODE_MB);
      fr.n = dv_code_param(fr.code, CODE_N);
      fr.dec_beats = dv_code_param(fr.code, CODE_DEC_BEATS);
      fr.recover = slot_recover[fr.slot];
      fr.handle = dv_frame_decode(fr.id, fr.slot, fr.imax, fr.tau, fr.recover);
      if (fr.handle < 0) begin
        fail($sformatf("model refused frame %0d", fr.index));
        fr.decoded = 1'b0;
      end else begin
        fr.layers = dv_model_layers(fr.handle);
        dv_model_result(fr.handle, fr.dec, term, iters, conv);
        fr.term_layer = term;
        fr.iters = iters;
        fr.converged = conv;
        fr.term_offset = dv_model_offset(fr.handle, fr.layers - 1);
        for (int k = 0; k < fr.layers; k++) begin
          int theta;
          int sym[8];
          int intr[8];
          int extr[8];
          int pos_a[8];
          int pos_b[8];
          int zstar[32];
          dv_model_cn(fr.handle, k, theta, sym, intr, extr, pos_a, pos_b, zstar);
          fr.theta_layers += theta != 0;
        end
        fr.slot_free = fr.t_last + FORMULA_A + dv_model_offset(fr.handle, int'(Z) - 1);
        if (fr.layers > int'(Z)) begin
          fr.model_gap = dv_model_offset(fr.handle, int'(Z)) -
              dv_model_offset(fr.handle, int'(Z) - 1);
        end
        m = fr.mb * int'(Z);
        if (term != fr.layers - 1 || iters != term / m + 1) begin
          fail($sformatf(
               "model frame %0d: layers %0d, terminating layer %0d, iterations %0d",
               fr.index,
               fr.layers,
               term,
               iters
               ));
        end
        if (corners_on) count_corners(fr);
        if (offsets_crosscheck) crosscheck_offsets(fr);
        frames_decoded++;
      end
    end
    check_start(fr);
    started_q.push_back(fr);
    out_q.push_back(fr);
  endfunction

  // register writes that the decoder takes
  function automatic void watch_apb();
    int addr;
    int slot;
    if (!(psel && penable && pready && pwrite && !pslverr)) begin
      return;
    end
    last_progress = cycle;
    addr = int'(paddr) & 'hfffc;
    if (addr == ADDR_ERROR) begin
      error_flags &= ~(pwdata[1:0] & ~error_set_now);
    end else if (addr == ADDR_IMAX) begin
      imax_reg = pwdata;
      limit_same_cycle += tlast_now;
    end else if (addr == ADDR_TAU) begin
      tau_reg = pwdata;
      limit_same_cycle += tlast_now;
    end else if (addr >= SLOT_BASE && addr < SLOT_BASE + SLOTS * SLOT_SPAN && addr % SLOT_SPAN == SLOT_GEOM)
    begin
      slot = (addr - SLOT_BASE) / SLOT_SPAN;
      geom_nb[slot] = int'(pwdata[4:0]);
      geom_mb[slot] = int'(pwdata[10:8]);
    end else if (addr >= SLOT_BASE && addr < SLOT_BASE + SLOTS * SLOT_SPAN && addr % SLOT_SPAN == SLOT_RECOVER)
    begin
      slot = (addr - SLOT_BASE) / SLOT_SPAN;
      slot_recover[slot] = int'(pwdata[2:0]);
    end else if (addr >= SLOT_BASE && addr < SLOT_BASE + SLOTS * SLOT_SPAN && addr % SLOT_SPAN == SLOT_CTRL)
    begin
      slot = (addr - SLOT_BASE) / SLOT_SPAN;
      slot_valid[slot] = pwdata[0];
      if (pwdata[0]) begin
        slot_code[slot] = slot_next_code[slot];
      end
    end
  endfunction

  // latency formula at the first output beat
  function automatic void check_latency(tb_frame fr);
    longint expected;
    int formula;
    int latency;
    formula  = FORMULA_A + fr.term_offset + FORMULA_X;
    expected = fr.t_last + longint'(formula);
    if (status_seen && status_cycle + 1 > expected) begin
      expected = status_cycle + 1;
      busy_terms++;
    end
    latency = int'(fr.t_out - fr.t_last);
    if (fr.t_out != expected) begin
      fail($sformatf(
           "frame=%0d field=first_output-T_L expected=%0d seen=%0d (T_L=%0d d_t=%0d S_p-T_L=%0d)",
           fr.index,
           expected - fr.t_last,
           latency,
           fr.t_last,
           fr.term_offset,
           status_seen ? status_cycle - fr.t_last : -1
           ));
    end
    if (formula > worst_formula) begin
      worst_formula = formula;
    end
    if (latency > worst_latency) begin
      worst_latency = latency;
    end
    if (fr.imax <= 8 && latency > LATENCY_TARGET && fr.t_out != status_cycle + 1) begin
      fail($sformatf(
           "frame=%0d latency %0d over the %0d-cycle target", fr.index, latency, LATENCY_TARGET));
    end
  endfunction

  function automatic logic [OUT_W-1:0] expected_beat(tb_frame fr, int beat);
    logic [OUT_W-1:0] data;
    int n;
    data = '0;
    for (int i = 0; i < int'(OUT_DECS_PER_BEAT); i++) begin
      n = beat * int'(OUT_DECS_PER_BEAT) + i;
      if (n < fr.n) begin
        data[i*SYM_W+:SYM_W] = SYM_W'(fr.dec[n]);
      end
    end
    return data;
  endfunction

  function automatic status_word_t expected_status(tb_frame fr);
    status_word_t status;
    status = '0;
    status.seq_num = seq_t'(fr.seq);
    status.code_slot = 1'(fr.slot);
    status.err_len = fr.err_len;
    status.err_slot = fr.err_slot;
    if (fr.decoded) begin
      status.converged = 1'(fr.converged);
      status.iters = ITER_W'(fr.iters);
      status.term_layer = layer_t'(fr.term_layer);
    end
    return status;
  endfunction

  function automatic void check_status(tb_frame fr);
    status_word_t want;
    status_word_t seen;
    want = expected_status(fr);
    seen = m_axis_tdata;
    if (seen.seq_num != want.seq_num) mismatch(fr, -1, -1, "SEQ", want.seq_num, seen.seq_num);
    if (seen.code_slot != want.code_slot) begin
      mismatch(fr, -1, -1, "SLOT", want.code_slot, seen.code_slot);
    end
    if (seen.converged != want.converged) begin
      mismatch(fr, -1, -1, "CONVERGED", want.converged, seen.converged);
    end
    if (seen.err_len != want.err_len) mismatch(fr, -1, -1, "ERR_LEN", want.err_len, seen.err_len);
    if (seen.err_slot != want.err_slot) begin
      mismatch(fr, -1, -1, "ERR_SLOT", want.err_slot, seen.err_slot);
    end
    if (seen.iters != want.iters) mismatch(fr, -1, -1, "ITERS", want.iters, seen.iters);
    if (seen.term_layer != want.term_layer) begin
      mismatch(fr, -1, -1, "LAYER", want.term_layer, seen.term_layer);
    end
    if (seen.reserved != '0) mismatch(fr, -1, -1, "status reserved", 0, 1);
  endfunction

  function automatic void check_decisions(tb_frame fr, int beat);
    logic [OUT_W-1:0] want;
    int n;
    want = expected_beat(fr, beat);
    for (int i = 0; i < int'(OUT_DECS_PER_BEAT); i++) begin
      n = beat * int'(OUT_DECS_PER_BEAT) + i;
      if (n < fr.n) begin
        fr.rx_dec[n] = int'(m_axis_tdata[i*SYM_W+:SYM_W]);
      end
    end
    if (m_axis_tdata == want) begin
      return;
    end
    for (int i = 0; i < OUT_W / SYM_W; i++) begin
      if (m_axis_tdata[i*SYM_W+:SYM_W] != want[i*SYM_W+:SYM_W]) begin
        n = beat * int'(OUT_DECS_PER_BEAT) + i;
        mismatch(fr, -1, -1, $sformatf("x[%0d] in beat %0d", n, beat), want[i*SYM_W+:SYM_W],
                 m_axis_tdata[i*SYM_W+:SYM_W]);
        return;
      end
    end
    mismatch(fr, -1, -1, $sformatf("unused bits of beat %0d", beat), 0, 1);
  endfunction

  // every output frame, in order
  function automatic void watch_output();
    tb_frame fr;
    bit status_expected;
    if (out_held) begin
      if (!m_axis_tvalid) begin
        fail("m_axis_tvalid dropped before the beat was accepted");
      end else if (m_axis_tdata != out_held_data || m_axis_tuser != out_held_user
                   || m_axis_tlast != out_held_last) begin
        fail("m_axis beat changed while tready was low");
      end
    end
    out_held = m_axis_tvalid && !m_axis_tready;
    out_held_data = m_axis_tdata;
    out_held_user = m_axis_tuser;
    out_held_last = m_axis_tlast;
    if (!m_axis_tvalid) begin
      return;
    end
    if (out_frame == null) begin
      if (out_q.size() == 0) begin
        if (m_axis_tready) begin
          fail("output beat with no frame in the block");
        end
        return;
      end
      out_frame = out_q.pop_front();
      out_beat = 0;
      out_frame.t_out = cycle;
      if (out_frame.undefined) end_undefined(out_frame);
      if (out_frame.decoded) begin
        check_latency(out_frame);
      end
    end
    if (!m_axis_tready) begin
      return;
    end
    fr = out_frame;
    last_progress = cycle;
    beats_checked++;
    status_expected = !fr.decoded || out_beat == fr.dec_beats;
    if (m_axis_tuser != status_expected || m_axis_tlast != status_expected) begin
      mismatch(fr, -1, -1, $sformatf("tuser,tlast of beat %0d", out_beat), status_expected ? 3 : 0,
               {m_axis_tuser, m_axis_tlast});
    end
    if (!m_axis_tlast) begin
      if (fr.undefined && out_beat < fr.dec_beats) begin
        check_undefined_beat(fr, out_beat);
      end else if (fr.decoded && out_beat < fr.dec_beats) begin
        check_decisions(fr, out_beat);
      end
      out_beat++;
      return;
    end

    // status beat
    if (fr.undefined) begin
      check_undefined_status(fr);
    end else begin
      check_status(fr);
    end
`ifndef FK_TB_NETLIST
    if (fr.decoded && !fr.undefined && (fr.cn_next != fr.layers || fr.llr_next != fr.layers)) begin
      fail($sformatf(
           "frame=%0d missing layers: model %0d, CN writes %0d, LLR writes %0d",
           fr.index,
           fr.layers,
           fr.cn_next,
           fr.llr_next
           ));
    end
`endif
    fr.t_status = cycle;
    fr.done = 1'b1;
    if (fr.decoded && !fr.undefined) begin
      fr.rx_errors = dv_frame_symbol_errors(fr.id, fr.rx_dec);
      if (fr.converged != 0 && fr.tau >= fr.mb * int'(Z) && dv_frame_syndrome(
              fr.id, fr.rx_dec
          ) != 0) begin
        mismatch(fr, -1, -1, "unsatisfied checks of a frame converged with tau = M", 0,
                 dv_frame_syndrome(fr.id, fr.rx_dec));
      end
    end
    dv_frame_free(fr.id);
    status_seen  = 1'b1;
    status_cycle = cycle;
    frames_out++;
    out_count++;
    conv_count += fr.decoded && fr.converged != 0;
    err_count += fr.err_len || fr.err_slot;
    done_q.push_back(fr);
    out_frame = null;
  endfunction

  function automatic tb_frame frame_of_tag(int tag, string point);
    tb_frame fr;
    fr = tag_frame[tag];
    if (fr == null || !fr.decoded || fr.done) begin
      fail($sformatf("%s write with tag %0d and no decoding frame", point, tag));
      return null;
    end
    return fr;
  endfunction

  // frame and layer index of a write at an observation point, checked for layer order and
  // for the cycle the schedule gives; null when the write cannot be compared
  function automatic tb_frame observed_frame(int tag, int layer, int stage, string point,
                                             output int k);
    tb_frame fr;
    longint when;
    k = -1;
    fr = frame_of_tag(tag, point);
    if (fr == null) begin
      return null;
    end
    k = (stage == int'(STAGE_CN_WRITE)) ? fr.cn_next : fr.llr_next;
    if (layer != k) begin
      mismatch(fr, k, -1, {point, " layer"}, k, layer);
      k = layer;
    end
    if (stage == int'(STAGE_CN_WRITE)) begin
      fr.cn_next = k + 1;
    end else begin
      fr.llr_next = k + 1;
    end
    if (fr.undefined) begin
      undefined_layer(fr, k, stage, point);
      return null;
    end
    if (k >= fr.layers) begin
      fail($sformatf(
           "frame=%0d extra %s write of layer %0d, model stops at %0d",
           fr.index,
           point,
           k,
           fr.layers - 1
           ));
      return null;
    end
    when = fr.t_last + FORMULA_A + dv_model_offset(fr.handle, k) + stage;
    if (cycle != when) begin
      mismatch(fr, k, -1, {point, " write cycle - T_L"}, when - fr.t_last, cycle - fr.t_last);
    end
    return fr;
  endfunction

  // A netlist has none of the internal write records, so a gate-level run
  // compares the ports alone.
`ifndef FK_TB_NETLIST
  // CN store write of every live layer
  function automatic void watch_cn();
    cn_write_t w;
    tb_frame fr;
    int k;
    int theta;
    int sym[8];
    int intr[8];
    int extr[8];
    int pos_a[8];
    int pos_b[8];
    int zstar[32];
    w = u_dut.cn_all_write_s7;
    if (!w.valid) begin
      return;
    end
    fr = observed_frame(int'(w.tag), int'(w.layer), int'(STAGE_CN_WRITE), "CN", k);
    if (fr == null) begin
      return;
    end
    cn_checked++;
    if (k == int'(Z)) begin
      fr.seen_gap = int'(cycle - fr.cn_cycle_last);
    end
    fr.cn_cycle_last = cycle;
    if (int'(w.cn_row) != k % (fr.mb * int'(Z))) begin
      mismatch(fr, k, -1, "cn_row", k % (fr.mb * int'(Z)), w.cn_row);
    end
    dv_model_cn(fr.handle, k, theta, sym, intr, extr, pos_a, pos_b, zstar);
    if (int'(w.theta) != theta) mismatch(fr, k, -1, "theta", theta, w.theta);
    for (int i = 0; i < int'(L); i++) begin
      if (int'(w.msg.sym[i]) != sym[i])
        mismatch(fr, k, -1, $sformatf("e[%0d]", i + 1), sym[i], w.msg.sym[i]);
      if (int'(w.msg.intr[i]) != intr[i])
        mismatch(fr, k, -1, $sformatf("I[%0d]", i + 1), intr[i], w.msg.intr[i]);
      if (int'(w.msg.extr[i]) != extr[i])
        mismatch(fr, k, -1, $sformatf("E[%0d]", i + 1), extr[i], w.msg.extr[i]);
      if (int'(w.msg.pos_a[i]) != pos_a[i])
        mismatch(fr, k, -1, $sformatf("pa[%0d]", i + 1), pos_a[i], w.msg.pos_a[i]);
      if (int'(w.msg.pos_b[i]) != pos_b[i])
        mismatch(fr, k, -1, $sformatf("pb[%0d]", i + 1), pos_b[i], w.msg.pos_b[i]);
    end
    for (int j = 0; j < int'(NB_MAX); j++) begin
      if (int'(w.msg.zstar[j]) != (j < fr.nb ? zstar[j] : 0)) begin
        mismatch(fr, k, j, "z*", j < fr.nb ? zstar[j] : 0, w.msg.zstar[j]);
      end
    end
  endfunction

  // a posteriori write-back of every enabled lane
  function automatic void watch_llr();
    llr_write_t w;
    tb_frame fr;
    int k;
    int addr;
    int zref;
    int llr[64];
    logic [NB_MAX-1:0] lanes;
    w = u_dut.llr_term_write_s8;
    if (!w.valid) begin
      return;
    end
    fr = observed_frame(int'(w.tag), int'(w.layer), int'(STAGE_LLR_WRITE), "LLR", k);
    if (fr == null) begin
      return;
    end
    llr_checked++;
    lanes = '0;
    for (int j = 0; j < fr.nb; j++) begin
      lanes[j] = 1'b1;
    end
    if (w.lane_en != lanes) mismatch(fr, k, -1, "lane_en", lanes, w.lane_en);
    for (int j = 0; j < fr.nb; j++) begin
      dv_model_llr(fr.handle, k, j, addr, zref, llr);
      if (int'(w.lane_addr[j]) != addr) mismatch(fr, k, j, "addr", addr, w.lane_addr[j]);
      if (int'(w.zref[j]) != zref) mismatch(fr, k, j, "z", zref, w.zref[j]);
      for (int a = 0; a < int'(Q); a++) begin
        if (int'(w.llr[j][a]) != llr[a]) begin
          mismatch(fr, k, j, $sformatf("L_new(%0d)", a), llr[a], w.llr[j][a]);
          break;
        end
      end
    end
  endfunction
`endif

  // ports closed in reset and in the cycles after its release
  function automatic void check_closed();
    if (s_axis_tready) fail("s_axis_tready high in reset");
    if (m_axis_tvalid) fail("m_axis_tvalid high in reset");
    if (pready) fail("pready high in reset");
  endfunction

  // control outputs known from the first clock edge up to the first handshake
  int known_in_reset;
  int known_after_release;

  initial begin
    bit handshake;
    known_in_reset = 0;
    known_after_release = 0;
    handshake = 1'b0;
    while (!handshake) begin
      @(posedge clk);
      if ($isunknown({s_axis_tready, m_axis_tvalid, m_axis_tlast, pready, pslverr})) begin
        fail($sformatf(
             "control output unknown %s: s_axis_tready=%b m_axis_tvalid=%b m_axis_tlast=%b %s",
             rst_n ? "after reset" : "in reset",
             s_axis_tready,
             m_axis_tvalid,
             m_axis_tlast,
             $sformatf("pready=%b pslverr=%b", pready, pslverr)
             ));
      end else if (!rst_n) begin
        known_in_reset++;
      end else begin
        known_after_release++;
      end
      handshake = (s_axis_tvalid && s_axis_tready) || (m_axis_tvalid && m_axis_tready)
          || (psel && penable && pready);
    end
  end

  initial begin
    errors = 0;
    reset_closed_left = 0;
    frames_out = 0;
    frames_decoded = 0;
    cn_checked = 0;
    llr_checked = 0;
    beats_checked = 0;
    worst_latency = 0;
    worst_formula = 0;
    busy_terms = 0;
    limit_same_cycle = 0;
    corners_on = 1'b0;
    slot_undefined = '{default: 1'b0};
    offsets_crosscheck = 1'b0;
    apb_back_to_back = 0;
    apb_prev_done = 1'b0;
    for (int b = 0; b < 4; b++) begin
      corners[b][0] = 0;
      corners[b][1] = 0;
      corners_built[b] = 0;
    end
    scoreboard_reset();
    forever begin
      @(posedge clk);
      if (trace) begin
        $display("TRACE %0d rst_n=%b apb=%b%b%b %h ready=%b err=%b in=%b%b%b out=%b%b%b", cycle,
                 rst_n, psel, penable, pwrite, paddr, pready, pslverr, s_axis_tvalid,
                 s_axis_tready, s_axis_tlast, m_axis_tvalid, m_axis_tready, m_axis_tlast);
      end
      if (!rst_n) begin
        check_closed();
        scoreboard_reset();
        reset_closed_left = RESET_CLOSED_CYCLES;
        apb_wait_after_reset = !apb_reset_strict;
      end else begin
        if (reset_closed_left > 0) begin
          check_closed();
          reset_closed_left--;
        end else if (psel && penable && !pready && !apb_wait_after_reset) begin
          fail("pready low in an access phase outside reset");
        end
        if (psel && penable && pready) apb_wait_after_reset = 1'b0;
        apb_back_to_back += psel && !penable && apb_prev_done;
        apb_prev_done = psel && penable && pready;
        error_set_now = '0;
        tlast_now = 1'b0;
        watch_input();
        watch_apb();
        watch_output();
`ifndef FK_TB_NETLIST
        watch_cn();
        watch_llr();
`endif
      end
    end
  end

  // watchdog

  initial begin
    last_progress = 0;
    forever begin
      @(posedge clk);
      if (test_done) begin
        continue;
      end
      if (cycle > cycle_limit) begin
        fail($sformatf("watchdog: test still running after %0d cycles", cycle_limit));
        end_test();
      end
      if (cycle - last_progress > STALL_LIMIT) begin
        fail($sformatf(
             "watchdog: no handshake for %0d cycles, %0d frames in the block",
             STALL_LIMIT,
             out_q.size() + (out_frame != null)
             ));
        end_test();
      end
    end
  end

  // test control

  task automatic reset_dut(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    last_progress = cycle;
  endtask

  function automatic int load_code(string name);
    int code;
    code = dv_code_load({code_dir, "/", name, ".json"});
    if (code < 0) begin
      $display("ERROR %s cannot load code %s/%s.json", test_name, code_dir, name);
      $fatal(1, "missing code");
    end
    if (dv_code_param(code, CODE_Q) != int'(Q)) begin
      $fatal(1, "code %s is not over GF(%0d)", name, Q);
    end
    return code;
  endfunction

  function automatic bit block_idle();
    return src_q.size() == 0 && src_frame == null && !s_axis_tvalid && in_frame == null
        && out_q.size() == 0 && out_frame == null;
  endfunction

  task automatic wait_idle();
    do @(posedge clk); while (!block_idle());
    repeat (40) @(posedge clk);
  endtask

  task automatic wait_frames_out(input int count);
    while (frames_out < count) @(posedge clk);
  endtask

  task automatic expect_register(input string name, input int addr, input int want);
    int value;
    reg_read(addr, value);
    if (value != want) begin
      fail($sformatf("register %s at 0x%04h expected=0x%0h seen=0x%0h", name, addr, want, value));
    end
  endtask

  // identification, limits, counters and slot state of an idle block
  task automatic check_registers();
    int param;
    param = int'(Z) | (int'(NB_MAX) << 8) | (int'(L) << 16) | (int'(SYM_W) << 20)
        | (int'(MB_MAX) << 24);
    expect_register("ID", ADDR_ID, {24'h464b01, VARIANT_CODE});
    expect_register("PARAM", ADDR_PARAM, param);
    expect_register("IMAX", ADDR_IMAX, imax_reg);
    expect_register("TAU", ADDR_TAU, tau_reg);
    expect_register("ERROR", ADDR_ERROR, int'(error_flags));
    expect_register("FRAMES_IN", ADDR_FRAMES_IN, start_count);
    expect_register("FRAMES_OUT", ADDR_FRAMES_OUT, out_count);
    expect_register("FRAMES_CONV", ADDR_FRAMES_CONV, conv_count);
    expect_register("FRAMES_ERR", ADDR_FRAMES_ERR, err_count);
    for (int slot = 0; slot < 2; slot++) begin
      expect_register($sformatf("CTRL[%0d]", slot), SLOT_BASE + slot * SLOT_SPAN + SLOT_CTRL,
                      int'(slot_valid[slot]));
      expect_register($sformatf("GEOM[%0d]", slot), SLOT_BASE + slot * SLOT_SPAN + SLOT_GEOM,
                      geom_nb[slot] | (geom_mb[slot] << 8));
      expect_register($sformatf("RECOVER[%0d]", slot), SLOT_BASE + slot * SLOT_SPAN + SLOT_RECOVER,
                      slot_recover[slot]);
    end
  endtask

  task automatic write_limits(input int imax, input int tau);
    reg_write(ADDR_IMAX, imax);
    reg_write(ADDR_TAU, tau);
  endtask

  function automatic void end_test();
    if (known_in_reset == 0 || known_after_release == 0) begin
      fail("control outputs not seen known both in reset and after release");
    end
    if (!block_idle()) begin
      fail($sformatf(
           "test ended with %0d frames queued and %0d in the block",
           src_q.size(),
           out_q.size() + (out_frame != null)
           ));
    end
    test_done = 1'b1;
    $display("RESULT %s frames=%0d decoded=%0d cn_writes=%0d llr_writes=%0d out_beats=%0d",
             test_name, frames_out, frames_decoded, cn_checked, llr_checked, beats_checked);
    $display("RESULT %s worst_latency=%0d worst_formula=%0d busy_terms=%0d", test_name,
             worst_latency, worst_formula, busy_terms);
    $display("RESULT %s control_known_in_reset=%0d control_known_after_release=%0d", test_name,
             known_in_reset, known_after_release);
    if (errors == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED errors=%0d", test_name, errors);
      $fatal(1, "test failed");
    end
  endfunction

  `include "fk_tb_tests.svh"

  // The cells of a netlist take reset low from time 0 as a level. An RTL flop
  // resets on the falling edge of rst_n, which the RTL run makes 1 ps in.
  initial begin
`ifdef FK_TB_NETLIST
    rst_n = 1'b0;
`else
    rst_n = 1'b1;
`endif
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    apb_prot_junk = 1'b0;
    apb_wait_after_reset = 1'b0;
    apb_reset_strict = 1'b0;
    test_done = 1'b0;
    if (!$value$plusargs("TRACE=%d", trace)) trace = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 11;
    if (!$value$plusargs("CODES=%s", code_dir)) code_dir = "codes";
    if (!$value$plusargs("OUTDIR=%s", out_dir)) out_dir = ".";
    if (!$value$plusargs("CYCLES=%d", cycle_limit)) cycle_limit = 2000000;
    dv_init(int'(Q), seed);
    #1 rst_n = 1'b0;
    reset_dut(5);
    run_test(test_name);
    wait_idle();
    check_registers();
    end_test();
  end

endmodule
