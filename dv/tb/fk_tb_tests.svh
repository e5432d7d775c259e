// tests, selected by +TEST=name

// frames of a code are sent in the order given, on one slot
task automatic send_batch(input int code, input int slot, input frame_kind_e kind,
                          input int ebn0_mdb, input int count);
  for (int i = 0; i < count; i++) begin
    send(new_frame(code, slot, kind, ebn0_mdb));
  end
endtask

// noiseless frames must come back as the codeword sent, converged in the first iteration
function automatic void check_noiseless(tb_frame fr);
  if (!fr.decoded) begin
    return;
  end
  if (fr.rx_errors != 0) begin
    mismatch(fr, -1, -1, "symbol errors against the codeword", 0, fr.rx_errors);
  end
  if (fr.converged != 1 || fr.iters != 1) begin
    mismatch(fr, -1, -1, "model iterations on a noiseless frame", 1, fr.iters);
  end
endfunction

task automatic test_smoke();
  int small_code;
  int full_code;
  small_code = load_code("small");
  full_code  = load_code("full");
  configure_slot(0, small_code);
  configure_slot(1, full_code);
  send_batch(small_code, 0, KIND_ZERO, 0, 2);
  send_batch(small_code, 0, KIND_CLEAN, 0, 2);
  send_batch(full_code, 1, KIND_ZERO, 0, 1);
  send_batch(full_code, 1, KIND_CLEAN, 0, 2);
  send_batch(small_code, 0, KIND_CLEAN, 0, 1);
  wait_idle();
  foreach (done_q[i]) check_noiseless(done_q[i]);
endtask

task automatic test_random();
  int full_code;
  int ebn0[3];
  ebn0 = (Q == 32) ? '{3500, 4000, 4500} : '{1000, 1250, 1500};
  full_code = load_code("full");
  configure_slot(0, full_code);
  configure_slot(1, full_code);
  src_gap_pct = 30;
  sink_ready_pct = 60;
  foreach (ebn0[i]) begin
    for (int f = 0; f < 4; f++) begin
      send(new_frame(full_code, dv_rand(2), KIND_AWGN, ebn0[i]));
    end
  end

  // a smaller TAU written while frames are in flight
  wait_frames_out(9);
  reg_write(ADDR_TAU, int'(Z) + 9);
  send_batch(full_code, 1, KIND_AWGN, ebn0[1], 3);
  wait_idle();
endtask

// all Imax = 8 iterations on every frame: latency target and throughput
task automatic test_full8();
  int full_code;
  int frames;
  int bits;
  longint span;
  real period;
  real rate;
  frames = 8;
  full_code = load_code("full");
  configure_slot(0, full_code);
  write_limits(8, dv_code_param(full_code, CODE_MB) * int'(Z));
  src_gap_pct = 0;
  sink_ready_pct = 100;
  send_batch(full_code, 0, KIND_JUNK, 0, frames);
  wait_idle();
  foreach (done_q[i]) begin
    if (done_q[i].decoded && (done_q[i].iters != 8 || done_q[i].converged != 0)) begin
      mismatch(done_q[i], -1, -1, "test setup: model iterations", 8, done_q[i].iters);
    end
  end
  if (done_q.size() != frames) begin
    fail($sformatf("%0d frames out of %0d", done_q.size(), frames));
    return;
  end

  // steady state, first frame left out
  span   = done_q[frames-1].t_out - done_q[1].t_out;
  period = real'(span) / real'(frames - 2);
  bits   = dv_code_param(full_code, CODE_N) * int'(SYM_W);
  rate   = real'(bits) * CLK_MHZ / period;
  $display("THROUGHPUT %s period=%0.1f cycles/frame rate=%0.1f Mb/s (%0d bits at %0.0f MHz)",
           test_name, period, rate, bits, CLK_MHZ);
  if (Q == 32 && rate < RATE_TARGET_MBPS) begin
    fail($sformatf("throughput %0.1f Mb/s under the %0.0f Mb/s target", rate, RATE_TARGET_MBPS));
  end
endtask

// s[1][0] = s[0][0] - 1: lane 0 of layers Z - 1 and Z share a symbol
task automatic test_stall();
  int stall_code;
  int checked;
  stall_code = load_code("stall");
  if (dv_code_shift(
          stall_code, 1, 0
      ) != (dv_code_shift(
          stall_code, 0, 0
      ) + int'(Z) - 1) % int'(Z)) begin
    fail("stall code does not have s[1][0] = s[0][0] - 1");
  end
  configure_slot(1, stall_code);
  src_gap_pct = 10;
  sink_ready_pct = 80;
  send_batch(stall_code, 1, KIND_CLEAN, 0, 2);
  send_batch(stall_code, 1, KIND_AWGN, (Q == 32) ? 4000 : 1250, 3);
  send_batch(stall_code, 1, KIND_JUNK, 0, 1);
  wait_idle();
  checked = 0;
  foreach (done_q[i]) begin
    if (!done_q[i].decoded || done_q[i].layers <= int'(Z)) begin
      continue;
    end
    checked++;
    if (done_q[i].model_gap != HAZARD_SPAN + 1) begin
      mismatch(done_q[i], int'(Z), 0, "model d_Z - d_(Z-1)", HAZARD_SPAN + 1, done_q[i].model_gap);
    end
    if (done_q[i].seen_gap != HAZARD_SPAN + 1) begin
      mismatch(done_q[i], int'(Z), 0, "CN write spacing of layers Z - 1 and Z", HAZARD_SPAN + 1,
               done_q[i].seen_gap);
    end
  end
  if (checked == 0) begin
    fail("no frame reached layer Z");
  end
endtask

// a short frame behind a long one, with a slow sink: F = S_p + 1
task automatic test_busyout();
  int full_code;
  full_code = load_code("full");
  configure_slot(0, full_code);
  sink_ready_pct = 4;
  for (int i = 0; i < 3; i++) begin
    send_batch(full_code, 0, KIND_JUNK, 0, 1);
    send_batch(full_code, 0, KIND_CLEAN, 0, 1);
  end
  wait_idle();
  sink_ready_pct = 100;
  send_batch(full_code, 0, KIND_ZERO, 0, 1);
  wait_idle();
  if (busy_terms == 0) begin
    fail("no frame had its first output beat set by the previous status beat");
  end
endtask

// frame error rate at +EBN0 (dB) over +FRAMES frames, decisions against the codeword
task automatic test_fer();
  int full_code;
  int frames;
  int ebn0_mdb;
  int frame_errors;
  int symbol_errors;
  int iterations;
  string ebn0_text;
  if (!$value$plusargs("FRAMES=%d", frames)) frames = 100;
  if (!$value$plusargs("EBN0=%s", ebn0_text)) ebn0_text = (Q == 32) ? "4.0" : "1.5";
  ebn0_mdb = int'(ebn0_text.atoreal() * 1000.0);
  if (cycle_limit < longint'(frames) * 4000) begin
    cycle_limit = longint'(frames) * 4000;
  end
  full_code = load_code("full");
  configure_slot(0, full_code);
  for (int f = 0; f < frames; f++) begin
    while (src_q.size() > 2) @(posedge clk);
    send(new_frame(full_code, 0, KIND_AWGN, ebn0_mdb));
  end
  wait_idle();
  frame_errors  = 0;
  symbol_errors = 0;
  iterations = 0;
  foreach (done_q[i]) begin
    frame_errors += done_q[i].rx_errors != 0;
    symbol_errors += done_q[i].rx_errors;
    iterations += done_q[i].iters;
  end
  $display(
      "FER %s ebn0=%s frames=%0d frame_errors=%0d symbol_errors=%0d fer=%0.4f mismatches=%0d iterations_per_frame=%0.2f worst_latency=%0d",
      Q == 32 ? "gf32" : "gf64", ebn0_text, done_q.size(), frame_errors, symbol_errors,
      real'(frame_errors) / real'(done_q.size()), errors,
      real'(iterations) / real'(done_q.size()), worst_latency);
endtask

// frame from a chosen channel seed
function automatic tb_frame new_frame_seed(int code, int slot, frame_kind_e kind, int ebn0_mdb,
                                           int frame_seed);
  tb_frame fr;
  int id;
  id = dv_frame_new(code, kind, ebn0_mdb, frame_seed);
  fr = new(id, code, slot);
  frame_by_id[id] = fr;
  return fr;
endfunction

// frame whose tlast comes after the given number of beats
task automatic send_length(input int code, input int slot, input frame_kind_e kind,
                           input int ebn0_mdb, input int beats);
  tb_frame fr;
  fr = new_frame(code, slot, kind, ebn0_mdb);
  fr.send_beats = beats;
  send(fr);
endtask

task automatic wait_sent();
  while (src_q.size() > 0 || src_frame != null || s_axis_tvalid) @(posedge clk);
endtask

function automatic int code_geom(int code);
  return dv_code_param(code, CODE_NB) | (dv_code_param(code, CODE_MB) << 8);
endfunction

function automatic int slot_addr(int slot, int offset);
  return SLOT_BASE + slot * SLOT_SPAN + offset;
endfunction

function automatic int shift_addr(int slot, int b, int j);
  return slot_addr(slot, SLOT_SHIFT + 4 * (32 * b + j));
endfunction

function automatic int mult_addr(int slot, int n);
  return slot_addr(slot, SLOT_MULT + 4 * n);
endfunction

// GEOM and VALID only, SHIFT and MULT as they are
task automatic revalidate_slot(input int slot, input int code);
  reg_write(slot_addr(slot, SLOT_GEOM), code_geom(code));
  slot_next_code[slot] = code;
  reg_write(slot_addr(slot, SLOT_CTRL), 1);
endtask

// a write that must return PSLVERR and leave the register as it was
task automatic expect_refused(input string what, input int addr, input int data,
                              input logic [3:0] strb);
  bit err;
  bit read_err;
  int old_value;
  int new_value;
  apb_read(addr, old_value, read_err);
  apb_write_strb(addr, data, strb, err);
  apb_read(addr, new_value, read_err);
  if (!err) begin
    fail($sformatf(
         "apb %s: write addr=0x%04h data=0x%0h strb=%h accepted, expected PSLVERR",
         what,
         addr,
         data,
         strb
         ));
  end
  if (new_value != old_value) begin
    fail($sformatf(
         "apb %s: refused write changed addr=0x%04h from 0x%0h to 0x%0h",
         what,
         addr,
         old_value,
         new_value
         ));
  end
endtask

task automatic expect_unmapped(input int addr);
  bit err;
  int data;
  apb_read(addr, data, err);
  if (!err || data != 0) begin
    fail($sformatf(
         "apb unmapped read addr=0x%04h: pslverr=%0d data=0x%0h, expected 1 and 0", addr, err, data
         ));
  end
  apb_write(addr, 1, err);
  if (!err) fail($sformatf("apb unmapped write addr=0x%04h accepted", addr));
endtask

// GEOM, SHIFT and MULT of a slot against a code
task automatic check_slot_tables(input int slot, input int code, input bit with_geom);
  int nb;
  int mb;
  nb = dv_code_param(code, CODE_NB);
  mb = dv_code_param(code, CODE_MB);
  if (with_geom) expect_register("GEOM", slot_addr(slot, SLOT_GEOM), code_geom(code));
  for (int b = 0; b < mb; b++) begin
    for (int j = 0; j < nb; j++) begin
      expect_register("SHIFT", shift_addr(slot, b, j), dv_code_shift(code, b, j));
    end
  end
  for (int n = 0; n < nb * int'(Z); n += 7) begin
    expect_register("MULT", mult_addr(slot, n), dv_code_mult(code, n));
  end
endtask

// error frames among good ones: one output frame each, in order
task automatic test_errframes();
  int small_code;
  int beats;
  small_code = load_code("small");
  beats = dv_code_param(small_code, CODE_BEATS);
  configure_slot(0, small_code);
  reg_write(slot_addr(1, SLOT_GEOM), code_geom(small_code));
  src_gap_pct = 10;
  sink_ready_pct = 30;
  send_length(small_code, 0, KIND_CLEAN, 0, beats);
  send_length(small_code, 0, KIND_AWGN, (Q == 32) ? 3000 : 1000, beats - 5);
  send_length(small_code, 0, KIND_CLEAN, 0, beats);
  send_length(small_code, 0, KIND_AWGN, 0, beats + 2);
  send_length(small_code, 0, KIND_CLEAN, 0, 1);
  send_length(small_code, 0, KIND_CLEAN, 0, beats - 1);
  send_length(small_code, 0, KIND_AWGN, (Q == 32) ? 3000 : 1000, beats);
  send_length(small_code, 1, KIND_CLEAN, 0, beats);
  send_length(small_code, 1, KIND_CLEAN, 0, 3);
  send_length(small_code, 1, KIND_CLEAN, 0, beats + 1);
  send_length(small_code, 0, KIND_ZERO, 0, beats);
  wait_idle();
  check_registers();

  // sticky flags and write one to clear
  expect_register("ERROR", ADDR_ERROR, 3);
  reg_write(ADDR_ERROR, 0);
  expect_register("ERROR", ADDR_ERROR, 3);
  reg_write(ADDR_ERROR, 1);
  expect_register("ERROR", ADDR_ERROR, 2);
  reg_write(ADDR_ERROR, 2);
  expect_register("ERROR", ADDR_ERROR, 0);

  // error frames behind good frames held by a stalled sink, and the GEOM at reset on slot 1
  reg_write(slot_addr(1, SLOT_GEOM), int'(NB_MAX) | (int'(MB_MAX) << 8));
  sink_ready_pct = 0;
  src_gap_pct = 0;
  send_length(small_code, 0, KIND_CLEAN, 0, beats);
  send_length(small_code, 0, KIND_CLEAN, 0, beats + 3);
  send_length(small_code, 0, KIND_CLEAN, 0, 2);
  send_length(small_code, 0, KIND_AWGN, (Q == 32) ? 3500 : 1250, beats);
  send_length(small_code, 1, KIND_CLEAN, 0, beats);
  send_length(small_code, 1, KIND_CLEAN, 0, code_of_slot_beats(1));
  send_length(small_code, 0, KIND_CLEAN, 0, beats);
  repeat (3000) @(posedge clk);
  sink_ready_pct = 50;
  wait_idle();
  expect_register("ERROR", ADDR_ERROR, int'(error_flags));
  if (error_flags != 2'b11) fail($sformatf("test setup: ERROR shadow %b", error_flags));
endtask

// register access rules
task automatic test_apb();
  int small_code;
  int full_code;
  int m;
  int value;
  bit err;
  small_code = load_code("small");
  full_code = load_code("full");
  m = dv_code_param(small_code, CODE_MB) * int'(Z);
  expect_register("RECOVER[0] at reset", slot_addr(0, SLOT_RECOVER), 0);
  expect_register("RECOVER[1] at reset", slot_addr(1, SLOT_RECOVER), 0);
  configure_slot(0, small_code);

  // unmapped addresses
  expect_unmapped(ADDR_FRAMES_ERR + 4);
  expect_unmapped(SLOT_BASE - 4);
  expect_unmapped(slot_addr(0, SLOT_RECOVER + 4));
  expect_unmapped(slot_addr(1, SLOT_SHIFT - 4));
  expect_unmapped(shift_addr(0, 0, int'(NB_MAX)));
  expect_unmapped(shift_addr(1, 3, 31));
  expect_unmapped(mult_addr(0, int'(NB_MAX * Z)));
  expect_unmapped(mult_addr(1, 1023));
  expect_unmapped(SLOT_BASE + SLOTS * SLOT_SPAN);
  expect_unmapped('hfffc);

  // read-only registers
  expect_refused("RO ID", ADDR_ID, 0, 4'hf);
  expect_refused("RO PARAM", ADDR_PARAM, 0, 4'hf);
  expect_refused("RO FRAMES_IN", ADDR_FRAMES_IN, 5, 4'hf);
  expect_refused("RO FRAMES_OUT", ADDR_FRAMES_OUT, 5, 4'hf);
  expect_refused("RO FRAMES_CONV", ADDR_FRAMES_CONV, 5, 4'hf);
  expect_refused("RO FRAMES_ERR", ADDR_FRAMES_ERR, 5, 4'hf);

  // strobes
  expect_refused("strobe", ADDR_IMAX, 3, 4'h7);
  expect_refused("strobe", ADDR_TAU, 5, 4'he);
  expect_refused("strobe", ADDR_ERROR, 3, 4'h0);
  expect_refused("strobe", slot_addr(1, SLOT_GEOM), code_geom(small_code), 4'hd);
  expect_refused("strobe", slot_addr(1, SLOT_CTRL), 1, 4'hb);
  expect_refused("strobe", slot_addr(1, SLOT_RECOVER), 1, 4'h7);

  // reserved bits and ranges
  expect_refused("IMAX 0", ADDR_IMAX, 0, 4'hf);
  expect_refused("IMAX 16", ADDR_IMAX, 16, 4'hf);
  expect_refused("IMAX reserved", ADDR_IMAX, 'h100 | 5, 4'hf);
  expect_refused("TAU 0", ADDR_TAU, 0, 4'hf);
  expect_refused("TAU over M max", ADDR_TAU, int'(M_MAX) + 1, 4'hf);
  expect_refused("TAU reserved", ADDR_TAU, 'h8000_0000 | 5, 4'hf);
  expect_refused("ERROR reserved", ADDR_ERROR, 4, 4'hf);
  expect_refused("GEOM Nb low", slot_addr(1, SLOT_GEOM), 3 | (int'(MB_MAX) << 8), 4'hf);
  expect_refused("GEOM Nb high", slot_addr(1, SLOT_GEOM), (int'(NB_MAX) + 1) | (int'(MB_MAX) << 8), 4'hf);
  expect_refused("GEOM Mb low", slot_addr(1, SLOT_GEOM), 4 | ((int'(MB_MIN) - 1) << 8), 4'hf);
  expect_refused("GEOM Mb 5", slot_addr(1, SLOT_GEOM), 4 | (5 << 8), 4'hf);
  expect_refused("GEOM reserved", slot_addr(1, SLOT_GEOM), 'h1000 | code_geom(small_code), 4'hf);
  expect_refused("RECOVER bit 3", slot_addr(1, SLOT_RECOVER), 'h8 | 2, 4'hf);
  expect_refused("RECOVER bit 31", slot_addr(1, SLOT_RECOVER), 'h8000_0000 | 2, 4'hf);
  expect_register("RECOVER[1] after refused writes", slot_addr(1, SLOT_RECOVER), 0);
  reg_write(slot_addr(1, SLOT_RECOVER), 7);
  expect_register("RECOVER[1] written", slot_addr(1, SLOT_RECOVER), 7);
  reg_write(slot_addr(1, SLOT_RECOVER), 0);
  expect_register("RECOVER[1] cleared", slot_addr(1, SLOT_RECOVER), 0);
  reg_write(shift_addr(1, 0, 0), 1);
  reg_write(mult_addr(1, 0), 1);
  expect_refused("SHIFT Z", shift_addr(1, 0, 0), int'(Z), 4'hf);
  expect_refused("SHIFT reserved", shift_addr(1, 0, 0), 'h100, 4'hf);
  expect_refused("MULT 0", mult_addr(1, 0), 0, 4'hf);
  expect_refused("MULT q", mult_addr(1, 0), int'(Q), 4'hf);
  expect_refused("CTRL bit 8", slot_addr(1, SLOT_CTRL), 'h100, 4'hf);
  expect_refused("CTRL bit 8 and VALID", slot_addr(1, SLOT_CTRL), 'h101, 4'hf);
  expect_refused("CTRL bit 1", slot_addr(1, SLOT_CTRL), 'h2, 4'hf);

  // table writes and VALID while VALID
  expect_refused("GEOM while VALID", slot_addr(0, SLOT_GEOM), code_geom(full_code), 4'hf);
  expect_refused("RECOVER while VALID", slot_addr(0, SLOT_RECOVER), (dv_code_param(small_code,
                 CODE_RECOVER) + 1) % 8, 4'hf);
  expect_refused("SHIFT while VALID", shift_addr(0, 1, 1), (dv_code_shift(small_code, 1, 1
                 ) + 1) % int'(Z), 4'hf);
  expect_refused("MULT while VALID", mult_addr(0, 5), (dv_code_mult(small_code, 5
                 ) % (int'(Q) - 1)) + 1, 4'hf);
  expect_refused("VALID while VALID", slot_addr(0, SLOT_CTRL), 1, 4'hf);
  check_slot_tables(0, small_code, 1'b1);
  check_registers();

  // VALID cleared while idle, tables reloaded, frames decoded
  reg_write(slot_addr(0, SLOT_CTRL), 0);
  expect_register("CTRL", slot_addr(0, SLOT_CTRL), 0);
  configure_slot(0, full_code);
  check_slot_tables(0, full_code, 1'b1);
  send_batch(full_code, 0, KIND_CLEAN, 0, 1);
  send_batch(full_code, 0, KIND_AWGN, (Q == 32) ? 4000 : 1250, 1);
  wait_idle();

  // VALID cleared while busy: refusals, frames in flight complete
  reg_write(slot_addr(0, SLOT_CTRL), 0);
  configure_slot(0, small_code);
  sink_ready_pct = 0;
  begin
    int base;
    base = start_count;
    send_batch(small_code, 0, KIND_AWGN, (Q == 32) ? 3500 : 1250, 2);
    while (start_count < base + 2) @(posedge clk);
  end
  reg_write(slot_addr(0, SLOT_CTRL), 0);
  expect_register("CTRL while busy", slot_addr(0, SLOT_CTRL), 'h100);
  expect_refused("GEOM while busy", slot_addr(0, SLOT_GEOM), code_geom(full_code), 4'hf);
  expect_refused("RECOVER while busy", slot_addr(0, SLOT_RECOVER), (dv_code_param(small_code,
                 CODE_RECOVER) + 1) % 8, 4'hf);
  expect_refused("SHIFT while busy", shift_addr(0, 0, 0), (dv_code_shift(small_code, 0, 0
                 ) + 1) % int'(Z), 4'hf);
  expect_refused("MULT while busy", mult_addr(0, 0), (dv_code_mult(small_code, 0
                 ) % (int'(Q) - 1)) + 1, 4'hf);
  expect_refused("VALID while busy", slot_addr(0, SLOT_CTRL), 1, 4'hf);
  send_batch(small_code, 0, KIND_CLEAN, 0, 1);
  repeat (500) @(posedge clk);
  sink_ready_pct = 60;
  wait_idle();
  expect_register("CTRL after busy", slot_addr(0, SLOT_CTRL), 0);
  check_slot_tables(0, small_code, 1'b1);

  // reload with another code, set VALID, decode
  configure_slot(0, full_code);
  send_batch(full_code, 0, KIND_AWGN, (Q == 32) ? 4000 : 1250, 2);
  wait_idle();

  // an offset other than the table's, taken by both the decoder and the model
  reg_write(slot_addr(0, SLOT_CTRL), 0);
  reg_write(slot_addr(0, SLOT_RECOVER), (dv_code_param(full_code, CODE_RECOVER) + 3) % 8);
  expect_register("RECOVER[0] rewritten", slot_addr(0, SLOT_RECOVER),
                  (dv_code_param(full_code, CODE_RECOVER) + 3) % 8);
  reg_write(slot_addr(0, SLOT_CTRL), 1);
  send_batch(full_code, 0, KIND_AWGN, (Q == 32) ? 4250 : 1500, 2);
  wait_idle();
  check_registers();

  // IMAX and TAU written so that the access meets a held tlast beat
  configure_slot(1, small_code);
  sink_ready_pct = 100;
  src_gap_pct = 0;
  for (int f = 0; f < 16; f++) begin
    send(new_frame(small_code, 1, KIND_AWGN, (Q == 32) ? 2500 : 750));
  end
  while (src_q.size() > 0 || src_frame != null) begin
    tb_frame previous;
    longint  target;
    @(posedge clk);
    if (!(s_axis_tvalid && s_axis_tlast && in_frame != null && started_q.size() > 0)) continue;
    previous = started_q[started_q.size()-1];
    if (!previous.decoded) continue;
    target = previous.t_last + FORMULA_A + previous.term_offset + 1;
    if (cycle + 2 > target) continue;
    while (cycle + 2 < target) @(posedge clk);
    if (dv_rand(2) == 0) begin
      reg_write(ADDR_IMAX, 1 + dv_rand(4));
    end else begin
      reg_write(ADDR_TAU, 1 + dv_rand(m));
    end
  end
  wait_idle();
  $display("RESULT %s limit writes in a tlast cycle: %0d", test_name, limit_same_cycle);
  if (limit_same_cycle == 0) fail("test setup: no IMAX or TAU write met a tlast acceptance");
  write_limits(int'(IMAX_DEFAULT), int'(TAU_DEFAULT));
endtask

// reset at the given point, falling between clock edges with a GEOM write waiting in its
// access phase; the write and a first beat meet the first cycle after reset
task automatic reset_at_release(input int small_code, input int full_code);
  bit err;
  int waited;
  int gap;
  src_q.delete();
  apb_align();
  psel = 1'b1;
  penable = 1'b0;
  pwrite = 1'b1;
  paddr = APB_ADDR_W'(slot_addr(0, SLOT_GEOM));
  pwdata = code_geom(small_code);
  pstrb = 4'hf;
  @(posedge clk);
  #1 penable = 1'b1;
  #(CLK_HALF_PS) rst_n = 1'b0;
  #1;
  if (s_axis_tready || m_axis_tvalid || pready) begin
    fail($sformatf("1 ps after rst_n fell: s_axis_tready=%b m_axis_tvalid=%b pready=%b",
                   s_axis_tready, m_axis_tvalid, pready));
  end
  repeat (4) @(posedge clk);
  gap = src_gap_pct;
  src_gap_pct = 0;
  src_early = 1'b1;
  send(new_frame(full_code, 1, KIND_JUNK, 0));
  @(posedge clk);
  #1 rst_n = 1'b1;

  // first cycle after reset
  @(posedge clk);
  if (pready) fail("pready high in the first cycle after reset");
  if (!s_axis_tvalid) fail("test setup: no input beat in the first cycle after reset");
  src_gap_pct = gap;
  waited = 0;
  while (!pready && waited < 8) begin
    @(posedge clk);
    waited++;
  end
  if (!pready) fail("APB access in the first cycle after reset never completed");
  err = pslverr;
  #1;
  psel = 1'b0;
  penable = 1'b0;
  pwrite = 1'b0;
  @(posedge clk);
  src_early = 1'b0;
  last_progress = cycle;
  if (err) fail("GEOM write in the first cycle after reset returned PSLVERR");
endtask

task automatic after_reset_checks(input int small_code);
  expect_register("CTRL[0] after reset", slot_addr(0, SLOT_CTRL), 0);
  expect_register("CTRL[1] after reset", slot_addr(1, SLOT_CTRL), 0);
  expect_register("GEOM[1] after reset", slot_addr(1, SLOT_GEOM), int'(NB_MAX) | (int'(MB_MAX) << 8));
  expect_register("GEOM[0] written at release", slot_addr(0, SLOT_GEOM), code_geom(small_code));
  expect_register("IMAX after reset", ADDR_IMAX, int'(IMAX_DEFAULT));
  expect_register("TAU after reset", ADDR_TAU, int'(TAU_DEFAULT));
  check_slot_tables(0, small_code, 1'b0);
endtask

task automatic test_reset();
  int small_code;
  int full_code;
  small_code = load_code("small");
  full_code  = load_code("full");

  // mid input frame
  configure_slot(0, small_code);
  write_limits(3, 40);
  reg_write(ADDR_ERROR, 3);
  send_batch(small_code, 0, KIND_AWGN, (Q == 32) ? 3000 : 1000, 1);
  while (out_count < 1) @(posedge clk);
  src_gap_pct = 60;
  send_batch(small_code, 0, KIND_AWGN, (Q == 32) ? 3000 : 1000, 1);
  while (!(in_frame != null && in_beats > 5)) @(posedge clk);
  reset_at_release(small_code, full_code);
  wait_idle();
  after_reset_checks(small_code);
  expect_register("FRAMES_IN", ADDR_FRAMES_IN, 1);
  revalidate_slot(0, small_code);
  send_batch(small_code, 0, KIND_AWGN, (Q == 32) ? 3500 : 1250, 2);
  wait_idle();
  check_registers();

  // mid decoding
  write_limits(6, int'(TAU_DEFAULT) - 1);
  send_batch(small_code, 0, KIND_JUNK, 0, 2);
  src_gap_pct = 0;
  while (!(start_count >= 4 && out_count < 4 && out_frame == null)) @(posedge clk);
  repeat (30) @(posedge clk);
  reset_at_release(small_code, full_code);
  wait_idle();
  after_reset_checks(small_code);
  revalidate_slot(0, small_code);
  send_batch(small_code, 0, KIND_CLEAN, 0, 2);
  wait_idle();
  check_registers();

  // mid output under backpressure
  write_limits(2, 7);
  sink_ready_pct = 10;
  send_batch(small_code, 0, KIND_CLEAN, 0, 3);
  while (!(out_count >= 3 && out_frame != null && out_beat >= 2)) @(posedge clk);
  reset_at_release(small_code, full_code);
  wait_idle();
  after_reset_checks(small_code);
  sink_ready_pct = 70;
  revalidate_slot(0, small_code);
  send_batch(small_code, 0, KIND_AWGN, (Q == 32) ? 3500 : 1250, 2);
  send_batch(small_code, 0, KIND_ZERO, 0, 1);
  wait_idle();
endtask

// two codes of different shapes, frames alternating, one slot reloaded under traffic
task automatic test_switch();
  int small_code;
  int full_code;
  int stall_code;
  int ebn0;
  small_code = load_code("small");
  full_code = load_code("full");
  stall_code = load_code("stall");
  ebn0 = (Q == 32) ? 4000 : 1250;
  configure_slot(0, full_code);
  configure_slot(1, small_code);
  src_gap_pct = 0;
  sink_ready_pct = 40;
  for (int f = 0; f < 4; f++) begin
    send(new_frame(full_code, 0, (f % 2 != 0) ? KIND_CLEAN : KIND_AWGN, ebn0));
    send(new_frame(small_code, 1, (f % 2 != 0) ? KIND_AWGN : KIND_CLEAN, ebn0 - 500));
  end
  wait_sent();
  for (int f = 0; f < 3; f++) begin
    send(new_frame(full_code, 0, KIND_AWGN, ebn0));
  end
  configure_slot(1, stall_code);
  check_slot_tables(1, stall_code, 1'b1);
  for (int f = 0; f < 3; f++) begin
    send(new_frame(stall_code, 1, KIND_AWGN, ebn0));
    send(new_frame(full_code, 0, KIND_CLEAN, 0));
  end
  wait_sent();
  configure_slot(1, small_code);
  for (int f = 0; f < 3; f++) begin
    send(new_frame(small_code, 1, KIND_AWGN, ebn0 - 500));
    send(new_frame(full_code, 0, KIND_AWGN, ebn0));
  end
  wait_idle();
endtask

// noiseless frames: theta = 0 on every layer, stop at max(Z - 1, tau - 1)
task automatic test_theta0();
  int small_code;
  int full_code;
  int taus[8];
  int expected;
  int checked;
  small_code = load_code("small");
  full_code  = load_code("full");
  configure_slot(0, small_code);
  configure_slot(1, full_code);
  taus = '{1, 2, int'(Z) - 2, int'(Z) - 1, int'(Z), int'(Z) + 1, 2 * int'(Z) + 3, int'(M_MAX)};
  src_gap_pct = 5;
  foreach (taus[i]) begin
    reg_write(ADDR_TAU, taus[i]);
    send_batch(small_code, 0, KIND_ZERO, 0, 1);
    send_batch(small_code, 0, KIND_CLEAN, 0, 1);
    if (i % 3 == 0) send_batch(full_code, 1, KIND_CLEAN, 0, 1);
    wait_sent();
  end
  wait_idle();
  checked = 0;
  foreach (done_q[i]) begin
    tb_frame fr;
    fr = done_q[i];
    if (!fr.decoded) continue;
    checked++;
    expected = (fr.tau < fr.mb * int'(Z)) ? fr.tau : fr.mb * int'(Z);
    expected = (expected - 1 > int'(Z) - 1) ? expected - 1 : int'(Z) - 1;
    if (fr.theta_layers != 0)
      mismatch(fr, -1, -1, "model layers with theta != 0", 0, fr.theta_layers);
    if (fr.term_layer != expected || fr.converged != 1) begin
      mismatch(fr, -1, -1, $sformatf("model terminating layer at TAU %0d", fr.tau), expected,
               fr.term_layer);
    end
    check_noiseless(fr);
  end
  if (checked != 2 * $size(taus) + 3) fail($sformatf("%0d frames checked", checked));
  reg_write(ADDR_TAU, int'(TAU_DEFAULT));
endtask

// saturated channel values on the all-zero codeword
task automatic test_saturated();
  int small_code;
  int full_code;
  int patterns;
  tb_frame fr;
  small_code = load_code("small");
  full_code  = load_code("full");
  configure_slot(0, small_code);
  configure_slot(1, full_code);
  write_limits(3, int'(TAU_DEFAULT));
  patterns = (Q == 32) ? 3 : 4;
  sink_ready_pct = 70;
  for (int p = 0; p < patterns; p++) begin
    for (int r = 0; r < 2; r++) begin
      fr = new(dv_frame_saturated(small_code, p, dv_rand(1 << 30)), small_code, 0);
      frame_by_id[fr.id] = fr;
      send(fr);
    end
  end
  fr = new(dv_frame_saturated(full_code, 0, 1), full_code, 1);
  frame_by_id[fr.id] = fr;
  send(fr);
  fr = new(dv_frame_saturated(full_code, 2, 2), full_code, 1);
  frame_by_id[fr.id] = fr;
  send(fr);
  wait_idle();
  // pattern 0 is the noiseless all-zero frame
  foreach (done_q[i]) begin
    if (i < 2 || i == 2 * patterns) check_noiseless(done_q[i]);
  end
  write_limits(int'(IMAX_DEFAULT), int'(TAU_DEFAULT));
endtask

// search results: a frame converging on its last layer and one whose counter resets there
int found_conv_seed;
int found_conv_ebn0;
int found_conv_imax;
int found_conv_tau;
int found_reset_seed;
int found_reset_ebn0;
int found_reset_imax;
int found_dr4_seed;
int found_dr4_ebn0;
int found_dr4_layer;

// one model decode at Imax 15 and tau = M per channel; the run lengths then give the stop
// for every Imax and tau
task automatic search_frames(input int code, input bit want_dr4);
  int ebn0[4];
  int nb;
  int mb;
  int m;
  int id;
  int handle;
  int layers;
  int run;
  int best;
  int first_reach[256];
  int old_stop;
  int new_stop;
  int decodes;
  nb = dv_code_param(code, CODE_NB);
  mb = dv_code_param(code, CODE_MB);
  m = mb * int'(Z);
  ebn0 = (Q == 32) ? '{2500, 3000, 3500, 2000} : '{1500, 2000, 1000, 2500};
  found_conv_seed = -1;
  found_reset_seed = -1;
  found_dr4_seed = -1;
  decodes = 0;
  for (int s = 1; s <= 250; s++) begin
    foreach (ebn0[e]) begin
      if (found_conv_seed >= 0 && found_reset_seed >= 0 && (!want_dr4 || found_dr4_seed >= 0))
        break;
      id = dv_frame_new(code, KIND_AWGN, ebn0[e], s);
      handle = dv_frame_decode(id, 0, 15, m, dv_code_param(code, CODE_RECOVER));
      decodes++;
      layers = dv_model_scan(handle, nb, int'(Z), mb);
      best = 0;
      old_stop = -1;
      new_stop = -1;
      for (int t = 0; t < layers; t++) begin
        run = dv_model_run(handle, t, 0);
        if (t >= int'(Z) - 1) begin
          while (best < run && best < m) begin
            best++;
            first_reach[best] = t;
          end
          if (new_stop < 0 && run >= m) new_stop = t;
          if (old_stop < 0 && dv_model_run(handle, t, 1) >= m) old_stop = t;
        end
      end

      // a converging frame that reaches tau on the last layer of an iteration
      if (found_conv_seed < 0) begin
        for (int tau = 1; tau <= best; tau++) begin
          int t;
          t = first_reach[tau];
          if ((t + 1) % m == 0 && (t + 1) / m >= 2 && (t + 1) / m <= 8) begin
            found_conv_seed = s;
            found_conv_ebn0 = ebn0[e];
            found_conv_imax = (t + 1) / m;
            found_conv_tau  = tau;
            break;
          end
        end
      end

      // counter nonzero before the last layer of iteration Imax, zero on it, no stop at tau = M
      if (found_reset_seed < 0) begin
        for (int imax = 2; imax <= 8; imax++) begin
          int t;
          t = imax * m - 1;
          if (t >= layers || (new_stop >= 0 && new_stop <= t)) break;
          if (dv_model_run(handle, t, 0) == 0 && dv_model_run(handle, t - 1, 0) >= 1) begin
            found_reset_seed = s;
            found_reset_ebn0 = ebn0[e];
            found_reset_imax = imax;
            break;
          end
        end
      end

      // theta alone would have stopped earlier than the rule
      if (want_dr4 && found_dr4_seed < 0 && old_stop >= 0 && (new_stop < 0 || old_stop < new_stop))
      begin
        found_dr4_seed  = s;
        found_dr4_ebn0  = ebn0[e];
        found_dr4_layer = old_stop;
      end
      dv_frame_free(id);
    end
  end
  $display(
      "RESULT %s search: %0d decodes, converging seed %0d (ebn0 %0d, Imax %0d, tau %0d), reset seed %0d (ebn0 %0d, Imax %0d), dr4 seed %0d (ebn0 %0d, theta-only stop %0d)",
      test_name, decodes, found_conv_seed, found_conv_ebn0, found_conv_imax, found_conv_tau,
      found_reset_seed, found_reset_ebn0, found_reset_imax, found_dr4_seed, found_dr4_ebn0,
      found_dr4_layer);
endtask

function automatic void check_last_layer(tb_frame fr, int imax, int converged);
  int t;
  t = imax * fr.mb * int'(Z) - 1;
  if (!fr.decoded) begin
    fail($sformatf("frame=%0d not decoded", fr.index));
    return;
  end
  if (fr.term_layer != t || fr.converged != converged || fr.iters != imax) begin
    fail($sformatf(
         "test setup: frame=%0d model stop layer %0d converged %0d iterations %0d, searched for layer %0d converged %0d",
         fr.index,
         fr.term_layer,
         fr.converged,
         fr.iters,
         t,
         converged
         ));
  end
endfunction

task automatic test_lastlayer();
  int small_code;
  int m;
  tb_frame conv_frame;
  tb_frame reset_frame;
  small_code = load_code("small");
  m = dv_code_param(small_code, CODE_MB) * int'(Z);
  search_frames(small_code, 1'b0);
  if (found_conv_seed < 0 || found_reset_seed < 0) begin
    fail("bounded model search found no frame for the last-layer cases");
    return;
  end
  configure_slot(0, small_code);
  sink_ready_pct = 80;
  write_limits(found_reset_imax, int'(TAU_DEFAULT));
  reset_frame = new_frame_seed(small_code, 0, KIND_AWGN, found_reset_ebn0, found_reset_seed);
  send(reset_frame);
  wait_sent();
  write_limits(found_conv_imax, found_conv_tau);
  conv_frame = new_frame_seed(small_code, 0, KIND_AWGN, found_conv_ebn0, found_conv_seed);
  send(conv_frame);
  wait_idle();
  check_last_layer(reset_frame, found_reset_imax, 0);
  check_last_layer(conv_frame, found_conv_imax, 1);
  write_limits(int'(IMAX_DEFAULT), int'(TAU_DEFAULT));
endtask

// frame k converges on its last layer at Imax, frame k + 1 right behind it
task automatic test_dr1();
  int small_code;
  tb_frame conv_frames[3];
  tb_frame fr;
  small_code = load_code("small");
  search_frames(small_code, 1'b0);
  if (found_conv_seed < 0) begin
    fail("bounded model search found no frame converging on its last layer");
    return;
  end
  configure_slot(0, small_code);
  write_limits(found_conv_imax, found_conv_tau);
  src_gap_pct = 0;
  sink_ready_pct = 100;
  for (int i = 0; i < 3; i++) begin
    conv_frames[i] = new_frame_seed(small_code, 0, KIND_AWGN, found_conv_ebn0, found_conv_seed);
    send(conv_frames[i]);
    if (i == 1) continue;
    send(new_frame(small_code, 0, i == 0 ? KIND_AWGN : KIND_CLEAN, found_conv_ebn0));
  end
  wait_idle();
  for (int i = 0; i < 3; i++) check_last_layer(conv_frames[i], found_conv_imax, 1);
  for (int i = 1; i < done_q.size(); i++) begin
    fr = done_q[i];
    $display("RESULT %s frame %0d tlast %0d cycles after frame %0d issued its last layer",
             test_name, fr.index,
             fr.t_last - (done_q[i-1].t_last + FORMULA_A + done_q[i-1].term_offset),
             done_q[i-1].index);
  end
  write_limits(int'(IMAX_DEFAULT), int'(TAU_DEFAULT));
endtask

// theta = 0 alone would have stopped the frame early; converged frames at tau = M
task automatic test_dr4();
  int small_code;
  int file;
  int written;
  tb_frame dr4_frame;
  small_code = load_code("small");
  search_frames(small_code, 1'b1);
  configure_slot(0, small_code);
  write_limits(15, int'(TAU_DEFAULT));
  sink_ready_pct = 80;
  if (found_dr4_seed >= 0) begin
    dr4_frame = new_frame_seed(small_code, 0, KIND_AWGN, found_dr4_ebn0, found_dr4_seed);
    send(dr4_frame);
  end
  for (int f = 0; f < 10; f++) begin
    send(new_frame(small_code, 0, KIND_AWGN, (Q == 32) ? 3000 + 100 * f : 2000 + 100 * f));
  end
  wait_idle();
  file = $fopen({out_dir, "/dr4_decisions.txt"}, "w");
  written = 0;
  if (file == 0) begin
    fail($sformatf("cannot write %s/dr4_decisions.txt", out_dir));
  end else begin
    foreach (done_q[i]) begin
      if (!done_q[i].decoded || done_q[i].converged == 0) continue;
      $fwrite(file, "1 %0d", done_q[i].tau);
      for (int n = 0; n < done_q[i].n; n++) $fwrite(file, " %0d", done_q[i].rx_dec[n]);
      $fwrite(file, "\n");
      written++;
    end
    $fclose(file);
  end
  $display("RESULT %s %0d converged frames written", test_name, written);
  if (written == 0) fail("no converged frame at tau = M");
  if (found_dr4_seed < 0) begin
    fail("bounded model search found no frame for the case");
  end else begin
    $display("RESULT %s case frame %0d: model stop layer %0d converged %0d, theta alone %0d",
             test_name, dr4_frame.index, dr4_frame.term_layer, dr4_frame.converged,
             found_dr4_layer);
  end
  write_limits(int'(IMAX_DEFAULT), int'(TAU_DEFAULT));
endtask

// layer 0 reads the last symbol of the frame
task automatic test_dr8();
  int last_code;
  int nb;
  last_code = load_code("last");
  nb = dv_code_param(last_code, CODE_NB);
  if (dv_code_shift(last_code, 0, nb - 1) != int'(Z) - 1) begin
    fail("code last does not have s[0][Nb-1] = Z - 1");
  end
  configure_slot(0, last_code);
  configure_slot(1, last_code);
  src_gap_pct = 0;
  send_batch(last_code, 0, KIND_ZERO, 0, 1);
  send_batch(last_code, 1, KIND_CLEAN, 0, 2);
  send_batch(last_code, 0, KIND_AWGN, 1000, 3);
  src_gap_pct = 30;
  send_batch(last_code, 1, KIND_CLEAN, 0, 1);
  wait_idle();
  foreach (done_q[i]) begin
    if (done_q[i].code == last_code && i < 3) check_noiseless(done_q[i]);
  end
endtask

// frames built to reach a check-node corner case on first touch, and noisy frames for the
// later iterations; the model's layers are scanned for the case
task automatic corner_frames(input int pattern);
  int small_code;
  int full_code;
  tb_frame fr;
  small_code = load_code("small");
  full_code  = load_code("full");
  configure_slot(0, full_code);
  configure_slot(1, small_code);
  corners_on = 1'b1;
  src_gap_pct = 10;
  sink_ready_pct = 70;
  for (int f = 0; f < 3; f++) begin
    fr = new(dv_frame_corner(full_code, pattern, dv_rand(1 << 30)), full_code, 0);
    fr.built = 1'b1;
    frame_by_id[fr.id] = fr;
    send(fr);
    fr = new(dv_frame_corner(small_code, pattern, dv_rand(1 << 30)), small_code, 1);
    fr.built = 1'b1;
    frame_by_id[fr.id] = fr;
    send(fr);
  end
  send_batch(full_code, 0, KIND_AWGN, (Q == 32) ? 3000 : 1000, 2);
  send_batch(small_code, 1, KIND_AWGN, (Q == 32) ? 2500 : 750, 2);
  wait_idle();
  $display(
      "RESULT %s layers in iteration 0 and later: equal m1 among the L smallest %0d %0d, equal m1 at rank L %0d %0d, two of the L smallest in one lane %0d %0d, m1 on two lanes %0d %0d",
      test_name, corners[CORNER_TIE][0], corners[CORNER_TIE][1], corners[CORNER_EDGE][0],
      corners[CORNER_EDGE][1], corners[CORNER_COLUMN][0], corners[CORNER_COLUMN][1],
      corners[CORNER_LANES][0], corners[CORNER_LANES][1]);
  $display(
      "RESULT %s built layers 0 to 4: equal m1 among the L smallest %0d, equal m1 at rank L %0d, two of the L smallest in one lane %0d",
      test_name, corners_built[CORNER_TIE], corners_built[CORNER_EDGE],
      corners_built[CORNER_COLUMN]);
endtask

task automatic test_ties();
  corner_frames(0);
  if (corners_built[CORNER_TIE] == 0) begin
    fail("no built layer with equal m1 among the L smallest");
  end
  if (corners_built[CORNER_EDGE] == 0) begin
    fail("no built layer with equal m1 on both sides of rank L");
  end
  if (corners[CORNER_TIE][1] == 0) begin
    fail("no later layer with equal m1 among the L smallest");
  end
endtask

task automatic test_column();
  corner_frames(1);
  if (corners_built[CORNER_COLUMN] == 0) begin
    fail("no built layer with an illegal two-deviation candidate");
  end
  if (corners[CORNER_COLUMN][1] == 0) begin
    fail("no later layer with an illegal two-deviation candidate");
  end
endtask

// a frame that the source holds before one beat until the test lets it go
function automatic tb_frame held_frame(int code, int slot, int beats, int hold_beat);
  tb_frame fr;
  fr = new_frame(code, slot, KIND_CLEAN, 0);
  fr.send_beats = beats;
  fr.hold_beat = hold_beat;
  fr.hold_until = 64'h7fff_ffff_ffff_ffff;
  send(fr);
  return fr;
endfunction

task automatic wait_held(input tb_frame fr);
  do @(posedge clk); while (!(src_frame == fr && src_beat == fr.hold_beat && !s_axis_tvalid));
endtask

// a transfer whose access phase is the cycle in which the held beat is driven
task automatic transfer_with_beat(input tb_frame fr, input bit write, input int addr,
                                  input int data, output int rdata, output bit err);
  @(posedge clk);
  fr.hold_until = cycle + 1;
  apb_transfer(write, addr, data, 4'hf, rdata, err);
endtask

// held sink: output beats one by one until a status beat waits
task automatic step_to_status();
  forever begin
    @(posedge clk);
    if (m_axis_tvalid && m_axis_tlast) return;
    if (m_axis_tvalid) begin
      sink_pulse_at = cycle + 2;
      repeat (2) @(posedge clk);
    end
  end
endtask

// a transfer whose access phase is the cycle in which the waiting status beat is taken
task automatic transfer_with_status(input bit write, input int addr, input int data,
                                    output int rdata, output bit err);
  sink_pulse_at = cycle + 2;
  apb_transfer(write, addr, data, 4'hf, rdata, err);
endtask

function automatic void expect_same_cycle(string what, longint port_cycle);
  if (apb_last_cycle != port_cycle) begin
    fail($sformatf("test setup: %s: access phase in cycle %0d, port event in cycle %0d", what,
                   apb_last_cycle, port_cycle));
  end
endfunction

function automatic void expect_response(string what, bit err, bit want);
  if (err != want) fail($sformatf("%s: PSLVERR %0d, expected %0d", what, err, want));
endfunction

// a frame on a VALID slot, its status beat held, VALID cleared while it is busy
task automatic busy_frame_at_status(input int code, output tb_frame fr);
  int base;
  bit err;
  sink_held = 1'b1;
  sink_pulse_at = -1;
  base = in_count;
  fr = new_frame(code, 0, KIND_CLEAN, 0);
  send(fr);
  while (in_count == base) @(posedge clk);
  reg_write(slot_addr(0, SLOT_CTRL), 0);
  step_to_status();
endtask

// requests that meet in one cycle
task automatic test_samecycle();
  int small_code;
  int beats;
  int value;
  int count_before;
  bit err;
  tb_frame fr;
  small_code = load_code("small");
  beats = dv_code_param(small_code, CODE_BEATS);
  src_gap_pct = 0;
  sink_ready_pct = 100;
  configure_slot(0, small_code);
  configure_slot(1, small_code);
  reg_write(slot_addr(1, SLOT_CTRL), 0);

  // CTRL write of 1 with a first beat: the beat sees the slot not VALID
  fr = held_frame(small_code, 1, beats, 0);
  wait_held(fr);
  transfer_with_beat(fr, 1'b1, slot_addr(1, SLOT_CTRL), 1, value, err);
  wait_idle();
  expect_same_cycle("CTRL 1 with a first beat", fr.t_first);
  expect_response("CTRL 1 with a first beat", err, 1'b0);
  if (!fr.err_slot || fr.err_len) fail("frame with a CTRL write of 1 on its first beat: flags");
  expect_register("CTRL after 1 with a first beat", slot_addr(1, SLOT_CTRL), 1);

  // CTRL write of 0 with a first beat: the beat sees VALID, the frame is decoded
  sink_held = 1'b1;
  sink_pulse_at = -1;
  fr = held_frame(small_code, 1, beats, 0);
  wait_held(fr);
  transfer_with_beat(fr, 1'b1, slot_addr(1, SLOT_CTRL), 0, value, err);
  expect_same_cycle("CTRL 0 with a first beat", fr.t_first);
  expect_response("CTRL 0 with a first beat", err, 1'b0);
  expect_register("CTRL while the frame is in", slot_addr(1, SLOT_CTRL), 'h100);
  sink_held = 1'b0;
  wait_idle();
  if (!fr.decoded) fail("frame with a CTRL write of 0 on its first beat not decoded");
  expect_register("CTRL after 0 with a first beat", slot_addr(1, SLOT_CTRL), 0);

  // GEOM write with the status beat that ends the busy period: refused, then taken
  busy_frame_at_status(small_code, fr);
  transfer_with_status(1'b1, slot_addr(0, SLOT_GEOM), 4 | (int'(MB_MAX) << 8), value, err);
  expect_same_cycle("GEOM with the last status beat", fr.t_status);
  expect_response("GEOM with the last status beat", err, 1'b1);
  expect_register("GEOM after the refused write", slot_addr(0, SLOT_GEOM), code_geom(small_code));
  apb_write(slot_addr(0, SLOT_GEOM), 4 | (int'(MB_MAX) << 8), err);
  expect_response("GEOM after the busy period", err, 1'b0);
  expect_register("GEOM written after the busy period", slot_addr(0, SLOT_GEOM),
                  4 | (int'(MB_MAX) << 8));
  sink_held = 1'b0;
  wait_idle();

  // CTRL write of 1 with the status beat that ends the busy period
  configure_slot(0, small_code);
  busy_frame_at_status(small_code, fr);
  transfer_with_status(1'b1, slot_addr(0, SLOT_CTRL), 1, value, err);
  expect_same_cycle("CTRL 1 with the last status beat", fr.t_status);
  expect_response("CTRL 1 with the last status beat", err, 1'b1);
  expect_register("CTRL after the refused write", slot_addr(0, SLOT_CTRL), 0);
  apb_write(slot_addr(0, SLOT_CTRL), 1, err);
  expect_response("CTRL 1 after the busy period", err, 1'b0);
  sink_held = 1'b0;
  wait_idle();
  expect_register("CTRL after the busy period", slot_addr(0, SLOT_CTRL), 1);

  // FRAMES_OUT read with a status beat: the old count
  sink_held = 1'b1;
  sink_pulse_at = -1;
  send(new_frame(small_code, 0, KIND_CLEAN, 0));
  step_to_status();
  count_before = out_count;
  transfer_with_status(1'b0, ADDR_FRAMES_OUT, 0, value, err);
  expect_same_cycle("FRAMES_OUT read with a status beat", done_q[done_q.size()-1].t_status);
  if (value != count_before) fail($sformatf("FRAMES_OUT read with a status beat: %0d, expected %0d",
                                      value, count_before));
  sink_held = 1'b0;
  wait_idle();

  // ERROR cleared with an ERR_LEN flag being set: ERR_SLOT clears, ERR_LEN stays
  expect_register("ERROR before", ADDR_ERROR, 2);
  fr = held_frame(small_code, 0, 2, 1);
  wait_held(fr);
  transfer_with_beat(fr, 1'b1, ADDR_ERROR, 3, value, err);
  expect_same_cycle("ERROR clear with ERR_LEN set", fr.t_last);
  expect_response("ERROR clear with ERR_LEN set", err, 1'b0);
  wait_idle();
  expect_register("ERROR after a clear with ERR_LEN set", ADDR_ERROR, 1);

  // the same flag, set and cleared in one cycle
  fr = held_frame(small_code, 0, 2, 1);
  wait_held(fr);
  transfer_with_beat(fr, 1'b1, ADDR_ERROR, 1, value, err);
  expect_same_cycle("ERROR clear of the flag being set", fr.t_last);
  wait_idle();
  expect_register("ERROR after a clear of the flag being set", ADDR_ERROR, 1);

  // ERR_SLOT set with both flags cleared, FRAMES_IN read with a tlast
  reg_write(ADDR_ERROR, 3);
  reg_write(slot_addr(1, SLOT_CTRL), 0);
  fr = held_frame(small_code, 1, beats, beats - 1);
  wait_held(fr);
  transfer_with_beat(fr, 1'b1, ADDR_ERROR, 3, value, err);
  expect_same_cycle("ERROR clear with ERR_SLOT set", fr.t_last);
  wait_idle();
  expect_register("ERROR after a clear with ERR_SLOT set", ADDR_ERROR, 2);
  count_before = start_count;
  fr = held_frame(small_code, 0, beats, beats - 1);
  wait_held(fr);
  transfer_with_beat(fr, 1'b0, ADDR_FRAMES_IN, 0, value, err);
  expect_same_cycle("FRAMES_IN read with a tlast", fr.t_last);
  if (value != count_before) fail($sformatf("FRAMES_IN read with a tlast: %0d, expected %0d",
                                      value, count_before));
  wait_idle();
endtask

// reads carry write data and refused writes carry legal values; nothing may change
int quiet_shift[2][4][32];
int quiet_mult[2][N_CAP];

task automatic quiet_read(input string name, input int addr, input int want, input int wdata);
  int value;
  bit err;
  apb_read_carrying(addr, wdata, value, err);
  if (err || value != want) begin
    fail($sformatf("read %s at 0x%04h: 0x%0h PSLVERR %0d, expected 0x%0h", name, addr, value,
                   err, want));
  end
endtask

task automatic quiet_refused(input string name, input int addr, input int data,
                             input logic [3:0] strb);
  bit err;
  apb_write_strb(addr, data, strb, err);
  if (!err) begin
    fail($sformatf("write %s at 0x%04h data=0x%0h strb=%h accepted, expected PSLVERR", name, addr,
                   data, strb));
  end
endtask

task automatic quiet_readback();
  check_registers();
  for (int slot = 0; slot < 2; slot++) begin
    for (int b = 0; b < 4; b++) begin
      for (int j = 0; j < int'(NB_MAX); j++) begin
        quiet_read("SHIFT", shift_addr(slot, b, j), quiet_shift[slot][b][j], 0);
      end
    end
    for (int n = 0; n < int'(N_MAX); n++) begin
      quiet_read("MULT", mult_addr(slot, n), quiet_mult[slot][n], 0);
    end
  end
endtask

task automatic test_apbquiet();
  int small_code;
  int nb;
  int mb;
  int other;
  int globals[9];
  int count_before;
  small_code = load_code("small");
  nb = dv_code_param(small_code, CODE_NB);
  mb = dv_code_param(small_code, CODE_MB);

  // every table entry of both slots, then the small code on slot 0
  for (int slot = 0; slot < 2; slot++) begin
    for (int b = 0; b < 4; b++) begin
      for (int j = 0; j < int'(NB_MAX); j++) begin
        quiet_shift[slot][b][j] = dv_rand(int'(Z));
        reg_write(shift_addr(slot, b, j), quiet_shift[slot][b][j]);
      end
    end
    for (int n = 0; n < int'(N_MAX); n++) begin
      quiet_mult[slot][n] = 1 + dv_rand(int'(Q) - 1);
      reg_write(mult_addr(slot, n), quiet_mult[slot][n]);
    end
  end
  configure_slot(0, small_code);
  for (int b = 0; b < mb; b++) begin
    for (int j = 0; j < nb; j++) quiet_shift[0][b][j] = dv_code_shift(small_code, b, j);
  end
  for (int n = 0; n < nb * int'(Z); n++) quiet_mult[0][n] = dv_code_mult(small_code, n);
  reg_write(slot_addr(1, SLOT_GEOM), 5 | (int'(MB_MIN) << 8));
  reg_write(slot_addr(1, SLOT_RECOVER), 6);
  write_limits(5, int'(Z) + 3);

  // nonzero counters and both ERROR flags
  send_batch(small_code, 0, KIND_CLEAN, 0, 2);
  send_length(small_code, 0, KIND_CLEAN, 0, 3);
  send_length(small_code, 1, KIND_CLEAN, 0, code_of_slot_beats(1));
  wait_idle();
  count_before = apb_back_to_back;
  quiet_readback();

  // global registers
  globals = '{ADDR_ID, ADDR_PARAM, ADDR_IMAX, ADDR_TAU, ADDR_ERROR, ADDR_FRAMES_IN, ADDR_FRAMES_OUT,
              ADDR_FRAMES_CONV, ADDR_FRAMES_ERR};
  foreach (globals[i]) begin
    int want;
    int data;
    reg_read(globals[i], want);
    data = (globals[i] == ADDR_IMAX) ? 1 + imax_reg % 15 :
        (globals[i] == ADDR_TAU) ? 1 + tau_reg % int'(M_MAX) :
        (globals[i] == ADDR_ERROR) ? 3 : 1;
    quiet_read("global", globals[i], want, data);
    quiet_refused("strobe low", globals[i], data, 4'he);
    quiet_refused("strobe low", globals[i], data, 4'h7);
    quiet_refused("no strobe", globals[i], data, 4'h0);
    quiet_read("global", globals[i], want, ~data);
  end
  quiet_refused("RO ID", ADDR_ID, 0, 4'hf);
  quiet_refused("RO PARAM", ADDR_PARAM, 0, 4'hf);
  quiet_refused("RO FRAMES_IN", ADDR_FRAMES_IN, 0, 4'hf);
  quiet_refused("RO FRAMES_OUT", ADDR_FRAMES_OUT, 0, 4'hf);
  quiet_refused("RO FRAMES_CONV", ADDR_FRAMES_CONV, 0, 4'hf);
  quiet_refused("RO FRAMES_ERR", ADDR_FRAMES_ERR, 0, 4'hf);
  quiet_refused("IMAX 0", ADDR_IMAX, 0, 4'hf);
  quiet_refused("IMAX 16", ADDR_IMAX, 16, 4'hf);
  quiet_refused("IMAX reserved", ADDR_IMAX, 'h10 | (1 + imax_reg % 15), 4'hf);
  quiet_refused("TAU 0", ADDR_TAU, 0, 4'hf);
  quiet_refused("TAU over M max", ADDR_TAU, int'(M_MAX) + 1, 4'hf);
  quiet_refused("TAU reserved", ADDR_TAU, 'h1_0000 | 1, 4'hf);
  quiet_refused("ERROR reserved", ADDR_ERROR, 'h7, 4'hf);
  quiet_refused("unmapped", ADDR_FRAMES_ERR + 4, 1, 4'hf);
  quiet_refused("unmapped", SLOT_BASE - 4, 1, 4'hf);

  // slot registers: VALID slot 0, slot 1 not VALID
  other = 4 | (int'(MB_MAX) << 8);
  quiet_read("CTRL[0]", slot_addr(0, SLOT_CTRL), 1, 0);
  quiet_read("CTRL[1]", slot_addr(1, SLOT_CTRL), 0, 1);
  quiet_refused("CTRL[0] 0 strobe low", slot_addr(0, SLOT_CTRL), 0, 4'he);
  quiet_refused("CTRL[0] 1 while VALID", slot_addr(0, SLOT_CTRL), 1, 4'hf);
  quiet_refused("CTRL[0] reserved", slot_addr(0, SLOT_CTRL), 'h100, 4'hf);
  quiet_refused("CTRL[1] 1 strobe low", slot_addr(1, SLOT_CTRL), 1, 4'hb);
  quiet_refused("CTRL[1] reserved", slot_addr(1, SLOT_CTRL), 'h3, 4'hf);
  quiet_refused("CTRL[1] BUSY", slot_addr(1, SLOT_CTRL), 'h101, 4'hf);
  quiet_read("GEOM[0]", slot_addr(0, SLOT_GEOM), code_geom(small_code), other);
  quiet_read("GEOM[1]", slot_addr(1, SLOT_GEOM), 5 | (int'(MB_MIN) << 8), other);
  quiet_refused("GEOM[0] while VALID", slot_addr(0, SLOT_GEOM), other, 4'hf);
  quiet_refused("GEOM[1] strobe low", slot_addr(1, SLOT_GEOM), other, 4'hd);
  quiet_refused("GEOM[1] Nb high", slot_addr(1, SLOT_GEOM), (int'(NB_MAX) + 1) | (int'(MB_MAX) << 8),
                4'hf);
  quiet_refused("GEOM[1] reserved", slot_addr(1, SLOT_GEOM), other | 'h800, 4'hf);
  quiet_read("RECOVER[0]", slot_addr(0, SLOT_RECOVER), dv_code_param(small_code, CODE_RECOVER), 5);
  quiet_read("RECOVER[1]", slot_addr(1, SLOT_RECOVER), 6, 1);
  quiet_refused("RECOVER[0] while VALID", slot_addr(0, SLOT_RECOVER),
                (dv_code_param(small_code, CODE_RECOVER) + 1) % 8, 4'hf);
  quiet_refused("RECOVER[1] strobe low", slot_addr(1, SLOT_RECOVER), 1, 4'he);
  quiet_refused("RECOVER[1] reserved", slot_addr(1, SLOT_RECOVER), 'h10 | 1, 4'hf);
  for (int slot = 0; slot < 2; slot++) begin
    for (int b = 0; b < 4; b++) begin
      for (int j = 0; j < 32; j++) begin
        other = (quiet_shift[slot][b][j % int'(NB_MAX)] + 1) % int'(Z);
        if (j >= int'(NB_MAX)) begin
          quiet_refused("SHIFT unmapped", shift_addr(slot, b, j), other, 4'hf);
          continue;
        end
        quiet_read("SHIFT", shift_addr(slot, b, j), quiet_shift[slot][b][j], other);
        if (slot == 0) quiet_refused("SHIFT while VALID", shift_addr(slot, b, j), other, 4'hf);
        quiet_refused("SHIFT strobe low", shift_addr(slot, b, j), other, 4'h7);
        quiet_refused("SHIFT Z", shift_addr(slot, b, j), int'(Z), 4'hf);
      end
    end
    for (int n = 0; n < 1024; n++) begin
      other = quiet_mult[slot][n % int'(N_MAX)] % (int'(Q) - 1) + 1;
      if (n >= int'(N_MAX)) begin
        if (n % 8 == 0) quiet_refused("MULT unmapped", mult_addr(slot, n), other, 4'hf);
        continue;
      end
      quiet_read("MULT", mult_addr(slot, n), quiet_mult[slot][n], other);
      if (slot == 0) quiet_refused("MULT while VALID", mult_addr(slot, n), other, 4'hf);
      quiet_refused("MULT strobe low", mult_addr(slot, n), other, 4'he);
      quiet_refused("MULT 0", mult_addr(slot, n), 0, 4'hf);
    end
  end

  // everything read back
  quiet_readback();
  $display("RESULT %s back-to-back transfers: %0d", test_name, apb_back_to_back - count_before);
  if (apb_back_to_back == count_before) fail("test setup: no back-to-back APB transfers");
endtask

// frames for the termination rule at TAU < M, picked from model probes at tau = M
localparam int TAU_STOP_FAILING = 0;
localparam int TAU_ONE_SHORT = 1;
localparam int TAU_EARLY_RUN = 2;
localparam int TAU_THETA_ONLY = 3;
localparam int TAU_CASES = 4;

int tau_case_seed[TAU_CASES];
int tau_case_ebn0[TAU_CASES];
int tau_case_value[TAU_CASES];

// first layer from Z - 1 on whose run reaches tau, or -1; which 0 the rule, 1 theta alone
function automatic int run_stop(int handle, int layers, int tau, int which);
  for (int t = int'(Z) - 1; t < layers; t++) begin
    if (dv_model_run(handle, t, which) >= tau) return t;
  end
  return -1;
endfunction

// syndrome of the model decisions of a fresh decode at imax and tau
function automatic int decode_syndrome(int code, int ebn0, int frame_seed, int imax, int tau,
                                       output int term, output int converged);
  int id;
  int handle;
  int iters;
  int dec[N_CAP];
  int syndrome;
  id = dv_frame_new(code, KIND_AWGN, ebn0, frame_seed);
  handle = dv_frame_decode(id, 0, imax, tau, dv_code_param(code, CODE_RECOVER));
  dv_model_result(handle, dec, term, iters, converged);
  syndrome = dv_frame_syndrome(id, dec);
  dv_frame_free(id);
  return syndrome;
endfunction

task automatic search_tau_frames(input int code, input int imax);
  int ebn0[4];
  int nb;
  int mb;
  int m;
  int id;
  int handle;
  int layers;
  int term;
  int iters;
  int converged;
  int dec[N_CAP];
  int best;
  int early;
  int probes;
  int found;
  int stop_term;
  int stop_converged;
  nb = dv_code_param(code, CODE_NB);
  mb = dv_code_param(code, CODE_MB);
  m = mb * int'(Z);
  ebn0 = (Q == 32) ? '{3500, 3750, 4000, 3250} : '{1000, 1250, 1500, 2000};
  foreach (tau_case_seed[c]) tau_case_seed[c] = -1;
  probes = 0;
  for (int s = 1; s <= 200; s++) begin
    found = 0;
    foreach (tau_case_seed[c]) found += tau_case_seed[c] >= 0;
    if (found == TAU_CASES) break;
    foreach (ebn0[e]) begin
      id = dv_frame_new(code, KIND_AWGN, ebn0[e], s);
      handle = dv_frame_decode(id, 0, imax, m, dv_code_param(code, CODE_RECOVER));
      probes++;
      layers = dv_model_scan(handle, nb, int'(Z), mb);
      dv_model_result(handle, dec, term, iters, converged);
      best = 0;
      early = 0;
      for (int t = 0; t < layers; t++) begin
        if (t >= int'(Z) - 1 && dv_model_run(handle, t, 0) > best) best = dv_model_run(handle, t, 0);
        if (t < int'(Z) - 1 && dv_model_run(handle, t, 0) > early) early = dv_model_run(handle, t, 0);
      end

      // stopped by the counter on decisions that fail a check
      if (tau_case_seed[TAU_STOP_FAILING] < 0 && best >= 2 && best < m) begin
        if (decode_syndrome(code, ebn0[e], s, imax, best, stop_term, stop_converged) > 0
            && stop_converged != 0) begin
          tau_case_seed[TAU_STOP_FAILING] = s;
          tau_case_ebn0[TAU_STOP_FAILING] = ebn0[e];
          tau_case_value[TAU_STOP_FAILING] = best;
        end
      end

      // longest run one short of tau, all Imax iterations
      if (tau_case_seed[TAU_ONE_SHORT] < 0 && converged == 0 && best >= 2 && best <= m - 2) begin
        if (decode_syndrome(code, ebn0[e], s, imax, best + 1, stop_term, stop_converged) > 0
            && stop_converged == 0) begin
          tau_case_seed[TAU_ONE_SHORT] = s;
          tau_case_ebn0[TAU_ONE_SHORT] = ebn0[e];
          tau_case_value[TAU_ONE_SHORT] = best + 1;
        end
      end

      // tau reached before layer Z - 1 and lost on it
      if (tau_case_seed[TAU_EARLY_RUN] < 0 && early >= 2 && dv_model_run(handle, int'(Z) - 1, 0
          ) < early) begin
        tau_case_seed[TAU_EARLY_RUN] = s;
        tau_case_ebn0[TAU_EARLY_RUN] = ebn0[e];
        tau_case_value[TAU_EARLY_RUN] = early;
      end

      // theta alone reaches tau before the rule does
      if (tau_case_seed[TAU_THETA_ONLY] < 0) begin
        for (int tau = m - 1; tau >= 2; tau--) begin
          int theta_stop;
          int rule_stop;
          theta_stop = run_stop(handle, layers, tau, 1);
          rule_stop  = run_stop(handle, layers, tau, 0);
          if (theta_stop >= 0 && (rule_stop < 0 || theta_stop < rule_stop)) begin
            tau_case_seed[TAU_THETA_ONLY] = s;
            tau_case_ebn0[TAU_THETA_ONLY] = ebn0[e];
            tau_case_value[TAU_THETA_ONLY] = tau;
            break;
          end
        end
      end
      dv_frame_free(id);
    end
  end
  $display("RESULT %s search: %0d probes, seed, Eb/N0 and TAU of each case: %0d %0d %0d, %0d %0d %0d, %0d %0d %0d, %0d %0d %0d",
           test_name, probes, tau_case_seed[0], tau_case_ebn0[0], tau_case_value[0],
           tau_case_seed[1], tau_case_ebn0[1], tau_case_value[1], tau_case_seed[2],
           tau_case_ebn0[2], tau_case_value[2], tau_case_seed[3], tau_case_ebn0[3],
           tau_case_value[3]);
endtask

// stop layer and convergence by the termination rule, from a fresh decode's scanned runs;
// the model's own stop must agree
function automatic void rule_expectation(int code, int ebn0, int frame_seed, int imax, int tau,
                                         output int term, output int converged,
                                         output int twin_id);
  int handle;
  int layers;
  int model_term;
  int model_iters;
  int model_converged;
  int dec[N_CAP];
  int m;
  int stop;
  m = dv_code_param(code, CODE_MB) * int'(Z);
  twin_id = dv_frame_new(code, KIND_AWGN, ebn0, frame_seed);
  handle = dv_frame_decode(twin_id, 0, imax, tau, dv_code_param(code, CODE_RECOVER));
  layers = dv_model_scan(handle, dv_code_param(code, CODE_NB), int'(Z), dv_code_param(
                         code, CODE_MB));
  dv_model_result(handle, dec, model_term, model_iters, model_converged);
  stop = run_stop(handle, layers, (tau < m) ? tau : m, 0);
  term = (stop >= 0) ? stop : imax * m - 1;
  converged = stop >= 0;
  if (model_term != term || model_converged != converged) begin
    fail($sformatf(
         "model stop at TAU %0d: layer %0d converged %0d, the rule on its runs gives layer %0d converged %0d",
         tau,
         model_term,
         model_converged,
         term,
         converged
         ));
  end
endfunction

// noisy frames at TAU < M that do not converge, one a case, back to back with backpressure
task automatic test_tausmall();
  int small_code;
  int full_code;
  int imax;
  int m;
  int names_found;
  string names[TAU_CASES];
  tb_frame frames[TAU_CASES];
  int twins[TAU_CASES];
  int want_term[TAU_CASES];
  int want_converged[TAU_CASES];
  int conv_frames;
  int syndrome;
  tb_frame junk;
  small_code = load_code("small");
  full_code = load_code("full");
  imax = 6;
  m = dv_code_param(small_code, CODE_MB) * int'(Z);
  names = '{"stop on a failing check", "run one short of tau", "run lost on layer Z - 1",
            "theta alone would stop"};
  search_tau_frames(small_code, imax);
  configure_slot(0, small_code);
  configure_slot(1, full_code);
  src_gap_pct = 10;
  sink_ready_pct = 50;
  names_found = 0;
  for (int c = 0; c < TAU_CASES; c++) begin
    frames[c] = null;
    twins[c] = -1;
    if (tau_case_seed[c] < 0) begin
      fail($sformatf("bounded model search found no frame for the case: %s", names[c]));
      continue;
    end
    names_found++;
    rule_expectation(small_code, tau_case_ebn0[c], tau_case_seed[c], imax, tau_case_value[c],
                     want_term[c], want_converged[c], twins[c]);
    write_limits(imax, tau_case_value[c]);
    frames[c] = new_frame_seed(small_code, 0, KIND_AWGN, tau_case_ebn0[c], tau_case_seed[c]);
    send(frames[c]);
    wait_sent();
  end

  // widest ITERS and LAYER, then a few failing frames of the full code at a small TAU
  write_limits(15, dv_code_param(full_code, CODE_MB) * int'(Z) - 1);
  junk = new_frame(full_code, 1, KIND_JUNK, 0);
  send(junk);
  wait_sent();
  write_limits(8, 3);
  send_batch(full_code, 1, KIND_AWGN, (Q == 32) ? 3000 : 1000, 3);
  wait_idle();

  // status at the ports against the rule, and the checks left failing
  for (int c = 0; c < TAU_CASES; c++) begin
    if (frames[c] == null) continue;
    if (!frames[c].done || !frames[c].decoded) begin
      fail($sformatf("%s: frame %0d not decoded", names[c], frames[c].index));
      continue;
    end
    if (frames[c].term_layer != want_term[c] || frames[c].converged != want_converged[c]
        || frames[c].iters != want_term[c] / m + 1) begin
      fail($sformatf(
           "%s: frame %0d LAYER %0d CONVERGED %0d ITERS %0d, the rule gives %0d %0d %0d",
           names[c],
           frames[c].index,
           frames[c].term_layer,
           frames[c].converged,
           frames[c].iters,
           want_term[c],
           want_converged[c],
           want_term[c] / m + 1
           ));
    end
    syndrome = dv_frame_syndrome(twins[c], frames[c].rx_dec);
    dv_frame_free(twins[c]);
    $display("RESULT %s %s: frame %0d TAU %0d stop layer %0d converged %0d, %0d checks failing",
             test_name, names[c], frames[c].index, frames[c].tau, frames[c].term_layer,
             frames[c].converged, syndrome);
    if ((c == TAU_STOP_FAILING || c == TAU_ONE_SHORT) && syndrome <= 0) begin
      fail($sformatf("test setup: %s: frame %0d decisions fail no check", names[c],
                     frames[c].index));
    end
  end
  if (frames[TAU_STOP_FAILING] != null && frames[TAU_STOP_FAILING].converged != 1) begin
    fail("frame stopped on a failing check is not CONVERGED");
  end
  if (frames[TAU_ONE_SHORT] != null && frames[TAU_ONE_SHORT].term_layer != imax * m - 1) begin
    fail("frame one layer short of tau stopped before the last layer at Imax");
  end
  if (junk.iters != 15 || junk.converged != 0) begin
    fail($sformatf("test setup: channel junk at Imax 15: ITERS %0d CONVERGED %0d", junk.iters,
                   junk.converged));
  end
  conv_frames = 0;
  foreach (done_q[i]) conv_frames += done_q[i].decoded && done_q[i].converged != 0;
  expect_register("FRAMES_CONV", ADDR_FRAMES_CONV, conv_frames);
  if (names_found != TAU_CASES) fail($sformatf("%0d of %0d cases found", names_found, TAU_CASES));
  write_limits(int'(IMAX_DEFAULT), int'(TAU_DEFAULT));
endtask

// counter reads in the cycle a status beat counts return the old value
task automatic test_countread();
  int small_code;
  int value;
  int count_before;
  bit err;
  tb_frame fr;
  small_code = load_code("small");
  configure_slot(0, small_code);
  src_gap_pct = 0;

  // FRAMES_CONV with a converged frame
  sink_held = 1'b1;
  sink_pulse_at = -1;
  fr = new_frame(small_code, 0, KIND_CLEAN, 0);
  send(fr);
  step_to_status();
  count_before = conv_count;
  transfer_with_status(1'b0, ADDR_FRAMES_CONV, 0, value, err);
  expect_same_cycle("FRAMES_CONV read with a converged status beat", fr.t_status);
  if (fr.converged == 0) fail("test setup: noiseless frame not converged");
  if (value != count_before) begin
    fail($sformatf("FRAMES_CONV read with a converged status beat: %0d, expected %0d", value,
                   count_before));
  end
  sink_held = 1'b0;
  wait_idle();
  expect_register("FRAMES_CONV after the status beat", ADDR_FRAMES_CONV, count_before + 1);

  // FRAMES_ERR with an error frame
  sink_held = 1'b1;
  sink_pulse_at = -1;
  fr = new_frame(small_code, 0, KIND_CLEAN, 0);
  fr.send_beats = 2;
  send(fr);
  step_to_status();
  count_before = err_count;
  transfer_with_status(1'b0, ADDR_FRAMES_ERR, 0, value, err);
  expect_same_cycle("FRAMES_ERR read with an error status beat", fr.t_status);
  if (!fr.err_len) fail("test setup: two-beat frame without ERR_LEN");
  if (value != count_before) begin
    fail($sformatf("FRAMES_ERR read with an error status beat: %0d, expected %0d", value,
                   count_before));
  end
  sink_held = 1'b0;
  wait_idle();
  expect_register("FRAMES_ERR after the status beat", ADDR_FRAMES_ERR, count_before + 1);
endtask

// GEOM written during a frame on a slot that is not VALID; the frame keeps the beat count of
// its first beat
task automatic test_geomlate();
  int small_code;
  int full_code;
  int small_beats;
  int full_beats;
  tb_frame fr;
  small_code = load_code("small");
  full_code = load_code("full");
  small_beats = dv_code_param(small_code, CODE_BEATS);
  full_beats = dv_code_param(full_code, CODE_BEATS);
  configure_slot(0, small_code);
  reg_write(slot_addr(1, SLOT_GEOM), code_geom(small_code));
  src_gap_pct = 0;
  sink_ready_pct = 60;

  // tlast on the first beat's count: ERR_SLOT alone
  fr = held_frame(small_code, 1, small_beats, 3);
  wait_held(fr);
  reg_write(slot_addr(1, SLOT_GEOM), code_geom(full_code));
  fr.hold_until = cycle;
  wait_idle();
  if (!fr.err_slot || fr.err_len) begin
    fail($sformatf("frame on the old count: ERR_SLOT %0d ERR_LEN %0d, expected 1 0", fr.err_slot,
                   fr.err_len));
  end

  // tlast on the new count: ERR_LEN and ERR_SLOT
  fr = held_frame(small_code, 1, small_beats, 3);
  wait_held(fr);
  reg_write(slot_addr(1, SLOT_GEOM), code_geom(small_code));
  fr.hold_until = cycle;
  wait_idle();
  if (!fr.err_slot || !fr.err_len) begin
    fail($sformatf("frame on the new count: ERR_SLOT %0d ERR_LEN %0d, expected 1 1", fr.err_slot,
                   fr.err_len));
  end

  // the same with a write before the last beat, and a good frame behind
  reg_write(slot_addr(1, SLOT_GEOM), code_geom(full_code));
  fr = held_frame(full_code, 1, full_beats, full_beats - 1);
  wait_held(fr);
  reg_write(slot_addr(1, SLOT_GEOM), code_geom(small_code));
  fr.hold_until = cycle;
  send_batch(small_code, 0, KIND_AWGN, (Q == 32) ? 3500 : 1250, 1);
  wait_idle();
  if (!fr.err_slot || fr.err_len) begin
    fail($sformatf("full-length frame: ERR_SLOT %0d ERR_LEN %0d, expected 1 0", fr.err_slot,
                   fr.err_len));
  end
  expect_register("GEOM[1] at the end", slot_addr(1, SLOT_GEOM), code_geom(small_code));
endtask

// inputs that the decoder ignores: tuser after the first beat, gf32 padding bits, pprot and
// paddr bits 1:0
task automatic test_ignored();
  int small_code;
  int full_code;
  int small_beats;
  tb_frame clean_q[$];
  tb_frame limit_q[$];
  tb_frame fr;
  small_code = load_code("small");
  full_code = load_code("full");
  small_beats = dv_code_param(small_code, CODE_BEATS);
  apb_prot_junk = 1'b1;
  configure_slot(0, full_code);
  configure_slot(1, small_code);
  src_tuser_flip = 1'b1;
  src_pad_junk = 1'b1;
  src_gap_pct = 10;
  sink_ready_pct = 70;

  // later beats carry the other slot
  clean_q.push_back(new_frame(full_code, 0, KIND_CLEAN, 0));
  clean_q.push_back(new_frame(small_code, 1, KIND_CLEAN, 0));
  foreach (clean_q[i]) send(clean_q[i]);
  send_batch(small_code, 1, KIND_AWGN, (Q == 32) ? 3500 : 1250, 2);
  send_batch(full_code, 0, KIND_AWGN, (Q == 32) ? 4000 : 1250, 1);
  fr = new_frame(full_code, 0, KIND_ZERO, 0);
  clean_q.push_back(fr);
  send(fr);
  wait_sent();

  // slot 1 not VALID: ERR_SLOT whatever the later beats say
  reg_write(slot_addr(1, SLOT_CTRL), 0);
  fr = new_frame(small_code, 1, KIND_CLEAN, 0);
  send(fr);
  clean_q.push_back(new_frame(full_code, 0, KIND_CLEAN, 0));
  send(clean_q[clean_q.size()-1]);
  wait_idle();
  if (!fr.err_slot || fr.err_len) begin
    fail($sformatf("frame on the slot that is not VALID: ERR_SLOT %0d ERR_LEN %0d, expected 1 0",
                   fr.err_slot, fr.err_len));
  end
  foreach (clean_q[i]) begin
    if (!clean_q[i].decoded) fail($sformatf("noiseless frame %0d not decoded", clean_q[i].index));
    check_noiseless(clean_q[i]);
  end

  // registers through byte addresses
  reg_write(ADDR_IMAX | 3, 5);
  expect_register("IMAX at byte 1", ADDR_IMAX | 1, 5);
  expect_register("IMAX", ADDR_IMAX, 5);
  reg_write(ADDR_TAU | 2, int'(Z) + 17);
  expect_register("TAU at byte 3", ADDR_TAU | 3, int'(Z) + 17);
  expect_register("ID at byte 2", 'h2, {24'h464b01, VARIANT_CODE});
  reg_write(slot_addr(1, SLOT_GEOM) | 1, code_geom(full_code));
  expect_register("GEOM[1] at byte 2", slot_addr(1, SLOT_GEOM) | 2, code_geom(full_code));
  reg_write(shift_addr(1, 2, 3) | 3, 7);
  expect_register("SHIFT[1][2][3]", shift_addr(1, 2, 3), 7);
  for (int i = 0; i < 2; i++) begin
    limit_q.push_back(new_frame(full_code, 0, KIND_AWGN, (Q == 32) ? 3500 : 1000));
    send(limit_q[i]);
  end
  send_length(full_code, 1, KIND_CLEAN, 0, code_of_slot_beats(1));
  wait_idle();
  foreach (limit_q[i]) begin
    if (limit_q[i].imax != 5 || limit_q[i].tau != int'(Z) + 17) begin
      fail($sformatf("test setup: frame %0d sampled IMAX %0d TAU %0d", limit_q[i].index,
                     limit_q[i].imax, limit_q[i].tau));
    end
  end
  src_tuser_flip = 1'b0;
  src_pad_junk = 1'b0;
  write_limits(int'(IMAX_DEFAULT), int'(TAU_DEFAULT));
  apb_prot_junk = 1'b0;
endtask

// an access phase in the second cycle after rst_n rises, which must see no wait state
task automatic test_resetwait();
  int waits;
  int expected_waits;
  int value;
  bit completed;
  int small_code;
  small_code = load_code("small");
  configure_slot(0, small_code);
  write_limits(5, int'(Z) + 2);
  apb_reset_strict = 1'b1;

  // a read set up in the cycle in which rst_n rises waits for the ports to
  // open, and one set up in the last closed cycle completes at once
  for (int round = 0; round < 2; round++) begin
    int setup_cycle;
    setup_cycle = (round == 0) ? 1 : RESET_CLOSED_CYCLES;
    expected_waits = RESET_CLOSED_CYCLES - setup_cycle;
    apb_align();
    #(CLK_HALF_PS) rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (setup_cycle - 1) @(posedge clk);

    #1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = APB_ADDR_W'(ADDR_IMAX);
    pstrb = 4'h0;
    @(posedge clk);
    #1 penable = 1'b1;
    waits = 0;
    @(posedge clk);
    while (!pready && waits < 8) begin
      waits++;
      @(posedge clk);
    end
    value = prdata;
    completed = pready;
    #1;
    psel = 1'b0;
    penable = 1'b0;
    if (!completed) begin
      fail($sformatf("read set up in cycle %0d after rst_n rose never completed", setup_cycle));
    end
    if (waits != expected_waits) begin
      fail($sformatf("read set up in cycle %0d after rst_n rose: %0d wait states, expected %0d",
                     setup_cycle, waits, expected_waits));
    end
    if (value != int'(IMAX_DEFAULT)) begin
      fail($sformatf("IMAX read after reset: %0d, expected %0d", value, IMAX_DEFAULT));
    end
    @(posedge clk);
  end
  apb_reset_strict = 1'b0;

  // the block decodes after the reset
  revalidate_slot(0, small_code);
  send_batch(small_code, 0, KIND_CLEAN, 0, 1);
  wait_idle();
  foreach (done_q[i]) check_noiseless(done_q[i]);
endtask

// a GEOM write whose access phase is the given number of cycles after the accepted first beat
// of a held frame
task automatic geom_with_first_beat(input tb_frame fr, input int geom, input int delta,
                                    output bit err);
  int unused;
  int base;
  base = in_count;
  wait_held(fr);
  @(posedge clk);
  fr.hold_until = cycle + 1 + (delta < 0 ? -delta : 0);
  if (delta > 0) repeat (delta) @(posedge clk);
  apb_transfer(1'b1, slot_addr(fr.slot, SLOT_GEOM), geom, 4'hf, unused, err);
  while (in_count == base) @(posedge clk);
  if (apb_last_cycle - fr.t_first != delta) begin
    fail($sformatf("test setup: GEOM access phase in cycle %0d, first beat in cycle %0d",
                   apb_last_cycle, fr.t_first));
  end
endtask

// GEOM written in the cycle of a first beat on a slot that is not VALID, and one cycle
// before and after; the beat sees GEOM as it was before the write
task automatic test_geomfirst();
  int small_code;
  int full_code;
  int old_code;
  int new_code;
  int want_len;
  bit err;
  tb_frame fr;
  tb_frame next;
  small_code = load_code("small");
  full_code = load_code("full");
  configure_slot(0, small_code);
  src_gap_pct = 0;

  for (int longer = 0; longer < 2; longer++) begin
    for (int delta = -1; delta <= 1; delta++) begin
      old_code = longer != 0 ? small_code : full_code;
      new_code = longer != 0 ? full_code : small_code;
      reg_write(slot_addr(1, SLOT_GEOM), code_geom(old_code));
      reg_write(ADDR_ERROR, 3);
      sink_ready_pct = 100;
      fr = held_frame(old_code, 1, dv_code_param(old_code, CODE_BEATS), 0);
      geom_with_first_beat(fr, code_geom(new_code), delta, err);
      expect_response($sformatf("GEOM write %0d cycles after a first beat", delta), err, 1'b0);

      // a good frame and one on the new count behind it, into a slow sink
      sink_ready_pct = 40;
      send(new_frame(small_code, 0, KIND_AWGN, (Q == 32) ? 3500 : 1250));
      next = new_frame(new_code, 1, KIND_CLEAN, 0);
      next.send_beats = dv_code_param(new_code, CODE_BEATS);
      send(next);
      send(new_frame(small_code, 0, KIND_CLEAN, 0));
      wait_idle();

      want_len = delta < 0;
      if (!fr.done || !fr.err_slot || fr.err_len != want_len) begin
        fail($sformatf(
             "GEOM write %0d cycles after a first beat: ERR_SLOT %0d ERR_LEN %0d, expected 1 %0d",
             delta, fr.err_slot, fr.err_len, want_len));
      end
      if (!next.done || !next.err_slot || next.err_len) begin
        fail($sformatf("frame on the new GEOM: ERR_SLOT %0d ERR_LEN %0d, expected 1 0",
                       next.err_slot, next.err_len));
      end
      expect_register("ERROR after a GEOM write with a first beat", ADDR_ERROR, 2 | want_len);
      expect_register("GEOM after a write with a first beat", slot_addr(1, SLOT_GEOM),
                      code_geom(new_code));
    end
  end

  // the slot decodes on the last GEOM once loaded
  sink_ready_pct = 60;
  configure_slot(1, full_code);
  send_batch(full_code, 1, KIND_AWGN, (Q == 32) ? 4000 : 1250, 2);
  send_batch(small_code, 0, KIND_CLEAN, 0, 1);
  wait_idle();
endtask

// every SHIFT entry of a slot read back for the testbench's latency formula, and the table
// entries found out of range
task automatic read_slot_tables(input int slot, input int nb, output int shifts_high,
                                output int mults_zero);
  int value;
  shifts_high = 0;
  mults_zero = 0;
  for (int b = 0; b < int'(MB_MAX); b++) begin
    for (int j = 0; j < int'(NB_MAX); j++) begin
      reg_read(shift_addr(slot, b, j), value);
      slot_shift[slot][b][j] = value;
      shifts_high += j < nb && value >= int'(Z);
    end
  end
  for (int n = 0; n < nb * int'(Z); n++) begin
    reg_read(mult_addr(slot, n), value);
    mults_zero += value == 0;
  end
endtask

// good frames on slot 0 around frames from slot 1, whose tables are partly unknown
task automatic frames_around_unwritten(input int good_code, input int code,
                                       inout tb_frame unknown_frames[$]);
  tb_frame fr;
  for (int i = 0; i < 2; i++) begin
    send(new_frame(good_code, 0, KIND_AWGN, (Q == 32) ? 3000 : 1000));
    fr = new_frame(code, 1, KIND_AWGN, (Q == 32) ? 4000 : 1250);
    send(fr);
    unknown_frames.push_back(fr);
  end
  send(new_frame(good_code, 0, KIND_AWGN, (Q == 32) ? 3000 : 1000));
  wait_idle();
endtask

// slot 1 loaded with every entry, and the frames from it while entries were unwritten
task automatic end_unwritten(input int good_code, input int code,
                             input tb_frame unknown_frames[$]);
  slot_undefined[1] = 1'b0;
  configure_slot(1, code);
  send_batch(code, 1, KIND_AWGN, (Q == 32) ? 4000 : 1250, 2);
  send_batch(good_code, 0, KIND_CLEAN, 0, 1);
  wait_idle();
  foreach (unknown_frames[i]) begin
    tb_frame fr;
    fr = unknown_frames[i];
    if (!fr.done || !fr.undefined) begin
      fail($sformatf("frame %0d from the slot with unwritten entries not seen as such",
                     fr.index));
    end
    $display("RESULT %s frame %0d: layers %0d, CONVERGED %0d, latency %0d", test_name, fr.index,
             fr.layers, fr.converged, fr.t_out - fr.t_last);
  end
endtask

// frames from a VALID slot with SHIFT and MULT entries never written since power-up
task automatic test_unwritten();
  int small_code;
  int full_code;
  int nb;
  int mb;
  int shifts_high;
  int mults_zero;
  tb_frame unknown_frames[$];
  small_code = load_code("small");
  full_code = load_code("full");
  nb = dv_code_param(full_code, CODE_NB);
  mb = dv_code_param(full_code, CODE_MB);
  offsets_crosscheck = 1'b1;
  configure_slot(0, small_code);
  src_gap_pct = 20;
  sink_ready_pct = 70;

  // GEOM and VALID alone
  read_slot_tables(1, nb, shifts_high, mults_zero);
  $display("RESULT %s no entry written: %0d shifts at Z or more, %0d multipliers zero",
           test_name, shifts_high, mults_zero);
  slot_undefined[1] = 1'b1;
  revalidate_slot(1, full_code);
  frames_around_unwritten(small_code, full_code, unknown_frames);

  // half of the entries written
  reg_write(slot_addr(1, SLOT_CTRL), 0);
  for (int b = 0; b < mb; b++) begin
    for (int j = 0; j < nb; j++) begin
      if ((b + j) % 2 == 0) reg_write(shift_addr(1, b, j), dv_code_shift(full_code, b, j));
    end
  end
  for (int n = 0; n < nb * int'(Z); n += 2) begin
    reg_write(mult_addr(1, n), dv_code_mult(full_code, n));
  end
  read_slot_tables(1, nb, shifts_high, mults_zero);
  $display("RESULT %s half written: %0d shifts at Z or more, %0d multipliers zero", test_name,
           shifts_high, mults_zero);
  reg_write(slot_addr(1, SLOT_CTRL), 1);
  frames_around_unwritten(small_code, full_code, unknown_frames);

  end_unwritten(small_code, full_code, unknown_frames);
endtask

// the same with every SHIFT entry written and MULT never written
task automatic test_unwrittenmult();
  int small_code;
  int full_code;
  int nb;
  int mb;
  int shifts_high;
  int mults_zero;
  tb_frame unknown_frames[$];
  small_code = load_code("small");
  full_code = load_code("full");
  nb = dv_code_param(full_code, CODE_NB);
  mb = dv_code_param(full_code, CODE_MB);
  offsets_crosscheck = 1'b1;
  configure_slot(0, small_code);
  src_gap_pct = 20;
  sink_ready_pct = 70;

  for (int b = 0; b < mb; b++) begin
    for (int j = 0; j < nb; j++) begin
      reg_write(shift_addr(1, b, j), dv_code_shift(full_code, b, j));
    end
  end
  read_slot_tables(1, nb, shifts_high, mults_zero);
  $display("RESULT %s shifts written: %0d shifts at Z or more, %0d multipliers zero", test_name,
           shifts_high, mults_zero);
  if (shifts_high != 0) fail("test setup: shift read back out of range after its write");
  slot_undefined[1] = 1'b1;
  revalidate_slot(1, full_code);
  frames_around_unwritten(small_code, full_code, unknown_frames);
  end_unwritten(small_code, full_code, unknown_frames);
endtask

// Frames from slot 0 with SHIFT[3][0] = Z, which the APB refuses and a never-written entry can
// hold. With s[2][0] = 1 the last layer of block row 2 and the first of block row 3 meet on
// symbol 0 of column block 0 once the shift is taken modulo Z, so issue stalls there.
task automatic test_shiftwrap();
  int small_code;
  int nb;
  int mb;
  int shift;
  int value;
  int shifts_high;
  int mults_zero;
  int z;
  tb_frame fr;
  tb_frame wrap_frames[$];
  z = int'(Z);
  nb = 4;
  mb = 4;
  small_code = load_code("small");
  if (dv_code_param(small_code, CODE_NB) != nb) fail("test setup: small code is not 4 blocks wide");
  offsets_crosscheck = 1'b1;
  configure_slot(1, small_code);
  reg_write(ADDR_IMAX, 8);

  // slot 0 by hand, every used entry legal but SHIFT[3][0]
  reg_write(slot_addr(0, SLOT_CTRL), 0);
  reg_write(slot_addr(0, SLOT_GEOM), nb | (mb << 8));
  reg_write(slot_addr(0, SLOT_RECOVER), 0);
  for (int b = 0; b < mb; b++) begin
    for (int j = 0; j < nb; j++) begin
      if (b == 3 && j == 0) continue;
      if (b == 2 && j == 0) begin
        shift = 1;
      end else if (b == 3) begin
        // no other lane meets the last six layers of block row 2, so lane 0 alone stalls
        shift = (slot_shift[0][2][j] + dv_rand(z - HAZARD_SPAN)) % z;
      end else begin
        shift = dv_rand(z);
      end
      slot_shift[0][b][j] = shift;
      reg_write(shift_addr(0, b, j), shift);
    end
  end
  for (int n = 0; n < nb * z; n++) begin
    reg_write(mult_addr(0, n), 1 + dv_rand(int'(Q) - 1));
  end

  // The table write path has no reset, so an entry is deposited only well after power-up,
  // when no posted write can land on it. The deposit is a change without a write, so the
  // sequencer checker is off across its edge. Verilator turns every assertion off here.
  // A netlist has no such register by name, so the test can't run on one.
`ifdef FK_TB_NETLIST
  fail("test setup: the deposit into SHIFT needs the RTL's register names");
`else
  $assertoff(0, u_dut.u_seq.u_seq_check);
  u_dut.u_seq.u_regs.shift_table[0][3][0] = addr_t'(Z);
  repeat (2) @(posedge clk);
  #1 $asserton(0, u_dut.u_seq.u_seq_check);
`endif
  reg_read(shift_addr(0, 3, 0), value);
  $display("RESULT %s SHIFT[3][0] of slot 0 reads %0d after the deposit", test_name, value);
  if (value != z) begin
    fail($sformatf("test setup: SHIFT[3][0] of slot 0 reads %0d after the deposit of %0d",
                   value, z));
  end
  read_slot_tables(0, nb, shifts_high, mults_zero);
  if (shifts_high != 1 || mults_zero != 0) begin
    fail($sformatf("test setup: slot 0 has %0d shifts at Z or more and %0d multipliers zero",
                   shifts_high, mults_zero));
  end
  slot_undefined[0] = 1'b1;
  slot_next_code[0] = small_code;
  reg_write(slot_addr(0, SLOT_CTRL), 1);

  // full input rate, sink always ready
  src_gap_pct = 0;
  sink_ready_pct = 100;
  for (int i = 0; i < 3; i++) begin
    send(new_frame(small_code, 1, KIND_AWGN, (Q == 32) ? 3000 : 1000));
    fr = new_frame(small_code, 0, KIND_JUNK, 0);
    send(fr);
    wrap_frames.push_back(fr);
  end
  send(new_frame(small_code, 1, KIND_CLEAN, 0));
  wait_idle();

  // every frame from slot 0 stalls the full span into block row 3
  foreach (wrap_frames[i]) begin
    fr = wrap_frames[i];
    if (!fr.done || !fr.undefined || fr.layers <= 3 * z) begin
      fail($sformatf("frame %0d from slot 0 did not reach block row 3 as an undefined frame",
                     fr.index));
      continue;
    end
    if (fr.offsets[3*z] - fr.offsets[3*z-1] != HAZARD_SPAN + 1) begin
      mismatch(fr, 3 * z, 0, "d_k step into block row 3", HAZARD_SPAN + 1,
               fr.offsets[3*z] - fr.offsets[3*z-1]);
    end
    $display("RESULT %s frame %0d: layers %0d, CONVERGED %0d, latency %0d", test_name, fr.index,
             fr.layers, fr.converged, fr.t_out - fr.t_last);
  end
endtask

// codes between Nb = 4 and the maximum, on both slots, with random traffic and backpressure
task automatic test_midsize();
  int mid_code;
  int mid2_code;
  int beats;
  int slot;
  int ebn0[3];
  tb_frame clean[2];
  mid_code = load_code("mid");
  mid2_code = load_code("mid2");
  beats = dv_code_param(mid_code, CODE_BEATS);
  ebn0 = (Q == 32) ? '{3000, 3500, 4000} : '{750, 1000, 1250};
  configure_slot(0, mid_code);
  configure_slot(1, mid2_code);
  src_gap_pct = 30;
  sink_ready_pct = 60;
  clean[0] = new_frame(mid_code, 0, KIND_CLEAN, 0);
  clean[1] = new_frame(mid2_code, 1, KIND_CLEAN, 0);
  send(clean[0]);
  send(clean[1]);
  foreach (ebn0[i]) begin
    for (int f = 0; f < 5; f++) begin
      slot = dv_rand(2);
      send(new_frame(slot != 0 ? mid2_code : mid_code, slot, KIND_AWGN, ebn0[i]));
    end
  end

  // beat counts of the mid-size geometry
  send_length(mid_code, 0, KIND_CLEAN, 0, beats - 1);
  send_length(mid_code, 0, KIND_CLEAN, 0, beats + 1);
  send_batch(mid2_code, 1, KIND_AWGN, ebn0[1], 2);
  wait_idle();
  foreach (clean[i]) begin
    if (!clean[i].decoded) fail($sformatf("noiseless frame %0d not decoded", clean[i].index));
    check_noiseless(clean[i]);
  end
endtask

// slot tables from a code, then RECOVER rewritten with the given offset
task automatic configure_slot_offset(input int slot, input int code, input int offset);
  configure_slot(slot, code);
  reg_write(slot_addr(slot, SLOT_CTRL), 0);
  reg_write(slot_addr(slot, SLOT_RECOVER), offset);
  reg_write(slot_addr(slot, SLOT_CTRL), 1);
endtask

// Frames of the error-rate runs on which Q' clipped at 63 for the update as well ended
// all eight iterations with every decision wrong: gf32 on its full code (the error-rate
// code) at offset 2, frames 1,889 at 4.25 dB and 904 at 4.5 dB of EBN0=4.25,4.5
// FRAMES=2000, and gf64 on the error-rate code at offset 0, the eight such frames at
// 1.5 dB of EBN0=1.0,1.25,1.5 FRAMES=2000. Q' of 7 bits for the update keeps the channel
// value in a saturated a posteriori value, and the model then decodes every one of them
// but gf32 frame 904, which ends with one wrong decision against 52 wrong channel symbols.
task automatic test_runaway();
  int code;
  int offset;
  int imax;
  int ebn0[$];
  int point[$];
  int index[$];
  int wrong_max[$];
  int channel_wanted[$];
  int channel[$];
  tb_frame sent[$];
  tb_frame fr;
  if (Q == 32) begin
    code = load_code("full");
    offset = 2;
    ebn0 = '{4250, 4500};
    point = '{0, 1};
    index = '{1889, 904};
    wrong_max = '{0, 1};
    channel_wanted = '{65, 52};
  end else begin
    code = dv_code_load("codes/r075.json");
    if (code < 0) $fatal(1, "missing code codes/r075.json");
    offset = 0;
    index = '{266, 667, 706, 732, 736, 1028, 1565, 1768};
    channel_wanted = '{126, 145, 138, 143, 145, 150, 139, 153};
    foreach (index[i]) begin
      ebn0.push_back(1500);
      point.push_back(2);
      wrong_max.push_back(0);
    end
  end
  imax = 8;
  configure_slot_offset(0, code, offset);
  write_limits(imax, dv_code_param(code, CODE_MB) * int'(Z));
  src_gap_pct = 10;
  sink_ready_pct = 80;
  foreach (index[i]) begin
    fr = new(dv_frame_fer(code, ebn0[i], 1, point[i], index[i]), code, 0);
    frame_by_id[fr.id] = fr;
    channel.push_back(dv_frame_channel_errors(fr.id));
    sent.push_back(fr);
    send(fr);
  end
  wait_idle();
  foreach (sent[i]) begin
    fr = sent[i];
    $display("RESULT %s frame=%0d ebn0=%0.2f offset=%0d channel_errors=%0d symbol_errors=%0d iterations=%0d converged=%0d",
             test_name, index[i], ebn0[i] / 1000.0, offset, channel[i], fr.rx_errors, fr.iters,
             fr.converged);
    if (!fr.decoded || !fr.done) begin
      fail($sformatf("frame %0d at %0d mdB not decoded", index[i], ebn0[i]));
      continue;
    end
    if (channel[i] != channel_wanted[i]) begin
      mismatch(fr, -1, -1, "test setup: wrong channel symbols of the error-rate frame",
               channel_wanted[i], channel[i]);
    end
    if (wrong_max[i] == 0 && fr.converged != 1) mismatch(fr, -1, -1, "model CONVERGED", 1, 0);
    if (fr.rx_errors > wrong_max[i]) begin
      mismatch(fr, -1, -1, "symbol errors against the codeword", wrong_max[i], fr.rx_errors);
    end
  end
endtask

// A frame whose model trace is the same at its own offset and at the other slot's would
// not show a decoder that took the wrong slot's offset, so the test counts such frames.
int offsets_blind;

function automatic tb_frame offset_frame(int code, int slot, frame_kind_e kind, int ebn0_mdb,
                                         int own, int other);
  tb_frame fr;
  int split;
  fr = new_frame(code, slot, kind, ebn0_mdb);
  split = dv_frame_offset_split(fr.id, int'(IMAX_DEFAULT),
                                dv_code_param(code, CODE_MB) * int'(Z), own, other);
  offsets_blind += split < 0;
  send(fr);
  return fr;
endfunction

// two slots at different nonzero recovery offsets, their frames alternating back to back,
// then slot 1 reloaded with a third offset while frames of slot 0 are in the block
task automatic test_offsets();
  int full_code;
  int mid_code;
  int codes[2];
  int offset[2];
  int ebn0[2];
  int overlaps[2];
  tb_frame sent[$];
  tb_frame fr;
  tb_frame next;
  full_code = load_code("full");
  mid_code = load_code("mid");
  codes = '{full_code, mid_code};
  // low enough that most frames decode for longer than the next frame takes to arrive
  ebn0 = (Q == 32) ? '{3750, 3000} : '{1000, 750};
  offset[0] = 1 + dv_rand(7);
  offset[1] = 1 + (offset[0] + dv_rand(6)) % 7;
  configure_slot_offset(0, full_code, offset[0]);
  configure_slot_offset(1, mid_code, offset[1]);
  src_gap_pct = 0;
  sink_ready_pct = 70;
  offsets_blind = 0;
  $display("RESULT %s offsets slot0=%0d slot1=%0d", test_name, offset[0], offset[1]);

  // alternating, one noiseless pair
  for (int f = 0; f < 6; f++) begin
    for (int slot = 0; slot < 2; slot++) begin
      sent.push_back(offset_frame(codes[slot], slot, (f == 2) ? KIND_CLEAN : KIND_AWGN,
                                  ebn0[slot], offset[slot], offset[1-slot]));
    end
  end

  // slot 1 waits for its last frame to leave before it takes the next offset up
  wait_sent();
  for (int f = 0; f < 3; f++) begin
    sent.push_back(offset_frame(full_code, 0, KIND_AWGN, ebn0[0], offset[0], offset[1]));
  end
  offset[1] = offset[1] % 7 + 1;
  if (offset[1] == offset[0]) offset[1] = offset[1] % 7 + 1;
  $display("RESULT %s slot1 reloaded with offset %0d", test_name, offset[1]);
  configure_slot_offset(1, mid_code, offset[1]);
  for (int f = 0; f < 4; f++) begin
    for (int slot = 1; slot >= 0; slot--) begin
      sent.push_back(offset_frame(codes[slot], slot, KIND_AWGN, ebn0[slot], offset[slot],
                                  offset[1-slot]));
    end
  end
  wait_idle();

  foreach (sent[i]) begin
    if (!sent[i].decoded || !sent[i].done) fail($sformatf("frame %0d not decoded", sent[i].index));
  end
  $display("RESULT %s frames alike at both offsets=%0d", test_name, offsets_blind);
  if (offsets_blind != 0) begin
    fail($sformatf("test setup: %0d frames decode alike at both offsets", offsets_blind));
  end

  // boundaries where the next frame's first layer issued before the last write-back of
  // the frame ahead, which came from the other slot
  overlaps = '{0, 0};
  for (int i = 0; i + 1 < done_q.size(); i++) begin
    fr = done_q[i];
    next = done_q[i+1];
    if (!fr.decoded || !next.decoded || fr.slot == next.slot) continue;
    if (next.t_last < fr.t_last + longint'(fr.term_offset + int'(STAGE_LLR_WRITE))) begin
      overlaps[fr.slot]++;
    end
  end
  $display("RESULT %s overlapping boundaries slot0 to slot1=%0d slot1 to slot0=%0d", test_name,
           overlaps[0], overlaps[1]);
  if (overlaps[0] < 2 || overlaps[1] < 2) begin
    fail($sformatf("%0d and %0d overlapping boundaries between the slots, at least 2 each wanted",
                   overlaps[0], overlaps[1]));
  end
endtask

task automatic run_test(input string name);
  case (name)
    "smoke": test_smoke();
    "random": test_random();
    "full8": test_full8();
    "stall": test_stall();
    "busyout": test_busyout();
    "fer": test_fer();
    "errframes": test_errframes();
    "apb": test_apb();
    "reset": test_reset();
    "switch": test_switch();
    "theta0": test_theta0();
    "saturated": test_saturated();
    "lastlayer": test_lastlayer();
    "dr1": test_dr1();
    "dr4": test_dr4();
    "dr8": test_dr8();
    "ties": test_ties();
    "column": test_column();
    "samecycle": test_samecycle();
    "apbquiet": test_apbquiet();
    "tausmall": test_tausmall();
    "countread": test_countread();
    "geomlate": test_geomlate();
    "ignored": test_ignored();
    "resetwait": test_resetwait();
    "geomfirst": test_geomfirst();
    "unwritten": test_unwritten();
    "unwrittenmult": test_unwrittenmult();
    "shiftwrap": test_shiftwrap();
    "midsize": test_midsize();
    "runaway": test_runaway();
    "offsets": test_offsets();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
