module fk_dm_ctrl_tb;
  import fk_dm_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned STROBE_GAP = 2;
  localparam int unsigned C0_DELAY = 5;
  localparam int unsigned MARKER_DELAY = C0_DELAY + 1;
  localparam int unsigned ESTIMATE_DELAY = C0_DELAY + 75;

  // register values of the interface chapter and the register header
  localparam logic [31:0] ID_RESET = 32'h464B_0240;
  localparam logic [31:0] BURST_SYMS_RESET = 32'd1008;
  localparam logic [31:0] PRE_REPS_RESET = 32'd32;
  localparam logic [31:0] DET_REPS_RESET = 32'd8;
  localparam logic [31:0] PULL_REPS_RESET = 32'd6;
  localparam logic [31:0] AMP_REPS_RESET = 32'd8;
  localparam logic [31:0] THRESH_RESET = 32'd2800;
  localparam logic [31:0] TIMING_ACQ_RESET = 32'h110A_0407;
  localparam logic [31:0] TIMING_TRK_RESET = 32'h110C_0609;
  localparam logic [31:0] CARRIER_ACQ_RESET = 32'h0E0D_0405;
  localparam logic [31:0] CARRIER_TRK_RESET = 32'h0F0A_060D;

  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_BURST_SYMS = 12'h008;
  localparam logic [11:0] A_CODE_SLOT = 12'h00C;
  localparam logic [11:0] A_PRE_REPS = 12'h010;
  localparam logic [11:0] A_DET_REPS = 12'h014;
  localparam logic [11:0] A_PULL_REPS = 12'h018;
  localparam logic [11:0] A_AMP_REPS = 12'h01C;
  localparam logic [11:0] A_THRESH = 12'h020;
  localparam logic [11:0] A_TIMING_ACQ = 12'h024;
  localparam logic [11:0] A_TIMING_TRK = 12'h028;
  localparam logic [11:0] A_CARRIER_ACQ = 12'h02C;
  localparam logic [11:0] A_CARRIER_TRK = 12'h030;
  localparam logic [11:0] A_STATUS = 12'h040;
  localparam logic [11:0] A_FREQ_EST = 12'h044;
  localparam logic [11:0] A_AMPLITUDE = 12'h048;
  localparam logic [11:0] A_NOISE_SUM = 12'h04C;
  localparam logic [11:0] A_GAIN = 12'h050;
  localparam logic [11:0] A_DETECTS = 12'h060;
  localparam logic [11:0] A_FALSE_DETECTS = 12'h064;
  localparam logic [11:0] A_BURSTS = 12'h068;
  localparam logic [11:0] A_OVERFLOWS = 12'h06C;

  logic clk;
  logic rst_n;
  logic ports_open;
  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  dm_cross_t detect_ctrl_cross_s15;
  dm_peak_t detect_all_peak_s15;
  dm_acquire_t decide_all_acquire;
  dm_chip_t timing_all_chip_s10;
  dm_marker_t corr_ctrl_marker_c1;
  dm_estimate_t decide_ctrl_estimate;
  logic out_ctrl_overflow;

  logic ctrl_all_restart;
  dm_burst_cfg_t ctrl_all_config;
  logic [REPS_W-1:0] ctrl_detect_det_reps;
  logic [REPS_W-1:0] ctrl_decide_det_reps;
  logic [THRESH_W-1:0] ctrl_detect_thresh;
  logic ctrl_detect_search;
  sample_index_t ctrl_detect_resume_index;
  logic ctrl_detect_received_end;
  dm_timing_start_t ctrl_timing_start;
  logic ctrl_timing_ending;
  dm_symbol_info_t ctrl_corr_symbol;
  logic ctrl_corr_marker_test;
  logic [AMPLITUDE_W-1:0] ctrl_corr_amplitude;
  dm_burst_end_t ctrl_burst_end;
  dm_state_e ctrl_state;

  int errors;
  int checks;
  int cycles;
  int restarts;
  int starts;
  sample_index_t start_index_seen;
  logic signed [1:0] start_quarter_seen;
  sample_index_t sample_now;
  dm_burst_end_t end_seen;
  bit apb_held;
  int clears;
  int clears_expected;
  int clear_cycle;
  int strobe_cycle;

  fk_dm_ctrl dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ports_open              (ports_open),
      .word_addr               (paddr[11:2]),
      .psel                    (psel),
      .penable                 (penable),
      .pwrite                  (pwrite),
      .pwdata                  (pwdata),
      .pstrb                   (pstrb),
      .prdata                  (prdata),
      .pready                  (pready),
      .pslverr                 (pslverr),
      .detect_ctrl_cross_s15   (detect_ctrl_cross_s15),
      .detect_all_peak_s15     (detect_all_peak_s15),
      .decide_all_acquire      (decide_all_acquire),
      .timing_all_chip_s10     (timing_all_chip_s10),
      .corr_ctrl_marker_c1     (corr_ctrl_marker_c1),
      .decide_ctrl_estimate    (decide_ctrl_estimate),
      .out_ctrl_overflow       (out_ctrl_overflow),
      .ctrl_all_restart        (ctrl_all_restart),
      .ctrl_all_config         (ctrl_all_config),
      .ctrl_detect_det_reps    (ctrl_detect_det_reps),
      .ctrl_decide_det_reps    (ctrl_decide_det_reps),
      .ctrl_detect_thresh      (ctrl_detect_thresh),
      .ctrl_detect_search      (ctrl_detect_search),
      .ctrl_detect_resume_index(ctrl_detect_resume_index),
      .ctrl_detect_received_end(ctrl_detect_received_end),
      .ctrl_timing_start       (ctrl_timing_start),
      .ctrl_timing_ending      (ctrl_timing_ending),
      .ctrl_corr_symbol        (ctrl_corr_symbol),
      .ctrl_corr_marker_test   (ctrl_corr_marker_test),
      .ctrl_corr_amplitude     (ctrl_corr_amplitude),
      .ctrl_burst_end          (ctrl_burst_end),
      .ctrl_state              (ctrl_state)
  );

  `include "fk_dm_unit_tb.svh"

  // watchdog and monitors
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "fk_dm_ctrl_tb: watchdog after %0d cycles", cycles);
    if (ctrl_all_restart) restarts <= restarts + 1;
    if (ctrl_timing_start.valid) begin
      starts <= starts + 1;
      start_index_seen <= ctrl_timing_start.start_index;
      start_quarter_seen <= ctrl_timing_start.quarter;
    end
    if (ctrl_burst_end.valid) end_seen <= ctrl_burst_end;
    if (timing_all_chip_s10.valid) strobe_cycle <= cycles;
    if (ctrl_detect_received_end) begin
      clears <= clears + 1;
      clear_cycle <= cycles;
    end
  end

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("fk_dm_ctrl_tb: FAIL at cycle %0d: %s", cycles, what);
    end
  endfunction

  // the received end after a burst end, once and in the cycle after the last strobe, or not at
  // all
  function automatic void expect_clear(bit want, string what);
    clears_expected += int'(want);
    check(clears == clears_expected, $sformatf(
          "%s: %0d received ends in all, expected %0d", what, clears, clears_expected));
    if (want) begin
      check(clear_cycle == strobe_cycle + 1, $sformatf(
            "%s: received end in cycle %0d, last strobe in %0d", what, clear_cycle, strobe_cycle));
    end
  endfunction

  // APB, one access of setup and access phase; idle keeps psel high for back-to-back
  task automatic apb(input logic [11:0] addr, input bit write, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                     input bit idle_after = 1'b1);
    if (!apb_held) @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    paddr = addr;
    pwrite = write;
    pwdata = data;
    pstrb = strb;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    penable  = 1'b0;
    apb_held = !idle_after;
    if (idle_after) begin
      psel   = 1'b0;
      pwdata = $urandom;
      paddr  = 12'($urandom);
    end
  endtask

  task automatic write_expect(input logic [11:0] addr, input logic [31:0] data, input bit refuse,
                              input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit err;
    apb(addr, 1'b1, data, strb, rdata, err);
    check(err == refuse, $sformatf(
          "write %h to %h: pslverr %0d, expected %0d", data, addr, err, refuse));
    check(rdata == '0, $sformatf("write to %h: prdata %h", addr, rdata));
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] want,
                             input bit refuse = 1'b0);
    logic [31:0] rdata;
    bit err;
    apb(addr, 1'b0, $urandom, 4'hF, rdata, err);
    check(err == refuse, $sformatf("read %h: pslverr %0d, expected %0d", addr, err, refuse));
    check(rdata == want, $sformatf("read %h: %h, expected %h", addr, rdata, want));
  endtask

  // a refused write leaves the register as it was
  task automatic refused(input logic [11:0] addr, input logic [31:0] data, input logic [31:0] held,
                         input logic [3:0] strb = 4'hF);
    write_expect(addr, data, 1'b1, strb);
    read_expect(addr, held);
  endtask

  task automatic accepted(input logic [11:0] addr, input logic [31:0] data);
    write_expect(addr, data, 1'b0);
    read_expect(addr, data);
  endtask

  // stand-ins of the detector, timing and decision units
  task automatic strobe(input int chip);
    @(negedge clk);
    timing_all_chip_s10 = '0;
    timing_all_chip_s10.valid = 1'b1;
    timing_all_chip_s10.chip = CHIP_INDEX_W'(chip);
    timing_all_chip_s10.sample = sample_now;
    @(negedge clk);
    timing_all_chip_s10.valid = 1'b0;
    sample_now += sample_index_t'(STROBE_GAP);
    repeat (STROBE_GAP - 1) @(negedge clk);
  endtask

  task automatic pulse_marker(input bit found);
    corr_ctrl_marker_c1.valid = 1'b1;
    corr_ctrl_marker_c1.found = found;
    @(negedge clk);
    corr_ctrl_marker_c1.valid = 1'b0;
  endtask

  task automatic pulse_estimate(input bit pass);
    decide_ctrl_estimate.valid = 1'b1;
    decide_ctrl_estimate.pass = pass;
    decide_ctrl_estimate.amplitude = 22'h2A_5A5A;
    decide_ctrl_estimate.noise_sum = 42'h3_1234_5678;
    decide_ctrl_estimate.gain = 16'hBEEF;
    @(negedge clk);
    decide_ctrl_estimate.valid = 1'b0;
  endtask

  // one repetition of 64 strobes, with the correlator's marker test result and the
  // decision unit's estimate after chip 63
  task automatic repetition(input dm_state_e state_want, input dm_symbol_kind_e kind_want,
                            input int index_want, input bit last_want, input bit test_want,
                            input bit found, input bit estimate_event, input bit pass,
                            input bit ends);
    strobe(0);
    check(ctrl_state == state_want, $sformatf(
          "state %0d after chip 0, expected %0d", ctrl_state, state_want));
    for (int chip = 1; chip < CHIPS - 1; chip++) strobe(chip);
    check(ctrl_timing_ending == ends, $sformatf(
          "ending %0d before chip 63, expected %0d", ctrl_timing_ending, ends));
    strobe(CHIPS - 1);
    repeat (C0_DELAY - STROBE_GAP) @(negedge clk);
    check(ctrl_corr_symbol.kind == kind_want, $sformatf(
          "symbol kind %0d, expected %0d", ctrl_corr_symbol.kind, kind_want));
    if (kind_want == SYMBOL_PAYLOAD) begin
      check(int'(ctrl_corr_symbol.index) == index_want && ctrl_corr_symbol.last == last_want,
            $sformatf(
            "payload index %0d last %0d, expected %0d %0d",
            ctrl_corr_symbol.index,
            ctrl_corr_symbol.last,
            index_want,
            last_want
            ));
    end
    check(ctrl_corr_marker_test == test_want, $sformatf(
          "marker test %0d, expected %0d", ctrl_corr_marker_test, test_want));
    if (test_want) begin
      repeat (MARKER_DELAY - C0_DELAY) @(negedge clk);
      pulse_marker(found);
    end
    if (estimate_event) begin
      repeat (ESTIMATE_DELAY - C0_DELAY) @(negedge clk);
      pulse_estimate(pass);
    end
  endtask

  task automatic detect_and_acquire(input sample_index_t peak, input logic signed [1:0] quarter);
    @(negedge clk);
    detect_ctrl_cross_s15.valid = 1'b1;
    detect_ctrl_cross_s15.index = peak - 16'd10;
    @(negedge clk);
    detect_ctrl_cross_s15.valid = 1'b0;
    check(ctrl_state == STATE_ACQUIRE, "state after detection");
    repeat (100) @(negedge clk);
    detect_all_peak_s15 = '0;
    detect_all_peak_s15.valid = 1'b1;
    detect_all_peak_s15.peak_index = peak;
    detect_all_peak_s15.quarter = quarter;
    @(negedge clk);
    detect_all_peak_s15.valid = 1'b0;
    @(negedge clk);
    check(start_index_seen == peak + 16'd258 && start_quarter_seen == quarter, $sformatf(
          "timing start %0d quarter %0d, expected %0d %0d",
          start_index_seen,
          start_quarter_seen,
          peak + 16'd258,
          quarter
          ));
    decide_all_acquire = '0;
    decide_all_acquire.valid = 1'b1;
    decide_all_acquire.freq_est = -16'sd1234;
    @(negedge clk);
    decide_all_acquire.valid = 1'b0;
    repeat (60) @(negedge clk);
    sample_now = peak + 16'd258;
  endtask

  // preamble repetitions up to the marker search, default P and K_a
  task automatic preamble(input int pull, input int amp, input bit pass);
    for (int rep = 0; rep < pull; rep++) begin
      repetition(STATE_PULL_IN, SYMBOL_PULL_IN, 0, 0, 0, 0, 0, 0, 0);
    end
    for (int rep = 0; rep < amp; rep++) begin
      repetition(STATE_ESTIMATE, SYMBOL_ESTIMATE, 0, 0, 0, 0, rep == amp - 1, pass, 0);
    end
  endtask

  task automatic reset_block();
    rst_n = 1'b0;
    ports_open = 1'b0;
    release_reset(3, 2);
    ports_open = 1'b1;
    @(negedge clk);
  endtask

  task automatic test_reset_values();
    read_expect(A_ID, ID_RESET);
    read_expect(A_CTRL, 0);
    read_expect(A_BURST_SYMS, BURST_SYMS_RESET);
    read_expect(A_CODE_SLOT, 0);
    read_expect(A_PRE_REPS, PRE_REPS_RESET);
    read_expect(A_DET_REPS, DET_REPS_RESET);
    read_expect(A_PULL_REPS, PULL_REPS_RESET);
    read_expect(A_AMP_REPS, AMP_REPS_RESET);
    read_expect(A_THRESH, THRESH_RESET);
    read_expect(A_TIMING_ACQ, TIMING_ACQ_RESET);
    read_expect(A_TIMING_TRK, TIMING_TRK_RESET);
    read_expect(A_CARRIER_ACQ, CARRIER_ACQ_RESET);
    read_expect(A_CARRIER_TRK, CARRIER_TRK_RESET);
    read_expect(A_STATUS, 0);
    read_expect(A_FREQ_EST, 0);
    read_expect(A_AMPLITUDE, 0);
    read_expect(A_NOISE_SUM, 0);
    read_expect(A_GAIN, 0);
    read_expect(A_DETECTS, 0);
    read_expect(A_FALSE_DETECTS, 0);
    read_expect(A_BURSTS, 0);
    read_expect(A_OVERFLOWS, 0);
    check(ctrl_detect_search == 1'b0, "search after reset");
    check(ctrl_detect_resume_index == 16'hFFFF, "resume index after reset");
    check(ctrl_burst_end == '0, "burst end record after reset");
  endtask

  task automatic test_refusals();
    logic [11:0] read_only[10] = '{
        A_ID,
        A_STATUS,
        A_FREQ_EST,
        A_AMPLITUDE,
        A_NOISE_SUM,
        A_GAIN,
        A_DETECTS,
        A_FALSE_DETECTS,
        A_BURSTS,
        A_OVERFLOWS
    };
    logic [31:0] read_only_reset[10] = '{ID_RESET, 0, 0, 0, 0, 0, 0, 0, 0, 0};

    // unmapped addresses, read and write
    read_expect(12'h034, 0, 1'b1);
    read_expect(12'h070, 0, 1'b1);
    read_expect(12'hFFC, 0, 1'b1);
    write_expect(12'h038, 32'h1, 1'b1);
    write_expect(12'h05C, 32'h1, 1'b1);

    // read-only registers
    for (int k = 0; k < 10; k++) refused(read_only[k], 32'hFFFF_FFFF, read_only_reset[k]);

    // a strobe low, on every writable register
    refused(A_CTRL, 32'h1, 0, 4'hE);
    refused(A_BURST_SYMS, 32'd5, BURST_SYMS_RESET, 4'h7);
    refused(A_CODE_SLOT, 32'd1, 0, 4'hB);
    refused(A_PRE_REPS, 32'd40, PRE_REPS_RESET, 4'hD);
    refused(A_DET_REPS, 32'd4, DET_REPS_RESET, 4'h0);
    refused(A_PULL_REPS, 32'd4, PULL_REPS_RESET, 4'h1);
    refused(A_AMP_REPS, 32'd4, AMP_REPS_RESET, 4'h8);
    refused(A_THRESH, 32'd5, THRESH_RESET, 4'h3);
    refused(A_TIMING_ACQ, 32'h0101_0101, TIMING_ACQ_RESET, 4'hE);
    refused(A_TIMING_TRK, 32'h0101_0101, TIMING_TRK_RESET, 4'h7);
    refused(A_CARRIER_ACQ, 32'h0101_0101, CARRIER_ACQ_RESET, 4'hB);
    refused(A_CARRIER_TRK, 32'h0101_0101, CARRIER_TRK_RESET, 4'hD);

    // nonzero reserved bits
    refused(A_CTRL, 32'h2, 0);
    refused(A_CTRL, 32'h8000_0001, 0);
    refused(A_BURST_SYMS, 32'h400 | 32'd5, BURST_SYMS_RESET);
    refused(A_CODE_SLOT, 32'd2, 0);
    refused(A_PRE_REPS, 32'h40 | 32'd40, PRE_REPS_RESET);
    refused(A_DET_REPS, 32'h10 | 32'd4, DET_REPS_RESET);
    refused(A_PULL_REPS, 32'h10 | 32'd4, PULL_REPS_RESET);
    refused(A_AMP_REPS, 32'h100 | 32'd4, AMP_REPS_RESET);
    refused(A_THRESH, 32'h1_0000, THRESH_RESET);
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if ((32'h1F0F_1F0F & (32'h1 << bit_index)) == 0) begin
        refused(A_TIMING_ACQ, 32'h1 << bit_index, TIMING_ACQ_RESET);
      end
    end
    refused(A_TIMING_TRK, 32'h0000_0010, TIMING_TRK_RESET);
    refused(A_CARRIER_ACQ, 32'h0000_2000, CARRIER_ACQ_RESET);
    refused(A_CARRIER_TRK, 32'h2000_0000, CARRIER_TRK_RESET);

    // ranges
    refused(A_BURST_SYMS, 32'd0, BURST_SYMS_RESET);
    refused(A_BURST_SYMS, 32'd1009, BURST_SYMS_RESET);
    refused(A_BURST_SYMS, 32'd1023, BURST_SYMS_RESET);
    accepted(A_BURST_SYMS, 32'd1);
    accepted(A_BURST_SYMS, 32'd1008);
    refused(A_DET_REPS, 32'd0, DET_REPS_RESET);
    refused(A_PULL_REPS, 32'd0, PULL_REPS_RESET);
    refused(A_AMP_REPS, 32'd0, AMP_REPS_RESET);

    // any value of THRESH, the code slot and the gain fields
    accepted(A_THRESH, 32'hFFFF);
    accepted(A_THRESH, 32'd0);
    accepted(A_THRESH, THRESH_RESET);
    accepted(A_CODE_SLOT, 32'd1);
    accepted(A_CODE_SLOT, 32'd0);
    accepted(A_TIMING_ACQ, 32'h1F0F_1F0F);
    accepted(A_TIMING_ACQ, TIMING_ACQ_RESET);
  endtask

  // the sum rule R >= K_det + P + K_a + 10 against the registers, each of the four
  task automatic test_sum_rule();
    // the reset values meet the rule exactly
    refused(A_PRE_REPS, 32'd31, 32'd32);
    refused(A_DET_REPS, 32'd9, 32'd8);
    refused(A_PULL_REPS, 32'd7, 32'd6);
    refused(A_AMP_REPS, 32'd9, 32'd8);

    // lowering any of the three is always allowed
    accepted(A_DET_REPS, 32'd7);
    accepted(A_PRE_REPS, 32'd31);
    refused(A_PRE_REPS, 32'd30, 32'd31);
    accepted(A_PULL_REPS, 32'd5);
    accepted(A_AMP_REPS, 32'd7);
    accepted(A_PRE_REPS, 32'd29);
    refused(A_PRE_REPS, 32'd28, 32'd29);

    // raising one against the others
    accepted(A_PRE_REPS, 32'd40);
    accepted(A_DET_REPS, 32'd15);
    accepted(A_PULL_REPS, 32'd8);
    refused(A_AMP_REPS, 32'd8, 32'd7);
    refused(A_PULL_REPS, 32'd9, 32'd8);
    refused(A_PRE_REPS, 32'd39, 32'd40);
    accepted(A_DET_REPS, 32'd14);
    accepted(A_AMP_REPS, 32'd8);
    refused(A_DET_REPS, 32'd15, 32'd14);
    accepted(A_PRE_REPS, 32'd63);
    accepted(A_DET_REPS, 32'd15);
    accepted(A_PULL_REPS, 32'd15);
    accepted(A_AMP_REPS, 32'd15);

    // back to the reset values, in an order the rule allows
    accepted(A_AMP_REPS, 32'd8);
    accepted(A_PULL_REPS, 32'd6);
    accepted(A_DET_REPS, 32'd8);
    accepted(A_PRE_REPS, 32'd32);
  endtask

  // back-to-back accesses with psel held high between them
  task automatic test_back_to_back();
    logic [31:0] rdata;
    bit err;
    apb(A_THRESH, 1'b1, 32'h1234, 4'hF, rdata, err, 1'b0);
    check(!err, "back-to-back write 1");
    apb(A_THRESH, 1'b0, 32'h0, 4'hF, rdata, err, 1'b0);
    check(!err && rdata == 32'h1234, $sformatf("back-to-back read %h", rdata));
    apb(A_BURST_SYMS, 1'b1, 32'd0, 4'hF, rdata, err, 1'b0);
    check(err, "back-to-back refused write");
    apb(A_BURST_SYMS, 1'b0, 32'h0, 4'hF, rdata, err, 1'b0);
    check(!err && rdata == BURST_SYMS_RESET, $sformatf("back-to-back read %h", rdata));
    apb(12'h0F0, 1'b0, 32'h0, 4'hF, rdata, err, 1'b0);
    check(err && rdata == 0, "back-to-back unmapped read");
    apb(A_ID, 1'b0, 32'h0, 4'hF, rdata, err, 1'b1);
    check(!err && rdata == ID_RESET, "back-to-back ID read");
    accepted(A_THRESH, THRESH_RESET);
  endtask

  // one burst through every state to PAYLOAD
  task automatic test_full_burst();
    int restarts_before;
    restarts_before = restarts;
    accepted(A_BURST_SYMS, 32'd3);
    accepted(A_CODE_SLOT, 32'd1);
    write_expect(A_CTRL, 32'h1, 1'b0);
    check(restarts == restarts_before + 1, "one restart on ENABLE");
    check(ctrl_state == STATE_SEARCH && ctrl_detect_search, "SEARCH after ENABLE");
    check(ctrl_detect_resume_index == 16'hFFFF, "resume index after restart");
    write_expect(A_CTRL, 32'h1, 1'b0);
    check(restarts == restarts_before + 1, "no restart on ENABLE written again");
    refused(A_DET_REPS, 32'd4, DET_REPS_RESET);
    read_expect(A_STATUS, 32'(STATE_SEARCH));

    detect_and_acquire(16'd1000, -2'sd1);
    read_expect(A_DETECTS, 1);
    read_expect(A_STATUS, 32'(STATE_ACQUIRE));
    // a write after the detection applies to the next burst
    accepted(A_CODE_SLOT, 32'd0);
    accepted(A_BURST_SYMS, 32'd5);
    check(ctrl_all_config.code_slot == 1'b1 && ctrl_all_config.burst_syms == 10'd3,
          "configuration sampled at detection");
    check(
        ctrl_all_config.pull_reps == 4'd6 && ctrl_all_config.amp_reps == 4'd8 &&
          ctrl_all_config.pre_reps == 6'd32,
        "repetition counts sampled at detection");

    preamble(6, 8, 1'b1);
    check(ctrl_corr_amplitude == 22'h2A_5A5A, "A_q to the correlator");
    // the first MARKER repetition has no test, as the test looks two repetitions back
    repetition(STATE_MARKER, SYMBOL_MARKER, 0, 0, 0, 0, 0, 0, 0);
    for (int rep = 15; rep < 22; rep++) begin
      repetition(STATE_MARKER, SYMBOL_MARKER, 0, 0, 1, 0, 0, 0, 0);
    end
    read_expect(A_FREQ_EST, 0);
    check(ctrl_state == STATE_MARKER, "MARKER while the test fails");
    repetition(STATE_MARKER, SYMBOL_MARKER, 0, 0, 1, 1, 0, 0, 0);
    check(ctrl_state == STATE_PAYLOAD, "PAYLOAD after the repetition that passes the test");
    read_expect(A_FREQ_EST, 32'hFFFF_FB2E);
    read_expect(A_AMPLITUDE, 32'h002A_5A5A);
    read_expect(A_NOISE_SUM, 32'(42'h3_1234_5678 >> 10));
    read_expect(A_GAIN, 32'h0000_BEEF);
    repetition(STATE_PAYLOAD, SYMBOL_PAYLOAD, 1, 0, 0, 0, 0, 0, 0);
    repetition(STATE_PAYLOAD, SYMBOL_PAYLOAD, 2, 1, 0, 0, 0, 0, 1);
    check(ctrl_state == STATE_SEARCH, "SEARCH after the last symbol");
    check(ctrl_detect_resume_index == sample_now - 16'(STROBE_GAP),
          "resume index at the end of a received burst");
    expect_clear(1'b1, "three symbols at K_det 8");
    check(end_seen.cause == END_PAYLOAD && int'(end_seen.marker_rep) == 21, $sformatf(
          "burst end cause %0d marker %0d", end_seen.cause, end_seen.marker_rep));
    read_expect(A_BURSTS, 1);
    read_expect(A_FALSE_DETECTS, 0);
    read_expect(A_DETECTS, 1);
  endtask

  // a failed signal test ends at the last chip of the repetition after the test
  task automatic test_signal_test_fail();
    detect_and_acquire(16'd30000, 2'sd1);
    check(ctrl_all_config.burst_syms == 10'd5 && ctrl_all_config.code_slot == 1'b0,
          "second burst takes the values written during the first");
    preamble(6, 8, 1'b0);
    repetition(STATE_MARKER, SYMBOL_MARKER, 0, 0, 0, 0, 0, 0, 1);
    check(ctrl_state == STATE_SEARCH, "SEARCH after a failed signal test");
    check(ctrl_detect_resume_index == sample_now - 16'(STROBE_GAP),
          "resume index at the end of a false detection");
    expect_clear(1'b0, "failed signal test");
    check(end_seen.cause == END_SIGNAL_TEST, "end cause signal test");
    read_expect(A_FALSE_DETECTS, 1);
    read_expect(A_DETECTS, 2);
    read_expect(A_FREQ_EST, 32'hFFFF_FB2E);
  endtask

  // no marker by the end of repetition R + 1, clear ENABLE during the burst
  task automatic test_timeout();
    detect_and_acquire(16'd60000, 2'sd0);
    preamble(6, 8, 1'b1);
    write_expect(A_CTRL, 32'h0, 1'b0);
    check(ctrl_state == STATE_ESTIMATE, "burst runs on after ENABLE cleared");
    write_expect(A_CTRL, 32'h1, 1'b1);
    accepted(A_DET_REPS, 32'd7);
    repetition(STATE_MARKER, SYMBOL_MARKER, 0, 0, 0, 0, 0, 0, 0);
    for (int rep = 15; rep <= 33; rep++) begin
      repetition(STATE_MARKER, SYMBOL_MARKER, 0, 0, 1, 0, 0, 0, 0);
    end
    repetition(STATE_MARKER, SYMBOL_MARKER, 0, 0, 0, 0, 0, 0, 1);
    check(ctrl_state == STATE_IDLE, "IDLE after a burst with ENABLE cleared");
    check(end_seen.cause == END_TIMEOUT, "end cause timeout");
    check(ctrl_detect_resume_index == sample_now - 16'(STROBE_GAP),
          "resume index at the end of a timeout");
    expect_clear(1'b0, "marker timeout");
    read_expect(A_FALSE_DETECTS, 2);
    read_expect(A_DETECTS, 3);
    read_expect(A_BURSTS, 1);
    accepted(A_DET_REPS, 32'd8);
    write_expect(A_CTRL, 32'h1, 1'b0);
    check(ctrl_state == STATE_SEARCH, "SEARCH after ENABLE set again");
    write_expect(A_CTRL, 32'h0, 1'b0);
    check(ctrl_state == STATE_IDLE, "IDLE after ENABLE cleared in SEARCH");
  endtask

  // a burst of one symbol runs one repetition past it, despread as in MARKER
  task automatic test_one_symbol();
    accepted(A_BURST_SYMS, 32'd1);
    accepted(A_PRE_REPS, 32'd63);
    accepted(A_DET_REPS, 32'd15);
    write_expect(A_CTRL, 32'h1, 1'b0);
    detect_and_acquire(16'd9000, 2'sd0);
    preamble(6, 8, 1'b1);
    repetition(STATE_MARKER, SYMBOL_MARKER, 0, 0, 0, 0, 0, 0, 0);
    repetition(STATE_MARKER, SYMBOL_MARKER, 0, 0, 1, 0, 0, 0, 0);
    repetition(STATE_MARKER, SYMBOL_MARKER, 0, 0, 1, 1, 0, 0, 0);
    check(ctrl_state == STATE_PAYLOAD && ctrl_timing_ending, "one symbol: PAYLOAD, ending");
    repetition(STATE_PAYLOAD, SYMBOL_MARKER, 0, 0, 0, 0, 0, 0, 1);
    check(ctrl_state == STATE_SEARCH, "one symbol: SEARCH after the repetition past it");
    check(ctrl_detect_resume_index == sample_now - 16'(STROBE_GAP),
          "one symbol: resume index at the end of the burst");
    expect_clear(1'b1, "one symbol at K_det 15");
    check(end_seen.cause == END_PAYLOAD && int'(end_seen.marker_rep) == 15, $sformatf(
          "one symbol: burst end cause %0d marker %0d", end_seen.cause, end_seen.marker_rep));
    read_expect(A_BURSTS, 2);
    read_expect(A_FALSE_DETECTS, 2);
    write_expect(A_CTRL, 32'h0, 1'b0);
    accepted(A_DET_REPS, 32'd8);
    accepted(A_PRE_REPS, 32'd32);
    accepted(A_BURST_SYMS, 32'd1008);
  endtask

  // ENABLE cleared in the cycle of the detection: the detection is taken
  task automatic test_clear_at_detection();
    logic [31:0] rdata;
    bit err;
    write_expect(A_CTRL, 32'h1, 1'b0);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    paddr = A_CTRL;
    pwrite = 1'b1;
    pwdata = 32'h0;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    detect_ctrl_cross_s15.valid = 1'b1;
    @(posedge clk);
    err   = pslverr;
    rdata = prdata;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    detect_ctrl_cross_s15.valid = 1'b0;
    check(!err && rdata == 0, "ENABLE cleared at detection");
    check(ctrl_state == STATE_ACQUIRE, "detection taken while ENABLE clears");
    read_expect(A_DETECTS, 5);
  endtask

  // a received burst of N symbols at K_det, the marker found at its second test
  task automatic received_burst(input int symbols, input int det_reps, input sample_index_t peak);
    write_expect(A_CTRL, 32'h0, 1'b0);
    accepted(A_DET_REPS, 32'(det_reps));
    accepted(A_BURST_SYMS, 32'(symbols));
    write_expect(A_CTRL, 32'h1, 1'b0);
    detect_and_acquire(peak, 2'sd0);
    preamble(6, 8, 1'b1);
    repetition(STATE_MARKER, SYMBOL_MARKER, 0, 0, 0, 0, 0, 0, 0);
    repetition(STATE_MARKER, SYMBOL_MARKER, 0, 0, 1, 0, 0, 0, 0);
    repetition(STATE_MARKER, SYMBOL_MARKER, 0, 0, 1, 1, 0, 0, 0);
    if (symbols == 1) begin
      repetition(STATE_PAYLOAD, SYMBOL_MARKER, 0, 0, 0, 0, 0, 0, 1);
    end else begin
      for (int index = 1; index < symbols; index++) begin
        repetition(STATE_PAYLOAD, SYMBOL_PAYLOAD, index, index == symbols - 1, 0, 0, 0, 0,
                   index == symbols - 1);
      end
    end
    check(ctrl_state == STATE_SEARCH && end_seen.cause == END_PAYLOAD, $sformatf(
          "%0d symbols at K_det %0d: state %0d, end cause %0d", symbols, det_reps, ctrl_state,
          end_seen.cause));
    check(ctrl_detect_resume_index == sample_now - 16'(STROBE_GAP), $sformatf(
          "%0d symbols at K_det %0d: resume index at the end of the burst", symbols, det_reps));
  endtask

  // every received burst ends with the pulse to the detector, whatever its length and K_det
  task automatic test_received_end_bounds();
    received_burst(8, 8, 16'd2000);
    expect_clear(1'b1, "eight symbols at K_det 8");
    received_burst(9, 8, 16'd12000);
    expect_clear(1'b1, "nine symbols at K_det 8");
    received_burst(2, 2, 16'd22000);
    expect_clear(1'b1, "two symbols at K_det 2");
    received_burst(1, 2, 16'd32000);
    expect_clear(1'b1, "one symbol at K_det 2");
    received_burst(1, 1, 16'd42000);
    expect_clear(1'b1, "one symbol at K_det 1");
    received_burst(2, 1, 16'd52000);
    expect_clear(1'b1, "two symbols at K_det 1");
    write_expect(A_CTRL, 32'h0, 1'b0);
    accepted(A_DET_REPS, 32'd8);
    accepted(A_BURST_SYMS, 32'd1008);
  endtask

  task automatic test_overflow_count();
    repeat (3) begin
      @(negedge clk);
      out_ctrl_overflow = 1'b1;
      @(negedge clk);
      out_ctrl_overflow = 1'b0;
    end
    read_expect(A_OVERFLOWS, 3);
  endtask

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = 4'hF;
    detect_ctrl_cross_s15 = '0;
    detect_all_peak_s15 = '0;
    decide_all_acquire = '0;
    timing_all_chip_s10 = '0;
    corr_ctrl_marker_c1 = '0;
    decide_ctrl_estimate = '0;
    out_ctrl_overflow = 1'b0;
    sample_now = '0;
    errors = 0;
    checks = 0;
    cycles = 0;
    restarts = 0;
    starts = 0;
    clears = 0;
    clears_expected = 0;
    rst_n = 1'b1;
    #1;
    reset_block();

    test_reset_values();
    test_refusals();
    test_sum_rule();
    test_back_to_back();
    test_full_burst();
    test_signal_test_fail();
    test_timeout();
    test_one_symbol();
    test_overflow_count();
    test_clear_at_detection();

    // reset in the middle of a burst restores every register
    reset_block();
    test_reset_values();
    test_received_end_bounds();
    check(clears == clears_expected, $sformatf(
          "%0d received ends in all, expected %0d", clears, clears_expected));

    $display("fk_dm_ctrl_tb: %0d checks, %0d errors, %0d cycles", checks, errors, cycles);
    if (errors != 0) $fatal(1, "fk_dm_ctrl_tb: FAILED");
    $display("fk_dm_ctrl_tb: PASSED");
    $finish;
  end

endmodule
