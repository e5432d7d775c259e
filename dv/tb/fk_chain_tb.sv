module fk_chain_tb;

  import fk_cfg_pkg::*;
  import fk_pkg::*;
  import fk_tb_pkg::*;

  // slot tables of the decoder model, from the decoder testbench's DPI source
  import "DPI-C" function void dv_model_set_code(
    int slot,
    int code,
    int recover
  );

  // stream, demodulator model and decoder model
  import "DPI-C" function void chain_init(int seed);
  import "DPI-C" function int chain_add_noise(
    int samples,
    int ecn0_mdb
  );
  import "DPI-C" function int chain_add_burst(
    int code,
    int slot,
    int ecn0_mdb,
    int lead,
    int spread,
    int tail
  );
  import "DPI-C" function int chain_ecn0(
    int code,
    int ebn0_mdb
  );
  import "DPI-C" function int chain_samples();
  import "DPI-C" function void chain_sample(
    int k,
    output int in_i,
    output int in_q
  );
  import "DPI-C" function int chain_burst_symbol(
    int burst,
    int n
  );
  import "DPI-C" function int chain_burst_payload(int burst);
  import "DPI-C" function int chain_burst_param(
    int burst,
    int which
  );
  import "DPI-C" function void chain_limits(
    int imax,
    int tau
  );
  import "DPI-C" function void chain_restart(
    int k,
    int burst_syms,
    int code_slot
  );
  import "DPI-C" function void chain_configure(
    int burst_syms,
    int code_slot
  );
  import "DPI-C" function void chain_drop_frame();
  import "DPI-C" function int chain_step(int k);
  import "DPI-C" function int chain_beat_metric(int row);
  import "DPI-C" function int chain_beat_last();
  import "DPI-C" function int chain_beat_slot();
  import "DPI-C" function int chain_frame_len();
  import "DPI-C" function int chain_frame_burst();
  import "DPI-C" function int chain_frame_marker_milli();
  import "DPI-C" function int chain_marker_slack_milli();
  import "DPI-C" function int chain_frame_decode();
  import "DPI-C" function void chain_frame_free(int handle);
  import "DPI-C" function int chain_counter(int which);
  import "DPI-C" function int chain_syndrome(
    int code,
    input int dec[1008]
  );

  // 96 MHz
  localparam int CLK_HALF_PS = 5208;

  localparam int RESET_CLOSED_CYCLES = 3;
  localparam int RESET_HOLD_CYCLES = 5;
  localparam int DM_LATENCY = 57;
  localparam int DM_BUFFER_GONE = 27;
  localparam int FORMULA_A = 4;
  localparam int FORMULA_X = 14;
  localparam int LATENCY_TARGET = 2400;
  localparam int ERROR_PRINTS = 25;
  localparam int BURSTS_CAP = 4096;
  localparam int DRAIN_CYCLES = 3000;
  localparam int PHASES = int'(fk_dm_pkg::PHASES);
  localparam int DM_METRIC_W = int'(fk_dm_pkg::METRIC_W);
  localparam int DM_OUT_W = int'(fk_dm_pkg::OUT_W);
  localparam int DM_ROWS = int'(fk_dm_pkg::ROWS);

  // chip Ec/N0 in 1/1000 dB: the operating point is Eb/N0 1.40 dB on the full code
  localparam int ECN0_OP = -10090;
  localparam int ECN0_MID = 0;
  localparam int ECN0_STRONG = 10000;

  // noise ahead of the first burst, past the detector's 1,152-sample arming time
  localparam int FIRST_LEAD = 1600;
  localparam int TAIL_SAMPLES = 400;

  // gap before each burst of the error-rate test, ahead of its random start
  localparam int FER_LEAD = 64;
  localparam int FER_TAIL = 200;

  logic clk;
  logic rst_n;

  // demodulator ports
  logic [fk_dm_pkg::APB_ADDR_W-1:0] dm_paddr;
  logic dm_psel;
  logic dm_penable;
  logic dm_pwrite;
  logic [31:0] dm_pwdata;
  logic [3:0] dm_pstrb;
  logic [2:0] dm_pprot;
  logic [31:0] dm_prdata;
  logic dm_pready;
  logic dm_pslverr;
  logic dm_s_tvalid;
  logic dm_s_tready;
  logic [fk_dm_pkg::IN_W-1:0] dm_s_tdata;

  // link from the demodulator to the decoder
  logic link_tvalid;
  logic link_tready;
  logic [DM_OUT_W-1:0] link_tdata;
  logic [0:0] link_tuser;
  logic link_tlast;

  // decoder ports
  logic [APB_ADDR_W-1:0] dec_paddr;
  logic dec_psel;
  logic dec_penable;
  logic dec_pwrite;
  logic [31:0] dec_pwdata;
  logic [3:0] dec_pstrb;
  logic [2:0] dec_pprot;
  logic [31:0] dec_prdata;
  logic dec_pready;
  logic dec_pslverr;
  logic dec_m_tvalid;
  logic dec_m_tready;
  logic [OUT_W-1:0] dec_m_tdata;
  logic [0:0] dec_m_tuser;
  logic dec_m_tlast;

  fk_demod u_demod (
      .clk          (clk),
      .rst_n        (rst_n),
      .paddr        (dm_paddr),
      .psel         (dm_psel),
      .penable      (dm_penable),
      .pwrite       (dm_pwrite),
      .pwdata       (dm_pwdata),
      .pstrb        (dm_pstrb),
      .pprot        (dm_pprot),
      .prdata       (dm_prdata),
      .pready       (dm_pready),
      .pslverr      (dm_pslverr),
      .s_axis_tvalid(dm_s_tvalid),
      .s_axis_tready(dm_s_tready),
      .s_axis_tdata (dm_s_tdata),
      .m_axis_tvalid(link_tvalid),
      .m_axis_tready(link_tready),
      .m_axis_tdata (link_tdata),
      .m_axis_tuser (link_tuser),
      .m_axis_tlast (link_tlast)
  );

  fk_nbldpc u_decoder (
      .clk          (clk),
      .rst_n        (rst_n),
      .paddr        (dec_paddr),
      .psel         (dec_psel),
      .penable      (dec_penable),
      .pwrite       (dec_pwrite),
      .pwdata       (dec_pwdata),
      .pstrb        (dec_pstrb),
      .pprot        (dec_pprot),
      .prdata       (dec_prdata),
      .pready       (dec_pready),
      .pslverr      (dec_pslverr),
      .s_axis_tvalid(link_tvalid),
      .s_axis_tready(link_tready),
      .s_axis_tdata (link_tdata),
      .s_axis_tuser (link_tuser),
      .s_axis_tlast (link_tlast),
      .m_axis_tvalid(dec_m_tvalid),
      .m_axis_tready(dec_m_tready),
      .m_axis_tdata (dec_m_tdata),
      .m_axis_tuser (dec_m_tuser),
      .m_axis_tlast (dec_m_tlast)
  );

  // one frame of the model chain, from the demodulator model's last beat to the
  // decoder's status beat
  /* verilator lint_off DECLFILENAME */
  class chain_frame;
    int index;
    int burst;
    int marker_milli;
    int slot;
    int code;
    int n;
    int length;
    int dec_beats;
    int seq;
    bit decoded;
    bit err_len;
    int converged;
    int iters;
    int term_layer;
    int term_offset;
    int dec[N_CAP];
    int rx_dec[N_CAP];
    longint t_last;
    longint t_out;
  endclass
  /* verilator lint_on DECLFILENAME */

  typedef struct {
    logic [DM_OUT_W-1:0] data;
    logic last;
    logic user;
    longint t_in;
  } link_beat_t;

  longint cycle;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_PS) clk = ~clk;
  end

  initial cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // run state
  string test_name;
  string out_dir;
  string small_path;
  string full_path;
  int seed;
  int errors;
  longint cycle_limit;
  int sink_ready_pct;
  int feed_gap_pct;
  int small_code;
  int full_code;
  int slot_code[2];
  int samples_total;
  string fer_ebn0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= ERROR_PRINTS) begin
      $display("ERROR %s cycle=%0d %s", test_name, cycle, msg);
    end else if (errors == ERROR_PRINTS + 1) begin
      $display("ERROR %s further errors not printed", test_name);
    end
  endfunction

  // scoreboard
  link_beat_t link_q[$];
  chain_frame pend_q[$];
  chain_frame out_q[$];
  chain_frame out_frame;
  int out_beat;
  int model_seq;
  int model_frames;
  int link_beats;
  int link_frames;
  bit status_seen;
  longint status_cycle;

  // burst bookkeeping
  int burst_count;
  int burst_frames[BURSTS_CAP];
  bit burst_cut[BURSTS_CAP];

  // results
  int frames_out;
  int frames_decoded;
  int frames_conv;
  int frames_bad;
  int frames_undetected;
  int marker_errors;
  int worst_latency;
  longint worst_tlast_cycle;
  int dm_mismatches;
  int dec_mismatches;
  int extra_frames;
  int iterations;
  bit burst_good[BURSTS_CAP];
  int busy_terms;
  int conv_since_reset;
  int out_since_reset;
  int err_since_reset;
  int in_since_reset;
  int decision_file[2];
  int decision_lines[2];

  // In the error-rate test a marker at the wrong repetition and a second frame from one
  // burst are counted and not failed, because noise alone can cause them.
  bit figures_only;

  // apb drivers

  task automatic apb_align();
    if (($time - CLK_HALF_PS) % (2 * CLK_HALF_PS) == 0) #1;
  endtask

  task automatic apb_transfer(input bit decoder, input bit write, input int addr, input int data,
                              output int rdata, output bit err);
    apb_align();
    if (decoder) begin
      dec_psel = 1'b1;
      dec_penable = 1'b0;
      dec_pwrite = write;
      dec_paddr = addr[APB_ADDR_W-1:0];
      dec_pwdata = data;
      dec_pstrb = write ? 4'hf : 4'h0;
    end else begin
      dm_psel = 1'b1;
      dm_penable = 1'b0;
      dm_pwrite = write;
      dm_paddr = addr[fk_dm_pkg::APB_ADDR_W-1:0];
      dm_pwdata = data;
      dm_pstrb = write ? 4'hf : 4'h0;
    end
    @(posedge clk);
    #1;
    if (decoder) dec_penable = 1'b1;
    else dm_penable = 1'b1;
    do @(posedge clk); while (decoder ? !dec_pready : !dm_pready);
    rdata = decoder ? dec_prdata : dm_prdata;
    err = decoder ? dec_pslverr : dm_pslverr;
    #1;
    dec_psel = 1'b0;
    dec_penable = 1'b0;
    dec_pwrite = 1'b0;
    dm_psel = 1'b0;
    dm_penable = 1'b0;
    dm_pwrite = 1'b0;
  endtask

  task automatic reg_write(input bit decoder, input int addr, input int data);
    int unused;
    bit err;
    apb_transfer(decoder, 1'b1, addr, data, unused, err);
    if (err) fail($sformatf("%s write 0x%04h = 0x%0h returned PSLVERR",
                            decoder ? "decoder" : "demodulator", addr, data));
  endtask

  task automatic reg_read(input bit decoder, input int addr, output int data);
    bit err;
    apb_transfer(decoder, 1'b0, addr, 0, data, err);
    if (err) fail($sformatf("%s read 0x%04h returned PSLVERR",
                            decoder ? "decoder" : "demodulator", addr));
  endtask

  task automatic reg_check(input bit decoder, input int addr, input int want, input string name);
    int data;
    reg_read(decoder, addr, data);
    if (data != want) fail($sformatf("%s reads %0d, expected %0d", name, data, want));
  endtask

  // decoder code slot: tables, then VALID
  task automatic configure_slot(input int slot, input int code);
    int base;
    int nb;
    int mb;
    base = SLOT_BASE + slot * SLOT_SPAN;
    nb   = dv_code_param(code, CODE_NB);
    mb   = dv_code_param(code, CODE_MB);
    reg_write(1'b1, base + SLOT_CTRL, 0);
    reg_write(1'b1, base + SLOT_GEOM, nb | (mb << 8));
    reg_write(1'b1, base + SLOT_RECOVER, dv_code_param(code, CODE_RECOVER));
    for (int b = 0; b < mb; b++) begin
      for (int j = 0; j < nb; j++) begin
        reg_write(1'b1, base + SLOT_SHIFT + 4 * (32 * b + j), dv_code_shift(code, b, j));
      end
    end
    for (int n = 0; n < nb * int'(Z); n++) begin
      reg_write(1'b1, base + SLOT_MULT + 4 * n, dv_code_mult(code, n));
    end
    reg_write(1'b1, base + SLOT_CTRL, 1);
    dv_model_set_code(slot, code, dv_code_param(code, CODE_RECOVER));
  endtask

  // sample source

  int feed_index;
  int feed_stop;
  bit feed_on;

  function automatic void model_frame_end();
    chain_frame fr;
    int dec[N_CAP];
    int term;
    int iters;
    int conv;
    int handle;
    fr = new();
    fr.index = model_frames++;
    fr.length = chain_frame_len();
    fr.burst = chain_frame_burst();
    fr.marker_milli = chain_frame_marker_milli();
    fr.slot = chain_beat_slot();
    fr.code = slot_code[fr.slot];
    fr.n = dv_code_param(fr.code, CODE_N);
    fr.dec_beats = dv_code_param(fr.code, CODE_DEC_BEATS);
    fr.seq = model_seq++;
    fr.err_len = fr.length != fr.n;
    handle = chain_frame_decode();
    fr.decoded = !fr.err_len && handle >= 0;
    if (!fr.err_len && handle < 0) fail($sformatf("model frame %0d not decoded", fr.index));
    if (fr.decoded) begin
      dv_model_result(handle, dec, term, iters, conv);
      fr.dec = dec;
      fr.term_layer = term;
      fr.iters = iters;
      fr.converged = conv;
      fr.term_offset = dv_model_offset(handle, dv_model_layers(handle) - 1);
    end
    chain_frame_free(handle);

    if (fr.burst < 0 || fr.burst >= burst_count) begin
      fail($sformatf("model frame %0d matches no burst", fr.index));
    end else begin
      burst_frames[fr.burst]++;
      if (burst_frames[fr.burst] > 1) begin
        extra_frames++;
        if (!figures_only) fail($sformatf("burst %0d gave a second frame", fr.burst));
      end
      if (fr.marker_milli > chain_marker_slack_milli() ||
          fr.marker_milli < -chain_marker_slack_milli()) begin
        marker_errors++;
        if (!figures_only) begin
          fail($sformatf("burst %0d: payload starts %0d.%03d samples from the sent marker",
                         fr.burst, fr.marker_milli / 1000,
                         (fr.marker_milli < 0 ? -fr.marker_milli : fr.marker_milli) % 1000));
        end
      end
    end
    pend_q.push_back(fr);
  endfunction

  function automatic void model_step(int k);
    int flags;
    link_beat_t want;
    flags = chain_step(k);
    if (flags[0]) begin
      for (int row = 0; row < DM_ROWS; row++) begin
        want.data[row*DM_METRIC_W+:DM_METRIC_W] = DM_METRIC_W'(chain_beat_metric(row));
      end
      want.last = chain_beat_last() != 0;
      want.user = chain_beat_slot() != 0;
      want.t_in = cycle;
      link_q.push_back(want);
    end
    if (flags[1]) model_frame_end();
  endfunction

  // Every accepted sample goes through the model in the same cycle, so the model sees
  // exactly the RTL's input whatever the gaps and resets.
  always @(posedge clk) begin
    int in_i;
    int in_q;
    if (dm_s_tvalid && dm_s_tready) begin
      model_step(feed_index);
      feed_index++;
    end
    if (rst_n && feed_on && feed_index < feed_stop && dv_rand(100) >= feed_gap_pct) begin
      chain_sample(feed_index, in_i, in_q);
      dm_s_tvalid <= 1'b1;
      dm_s_tdata <= '0;
      dm_s_tdata[fk_dm_pkg::IN_I_LSB+:fk_dm_pkg::SAMPLE_W] <= in_i[fk_dm_pkg::SAMPLE_W-1:0];
      dm_s_tdata[fk_dm_pkg::IN_Q_LSB+:fk_dm_pkg::SAMPLE_W] <= in_q[fk_dm_pkg::SAMPLE_W-1:0];
    end else begin
      dm_s_tvalid <= 1'b0;
    end
  end

  // sink with random backpressure
  always @(posedge clk) dec_m_tready <= dv_rand(100) < sink_ready_pct;

  // link monitor: every beat into the decoder against the demodulator model
  bit link_held;
  link_beat_t link_held_beat;

  // The model emits a symbol's beat with the symbol's last input sample (k_last), so
  // the beat must be valid 57 cycles after that sample's handshake when the output
  // buffer is empty, and never earlier.
  bit link_waiting;
  longint link_valid_from;
  longint link_last_accept;
  int dm_latency_min;
  int dm_latency_max;
  int dm_latency_exact;

  function automatic void check_dm_latency(link_beat_t want);
    longint due;
    int seen;
    due = want.t_in + DM_LATENCY;
    seen = int'(link_valid_from - want.t_in);
    if (seen < dm_latency_min) dm_latency_min = seen;
    if (seen > dm_latency_max) dm_latency_max = seen;
    if (link_valid_from < due) begin
      fail($sformatf("link beat %0d valid %0d cycles after its last sample, before %0d",
                     link_beats, seen, DM_LATENCY));
    end else if (link_last_accept <= due - DM_BUFFER_GONE) begin
      dm_latency_exact++;
      if (link_valid_from != due) begin
        fail($sformatf("link beat %0d valid %0d cycles after its last sample with the buffer empty, not %0d",
                       link_beats, seen, DM_LATENCY));
      end
    end
  endfunction

  always @(posedge clk) begin
    link_beat_t want;
    chain_frame fr;
    if (link_held && (!link_tvalid || link_tdata != link_held_beat.data ||
                      link_tlast != link_held_beat.last || link_tuser[0] != link_held_beat.user)) begin
      fail("link beat changed or dropped while tready was low");
    end
    link_held = link_tvalid && !link_tready;
    link_held_beat.data = link_tdata;
    link_held_beat.last = link_tlast;
    link_held_beat.user = link_tuser[0];
    if (!link_tvalid) begin
      link_waiting = 1'b0;
    end else if (!link_waiting) begin
      link_waiting = 1'b1;
      link_valid_from = cycle;
    end
    if (link_tvalid && link_tready) begin
      link_beats++;
      link_waiting = 1'b0;
      if (link_q.size() == 0) begin
        dm_mismatches++;
        fail($sformatf("link beat %0d with no model beat", link_beats));
      end else begin
        want = link_q.pop_front();
        check_dm_latency(want);
        if (link_tdata != want.data || link_tlast != want.last || link_tuser[0] != want.user) begin
          dm_mismatches++;
          fail($sformatf("link beat %0d: last %0d slot %0d, model last %0d slot %0d%s",
                         link_beats, link_tlast, link_tuser, want.last, want.user,
                         link_tdata != want.data ? ", metrics differ" : ""));
        end
      end
      if (link_tlast) begin
        link_frames++;
        in_since_reset++;
        if (pend_q.size() == 0) begin
          dm_mismatches++;
          fail("link tlast with no model frame");
        end else begin
          fr = pend_q.pop_front();
          fr.t_last = cycle;
          out_q.push_back(fr);
        end
      end
      link_last_accept = cycle;
    end
  end

  // output monitor

  function automatic void check_latency(chain_frame fr);
    longint expected;
    int latency;
    expected = fr.t_last + FORMULA_A + fr.term_offset + FORMULA_X;
    if (status_seen && status_cycle + 1 > expected) begin
      expected = status_cycle + 1;
      busy_terms++;
    end
    latency = int'(fr.t_out - fr.t_last);
    if (fr.t_out != expected) begin
      fail($sformatf("frame %0d: first output beat %0d cycles after the link's tlast, formula %0d",
                     fr.index, latency, expected - fr.t_last));
    end
    if (latency > worst_latency) begin
      worst_latency = latency;
      worst_tlast_cycle = fr.t_last;
    end
    if (latency > LATENCY_TARGET && fr.t_out != status_cycle + 1) begin
      fail($sformatf("frame %0d: latency %0d over the %0d-cycle target", fr.index, latency,
                     LATENCY_TARGET));
    end
  endfunction

  function automatic void check_decisions(chain_frame fr, int beat);
    logic [OUT_W-1:0] want;
    int n;
    want = '0;
    for (int i = 0; i < int'(OUT_DECS_PER_BEAT); i++) begin
      n = beat * int'(OUT_DECS_PER_BEAT) + i;
      if (n < fr.n) begin
        want[i*SYM_W+:SYM_W] = SYM_W'(fr.dec[n]);
        fr.rx_dec[n] = int'(dec_m_tdata[i*SYM_W+:SYM_W]);
      end
    end
    if (dec_m_tdata != want) begin
      dec_mismatches++;
      fail($sformatf("frame %0d: decision beat %0d differs from the model", fr.index, beat));
    end
  endfunction

  function automatic void check_status(chain_frame fr);
    status_word_t want;
    status_word_t seen;
    want = '0;
    want.seq_num = seq_t'(fr.seq);
    want.code_slot = 1'(fr.slot);
    want.err_len = fr.err_len;
    if (fr.decoded) begin
      want.converged = 1'(fr.converged);
      want.iters = ITER_W'(fr.iters);
      want.term_layer = layer_t'(fr.term_layer);
    end
    seen = dec_m_tdata;
    if (seen != want) begin
      dec_mismatches++;
      fail($sformatf(
           "frame %0d status: SEQ %0d SLOT %0d CONVERGED %0d ERR_LEN %0d ERR_SLOT %0d ITERS %0d LAYER %0d, model %0d %0d %0d %0d %0d %0d %0d",
           fr.index, seen.seq_num, seen.code_slot, seen.converged, seen.err_len, seen.err_slot,
           seen.iters, seen.term_layer, want.seq_num, want.code_slot, want.converged,
           want.err_len, want.err_slot, want.iters, want.term_layer));
    end
  endfunction

  // decisions against the codeword sent, the syndrome, and the line for the syndrome script
  function automatic void frame_done(chain_frame fr);
    int wrong;
    int failing;
    int dec[N_CAP];
    frames_out++;
    out_since_reset++;
    if (fr.err_len) err_since_reset++;
    if (!fr.decoded) begin
      frames_bad++;
      return;
    end
    frames_decoded++;
    iterations += fr.iters;
    if (fr.converged != 0) begin
      frames_conv++;
      conv_since_reset++;
    end
    wrong = 0;
    for (int n = 0; n < fr.n; n++) begin
      wrong += int'(fr.rx_dec[n] != chain_burst_symbol(fr.burst, n));
    end
    if (wrong != 0) frames_bad++;
    if (wrong == 0 && fr.burst >= 0 && fr.burst < burst_count) burst_good[fr.burst] = 1'b1;
    if (wrong != 0 && fr.converged != 0) frames_undetected++;
    dec = fr.rx_dec;
    failing = chain_syndrome(fr.code, dec);
    if (fr.converged != 0 && failing != 0) begin
      fail($sformatf("frame %0d reported converged with %0d checks failing", fr.index, failing));
    end
    if (decision_file[fr.slot] != 0) begin
      $fwrite(decision_file[fr.slot], "%0d %0d", fr.converged, int'(TAU_DEFAULT));
      for (int n = 0; n < fr.n; n++) $fwrite(decision_file[fr.slot], " %0d", fr.rx_dec[n]);
      $fwrite(decision_file[fr.slot], "\n");
      decision_lines[fr.slot]++;
    end
    $display("FRAME %s frame=%0d burst=%0d n=%0d converged=%0d iters=%0d symbol_errors=%0d latency=%0d",
             test_name, fr.index, fr.burst, fr.n, fr.converged, fr.iters, wrong,
             fr.t_out - fr.t_last);
  endfunction

  bit out_held;
  logic [OUT_W+1:0] out_held_beat;

  always @(posedge clk) begin
    bit status_expected;
    if (out_held && (!dec_m_tvalid || {dec_m_tuser, dec_m_tlast, dec_m_tdata} != out_held_beat)) begin
      fail("decoder output beat changed or dropped while tready was low");
    end
    out_held = dec_m_tvalid && !dec_m_tready;
    out_held_beat = {dec_m_tuser, dec_m_tlast, dec_m_tdata};
    if (dec_m_tvalid && out_frame == null) begin
      if (out_q.size() == 0) begin
        dec_mismatches++;
        fail("decoder output beat with no frame in the chain");
      end else begin
        out_frame = out_q.pop_front();
        out_frame.t_out = cycle;
        out_beat = 0;
        if (out_frame.decoded) check_latency(out_frame);
      end
    end
    if (dec_m_tvalid && dec_m_tready && out_frame != null) begin
      status_expected = !out_frame.decoded || out_beat == out_frame.dec_beats;
      if (dec_m_tuser[0] != status_expected || dec_m_tlast != status_expected) begin
        dec_mismatches++;
        fail($sformatf("frame %0d beat %0d: tuser %0d tlast %0d", out_frame.index, out_beat,
                       dec_m_tuser, dec_m_tlast));
      end
      if (!dec_m_tlast) begin
        if (out_frame.decoded && out_beat < out_frame.dec_beats) begin
          check_decisions(out_frame, out_beat);
        end
        out_beat++;
      end else begin
        check_status(out_frame);
        status_seen = 1'b1;
        status_cycle = cycle;
        frame_done(out_frame);
        out_frame = null;
      end
    end
  end

  // ports of both blocks closed in reset, in the cycle rst_n rises and in the two after
  int open_count;

  function automatic void check_closed(string when);
    if (dm_s_tready || link_tvalid || dm_pready || link_tready || dec_m_tvalid || dec_pready) begin
      fail($sformatf("%s: ports open, demodulator s_tready %0d m_tvalid %0d pready %0d, decoder s_tready %0d m_tvalid %0d pready %0d",
                     when, dm_s_tready, link_tvalid, dm_pready, link_tready, dec_m_tvalid,
                     dec_pready));
    end
  endfunction

  initial begin
    #1;
    if (!rst_n) check_closed("time zero");
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      open_count <= 0;
    end else if (open_count <= RESET_CLOSED_CYCLES) begin
      open_count <= open_count + 1;
    end
    if (!rst_n || open_count < RESET_CLOSED_CYCLES) check_closed("reset");
    if (rst_n && open_count == RESET_CLOSED_CYCLES && !dm_s_tready) begin
      fail("demodulator s_axis_tready low after the reset cycles");
    end
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle > cycle_limit) begin
      fail($sformatf("watchdog: test still running after %0d cycles", cycle_limit));
      $fatal(1, "TEST %s FAILED", test_name);
    end
  end

  // bring-up after reset: both decoder slots, the first burst's length and slot, ENABLE
  task automatic bring_up(input int slot);
    int n;
    configure_slot(0, slot_code[0]);
    configure_slot(1, slot_code[1]);
    n = dv_code_param(slot_code[slot], CODE_N);
    reg_write(1'b0, int'(fk_dm_pkg::ADDR_BURST_SYMS), n);
    reg_write(1'b0, int'(fk_dm_pkg::ADDR_CODE_SLOT), slot);
    reg_write(1'b0, int'(fk_dm_pkg::ADDR_CTRL), 1);
    chain_restart(feed_index, n, slot);
    feed_on = 1'b1;
  endtask

  // burst length and slot for the bursts after sample index at
  task automatic switch_code(input int at, input int slot);
    int n;
    wait (feed_index >= at);
    n = dv_code_param(slot_code[slot], CODE_N);
    reg_write(1'b0, int'(fk_dm_pkg::ADDR_BURST_SYMS), n);
    reg_write(1'b0, int'(fk_dm_pkg::ADDR_CODE_SLOT), slot);
    chain_configure(n, slot);
  endtask

  task automatic shared_reset();
    @(negedge clk);
    rst_n = 1'b0;
    feed_on = 1'b0;
    link_q.delete();
    link_waiting = 1'b0;
    link_last_accept = 0;
    pend_q.delete();
    out_q.delete();
    out_frame = null;
    chain_drop_frame();
    model_seq = 0;
    status_seen = 1'b0;
    in_since_reset = 0;
    out_since_reset = 0;
    conv_since_reset = 0;
    err_since_reset = 0;
    repeat (RESET_HOLD_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    repeat (RESET_CLOSED_CYCLES + 1) @(negedge clk);
  endtask

  task automatic wait_drained();
    feed_stop = samples_total;
    wait (feed_index >= samples_total);
    wait (link_q.size() == 0 && pend_q.size() == 0 && out_q.size() == 0 && out_frame == null);
    repeat (DRAIN_CYCLES) @(negedge clk);
  endtask

  // test schedules

  int burst_slot[BURSTS_CAP];
  int switch_at[BURSTS_CAP];
  int bursts_small;
  int bursts_full;
  int ecn0;

  function automatic void add_burst(int slot, int lead, int spread, int tail);
    int b;
    b = chain_add_burst(slot_code[slot], slot, ecn0, lead, spread, tail);
    if (b != burst_count) $fatal(1, "burst %0d could not be generated", burst_count);
    burst_slot[b] = slot;
    burst_count++;
  endfunction

  // Bursts of the small code, then those of the full one, with noise alone before
  // every other burst.
  function automatic void schedule_spaced();
    int total;
    total = bursts_small + bursts_full;
    for (int b = 0; b < total; b++) begin
      if (b % 2 == 1) void'(chain_add_noise(2000 + dv_rand(4000), ecn0));
      add_burst(b < bursts_small ? 0 : 1, b == 0 ? FIRST_LEAD : 64, PHASES, 200);
    end
  endfunction

  // Each burst's pulses are cut three chips from the centres of its first and last
  // chips, so the next burst's first chip follows 6 to 7 chips after the last one.
  function automatic void schedule_back_to_back();
    for (int b = 0; b < bursts_small; b++) begin
      add_burst(0, b == 0 ? FIRST_LEAD : 6, 2, 6);
    end
  endfunction

  // a burst, the one that reset cuts, noise alone and the burst that must decode after
  function automatic void schedule_reset();
    for (int b = 0; b < 3; b++) begin
      if (b == 2) void'(chain_add_noise(3000, ecn0));
      add_burst(0, b == 0 ? FIRST_LEAD : 64, PHASES, 200);
    end
  endfunction

  // full-code bursts with a short gap before each, at random offsets as the model's
  // error-rate program draws them
  function automatic void schedule_fer(int count);
    for (int b = 0; b < count; b++) begin
      add_burst(1, b == 0 ? FIRST_LEAD : FER_LEAD, PHASES, FER_TAIL);
    end
  endfunction

  // code switches half way through the payload of the burst before, between its
  // detection and the next one
  task automatic run_bursts();
    for (int b = 1; b < burst_count; b++) begin
      if (burst_slot[b] != burst_slot[b-1]) begin
        switch_code(chain_burst_payload(b - 1) + 64 * dv_code_param(slot_code[burst_slot[b-1]],
                                                                   CODE_N), burst_slot[b]);
      end
    end
    wait_drained();
  endtask

  // end of test: counters against the model and the scoreboard
  task automatic final_checks(input bit require_all);
    int missed;
    int cut;
    reg_check(1'b0, int'(fk_dm_pkg::ADDR_DETECTS), chain_counter(0), "DETECTS");
    reg_check(1'b0, int'(fk_dm_pkg::ADDR_FALSE_DETECTS), chain_counter(1), "FALSE_DETECTS");
    reg_check(1'b0, int'(fk_dm_pkg::ADDR_BURSTS), chain_counter(2), "BURSTS");
    reg_check(1'b0, int'(fk_dm_pkg::ADDR_OVERFLOWS), 0, "OVERFLOWS");
    reg_check(1'b1, ADDR_FRAMES_IN, in_since_reset, "FRAMES_IN");
    reg_check(1'b1, ADDR_FRAMES_OUT, out_since_reset, "FRAMES_OUT");
    reg_check(1'b1, ADDR_FRAMES_CONV, conv_since_reset, "FRAMES_CONV");
    reg_check(1'b1, ADDR_FRAMES_ERR, err_since_reset, "FRAMES_ERR");
    missed = 0;
    cut = 0;
    for (int b = 0; b < burst_count; b++) begin
      cut += int'(burst_cut[b]);
      if (burst_frames[b] == 0 && !burst_cut[b]) missed++;
      if (burst_frames[b] != 0 && burst_cut[b]) fail($sformatf("burst %0d was cut by reset but gave a frame", b));
    end
    if (require_all && (missed != 0 || frames_bad != 0)) begin
      fail($sformatf("%0d bursts missed and %0d frames in error where every burst must decode",
                     missed, frames_bad));
    end
    $display("RESULT %s bursts=%0d missed=%0d cut=%0d link_beats=%0d link_frames=%0d",
             test_name, burst_count, missed, cut, link_beats,
             link_frames);
    $display("RESULT %s frames=%0d decoded=%0d converged=%0d in_error=%0d undetected=%0d marker_errors=%0d",
             test_name, frames_out, frames_decoded, frames_conv, frames_bad, frames_undetected,
             marker_errors);
    $display("RESULT %s worst_latency=%0d (link tlast at cycle %0d) busy_terms=%0d mismatches=%0d cycles=%0d",
             test_name, worst_latency, worst_tlast_cycle, busy_terms, errors, cycle);
    $display("RESULT %s demod_latency=%0d..%0d exact_checks=%0d detects=%0d false_detects=%0d bursts_counted=%0d",
             test_name, dm_latency_min, dm_latency_max, dm_latency_exact, chain_counter(0),
             chain_counter(1), chain_counter(2));
  endtask

  // A burst counts as an error when no frame of it decoded to the codeword sent, so a
  // missed burst is one.
  function automatic void fer_result();
    int detected;
    int good;
    string line;
    detected = 0;
    good = 0;
    for (int b = 0; b < burst_count; b++) begin
      detected += int'(burst_frames[b] != 0);
      good += int'(burst_good[b]);
    end
    line = $sformatf("RESULT %s ebn0=%s chip_ecn0_mdb=%0d sent=%0d detected=%0d missed=%0d",
                     test_name, fer_ebn0, ecn0, burst_count, detected, burst_count - detected);
    line = {line, $sformatf(" frames=%0d decoded=%0d frame_errors=%0d fer=%0.4f", frames_out,
                            frames_decoded, frames_bad,
                            real'(burst_count - good) / real'(burst_count))};
    line = {line, $sformatf(" demod_mismatches=%0d decoder_mismatches=%0d", dm_mismatches,
                            dec_mismatches)};
    line = {line, $sformatf(" iterations_per_frame=%0.2f worst_latency=%0d",
                            frames_decoded == 0 ? 0.0 : real'(iterations) / real'(frames_decoded),
                            worst_latency)};
    line = {line, $sformatf(" marker_errors=%0d extra_frames=%0d cycles=%0d", marker_errors,
                            extra_frames, cycle)};
    $display("%s", line);
  endfunction

  // The runs of make dmrtlfer share a folder, so the error-rate test's files carry
  // the Eb/N0.
  string decision_stem;

  function automatic void open_decisions();
    decision_stem = test_name == "fer" ? $sformatf("%s_%s", test_name, fer_ebn0) : test_name;
    for (int slot = 0; slot < 2; slot++) begin
      string file;
      file = $sformatf("%s/%s_slot%0d.dec", out_dir, decision_stem, slot);
      decision_file[slot] = $fopen(file, "w");
      if (decision_file[slot] == 0) fail($sformatf("cannot write %s", file));
    end
  endfunction

  function automatic void close_decisions();
    string names[2];
    names[0] = small_path;
    names[1] = full_path;
    for (int slot = 0; slot < 2; slot++) begin
      if (decision_file[slot] == 0) continue;
      $fclose(decision_file[slot]);
      if (decision_lines[slot] != 0) begin
        $display("DECISIONS %s/%s_slot%0d.dec %s", out_dir, decision_stem, slot, names[slot]);
      end
    end
  endfunction

  localparam string TESTS[6] = '{"op", "strong", "reset", "backtoback", "powerup", "fer"};

  initial begin
    bit require_all;
    int test_index;
    int fer_bursts;
    int ebn0_mdb;
    rst_n = 1'b0;
    dm_psel = 1'b0;
    dm_penable = 1'b0;
    dm_pwrite = 1'b0;
    dm_paddr = '0;
    dm_pwdata = '0;
    dm_pstrb = '0;
    dm_pprot = '0;
    dec_psel = 1'b0;
    dec_penable = 1'b0;
    dec_pwrite = 1'b0;
    dec_paddr = '0;
    dec_pwdata = '0;
    dec_pstrb = '0;
    dec_pprot = '0;
    dm_s_tvalid = 1'b0;
    dm_s_tdata = '0;
    dec_m_tready = 1'b0;
    feed_on = 1'b0;
    feed_index = 0;
    link_waiting = 1'b0;
    link_last_accept = 0;
    dm_latency_min = 1 << 30;
    dm_latency_max = 0;
    dm_latency_exact = 0;
    feed_stop = 0;
    out_frame = null;
    cycle_limit = 64'h7fff_ffff_ffff_ffff;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "op";
    if (!$value$plusargs("SEED=%d", seed)) seed = 11;
    if (!$value$plusargs("OUTDIR=%s", out_dir)) out_dir = ".";
    if (!$value$plusargs("SMALL=%s", small_path)) small_path = "dv/tests/cases/gf64/small.json";
    if (!$value$plusargs("FULL=%s", full_path)) full_path = "codes/r075.json";
    if (!$value$plusargs("READY=%d", sink_ready_pct)) sink_ready_pct = 100;
    if (!$value$plusargs("GAPS=%d", feed_gap_pct)) feed_gap_pct = 0;
    if (!$value$plusargs("SMALL_BURSTS=%d", bursts_small)) bursts_small = 4;
    if (!$value$plusargs("FULL_BURSTS=%d", bursts_full)) bursts_full = 0;
    if (!$value$plusargs("FRAMES=%d", fer_bursts)) fer_bursts = 6;
    if (!$value$plusargs("EBN0=%s", fer_ebn0)) fer_ebn0 = "1.6";
    ebn0_mdb = int'(fer_ebn0.atoreal() * 1000.0);
    if (fer_bursts < 1 || fer_bursts > BURSTS_CAP) $fatal(1, "FRAMES must be 1 to %0d", BURSTS_CAP);
    figures_only = 1'b0;

    dv_init(int'(Q), seed);
    test_index = 0;
    foreach (TESTS[i]) if (TESTS[i] == test_name) test_index = i;
    // each Eb/N0 of the error-rate test draws bursts of its own
    chain_init(test_name == "fer" ? (seed * 16 + test_index) ^ (ebn0_mdb << 8)
                                  : seed * 16 + test_index);
    chain_limits(int'(IMAX_DEFAULT), int'(TAU_DEFAULT));
    small_code = dv_code_load(small_path);
    full_code = dv_code_load(full_path);
    if (small_code < 0 || full_code < 0) $fatal(1, "cannot load %s or %s", small_path, full_path);
    slot_code[0] = small_code;
    slot_code[1] = full_code;

    require_all = 1'b1;
    case (test_name)
      "op": begin
        ecn0 = ECN0_OP;
        require_all = 1'b0;
        schedule_spaced();
      end
      "strong", "powerup": begin
        ecn0 = ECN0_STRONG;
        schedule_spaced();
      end
      "reset": begin
        ecn0 = ECN0_STRONG;
      end
      "backtoback": begin
        ecn0 = ECN0_MID;
        schedule_back_to_back();
      end
      "fer": begin
        ecn0 = chain_ecn0(full_code, ebn0_mdb);
        require_all = 1'b0;
        figures_only = 1'b1;
        schedule_fer(fer_bursts);
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    if (test_name == "reset") schedule_reset();

    // the last symbol needs 10 samples past its last chip
    void'(chain_add_noise(TAIL_SAMPLES, ecn0));
    samples_total = chain_samples();
    if (!$value$plusargs("CYCLES=%d", cycle_limit)) begin
      cycle_limit = longint'(samples_total) * (100 + feed_gap_pct) / 100 + 60_000;
    end
    $display("RESULT %s seed=%0d bursts=%0d samples=%0d chip_ecn0_mdb=%0d ready=%0d gaps=%0d",
             test_name, seed, burst_count, samples_total, ecn0, sink_ready_pct, feed_gap_pct);
    for (int b = 0; b < burst_count; b++) begin
      $display("BURST %s burst=%0d slot=%0d freq=%0de-6 ppm=%0de-2 phase=%0dmrad level=%0de-4",
               test_name, b, burst_slot[b], chain_burst_param(b, 0), chain_burst_param(b, 1),
               chain_burst_param(b, 2), chain_burst_param(b, 3));
    end
    open_decisions();

    repeat (RESET_HOLD_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    repeat (RESET_CLOSED_CYCLES + 1) @(negedge clk);
    bring_up(burst_slot[0]);

    if (test_name == "reset") begin
      feed_stop = samples_total;
      test_reset_run();
    end else begin
      feed_stop = samples_total;
      run_bursts();
    end

    final_checks(require_all);
    if (test_name == "fer") fer_result();
    close_decisions();
    if (errors != 0) $fatal(1, "TEST %s FAILED with %0d errors", test_name, errors);
    $display("TEST %s PASSED", test_name);
    $finish;
  end

  task automatic test_reset_run();
    int cut_beats;
    if (!$value$plusargs("CUT=%d", cut_beats)) cut_beats = 100;
    wait (link_beats >= dv_code_param(small_code, CODE_N) + cut_beats);
    burst_cut[1] = 1'b1;
    $display("RESULT %s shared reset at link beat %0d of burst 1, sample %0d", test_name,
             cut_beats, feed_index);
    shared_reset();
    bring_up(0);
    wait_drained();
    if (in_since_reset != 1 || out_since_reset != 1) begin
      fail($sformatf("after the reset the decoder took %0d frames and gave %0d, expected one each",
                     in_since_reset, out_since_reset));
    end
  endtask

endmodule
