  // bus tasks

  task automatic apb_access(input logic [APB_ADDR_W-1:0] addr, input bit write,
                            input logic [APB_DATA_W-1:0] data, input logic [3:0] strobes,
                            output logic [APB_DATA_W-1:0] rdata, output logic error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    paddr = addr;
    pwrite = write;
    pwdata = data;
    pstrb = write ? strobes : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    rdata = apb_rdata;
    error = apb_error;
  endtask

  task automatic apb_write_expect(input logic [APB_ADDR_W-1:0] addr,
                                  input logic [APB_DATA_W-1:0] data, input logic [3:0] strobes,
                                  input bit want_error);
    logic [APB_DATA_W-1:0] rdata;
    logic error;
    apb_access(addr, 1'b1, data, strobes, rdata, error);
    if (error != want_error) begin
      fail($sformatf("write of %h to %h with strobes %b: PSLVERR %0d, the rules give %0d", data,
                     addr, strobes, error, want_error));
    end
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data);
    apb_write_expect(addr, data, 4'hF, 1'b0);
  endtask

  task automatic apb_read_expect(input logic [APB_ADDR_W-1:0] addr,
                                 input logic [APB_DATA_W-1:0] want, input bit want_error,
                                 input string name);
    logic [APB_DATA_W-1:0] rdata;
    logic error;
    apb_access(addr, 1'b0, '0, 4'h0, rdata, error);
    if (rdata != want || error != want_error) begin
      fail($sformatf("%s reads %h with PSLVERR %0d, expected %h and %0d", name, rdata, error,
                     want, want_error));
    end
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] rdata);
    logic error;
    apb_access(addr, 1'b0, '0, 4'h0, rdata, error);
  endtask

  // stream tasks

  task automatic release_reset();
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
  endtask

  task automatic configure(int burst_syms, int code_slot);
    apb_write(ADDR_BURST_SYMS, APB_DATA_W'(burst_syms));
    apb_write(ADDR_CODE_SLOT, APB_DATA_W'(code_slot));
  endtask

  task automatic enable();
    apb_write(ADDR_CTRL, 32'h1);
    dmt_wave_clear();
    wave_next = 0;
  endtask

  // drives count samples of the wave from wave_next in the current valid pattern
  task automatic feed(int count);
    int sent;
    int run;
    bit on;
    sent = 0;
    run = 0;
    on = 1'b1;
    while (sent < count && wave_next < dmt_wave_length()) begin
      bit give;
      @(negedge clk);
      case (valid_mode)
        0: give = 1'b1;
        1: give = ($urandom % 100) < 30;
        default: begin
          if (run == 0) begin
            on = !on;
            run = on ? 1 + int'($urandom % 200) : 1 + int'($urandom % 400);
          end
          run--;
          give = on;
        end
      endcase
      if (give) begin
        int in_i;
        int in_q;
        dmt_wave_sample(wave_next, in_i, in_q);
        s_axis_tdata = '0;
        s_axis_tdata[IN_I_LSB+:SAMPLE_W] = in_i[SAMPLE_W-1:0];
        s_axis_tdata[IN_Q_LSB+:SAMPLE_W] = in_q[SAMPLE_W-1:0];
        // bits outside the two parts are ignored
        s_axis_tdata[15:12] = 4'($urandom);
        s_axis_tdata[31:28] = 4'($urandom);
        drive_index = wave_next;
      end else begin
        s_axis_tdata = 32'($urandom);
        drive_index = -1;
      end
      s_axis_tvalid = give;
      @(posedge clk);
      if (give && s_axis_tready) begin
        wave_next++;
        sent++;
      end
    end
    @(negedge clk);
    s_axis_tvalid = 1'b0;
    drive_index = -1;
  endtask

  task automatic feed_rest();
    feed(dmt_wave_length() - wave_next);
  endtask

  // one burst of the current PRE_REPS after lead samples of noise
  task automatic add_burst(real ecn0_db, real freq, real ppm, real level, int symbols, int lead,
                           int tail);
    int count;
    real start;
    real phase;
    count = lead + dmt_burst_samples(int'(regs[4]), symbols, ppm) + tail;
    start = real'(lead) + dmt_uniform(0.0, 1.0);
    phase = dmt_uniform(0.0, TWO_PI);
    if (dmt_wave_burst(int'($urandom), ecn0_db, freq, phase, ppm, start, level, int'(regs[4]),
                       symbols, count) == 0) begin
      fail("the waveform does not fit the generator's buffer");
    end
    $display("burst: Ec/N0 %.2f dB, frequency %.5f, %.1f ppm, level %.4f, %0d symbols, start %.2f",
             ecn0_db, freq, ppm, level, symbols, start + dmt_wave_length() - count);
  endtask

  task automatic add_random_burst(real ecn0_low, int symbols, int lead);
    add_burst(dmt_uniform(ecn0_low, 10.0), dmt_uniform(-0.004, 0.004), dmt_uniform(-100.0, 100.0),
              dmt_uniform(1.0 / 16.0, 1.0 / 4.0), symbols, lead, 40);
  endtask

  task automatic add_noise(real level, int count);
    if (dmt_wave_noise(int'($urandom), level, count) == 0) begin
      fail("the waveform does not fit the generator's buffer");
    end
  endtask

  // waits for a sample of the wave to be accepted and returns its cycle
  task automatic accepted_cycle(int index, output longint accepted);
    watch_cycle = -1;
    watch_index = index;
    while (watch_cycle < 0) @(negedge clk);
    accepted = watch_cycle;
  endtask

  // lets the next access phase fall in cycle target; called before target - 1 starts
  task automatic wait_for_setup(longint target);
    @(negedge clk);
    while (cycle < target - 2) @(negedge clk);
    if (cycle != target - 2) fail($sformatf("stimulus missed cycle %0d", target));
  endtask

  task automatic drain(int cycles);
    ready_mode = 0;
    repeat (cycles) @(negedge clk);
  endtask

  task automatic expect_at_least(string what, int value, int least);
    if (value < least) fail($sformatf("%s: %0d, at least %0d expected", what, value, least));
  endtask

  task automatic finish_test();
    drain(800);
    if (model_pipe.size() != 0 || beat_writes.size() != 0) fail("the model has work left");
    if (model_symbols.size() != rtl_symbols.size() || rtl_symbol_open) begin
      fail($sformatf("%0d model symbols and %0d design symbols left over", model_symbols.size(),
                     rtl_symbols.size() + int'(rtl_symbol_open)));
    end
    if (model_bursts.size() != rtl_bursts.size()) begin
      fail($sformatf("%0d model bursts and %0d design bursts left over", model_bursts.size(),
                     rtl_bursts.size()));
    end
    if (expected_beats.size() != 0 || stand_in_owed) begin
      fail($sformatf("%0d beats never left", expected_beats.size() + int'(stand_in_owed)));
    end
    if (dut.u_demod_check.beats_waiting() != 0) fail("the port checker has beats left");
    apb_read_expect(ADDR_DETECTS, APB_DATA_W'(count_detects), 1'b0, "DETECTS");
    apb_read_expect(ADDR_FALSE_DETECTS, APB_DATA_W'(count_false), 1'b0, "FALSE_DETECTS");
    apb_read_expect(ADDR_BURSTS, APB_DATA_W'(count_bursts), 1'b0, "BURSTS");
    apb_read_expect(ADDR_OVERFLOWS, APB_DATA_W'(count_overflows), 1'b0, "OVERFLOWS");
    if (status_loaded) begin
      apb_read_expect(ADDR_FREQ_EST, APB_DATA_W'(signed'(16'(status_burst.freq_est))), 1'b0,
                      "FREQ_EST");
      apb_read_expect(ADDR_AMPLITUDE, APB_DATA_W'(status_burst.amplitude), 1'b0, "AMPLITUDE");
      apb_read_expect(ADDR_NOISE_SUM, APB_DATA_W'(status_burst.noise_sum >> NOISE_SUM_SHIFT), 1'b0,
                      "NOISE_SUM");
      apb_read_expect(ADDR_GAIN, APB_DATA_W'(status_burst.gain), 1'b0, "GAIN");
    end
    $display("RESULT %s: %0d symbols and %0d bursts compared, %0d beats (%0d stand-ins), %0d detections, %0d false, %0d overflows, %0d latency checks (%0d behind pending beats), shortest symbol %0d cycles, %0d STATUS reads (%0d at a change), %0d event cycle checks, %0d cycles",
             test_name, symbols_compared, bursts_compared, beats_out, stand_ins, count_detects,
             count_false, count_overflows, dut.u_demod_check.latency_checked,
             dut.u_demod_check.latency_late, symbol_gap_min,
             status_reads, status_change_reads, event_checks, cycle);
    if (errors != 0) begin
      $display("TEST %s FAILED with %0d errors", test_name, errors);
      $fatal(1, "fk_demod_tb: failed");
    end
    $display("TEST %s PASSED", test_name);
    $finish;
  endtask

  // tests

  task automatic test_random();
    int lengths[24];
    int bounds[24];
    configure(63, 0);
    enable();
    foreach (lengths[b]) begin
      lengths[b] = ($urandom % 3 == 0) ? 126 : 63;
      add_random_burst(-10.0, lengths[b], 200 + int'($urandom % 1500));
      bounds[b] = dmt_wave_length();
    end
    add_noise(0.125, 300);

    // each burst's length and code slot written while the burst before runs
    foreach (lengths[b]) begin
      apb_write(ADDR_BURST_SYMS, APB_DATA_W'(lengths[b]));
      apb_write(ADDR_CODE_SLOT, APB_DATA_W'($urandom % 2));
      feed(bounds[b] - wave_next);
    end
    feed_rest();
    expect_at_least("bursts received", count_bursts, 12);
    finish_test();
  endtask

  // DM4: one sample a clock, +100 ppm, no gap between bursts
  task automatic test_back_to_back();
    configure(63, 1);
    enable();
    add_burst(10.0, dmt_uniform(-0.004, 0.004), 100.0, 0.125, 63, 300, 0);
    add_burst(10.0, dmt_uniform(-0.004, 0.004), 100.0, 0.125, 63, 0, 0);
    add_burst(10.0, dmt_uniform(-0.004, 0.004), 100.0, 0.125, 63, 0, 40);
    feed_rest();
    drain(800);
    if (count_bursts != 3) fail($sformatf("the model received %0d of 3 bursts", count_bursts));
    expect_at_least("beats", beats_out, 3 * 63);
    expect_at_least("cycles between symbol starts", int'(symbol_gap_min), SYMBOL_CYCLES_MIN);
    finish_test();
  endtask

  task automatic test_gaps();
    configure(63, 0);
    enable();
    add_random_burst(0.0, 63, 400);
    add_random_burst(0.0, 63, 400);
    valid_mode = 1;
    feed(dmt_wave_length() / 2);
    valid_mode = 2;
    feed_rest();
    valid_mode = 0;
    expect_at_least("bursts", count_bursts, 2);
    finish_test();
  endtask

  // DM2: noise alone, then a low threshold that detects on noise, then a burst
  task automatic test_noise();
    configure(63, 0);
    enable();
    add_noise(0.25, 12000);
    add_noise(1.0 / 16.0, 12000);
    feed_rest();
    apb_write(ADDR_CTRL, 32'h0);
    apb_write(ADDR_THRESH, 32'd300);
    apb_write(ADDR_CTRL, 32'h1);
    dmt_wave_clear();
    wave_next = 0;
    add_noise(0.125, 30000);
    add_burst(10.0, dmt_uniform(-0.004, 0.004), dmt_uniform(-100.0, 100.0), 0.125, 63, 0, 40);
    add_noise(0.125, 4000);
    feed(30000);
    expect_at_least("false detections on noise", count_false, 1);
    if (beats_out != 0) fail("a beat came out of noise");
    feed(dmt_wave_length() - 4000 - wave_next);

    // the search stops, and a detection in progress ends on the noise behind the burst
    apb_write(ADDR_CTRL, 32'h0);
    feed_rest();
    expect_at_least("bursts after the false detections", count_bursts, 1);
    apb_read_expect(ADDR_STATUS, APB_DATA_W'(STATE_IDLE), 1'b0, "STATUS at the end");
    finish_test();
  endtask

  // DM8: overflow in mid-burst, a burst lost to a waiting stand-in, overflow on the last symbol
  task automatic test_backpressure();
    int length;
    configure(63, 1);
    enable();
    add_burst(10.0, 0.001, 30.0, 0.125, 63, 300, 0);
    add_burst(10.0, -0.002, 30.0, 0.125, 63, 0, 0);
    length = dmt_wave_length();
    ready_mode = 2;
    feed(length);
    apb_write(ADDR_BURST_SYMS, 32'd17);
    apb_write(ADDR_CODE_SLOT, 32'd0);
    add_burst(10.0, 0.003, -50.0, 0.125, 17, 0, 300);
    ready_mode = 0;
    feed(2000);
    ready_mode = 2;
    feed_rest();
    apb_write(ADDR_BURST_SYMS, 32'd63);
    add_burst(10.0, -0.001, 80.0, 0.125, 63, 0, 40);
    ready_mode = 0;
    feed(9000);
    ready_mode = 1;
    ready_percent = 50;
    feed_rest();
    ready_mode = 0;
    if (count_overflows != 3 || stand_ins != 2) begin
      fail($sformatf("the stimulus gave %0d overflows and %0d stand-ins, not 3 and 2",
                     count_overflows, stand_ins));
    end
    expect_at_least("latency checks", dut.u_demod_check.latency_checked, 60);
    finish_test();
  endtask

  task automatic test_strong(int gap);
    configure(126, 1);
    enable();
    add_burst(10.0, dmt_uniform(-0.004, 0.004), dmt_uniform(-100.0, 100.0), 0.25, 126, 500, 0);
    add_burst(10.0, dmt_uniform(-0.004, 0.004), dmt_uniform(-100.0, 100.0), 1.0 / 16.0, 126, gap,
              40);
    feed_rest();
    drain(800);
    if (count_bursts != 2) fail($sformatf("the model received %0d of 2 bursts", count_bursts));
    finish_test();
  endtask

  // DM7 and the register rules
  task automatic test_apb();
    logic [APB_DATA_W-1:0] value;
    int word;
    int unmapped[] = '{13, 14, 15, 21, 22, 23, 28, 255, 1023};

    for (int w = 0; w < 28; w++) begin
      if (mapped(w)) begin
        apb_read_expect(APB_ADDR_W'(4 * w), regs.exists(w) ? regs[w] : '0, 1'b0,
                        $sformatf("reset value of word %0d", w));
      end
    end
    foreach (unmapped[i]) begin
      apb_read_expect(APB_ADDR_W'(4 * unmapped[i]), '0, 1'b1, "unmapped word");
      apb_write_expect(APB_ADDR_W'(4 * unmapped[i]), 32'h1, 4'hF, 1'b1);
    end
    for (int w = 0; w < 28; w++) begin
      if (mapped(w) && read_only(w)) apb_write_expect(APB_ADDR_W'(4 * w), '0, 4'hF, 1'b1);
    end

    // reads and writes, with the low address bits ignored
    apb_write(ADDR_PRE_REPS, 32'd63);
    for (int w = 2; w <= 12; w++) begin
      for (int n = 0; n < 3; n++) begin
        value = 32'($urandom) & field_mask(w);
        if (w == 2) value = 1 + ($urandom % BURST_SYMS_MAX);
        if (w inside {[5 : 7]}) value = 1 + ($urandom % 15);
        if (w == 4) value = 45 + ($urandom % 19);
        apb_write_expect(APB_ADDR_W'(4 * w + ($urandom % 4)), value, 4'hF,
                         refused(w, value, 4'hF, STATE_IDLE));
        apb_read_expect(APB_ADDR_W'(4 * w + ($urandom % 4)), regs[w], 1'b0,
                        $sformatf("word %0d", w));
      end
    end

    // strobes, reserved bits and ranges
    for (int w = 1; w <= 12; w++) begin
      for (int lane = 0; lane < 4; lane++) begin
        apb_write_expect(APB_ADDR_W'(4 * w), regs[w], 4'hF & ~(4'h1 << lane), 1'b1);
      end
      value = ~field_mask(w);
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        if (value[bit_index]) begin
          apb_write_expect(APB_ADDR_W'(4 * w), regs[w] | (32'h1 << bit_index), 4'hF, 1'b1);
        end
      end
    end
    apb_write_expect(ADDR_BURST_SYMS, 32'd0, 4'hF, 1'b1);
    apb_write_expect(ADDR_BURST_SYMS, 32'd1009, 4'hF, 1'b1);
    apb_write_expect(ADDR_BURST_SYMS, 32'd1023, 4'hF, 1'b1);
    apb_write_expect(ADDR_BURST_SYMS, 32'd1008, 4'hF, 1'b0);
    apb_write_expect(ADDR_BURST_SYMS, 32'd1, 4'hF, 1'b0);
    apb_write_expect(ADDR_DET_REPS, 32'd0, 4'hF, 1'b1);
    apb_write_expect(ADDR_PULL_REPS, 32'd0, 4'hF, 1'b1);
    apb_write_expect(ADDR_AMP_REPS, 32'd0, 4'hF, 1'b1);

    // the sum rule from the reset values, which meet it exactly
    apb_write(ADDR_DET_REPS, 32'd8);
    apb_write(ADDR_PULL_REPS, 32'd6);
    apb_write(ADDR_AMP_REPS, 32'd8);
    apb_write(ADDR_PRE_REPS, 32'd32);
    apb_write_expect(ADDR_PRE_REPS, 32'd31, 4'hF, 1'b1);
    apb_write_expect(ADDR_DET_REPS, 32'd9, 4'hF, 1'b1);
    apb_write_expect(ADDR_PULL_REPS, 32'd7, 4'hF, 1'b1);
    apb_write_expect(ADDR_AMP_REPS, 32'd9, 4'hF, 1'b1);
    apb_write_expect(ADDR_DET_REPS, 32'd7, 4'hF, 1'b0);
    apb_write_expect(ADDR_PRE_REPS, 32'd31, 4'hF, 1'b0);
    apb_write_expect(ADDR_PRE_REPS, 32'd30, 4'hF, 1'b1);
    apb_write_expect(ADDR_PULL_REPS, 32'd7, 4'hF, 1'b1);
    apb_write_expect(ADDR_PRE_REPS, 32'd63, 4'hF, 1'b0);
    apb_write_expect(ADDR_DET_REPS, 32'd15, 4'hF, 1'b0);
    apb_write_expect(ADDR_PULL_REPS, 32'd15, 4'hF, 1'b0);
    apb_write_expect(ADDR_AMP_REPS, 32'd15, 4'hF, 1'b0);
    apb_write_expect(ADDR_PRE_REPS, 32'd54, 4'hF, 1'b1);
    apb_write_expect(ADDR_PRE_REPS, 32'd55, 4'hF, 1'b0);

    // random writes of the four, every one checked against the rule by the monitor
    for (int n = 0; n < 200; n++) begin
      word = 4 + int'($urandom % 4);
      value = (word == 4) ? 32'($urandom % 64) : 32'($urandom % 16);
      if ($urandom % 16 == 0) value = value | 32'h40;
      apb_write_expect(APB_ADDR_W'(4 * word), value, 4'hF, refused(word, value, 4'hF, STATE_IDLE));
    end
    for (int w = 4; w <= 7; w++) apb_read_expect(APB_ADDR_W'(4 * w), regs[w], 1'b0, "repetition");

    // K_det only while the search is stopped
    apb_write(ADDR_DET_REPS, 32'd1);
    apb_write(ADDR_PULL_REPS, 32'd1);
    apb_write(ADDR_AMP_REPS, 32'd1);
    apb_write(ADDR_PRE_REPS, 32'd40);
    apb_write(ADDR_DET_REPS, 32'd8);
    apb_write(ADDR_PULL_REPS, 32'd6);
    apb_write(ADDR_AMP_REPS, 32'd8);
    apb_write(ADDR_CTRL, 32'h1);
    apb_write_expect(ADDR_DET_REPS, 32'd9, 4'hF, 1'b1);
    apb_write_expect(ADDR_DET_REPS, 32'd8, 4'hF, 1'b1);
    apb_write_expect(ADDR_PULL_REPS, 32'd7, 4'hF, 1'b0);
    apb_write_expect(ADDR_CTRL, 32'h1, 4'hF, 1'b0);
    apb_read_expect(ADDR_STATUS, APB_DATA_W'(STATE_SEARCH), 1'b0, "STATUS while enabled");
    apb_write(ADDR_CTRL, 32'h0);
    apb_read_expect(ADDR_STATUS, APB_DATA_W'(STATE_IDLE), 1'b0, "STATUS after the search stops");
    apb_write_expect(ADDR_DET_REPS, 32'd9, 4'hF, 1'b0);
    apb_read_expect(ADDR_ID, ID_VALUE, 1'b0, "ID");
    finish_test();
  endtask

  // the table of requests that meet in one cycle
  task automatic test_requests();
    int detect_index;
    longint accepted;
    logic [APB_DATA_W-1:0] rdata;

    // a write sampled at detection, in the cycle of the detection
    configure(63, 0);
    enable();
    apb_write_expect(ADDR_DET_REPS, 32'd8, 4'hF, 1'b1);
    add_burst(10.0, 0.002, -40.0, 0.125, 63, 400, 0);
    add_burst(10.0, -0.003, 70.0, 0.125, 63, 0, 0);
    add_noise(0.125, 9000);
    detect_index = dmt_preview(0, dmt_wave_length(), EV_DETECT);
    if (detect_index < 0) fail("no detection in the stimulus");
    fork
      feed_rest();
      begin
        accepted_cycle(detect_index, accepted);
        wait_for_setup(accepted + MODEL_DELAY);
        apb_write(ADDR_BURST_SYMS, 32'd126);
        if (rtl_detect_cycles.size() != 1 || rtl_detect_cycles[0] != accepted + MODEL_DELAY) begin
          fail("the first detection is not in the cycle the stimulus aimed at");
        end

        // writes during a burst, which keeps its sampled values
        apb_write(ADDR_PULL_REPS, 32'd5);
        apb_write(ADDR_CODE_SLOT, 32'd1);
        while (rtl_detect_cycles.size() < 2) @(negedge clk);

        // ENABLE cleared during the second burst, which runs on over the noise behind it
        repeat (3000) @(negedge clk);
        apb_write(ADDR_CTRL, 32'h0);
        apb_write_expect(ADDR_CTRL, 32'h1, 4'hF, 1'b1);
        apb_write_expect(ADDR_DET_REPS, 32'd7, 4'hF, 1'b0);
        apb_write_expect(ADDR_DET_REPS, 32'd8, 4'hF, 1'b0);
        while (wave_next < dmt_wave_length() - 200) apb_read(ADDR_STATUS, rdata);
      end
    join
    drain(200);
    apb_read_expect(ADDR_STATUS, APB_DATA_W'(STATE_IDLE), 1'b0, "STATUS after the run-on burst");
    if (count_bursts != 2) fail($sformatf("%0d bursts of 2 before the restart", count_bursts));

    // ENABLE cleared in the cycle of a detection: the burst is taken and runs to its end
    apb_write(ADDR_BURST_SYMS, 32'd63);
    enable();
    add_noise(0.125, 500);
    add_burst(10.0, 0.001, 20.0, 0.125, 63, 0, 40);
    add_noise(0.125, 3000);
    detect_index = dmt_preview(0, dmt_wave_length(), EV_DETECT);
    if (detect_index < 0) fail("no detection in the stimulus");
    fork
      feed_rest();
      begin
        accepted_cycle(detect_index, accepted);
        wait_for_setup(accepted + MODEL_DELAY);
        apb_write(ADDR_CTRL, 32'h0);
        if (rtl_detect_cycles.size() != 3 || rtl_detect_cycles[2] != accepted + MODEL_DELAY) begin
          fail("the third detection is not in the cycle the stimulus aimed at");
        end
      end
    join
    drain(200);
    apb_read_expect(ADDR_STATUS, APB_DATA_W'(STATE_IDLE), 1'b0, "STATUS after the third burst");
    if (count_bursts != 3) fail($sformatf("%0d bursts of 3", count_bursts));

    // a counter read in the cycle after a detection shows it
    enable();
    add_noise(0.125, 200);
    add_burst(10.0, -0.001, -20.0, 0.125, 63, 0, 40);
    detect_index = dmt_preview(0, dmt_wave_length(), EV_DETECT);
    if (detect_index < 0) fail("no detection in the stimulus");
    fork
      feed_rest();
      begin
        accepted_cycle(detect_index, accepted);
        wait_for_setup(accepted + MODEL_DELAY + 1);
        apb_read(ADDR_DETECTS, rdata);
      end
    join
    if (count_bursts != 4) fail($sformatf("%0d bursts of 4", count_bursts));
    finish_test();
  endtask

  // ENABLE set as soon as a burst that ran on has ended in IDLE
  task automatic test_enable_at_end();
    int end_index;
    longint end_delay;
    longint accepted;

    // the distance from a burst's last sample to its last cycle out of IDLE
    configure(63, 0);
    enable();
    add_burst(10.0, -0.002, 40.0, 0.125, 63, 300, 40);
    add_noise(0.125, 1000);
    end_index = dmt_preview(0, dmt_wave_length(), EV_BURST);
    if (end_index < 0) fail("no burst end in the stimulus");
    fork
      feed_rest();
      begin
        while (rtl_detect_cycles.size() < 1) @(negedge clk);
        apb_write(ADDR_CTRL, 32'h0);
        accepted_cycle(end_index, accepted);
        while (dut.ctrl_state != STATE_IDLE) @(negedge clk);
        end_delay = cycle - 1 - accepted;
      end
    join
    drain(200);

    // refused in that cycle, taken two cycles later
    enable();
    add_noise(0.125, 300);
    add_burst(10.0, 0.002, -30.0, 0.125, 63, 0, 40);
    add_noise(0.125, 1000);
    end_index = dmt_preview(0, dmt_wave_length(), EV_BURST);
    if (end_index < 0) fail("no burst end in the stimulus");
    fork
      feed_rest();
      begin
        while (rtl_detect_cycles.size() < 2) @(negedge clk);
        apb_write(ADDR_CTRL, 32'h0);
        accepted_cycle(end_index, accepted);
        wait_for_setup(accepted + end_delay);
        apb_write_expect(ADDR_CTRL, 32'h1, 4'hF, 1'b1);
        if (dut.ctrl_state != STATE_IDLE || apb_cycle != accepted + end_delay) begin
          fail("the write did not meet the end of the burst");
        end
        apb_write_expect(ADDR_CTRL, 32'h1, 4'hF, 1'b0);
        $display("last sample of the burst accepted in cycle %0d, last cycle out of IDLE %0d, ENABLE taken in cycle %0d",
                 accepted, accepted + end_delay, apb_cycle);
      end
    join

    // the burst before must have left whole, and the next one is received
    dmt_wave_clear();
    wave_next = 0;
    add_burst(10.0, 0.001, -60.0, 0.125, 63, 300, 40);
    feed_rest();
    if (count_bursts != 3) fail($sformatf("%0d bursts of 3", count_bursts));
    finish_test();
  endtask

  // reset in mid-burst, then an access and a sample in the first open cycle
  task automatic test_reset();
    longint release_cycle;
    logic [APB_DATA_W-1:0] rdata;
    configure(63, 1);
    enable();
    add_burst(10.0, 0.002, 50.0, 0.125, 63, 300, 40);
    fork
      feed_rest();
      begin
        // the reset falls in the access phase of a write, which is lost
        while (beats_out < 5) @(negedge clk);
        psel = 1'b1;
        penable = 1'b0;
        pwrite = 1'b1;
        paddr = ADDR_BURST_SYMS;
        pwdata = 32'd17;
        pstrb = 4'hF;
        @(negedge clk);
        penable = 1'b1;
        #2;
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    pwrite = 1'b0;
    #1;
    if (s_axis_tready || m_axis_tvalid || pready) fail("a port open 1 ns after rst_n fell");

    // an access and a sample held against the closed ports
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    paddr = ADDR_ID;
    pwrite = 1'b0;
    s_axis_tvalid = 1'b1;
    @(negedge clk);
    penable = 1'b1;
    repeat (4) @(negedge clk);
    if (pready || s_axis_tready || m_axis_tvalid) fail("a port open in reset");
    psel = 1'b0;
    penable = 1'b0;
    s_axis_tvalid = 1'b0;

    rst_n = 1'b1;
    release_cycle = cycle;
    @(negedge clk);
    @(negedge clk);
    psel = 1'b1;
    paddr = ADDR_BURST_SYMS;
    @(negedge clk);
    if (cycle != release_cycle + 3) fail("the first open cycle was missed");
    penable = 1'b1;
    s_axis_tvalid = 1'b1;
    s_axis_tdata = 32'h0123_0456;
    watch_cycle = -1;
    watch_index = -2;
    drive_index = -2;
    @(negedge clk);
    if (watch_cycle != release_cycle + 3) fail("the sample of the first open cycle was refused");
    drive_index = -1;
    watch_index = -1;
    psel = 1'b0;
    penable = 1'b0;
    s_axis_tvalid = 1'b0;
    if (apb_cycle != release_cycle + 3 || apb_rdata != BURST_SYMS_DEFAULT) begin
      fail($sformatf("first access: cycle %0d data %0d", apb_cycle - release_cycle, apb_rdata));
    end
    apb_read_expect(ADDR_CTRL, '0, 1'b0, "CTRL after reset");
    apb_read_expect(ADDR_CODE_SLOT, '0, 1'b0, "CODE_SLOT after reset");
    apb_read_expect(ADDR_DETECTS, '0, 1'b0, "DETECTS after reset");
    apb_read_expect(ADDR_STATUS, '0, 1'b0, "STATUS after reset");
    repeat (200) @(negedge clk);
    if (beats_out != 5) fail("a beat of the burst in progress came out after reset");

    configure(63, 0);
    enable();
    add_burst(10.0, -0.003, -80.0, 0.125, 63, 300, 40);
    feed_rest();
    if (count_bursts != 1) fail("the burst after reset was not received");
    finish_test();
  endtask

  // rst_n low from time zero with no edge, then a register check and one burst
  task automatic test_power_up();
    configure(63, 0);
    enable();
    add_burst(10.0, 0.001, 10.0, 0.125, 63, 300, 40);
    feed_rest();
    finish_test();
  endtask

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = 4'h0;
    pprot = '0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    m_axis_tready = 1'b1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    dmt_rng_seed(int'($urandom));
    dmt_model_reset();
    regs_reset();

    // Every test but power_up starts its reset with a falling edge at 1 ns. The async reset
    // then acts at once, which a level held low from time zero does not give in simulation.
    if (test_name != "power_up") begin
      rst_n = 1'b1;
      #1 rst_n = 1'b0;
    end
    #1;
    if (s_axis_tready || m_axis_tvalid || pready) begin
      fail($sformatf("a port open before the first clock edge: tready %0d tvalid %0d pready %0d, rst_sync_n %0d ports_open %0d",
                     s_axis_tready, m_axis_tvalid, pready, dut.rst_sync_n, dut.ports_open));
    end
    repeat (3) @(negedge clk);
    release_reset();
    case (test_name)
      "random": begin
        watchdog_cycles = 600_000;
        test_random();
      end
      "back_to_back": begin
        watchdog_cycles = 60_000;
        test_back_to_back();
      end
      "gaps": begin
        watchdog_cycles = 300_000;
        test_gaps();
      end
      "noise": begin
        watchdog_cycles = 120_000;
        test_noise();
      end
      "backpressure": begin
        watchdog_cycles = 120_000;
        test_backpressure();
      end
      "strong": begin
        watchdog_cycles = 70_000;
        test_strong(3000);
      end
      "strong_step": begin
        watchdog_cycles = 70_000;
        test_strong(300);
      end
      "follow": begin
        watchdog_cycles = 200_000;
        test_follow();
      end
      "apb": begin
        watchdog_cycles = 20_000;
        test_apb();
      end
      "requests": begin
        watchdog_cycles = 150_000;
        test_requests();
      end
      "reset": begin
        watchdog_cycles = 60_000;
        test_reset();
      end
      "enable_at_end": begin
        watchdog_cycles = 60_000;
        test_enable_at_end();
      end
      "power_up": begin
        watchdog_cycles = 20_000;
        test_power_up();
      end
      "thresh": begin
        watchdog_cycles = 120_000;
        test_thresh();
      end
      "status_load": begin
        watchdog_cycles = 100_000;
        test_status_load();
      end
      "long_bursts": begin
        watchdog_cycles = 300_000;
        test_long_bursts();
      end
      "extremes": begin
        watchdog_cycles = 150_000;
        test_extremes();
      end
      "late_detect": begin
        watchdog_cycles = 400_000;
        test_late_detect();
      end
      "counter_load": begin
        watchdog_cycles = 80_000;
        test_counter_load();
      end
      "short_gap": begin
        watchdog_cycles = 80_000;
        test_short_gap();
      end
      "short_bursts": begin
        watchdog_cycles = 150_000;
        test_short_bursts(0);
      end
      "short_bursts_mixed": begin
        watchdog_cycles = 150_000;
        test_short_bursts(1);
      end
      "short_bursts_close": begin
        watchdog_cycles = 150_000;
        test_short_bursts(2);
      end
      "marker_timeout": begin
        watchdog_cycles = 80_000;
        test_marker_timeout();
      end
      "full_scale": begin
        watchdog_cycles = 60_000;
        test_full_scale();
      end
      "freq_floor": begin
        watchdog_cycles = 60_000;
        test_freq_floor();
      end
      "short_abut": begin
        watchdog_cycles = 400_000;
        test_short_abut(1'b0);
      end
      "short_abut_reps": begin
        watchdog_cycles = 300_000;
        test_short_abut(1'b1);
      end
      "enable_inside_abut": begin
        watchdog_cycles = 2_000_000;
        test_enable_inside_abut();
      end
      "abut_det_reps": begin
        watchdog_cycles = 3_000_000;
        test_abut_det_reps();
      end
      default: $fatal(1, "fk_demod_tb: no test %s", test_name);
    endcase
  end

  // sink: always ready, ready at random, or stalled
  always @(negedge clk) begin
    case (ready_mode)
      0: m_axis_tready <= 1'b1;
      1: m_axis_tready <= ($urandom % 100) < ready_percent;
      default: m_axis_tready <= 1'b0;
    endcase
  end

  // register timing, the longest bursts, the register extremes and the late detection

  import "DPI-C" function int dmt_preview_events(input int from, input int to, input int switch_at,
                                                input int thresh, input int events,
                                                input int count);
  import "DPI-C" function void dmt_wave_cut(input int length);
  import "DPI-C" function longint dmt_peek_burst(input int field);

  localparam int EV_MARKER = 8;
  // noise crosses on about 4 % of samples, mostly apart
  localparam int THRESH_LOW = 700;
  localparam int THRESH_HIGH = 65535;

  // lets the model take every accepted sample, so that a preview starts at wave_next
  task automatic settle();
    repeat (MODEL_DELAY + 4) @(negedge clk);
    if (model_pipe.size() != 0) fail("the model has samples left to take");
  endtask

  // an access phase in the cycle in which wave sample index is accepted, at one sample a clock
  task automatic write_at_sample(int index, logic [APB_ADDR_W-1:0] addr,
                                 logic [APB_DATA_W-1:0] data);
    longint accepted;
    accepted_cycle(index - 8, accepted);
    wait_for_setup(accepted + 8);
    apb_write(addr, data);
  endtask

  // Samples accepted in the 15 cycles up to a THRESH write may take either value. The
  // write is placed only where the first detections are the same whichever they take.
  function automatic bit thresh_order_free(int index, int value);
    for (int count = 1; count <= 3; count++) begin
      if (dmt_preview_events(wave_next, dmt_wave_length(), index - 15, value, EV_DETECT, count) !=
          dmt_preview_events(wave_next, dmt_wave_length(), index + 1, value, EV_DETECT, count)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic expect_detection_at(int first, longint want, string what);
    if (rtl_detect_cycles.size() <= first || detect_cycles.size() <= first) begin
      fail($sformatf("%s: no detection", what));
    end else begin
      expect_equal({what, ": detection cycle of the design"}, rtl_detect_cycles[first], want);
      expect_equal({what, ": detection cycle of the model"}, detect_cycles[first], want);
    end
  endtask

  task automatic test_thresh();
    int from;
    int start;
    int first;
    int index;
    int detections;
    int beats;
    longint accepted;
    longint want;
    configure(16, 0);
    enable();

    // lowered at noise, so that the first sample accepted after the write detects
    add_noise(0.125, 10000);
    from = wave_next;
    index = -1;
    start = from + 2000;
    while (index < 0 && start < from + 9000) begin
      first = dmt_preview_events(from, dmt_wave_length(), start, THRESH_LOW, EV_DETECT, 1);
      if (first < 0) break;
      if (thresh_order_free(first - 1, THRESH_LOW)) index = first;
      start = first + 1;
    end
    if (index < 0) fail("no crossing at the low threshold with none in the 16 samples before it");
    if (index >= 0 && dmt_preview(from, dmt_wave_length(), EV_DETECT) == index) begin
      fail("the noise detects at the default threshold");
    end
    detections = rtl_detect_cycles.size();
    fork
      feed_rest();
      if (index >= 0) begin
        write_at_sample(index - 1, ADDR_THRESH, THRESH_LOW);
        want = apb_cycle + 1 + MODEL_DELAY;
      end
    join
    if (index >= 0) expect_detection_at(detections, want, "THRESH lowered at noise");

    // raised at noise, with the detecting sample accepted 16 cycles before the write
    settle();
    add_noise(0.125, 10000);
    from = wave_next;
    index = dmt_preview(from, dmt_wave_length(), EV_DETECT);
    if (index < from + 40) begin
      fail("no detection at the low threshold to aim the write at");
    end else if (dmt_preview_events(from, dmt_wave_length(), index, THRESH_HIGH, EV_DETECT, 1) ==
                 index) begin
      fail("the sample detects at both thresholds");
    end else if (!thresh_order_free(index + 16, THRESH_HIGH)) begin
      fail("the write meets a crossing it can change");
    end
    detections = rtl_detect_cycles.size();
    fork
      feed_rest();
      if (index >= from + 40) begin
        accepted_cycle(index, accepted);
        wait_for_setup(accepted + 16);
        apb_write(ADDR_THRESH, THRESH_HIGH);
      end
    join
    if (index >= from + 40) expect_detection_at(detections, accepted + MODEL_DELAY, "THRESH raised at noise");

    // the default back at noise, low during a payload, high during a false detection
    settle();
    add_noise(0.125, 1000);
    add_burst(10.0, dmt_uniform(-0.004, 0.004), dmt_uniform(-100.0, 100.0), 0.125, 16, 300, 0);
    add_noise(0.125, 9000);
    index = wave_next + 300;
    while (!thresh_order_free(index, THRESH_DEFAULT) && index < wave_next + 900) index += 50;
    if (!thresh_order_free(index, THRESH_DEFAULT)) fail("no place at noise for the write");
    detections = rtl_detect_cycles.size();
    beats = beats_out;
    fork
      feed_rest();
      begin
        write_at_sample(index, ADDR_THRESH, THRESH_DEFAULT);
        while (beats_out == beats && wave_next < dmt_wave_length()) @(negedge clk);
        apb_write(ADDR_THRESH, THRESH_LOW);
        while (rtl_detect_cycles.size() < detections + 2 && wave_next < dmt_wave_length()) begin
          @(negedge clk);
        end
        if (rtl_detect_cycles.size() < detections + 2) begin
          fail("no detection on the noise after the burst at the low threshold");
        end else begin
          apb_write(ADDR_THRESH, THRESH_HIGH);
        end
      end
    join

    // the default again in the preamble of a burst
    settle();
    from = wave_next;
    add_burst(10.0, dmt_uniform(-0.004, 0.004), dmt_uniform(-100.0, 100.0), 0.125, 16, 600, 40);
    index = from + 600 + 12 * 128;
    while (!thresh_order_free(index, THRESH_DEFAULT) && index < from + 600 + 16 * 128) index += 16;
    if (!thresh_order_free(index, THRESH_DEFAULT)) fail("no place in the preamble for the write");
    fork
      feed_rest();
      write_at_sample(index, ADDR_THRESH, THRESH_DEFAULT);
    join
    if (count_bursts != 2) fail($sformatf("the model received %0d of 2 bursts", count_bursts));
    finish_test();
  endtask

  function automatic logic [APB_DATA_W-1:0] status_value(int which, longint freq_est,
                                                         longint amplitude, longint noise_sum,
                                                         longint gain);
    case (which)
      0: return APB_DATA_W'(signed'(16'(freq_est)));
      1: return APB_DATA_W'(amplitude);
      2: return APB_DATA_W'(noise_sum >> NOISE_SUM_SHIFT);
      default: return APB_DATA_W'(gain);
    endcase
  endfunction

  // two reads back to back, with access phases in cycles target and target + 2
  task automatic read_pair(logic [APB_ADDR_W-1:0] addr, longint target,
                           output logic [APB_DATA_W-1:0] first,
                           output logic [APB_DATA_W-1:0] second);
    wait_for_setup(target);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    paddr = addr;
    pwrite = 1'b0;
    pstrb = 4'h0;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    first = apb_rdata;
    if (apb_cycle != target) fail("the first read missed its cycle");
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    second = apb_rdata;
    if (apb_cycle != target + 2) fail("the second read missed its cycle");
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // reads of the burst status registers and STATUS around the cycle of their load
  task automatic test_status_load();
    logic [APB_ADDR_W-1:0] addresses[5] = '{ADDR_FREQ_EST, ADDR_AMPLITUDE, ADDR_NOISE_SUM,
                                            ADDR_GAIN, ADDR_STATUS};
    logic [APB_DATA_W-1:0] old_value;
    logic [APB_DATA_W-1:0] new_value;
    logic [APB_DATA_W-1:0] first;
    logic [APB_DATA_W-1:0] second;
    longint accepted;
    longint load_delay;
    longint load_cycle;
    int marker;
    int which;
    int early;
    configure(4, 0);
    enable();
    load_delay = -1;
    for (int b = 0; b < 11; b++) begin
      settle();
      add_burst(10.0, dmt_uniform(-0.004, 0.004), dmt_uniform(-100.0, 100.0),
                b % 2 == 0 ? 0.25 : 1.0 / 16.0, 4, 300, 40);
      marker = dmt_preview_events(wave_next, dmt_wave_length(), -1, 0, EV_MARKER, 1);
      if (marker < 0) begin
        fail("no marker in the stimulus");
        feed_rest();
        continue;
      end

      // burst 0 finds the load cycle, then each register is read at the load and 2 cycles
      // later, and 1 cycle before and after it
      which = (b - 1) % 5;
      early = (b - 1) / 5;
      old_value = '0;
      if (which == 4) begin
        old_value = APB_DATA_W'(STATE_MARKER);
      end else if (status_loaded) begin
        old_value = status_value(which, status_burst.freq_est, status_burst.amplitude,
                                 status_burst.noise_sum, status_burst.gain);
      end
      load_cycle = -1;
      fork
        feed_rest();
        begin
          accepted_cycle(marker, accepted);
          fork
            begin
              while (dut.ctrl_state != STATE_PAYLOAD) @(negedge clk);
              load_cycle = cycle - 1;
            end
            if (b > 0 && load_delay >= 0) begin
              read_pair(addresses[which], accepted + load_delay - early, first, second);
            end
          join
          if (b == 0) begin
            load_delay = load_cycle - accepted;
            $display("STATUS changes to PAYLOAD %0d cycles after the marker's last sample", load_delay);
          end else if (load_cycle != accepted + load_delay) begin
            fail($sformatf("burst %0d loads %0d cycles after its marker's last sample, not %0d", b,
                           load_cycle - accepted, load_delay));
          end
        end
      join
      if (b == 0) continue;

      if (which == 4) begin
        new_value = APB_DATA_W'(STATE_PAYLOAD);
      end else begin
        new_value = status_value(which, dmt_burst(BURST_FREQ_EST), dmt_burst(BURST_AMPLITUDE),
                                 dmt_burst(BURST_NOISE_SUM), dmt_burst(BURST_GAIN));
      end
      if (old_value == new_value) fail($sformatf("register %h: two bursts with one value", addresses[which]));
      if (first != old_value || second != new_value) begin
        fail($sformatf("register %h read %0d and %0d cycles from its load: %h and %h, expected %h and %h",
                       addresses[which], -early, 2 - early, first, second, old_value, new_value));
      end
    end
    if (count_bursts != 11) fail($sformatf("the model received %0d of 11 bursts", count_bursts));
    finish_test();
  endtask

  // two bursts of 1,008 symbols with no gap, at opposite ends of the offsets
  task automatic test_long_bursts();
    real sign;
    sign = ($urandom % 2 == 0) ? 1.0 : -1.0;
    configure(int'(BURST_SYMS_MAX), 1);
    enable();
    add_burst(dmt_uniform(-5.0, 10.0), 0.004 * sign, 100.0, 0.125, int'(BURST_SYMS_MAX), 300, 0);
    add_burst(dmt_uniform(-5.0, 10.0), -0.004 * sign, -100.0, 0.125, int'(BURST_SYMS_MAX), 0, 40);
    feed_rest();
    drain(800);
    if (count_bursts != 2) fail($sformatf("the model received %0d of 2 bursts", count_bursts));
    expect_at_least("beats", beats_out, 2 * int'(BURST_SYMS_MAX));
    expect_at_least("cycles between symbol starts", int'(symbol_gap_min), SYMBOL_CYCLES_MIN);
    finish_test();
  endtask

  // ENABLE cleared once a detection that runs on has ended
  task automatic stop_search();
    apb_write(ADDR_CTRL, 32'h0);
    while (dut.ctrl_state != STATE_IDLE) begin
      add_noise(0.125, 500);
      feed_rest();
    end
  endtask

  // R first up and last down, so that every write meets the sum rule
  task automatic set_reps(int pre, int det, int pull, int amp);
    apb_write(ADDR_PRE_REPS, 32'd63);
    apb_write(ADDR_DET_REPS, APB_DATA_W'(det));
    apb_write(ADDR_PULL_REPS, APB_DATA_W'(pull));
    apb_write(ADDR_AMP_REPS, APB_DATA_W'(amp));
    apb_write(ADDR_PRE_REPS, APB_DATA_W'(pre));
  endtask

  // one burst at each extreme of the repetition counts and the gain fields
  task automatic test_extremes();
    int reps[8][4] = '{
        '{13, 1, 1, 1},
        '{63, 15, 15, 15},
        '{27, 15, 1, 1},
        '{41, 1, 15, 15},
        '{32, 8, 6, 8},
        '{32, 8, 6, 8},
        '{32, 8, 6, 8},
        '{32, 8, 6, 8}
    };
    // timing acquisition and tracking, carrier acquisition and tracking
    logic [APB_DATA_W-1:0] gains[8][4] = '{
        '{TIMING_ACQ_DEFAULT, TIMING_TRK_DEFAULT, CARRIER_ACQ_DEFAULT, CARRIER_TRK_DEFAULT},
        '{TIMING_ACQ_DEFAULT, TIMING_TRK_DEFAULT, CARRIER_ACQ_DEFAULT, CARRIER_TRK_DEFAULT},
        '{TIMING_ACQ_DEFAULT, TIMING_TRK_DEFAULT, CARRIER_ACQ_DEFAULT, CARRIER_TRK_DEFAULT},
        '{TIMING_ACQ_DEFAULT, TIMING_TRK_DEFAULT, CARRIER_ACQ_DEFAULT, CARRIER_TRK_DEFAULT},
        '{32'h0, 32'h0, 32'h0, 32'h0},
        '{32'h1F0F_1F0F, 32'h1F0F_1F0F, 32'h1F0F_1F0F, 32'h1F0F_1F0F},
        '{32'h000F_000F, 32'h000F_000F, 32'h000F_000F, 32'h000F_000F},
        '{32'h1F0F_000F, 32'h000F_1F0F, 32'h1F0F_000F, 32'h000F_1F0F}
    };
    logic [APB_ADDR_W-1:0] gain_addresses[4] = '{ADDR_TIMING_ACQ, ADDR_TIMING_TRK,
                                                 ADDR_CARRIER_ACQ, ADDR_CARRIER_TRK};
    string outcome;
    int bursts;
    int detections;
    outcome = "";
    configure(8, 0);
    for (int c = 0; c < 8; c++) begin
      if (c > 0) stop_search();
      set_reps(reps[c][0], reps[c][1], reps[c][2], reps[c][3]);
      for (int g = 0; g < 4; g++) apb_write(gain_addresses[g], gains[c][g]);
      enable();
      bursts = count_bursts;
      detections = count_detects;
      add_burst(10.0, dmt_uniform(-0.004, 0.004), dmt_uniform(-100.0, 100.0), 0.125, 8, 300, 40);
      add_noise(0.125, 200);
      feed_rest();
      settle();
      outcome = {outcome, $sformatf(" %0d/%0d", count_bursts - bursts, count_detects - detections)};
    end
    $display("RESULT extremes: bursts received / detections of each setting:%s", outcome);
    finish_test();
  endtask

  // weak burst of 16 symbols after lead samples of noise, from a seed given so it can be rebuilt
  task automatic add_weak_burst(int seed, real freq, real phase, real ppm, real start);
    int count;
    count = int'(start) + dmt_burst_samples(int'(regs[4]), 16, ppm) + 40;
    if (dmt_wave_burst(seed, 10.0, freq, phase, ppm, start, 1.0 / 16.0, int'(regs[4]), 16,
                       count) == 0) begin
      fail("the waveform does not fit the generator's buffer");
    end
  endtask

  // the model's outcome for the burst whose last chip is at sample last_chip, from a preview
  // of the wave from base, with the payload ends of the wave
  function automatic string preview_verdict(int base, int last_chip, output int payload_ends);
    string verdict;
    longint end_sample;
    verdict = "lost";
    payload_ends = 0;
    for (int count = 1; count < 12; count++) begin
      if (dmt_preview_events(base, dmt_wave_length(), -1, 0, EV_BURST, count) < 0) break;
      if (dmt_peek_burst(BURST_END) != END_BY_PAYLOAD) continue;
      payload_ends++;
      end_sample = dmt_peek_burst(BURST_END_SAMPLE);
      if (end_sample > last_chip - 64 && end_sample < last_chip + 64) begin
        verdict = "received";
      end else if (end_sample >= last_chip + 64) begin
        verdict = $sformatf("taken with its marker %0d repetitions late",
                            (end_sample - last_chip + 64) / 128);
      end
    end
    return verdict;
  endfunction

  typedef struct {
    string verdict;
    int payload_ends;
    int between;
    longint first_cross;
    longint busy_cross;
    longint busy_end;
    bit busy_false;
  } trial_t;

  // The model's records of a trial, from a preview of the wave from base with THRESH set to
  // thresh from sample switch_at: the outcome of the burst from start to last_chip, its first
  // detection, the detections from after to start, and the trial's first detection.
  function automatic trial_t preview_trial(int base, real start, int last_chip, longint after,
                                           int switch_at, int thresh);
    trial_t trial;
    longint end_sample;
    trial.verdict = "lost";
    trial.payload_ends = 0;
    trial.between = 0;
    trial.first_cross = -1;
    trial.busy_cross = -1;
    trial.busy_end = -1;
    trial.busy_false = 1'b0;
    for (int count = 1; count < 12; count++) begin
      longint crossing;
      bit payload;
      if (dmt_preview_events(base, dmt_wave_length(), switch_at, thresh, EV_BURST, count) < 0) begin
        break;
      end
      crossing = dmt_peek_burst(BURST_CROSS);
      payload = dmt_peek_burst(BURST_END) == END_BY_PAYLOAD;
      end_sample = dmt_peek_burst(BURST_END_SAMPLE);
      if (count == 1) begin
        trial.busy_cross = crossing;
        trial.busy_end = end_sample;
        trial.busy_false = !payload;
      end
      if (real'(crossing) < start) begin
        if (crossing >= after) trial.between++;
      end else if (trial.first_cross < 0) begin
        trial.first_cross = crossing;
      end
      if (!payload) continue;
      trial.payload_ends++;
      if (end_sample > last_chip - 64 && end_sample < last_chip + 64) begin
        trial.verdict = "received";
      end else if (end_sample >= last_chip + 64) begin
        trial.verdict = $sformatf("taken with its marker %0d repetitions late",
                                  (end_sample - last_chip + 64) / 128);
      end else if (real'(end_sample) > start) begin
        trial.verdict = $sformatf("taken with its marker %0d repetitions early",
                                  (last_chip - end_sample + 64) / 128);
      end
    end
    return trial;
  endfunction

  function automatic string repetitions_into(longint crossing, real start);
    if (crossing < 0) return "never detected";
    return $sformatf("first detected %.1f repetitions into its preamble",
                     (real'(crossing) - start) / 128.0);
  endfunction

  // feeds the rest of the wave, with THRESH set back at sample raise_at, and checks that the
  // model and BURSTS count the bursts of the preview
  task automatic play_trial(int raise_at, int payload_ends, output int bursts,
                            output int design_bursts);
    int bursts_before;
    logic [APB_DATA_W-1:0] design_before;
    logic [APB_DATA_W-1:0] design_after;
    bursts_before = count_bursts;
    apb_read(ADDR_BURSTS, design_before);
    fork
      feed_rest();
      if (raise_at >= 0) write_at_sample(raise_at, ADDR_THRESH, THRESH_DEFAULT);
    join
    settle();
    apb_read(ADDR_BURSTS, design_after);
    bursts = count_bursts - bursts_before;
    design_bursts = int'(design_after - design_before);
    expect_equal("bursts of the trial", bursts, payload_ends);
    expect_equal("BURSTS of the trial", design_bursts, payload_ends);
  endtask

  // A false detection on noise at the low threshold, then a weak burst at an offset from it.
  // THRESH is lowered while no sample is in flight and set back during ACQUIRE, where no
  // crossing counts, so that the model takes both writes at the design's samples.
  task automatic busy_trials();
    int offsets[5] = '{100, 400, 700, 1400, 2800};
    int base;
    int detect_at;
    int raise_at;
    int weak_end;
    int bursts;
    int design_bursts;
    longint crossing;
    real start;
    string summary;
    trial_t trial;
    foreach (offsets[t]) begin
      while (dmt_model_state() != MODEL_SEARCH) begin
        add_noise(0.0255, 500);
        feed_rest();
        settle();
      end
      settle();
      base = wave_next;
      apb_write(ADDR_THRESH, THRESH_LOW);
      add_noise(0.125, 6000);
      detect_at = dmt_preview(base, dmt_wave_length(), EV_DETECT);
      crossing = -1;
      if (dmt_preview_events(base, dmt_wave_length(), -1, 0, EV_BURST, 1) >= 0) begin
        crossing = dmt_peek_burst(BURST_CROSS);
      end
      if (detect_at < 0 || detect_at > base + 3000 || crossing < base - 128) begin
        fail("no false detection at the low threshold");
        apb_write(ADDR_THRESH, THRESH_DEFAULT);
        feed_rest();
        continue;
      end
      raise_at = detect_at + 40;

      // the noise is cut after the detecting sample; the weak burst's noise goes on after it,
      // so that a payload taken late still ends
      dmt_wave_cut(detect_at + 1);
      start = real'(crossing + offsets[t]) + dmt_uniform(0.0, 1.0);
      add_weak_burst(int'($urandom), dmt_uniform(-0.004, 0.004), dmt_uniform(0.0, TWO_PI),
                     dmt_uniform(-100.0, 100.0), start - real'(detect_at + 1));
      weak_end = dmt_wave_length() - 40;
      add_noise(0.0255, 2500);
      if (dmt_preview(base, dmt_wave_length(), EV_DETECT) != detect_at) begin
        fail("the weak burst moved the false detection");
      end
      if (!thresh_order_free(raise_at, THRESH_DEFAULT)) begin
        fail("the raise meets a crossing it can change");
      end
      trial = preview_trial(base, start, weak_end, base, raise_at, THRESH_DEFAULT);
      if (trial.busy_cross != crossing) fail("the trial's first detection is not the one aimed at");
      if (trial.busy_false && real'(trial.busy_end) < start && trial.verdict != "received") begin
        fail($sformatf("a burst after the false detection had ended was %s", trial.verdict));
      end

      play_trial(raise_at, trial.payload_ends, bursts, design_bursts);
      if (trial.busy_false) begin
        summary = $sformatf("false, busy %0d samples, weak burst %0d samples after it %s",
                            trial.busy_end - crossing, offsets[t],
                            repetitions_into(trial.first_cross, start));
      end else begin
        summary = $sformatf("not false, weak burst %0d samples after it taken by that detection",
                            offsets[t]);
      end
      $display("RESULT late_detect: detection at THRESH %0d %s, %s, %0d bursts in the model and %0d in BURSTS",
               THRESH_LOW, summary, trial.verdict, bursts, design_bursts);
    end
  endtask

  // a weak burst at an offset from the end of one 12 dB stronger, which must be received
  task automatic strong_trials();
    int offsets[12] = '{0, 100, 200, 300, 400, 500, 600, 800, 1000, 1200, 1500, 2000};
    int base;
    int strong_end;
    int weak_end;
    int bursts;
    int design_bursts;
    real start;
    trial_t trial;
    foreach (offsets[t]) begin
      settle();
      base = wave_next;
      add_burst(10.0, dmt_uniform(-0.004, 0.004), dmt_uniform(-100.0, 100.0), 0.25, 16, 300, 0);
      strong_end = dmt_wave_length();
      start = real'(offsets[t]) + dmt_uniform(0.0, 1.0);
      add_weak_burst(int'($urandom), dmt_uniform(-0.004, 0.004), dmt_uniform(0.0, TWO_PI),
                     dmt_uniform(-100.0, 100.0), start);
      start += real'(strong_end);
      weak_end = dmt_wave_length() - 40;
      add_noise(0.0255, 2500);
      trial = preview_trial(base, start, weak_end, strong_end, -1, 0);
      if (trial.verdict != "received") begin
        fail($sformatf("a weak burst %0d samples after a strong one was %s", offsets[t],
                       trial.verdict));
      end

      play_trial(-1, trial.payload_ends, bursts, design_bursts);
      $display("RESULT late_detect: weak burst %0d samples after the strong burst %s, %s, %0d detections between them, %0d bursts in the model and %0d in BURSTS",
               offsets[t], repetitions_into(trial.first_cross, start), trial.verdict,
               trial.between, bursts, design_bursts);
    end
  endtask

  task automatic test_late_detect();
    configure(16, 0);
    enable();
    add_noise(0.0255, 2000);
    feed_rest();
    busy_trials();
    strong_trials();
    finish_test();
  endtask

  // chip Ec/N0 of Eb/N0 1.6 dB at code rate 0.7569, where the chain reaches FER 1e-2
  localparam real FOLLOW_ECN0 = -9.89;
  localparam real FOLLOW_STEP_DB = 10.0;

  // A burst at the operating point 0 to 300 samples after one 10 dB stronger, both at the
  // same Ec/N0. Every record is compared with the model, and BURSTS must count the model's
  // bursts of each trial. The burst's outcome is reported, not required, because the
  // algorithm loses some of these bursts, and one lost by the design and the model alike is
  // not a failure.
  task automatic test_follow();
    int offsets[5] = '{0, 50, 100, 200, 300};
    int base;
    int stronger_end;
    int last_chip;
    int count;
    int bursts;
    int design_bursts;
    real step;
    real level;
    real noise;
    real ppm;
    real start;
    trial_t trial;
    step = 10.0 ** (FOLLOW_STEP_DB / 20.0);
    noise = $sqrt(2.0 / (2.0 + 10.0 ** (FOLLOW_ECN0 / 10.0)));
    configure(16, 0);
    enable();
    add_noise(0.0625, 2000);
    feed_rest();
    foreach (offsets[t]) begin
      settle();
      base = wave_next;

      // both levels within the input range of 1/16 to 1/4
      level = (1.0 / 16.0) * ((4.0 / step) ** dmt_uniform(0.0, 1.0));
      add_burst(FOLLOW_ECN0, dmt_uniform(-0.004, 0.004), dmt_uniform(-100.0, 100.0),
                level * step, 16, 300, 0);
      stronger_end = dmt_wave_length();

      ppm = dmt_uniform(-100.0, 100.0);
      start = real'(offsets[t]) + dmt_uniform(0.0, 1.0);
      count = int'(start) + dmt_burst_samples(int'(regs[4]), 16, ppm) + 40;
      if (dmt_wave_burst(int'($urandom), FOLLOW_ECN0, dmt_uniform(-0.004, 0.004),
                         dmt_uniform(0.0, TWO_PI), ppm, start, level, int'(regs[4]), 16,
                         count) == 0) begin
        fail("the waveform does not fit the generator's buffer");
      end
      start += real'(stronger_end);
      last_chip = dmt_wave_length() - 40;
      add_noise(level * noise, 2500);

      trial = preview_trial(base, start, last_chip, stronger_end, -1, 0);
      play_trial(-1, trial.payload_ends, bursts, design_bursts);
      $display("RESULT follow: burst at level %.4f %0d samples after one 10 dB stronger %s, %s, %0d detections between them, %0d bursts in the model and %0d in BURSTS",
               level, offsets[t], repetitions_into(trial.first_cross, start), trial.verdict,
               trial.between, bursts, design_bursts);
    end
    finish_test();
  endtask

  // a counter read twice around its event: the old value up to the event's cycle, then the new
  task automatic counter_pair(logic [APB_ADDR_W-1:0] addr, string name, longint target,
                              int early, int old);
    logic [APB_DATA_W-1:0] first;
    logic [APB_DATA_W-1:0] second;
    read_pair(addr, target - early, first, second);
    if (first != APB_DATA_W'(old) || second != APB_DATA_W'(old + 1)) begin
      fail($sformatf("%s read %0d and %0d cycles from its event: %0d and %0d, expected %0d and %0d",
                     name, -early, 2 - early, first, second, old, old + 1));
    end
  endtask

  // DETECTS, BURSTS and FALSE_DETECTS read in and around the cycle of their event
  task automatic test_counter_load();
    longint accepted;
    longint end_delay[2];
    int detect_index;
    int end_index;
    int detects;
    int bursts;
    int falses;
    int pairs;
    bit false_end;
    string kind;
    configure(4, 0);
    pairs = 0;
    enable();
    end_delay = '{-1, -1};

    // three bursts, then noise at the low threshold, which gives false detections
    for (int segment = 0; segment < 6; segment++) begin
      settle();
      if (segment == 3) apb_write(ADDR_THRESH, THRESH_LOW);
      if (segment < 3) begin
        add_burst(10.0, dmt_uniform(-0.004, 0.004), dmt_uniform(-100.0, 100.0), 0.125, 4, 300, 40);
      end else begin
        add_noise(0.125, 6000);
      end
      detect_index = dmt_preview(wave_next, dmt_wave_length(), EV_DETECT);
      // the first end of the kind wanted, since a burst can follow a false detection
      false_end = segment >= 3;
      end_index = -1;
      for (int count = 1; count < 6; count++) begin
        end_index = dmt_preview_events(wave_next, dmt_wave_length(), -1, 0, EV_BURST, count);
        if (end_index < 0 || (dmt_peek_burst(BURST_END) != END_BY_PAYLOAD) == false_end) break;
        end_index = -1;
      end
      if (end_index < 0) begin
        fail("the stimulus does not end the detection it was made for");
        feed_rest();
        continue;
      end
      detects = count_detects;
      bursts = count_bursts;
      falses = count_false;
      fork
        feed_rest();
        begin
          if (segment < 2 && detect_index >= 0 && detect_index < end_index) begin
            accepted_cycle(detect_index, accepted);
            counter_pair(ADDR_DETECTS, "DETECTS", accepted + MODEL_DELAY, segment, detects);
            pairs++;
          end
          // aimed from 10 samples before the last, at one sample a clock
          accepted_cycle(end_index - 10, accepted);
          accepted += 10;
          if (end_delay[false_end] < 0) begin
            while (dut.ctrl_state != STATE_SEARCH) @(negedge clk);
            end_delay[false_end] = cycle - 1 - accepted;
            kind = false_end ? "false detection" : "burst";
            $display("STATUS returns to SEARCH %0d cycles after the last sample of a %s",
                     end_delay[false_end], kind);
          end else if (false_end) begin
            counter_pair(ADDR_FALSE_DETECTS, "FALSE_DETECTS", accepted + end_delay[1], segment - 4,
                         falses);
            pairs++;
          end else begin
            counter_pair(ADDR_BURSTS, "BURSTS", accepted + end_delay[0], segment - 1, bursts);
            pairs++;
          end
        end
      join
    end
    settle();
    apb_write(ADDR_THRESH, THRESH_DEFAULT);
    if (pairs != 6) fail($sformatf("%0d of 6 counter reads were made", pairs));
    finish_test();
  endtask

  // a burst of 4 symbols close behind another, while the first one's preamble is still in the
  // detector's sum
  task automatic test_short_gap();
    int gaps[3] = '{50, 150, 300};
    int base;
    int last_chip;
    int bursts_before;
    int payload_ends;
    string verdict;
    logic [APB_DATA_W-1:0] design_before;
    logic [APB_DATA_W-1:0] design_after;
    configure(4, 0);
    enable();
    foreach (gaps[t]) begin
      settle();
      base = wave_next;
      add_burst(10.0, dmt_uniform(-0.004, 0.004), dmt_uniform(-100.0, 100.0), 0.125, 4, 300, 0);
      add_burst(10.0, dmt_uniform(-0.004, 0.004), dmt_uniform(-100.0, 100.0), 0.125, 4, gaps[t], 40);
      last_chip = dmt_wave_length() - 40;
      add_noise(0.051, 2500);
      verdict = preview_verdict(base, last_chip, payload_ends);
      bursts_before = count_bursts;
      apb_read(ADDR_BURSTS, design_before);
      feed_rest();
      settle();
      apb_read(ADDR_BURSTS, design_after);
      expect_equal("bursts of the trial", count_bursts - bursts_before, payload_ends);
      expect_equal("BURSTS of the trial", longint'(design_after - design_before), payload_ends);
      $display("RESULT short_gap: second burst %0d samples after the first %s, %0d bursts in the model and %0d in BURSTS",
               gaps[t], verdict, count_bursts - bursts_before, design_after - design_before);
    end
    finish_test();
  endtask

  // Bursts of one and two symbols, noiseless (Ec/N0 above 90 dB) and with noise. The bursts
  // of plan 0 are 3,000 samples apart. Plan 1 has three bursts back to back after bursts of
  // two symbols, and plan 2 six after bursts of one symbol. BURST_SYMS is written for each
  // burst while the burst before it runs. A burst is received when the model ends a payload
  // within half a repetition of its last chip, or of the repetition after it for one symbol.
  task automatic test_short_bursts(int plan);
    int symbols[9];
    real ecn0[9];
    int leads[9];
    int bounds[9];
    bit received[9];
    longint ends[$];
    bit matched[$];
    int ends_seen;
    int last_beats;
    int lost;
    int wrong;
    string outcome;
    case (plan)
      0: begin
        symbols = '{1, 2, 1, 2, 1, 2, 1, 2, 1};
        ecn0 = '{100.0, 100.0, 10.0, 10.0, 100.0, 10.0, 0.0, 0.0, 10.0};
        leads = '{3000, 3000, 3000, 3000, 3000, 3000, 3000, 3000, 3000};
      end
      1: begin
        symbols = '{1, 1, 2, 2, 2, 1, 2, 1, 2};
        ecn0 = '{100.0, 10.0, 100.0, 10.0, 100.0, 10.0, 10.0, 0.0, 0.0};
        leads = '{300, 600, 600, 0, 0, 0, 600, 600, 600};
      end
      default: begin
        symbols = '{1, 1, 1, 2, 1, 2, 1, 1, 2};
        ecn0 = '{100.0, 100.0, 10.0, 10.0, 100.0, 100.0, 10.0, 10.0, 100.0};
        leads = '{300, 0, 0, 0, 600, 0, 600, 0, 0};
      end
    endcase
    configure(symbols[0], 1);
    enable();
    foreach (symbols[b]) begin
      add_burst(ecn0[b], dmt_uniform(-0.004, 0.004), dmt_uniform(-100.0, 100.0), 0.125, symbols[b],
                leads[b], 0);
      bounds[b] = dmt_wave_length();
    end
    add_noise(0.125, 1000);

    // tlast beats and the model's payload ends
    last_beats = 0;
    ends_seen = model_bursts_seen;
    fork
      forever begin
        @(negedge clk);
        if (rst_n && m_axis_tvalid && m_axis_tready && m_axis_tlast) last_beats++;
        if (model_bursts_seen != ends_seen) begin
          ends_seen = model_bursts_seen;
          if (int'(dmt_burst(BURST_END)) == END_BY_PAYLOAD) begin
            ends.push_back(dmt_burst(BURST_END_SAMPLE));
            matched.push_back(1'b0);
          end
        end
      end
    join_none
    foreach (symbols[b]) begin
      if (b > 0) begin
        apb_write(ADDR_BURST_SYMS, APB_DATA_W'(symbols[b]));
        apb_write(ADDR_CODE_SLOT, APB_DATA_W'(b % 2));
      end
      feed(bounds[b] - wave_next);
    end
    feed_rest();
    drain(800);

    lost = 0;
    outcome = "";
    foreach (symbols[b]) begin
      longint last_chip;
      last_chip = longint'(bounds[b]) + (symbols[b] == 1 ? 128 : 0);
      received[b] = 1'b0;
      foreach (ends[e]) begin
        if (ends[e] > last_chip - 64 && ends[e] < last_chip + 64) begin
          received[b] = 1'b1;
          matched[e] = 1'b1;
        end
      end
      if (!received[b] && ecn0[b] >= 10.0) begin
        lost++;
        fail($sformatf("burst %0d of %0d symbols at %.0f dB, %0d samples after the one before, lost",
                       b, symbols[b], ecn0[b], leads[b]));
      end
      outcome = {outcome, $sformatf(" %0d", received[b])};
    end
    wrong = 0;
    foreach (ends[e]) begin
      if (!matched[e]) begin
        wrong++;
        fail($sformatf("a payload that ends at sample %0d, at no burst's end", ends[e]));
      end
    end
    expect_equal("beats with tlast", longint'(last_beats), longint'(count_bursts));
    if (beats_out < count_bursts || beats_out > 2 * count_bursts) begin
      fail($sformatf("%0d beats for %0d bursts of one or two symbols", beats_out, count_bursts));
    end
    $display("RESULT %s: received by burst:%s, %0d lost at 10 dB and above, %0d payloads at no burst's end, %0d beats",
             test_name, outcome, lost, wrong, beats_out);
    finish_test();
  endtask

  // a preamble of 63 repetitions against PRE_REPS = 32, so that the marker search times out
  task automatic test_marker_timeout();
    configure(63, 0);
    apb_write(ADDR_PRE_REPS, 32'd63);
    enable();
    add_burst(10.0, dmt_uniform(-0.004, 0.004), dmt_uniform(-100.0, 100.0), 0.125, 63, 300, 40);
    apb_write(ADDR_PRE_REPS, 32'd32);
    add_noise(0.125, 3000);
    feed_rest();
    expect_at_least("false detections", count_false, 1);
    finish_test();
  endtask

  // bursts at and near full scale, clipped at the input
  task automatic test_full_scale();
    configure(63, 1);
    enable();
    add_burst(10.0, dmt_uniform(-0.004, 0.004), dmt_uniform(-100.0, 100.0), 1.0, 63, 300, 0);
    add_burst(20.0, dmt_uniform(-0.004, 0.004), dmt_uniform(-100.0, 100.0), 0.5, 63, 500, 40);
    feed_rest();
    expect_at_least("detections", count_detects, 2);
    finish_test();
  endtask

  // A noiseless burst at -1/128 of the chip rate turns exactly half a cycle a repetition,
  // so S lies on the negative real axis and theta is -2^15. 4 theta is then one below the
  // frequency word's range and is clamped. The offset is about twice the largest that the
  // waveform allows.
  task automatic test_freq_floor();
    int count;
    configure(63, 0);
    enable();
    count = 300 + dmt_burst_samples(int'(regs[4]), 63, 0.0) + 40;
    if (dmt_wave_burst(int'($urandom), 100.0, -1.0 / 128.0, 0.0, 0.0, 300.0, 0.25, int'(regs[4]),
                       63, count) == 0) begin
      fail("the waveform does not fit the generator's buffer");
    end
    feed_rest();
    drain(800);
    expect_at_least("detections", count_detects, 1);
    apb_read_expect(ADDR_FREQ_EST, 32'hFFFF_8000, 1'b0, "FREQ_EST of the burst at -1/128");
    finish_test();
  endtask

  // short bursts back to back, each from a transmitter of its own

  localparam int ABUT_BURSTS = 8;
  localparam int ABUT_LOOK_AHEAD = MF_HALF + 3;
  localparam real ABUT_NOISE = 0.0255;

  typedef struct {
    int group;
    int index;
    int symbols;
    real first_chip;
    real chip_period;
  } abut_burst_t;

  typedef struct {
    int burst;
    int symbol;
    int value;
    bit last;
    bit slot;
    int k_last;
  } abut_symbol_t;

  typedef struct {
    longint cycle;
    int value;
    bit last;
    bit slot;
  } abut_beat_t;

  // kept in the module, because Verilator 5.052 emits C++ that does not compile for a write
  // from a forked process to an associative array of the task
  abut_burst_t abut_bursts[$];
  abut_beat_t abut_taken[$];
  longint abut_accepts[int];
  int abut_sample_at[longint];

  function automatic int largest_metric(logic [OUT_W-1:0] data);
    int best;
    best = 0;
    for (int row = 1; row < ROWS; row++) begin
      if (data[row*METRIC_W+:METRIC_W] > data[best*METRIC_W+:METRIC_W]) best = row;
    end
    return best;
  endfunction

  // where the chip that completes at input sample k lies among the bursts sent
  function automatic string abut_place(int k, int reps);
    real offset;
    int repetition;
    if (k < 0) return "no accepted sample";
    foreach (abut_bursts[b]) begin
      offset = real'(k - ABUT_LOOK_AHEAD) - abut_bursts[b].first_chip;
      repetition = int'($floor(offset / (real'(CHIPS) * abut_bursts[b].chip_period)));
      if (offset < 0.0 || repetition >= reps + 2 + abut_bursts[b].symbols) continue;
      if (repetition < reps) begin
        return $sformatf("preamble repetition %0d of burst %0d of N=%0d", repetition,
                         abut_bursts[b].index, abut_bursts[b].symbols);
      end else if (repetition < reps + 2) begin
        return $sformatf("marker repetition %0d of burst %0d of N=%0d", repetition - reps,
                         abut_bursts[b].index, abut_bursts[b].symbols);
      end
      return $sformatf("symbol %0d of burst %0d of N=%0d", repetition - reps - 2,
                       abut_bursts[b].index, abut_bursts[b].symbols);
    end
    return $sformatf("noise at sample %0d", k);
  endfunction

  // For each N, eight bursts of N symbols after 1,200 samples of noise and before 3,000. Each
  // burst's first chip comes one chip period and a fraction of a sample after the last chip
  // of the burst before. A beat belongs to symbol j of a burst when it is beat j of its frame
  // and leaves within 64 cycles of LATENCY after the accept of that symbol's sample k_last.
  task automatic test_short_abut(bit edge_reps);
    int lengths[$];
    int reps;
    int slot;
    int base;
    int count;
    int frame_beat;
    int received;
    int strays;
    int symbol_errors;
    int group_received[$];
    int group_strays[$];
    int group_errors[$];
    longint group_start[$];
    real ppm;
    real chip;
    real start;
    real first;
    real next;
    bit claimed[];
    bit wrong[];
    bit stray_open;
    string outcome;
    string stray_frames[$];
    logic [APB_DATA_W-1:0] state;
    logic [APB_DATA_W-1:0] design_bursts;
    abut_symbol_t sent[$];

    if (edge_reps) begin
      set_reps(33, 15, 4, 4);
      lengths = '{1, 2, 3, 6};
    end else begin
      lengths = '{1, 2, 3, 4, 5, 6};
    end
    reps = int'(regs[4]);
    abut_bursts.delete();
    abut_taken.delete();
    abut_accepts.delete();
    abut_sample_at.delete();
    enable();

    fork
      forever begin
        @(posedge clk);
        if (s_axis_tvalid && s_axis_tready && drive_index >= 0) begin
          abut_accepts[drive_index] = cycle;
          abut_sample_at[cycle] = drive_index;
        end
        if (m_axis_tvalid && m_axis_tready) begin
          abut_beat_t beat;
          beat.cycle = cycle;
          beat.value = largest_metric(m_axis_tdata);
          beat.last = m_axis_tlast;
          beat.slot = m_axis_tuser[0];
          abut_taken.push_back(beat);
        end
      end
    join_none

    foreach (lengths[g]) begin
      // With no sample in flight the state cannot change, so a write made while STATUS reads
      // SEARCH is taken by the group's first detection and by no earlier one.
      settle();
      apb_read(ADDR_STATUS, state);
      for (int tries = 0; tries < 8 && state != APB_DATA_W'(STATE_SEARCH); tries++) begin
        add_noise(ABUT_NOISE, 500);
        feed_rest();
        settle();
        apb_read(ADDR_STATUS, state);
      end
      if (state != APB_DATA_W'(STATE_SEARCH)) fail("no return to SEARCH before the next group");
      slot = int'($urandom % 2);
      configure(lengths[g], slot);

      group_start.push_back(longint'(dmt_wave_length()));
      add_noise(ABUT_NOISE, 1200);
      start = dmt_uniform(0.0, 1.0);
      for (int b = 0; b < ABUT_BURSTS; b++) begin
        abut_burst_t burst;
        base = dmt_wave_length();
        ppm = dmt_uniform(-100.0, 100.0);
        chip = 2.0 / (1.0 + ppm * 1e-6);
        first = real'(base) + start;
        next = first + real'((reps + 2 + lengths[g]) * CHIPS) * chip + dmt_uniform(0.0, 1.0);
        count = int'($floor(next)) - base;
        if (dmt_wave_burst(int'($urandom), 10.0, dmt_uniform(-0.004, 0.004),
                           dmt_uniform(0.0, TWO_PI), ppm, start,
                           (1.0 / 16.0) * (4.0 ** dmt_uniform(0.0, 1.0)), reps, lengths[g],
                           count) == 0) begin
          fail("the waveform does not fit the generator's buffer");
        end
        for (int j = 0; j < lengths[g]; j++) begin
          abut_symbol_t symbol;
          symbol.burst = abut_bursts.size();
          symbol.symbol = j;
          symbol.value = dmt_sent_symbol(j);
          symbol.last = j == lengths[g] - 1;
          symbol.slot = slot[0];
          symbol.k_last = int'($floor(first + real'((reps + 2 + j) * CHIPS + CHIPS - 1) * chip)) +
              ABUT_LOOK_AHEAD;
          sent.push_back(symbol);
        end
        burst.group = g;
        burst.index = b;
        burst.symbols = lengths[g];
        burst.first_chip = first;
        burst.chip_period = chip;
        abut_bursts.push_back(burst);
        start = next - $floor(next);
      end
      add_noise(ABUT_NOISE, 3000);
      feed_rest();
    end
    settle();
    drain(200);

    // each beat against the symbols sent
    claimed = new[sent.size()];
    wrong = new[abut_bursts.size()];
    foreach (lengths[g]) begin
      group_strays.push_back(0);
      group_errors.push_back(0);
      group_received.push_back(0);
    end
    strays = 0;
    symbol_errors = 0;
    frame_beat = 0;
    stray_open = 1'b0;
    foreach (abut_taken[t]) begin
      abut_beat_t beat;
      longint expected;
      int match;
      int k;
      int group;
      beat = abut_taken[t];
      match = -1;
      foreach (sent[s]) begin
        if (sent[s].symbol == frame_beat && abut_accepts.exists(sent[s].k_last)) begin
          expected = abut_accepts[sent[s].k_last] + longint'(LATENCY);
          if (beat.cycle > expected - 64 && beat.cycle < expected + 64) match = s;
        end
      end
      expected = beat.cycle - longint'(LATENCY);
      k = abut_sample_at.exists(expected) ? abut_sample_at[expected] : -1;
      group = 0;
      foreach (group_start[g]) if (longint'(k) >= group_start[g]) group = g;
      if (match >= 0 && !claimed[match]) begin
        claimed[match] = 1'b1;
        stray_open = 1'b0;
        if (beat.value != sent[match].value) begin
          symbol_errors++;
          group_errors[group]++;
          wrong[sent[match].burst] = 1'b1;
          fail($sformatf("%s: largest metric at row %0d, symbol %0d sent", abut_place(k, reps),
                         beat.value, sent[match].value));
        end
        if (beat.last != sent[match].last || beat.slot != sent[match].slot) begin
          wrong[sent[match].burst] = 1'b1;
          fail($sformatf("%s: tlast %0d tuser %0d, expected %0d %0d", abut_place(k, reps),
                         beat.last, beat.slot, sent[match].last, sent[match].slot));
        end
      end else begin
        strays++;
        group_strays[group]++;
        if (!stray_open) begin
          stray_frames.push_back($sformatf("beat %0d of a frame at no burst, from %s", frame_beat,
                                           abut_place(k, reps)));
        end
        stray_open = !beat.last;
      end
      frame_beat = beat.last ? 0 : frame_beat + 1;
    end

    // whole bursts, group by group
    received = 0;
    outcome = "";
    foreach (abut_bursts[b]) begin
      int beats;
      beats = 0;
      foreach (sent[s]) if (sent[s].burst == b && claimed[s]) beats++;
      if (beats == abut_bursts[b].symbols && !wrong[b]) begin
        received++;
        group_received[abut_bursts[b].group]++;
      end else if (beats == 0) begin
        fail($sformatf("burst %0d of N=%0d lost", abut_bursts[b].index, abut_bursts[b].symbols));
      end else begin
        fail($sformatf("burst %0d of N=%0d received in part or with a wrong beat",
                       abut_bursts[b].index, abut_bursts[b].symbols));
      end
      if (abut_bursts[b].index == 0) begin
        outcome = {outcome, $sformatf(" N=%0d ", abut_bursts[b].symbols)};
      end
      outcome = {outcome, beats == abut_bursts[b].symbols && !wrong[b] ? "1" : "0"};
    end
    foreach (stray_frames[f]) fail(stray_frames[f]);
    foreach (lengths[g]) begin
      $display("group N=%0d: %0d of %0d bursts received whole, %0d beats at no burst, %0d symbol errors",
               lengths[g], group_received[g], ABUT_BURSTS, group_strays[g], group_errors[g]);
    end
    apb_read(ADDR_BURSTS, design_bursts);
    if (design_bursts != APB_DATA_W'(abut_bursts.size())) begin
      fail($sformatf("BURSTS reads %0d after %0d bursts sent", design_bursts, abut_bursts.size()));
    end
    $display("RESULT %s: %0d of %0d bursts received, %0d beats at no burst, %0d symbol errors, BURSTS %0d, received by burst:%s",
             test_name, received, abut_bursts.size(), strays, symbol_errors, design_bursts, outcome);
    finish_test();
  endtask

  // ENABLE set inside the preamble of a burst that another burst follows at once

  localparam int INSIDE_TRIALS = 120;
  localparam int INSIDE_ENABLE_FIRST = 9;
  localparam int INSIDE_ENABLE_LAST = 16;
  localparam int INSIDE_LEAD = 600;
  localparam int INSIDE_TAIL = 3000;

  // beats first to last of the trial are X's frame: every symbol at its latency
  function automatic bit inside_x_frame(int first, int last, abut_symbol_t x_symbols[$]);
    longint expected;
    if (last - first + 1 != x_symbols.size()) return 1'b0;
    foreach (x_symbols[j]) begin
      abut_beat_t beat;
      beat = abut_taken[first+j];
      if (!abut_accepts.exists(x_symbols[j].k_last)) return 1'b0;
      expected = abut_accepts[x_symbols[j].k_last] + longint'(LATENCY);
      if (beat.cycle <= expected - 64 || beat.cycle >= expected + 64) return 1'b0;
      if (beat.value != x_symbols[j].value || beat.last != x_symbols[j].last ||
          beat.slot != x_symbols[j].slot) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic int inside_sample_of(abut_beat_t beat);
    longint accepted;
    accepted = beat.cycle - longint'(LATENCY);
    return abut_sample_at.exists(accepted) ? abut_sample_at[accepted] : -1;
  endfunction

  // X must be received when the block left W before repetition R - P - K_a - 4 of X's preamble,
  // because the cleared sum refills within three repetitions and a crossing by R - P - K_a - 2
  // still puts X's marker after ESTIMATE.
  task automatic test_enable_inside_abut();
    int reps;
    int bound;
    int symbols;
    int slot;
    int base;
    int count;
    int enable_at;
    int leave;
    int leave_rep;
    int frame_first;
    int w_last;
    int x_first;
    int others;
    int checked;
    int checked_lost;
    int later;
    int later_received;
    int silent;
    int silent_received;
    int taken_total;
    int by_rep[int];
    int received_by_rep[int];
    real ppm;
    real start;
    real next;
    real enable_rep;
    real chip[2];
    real first[2];
    string w_outcome;
    string x_outcome;
    string other_frames;
    string histogram;
    logic [APB_DATA_W-1:0] state;
    abut_symbol_t x_symbols[$];

    reps = int'(regs[4]);
    bound = reps - int'(regs[6]) - int'(regs[7]) - 4;
    checked = 0;
    checked_lost = 0;
    later = 0;
    later_received = 0;
    silent = 0;
    silent_received = 0;
    taken_total = 0;

    fork
      forever begin
        @(posedge clk);
        if (s_axis_tvalid && s_axis_tready && drive_index >= 0) begin
          abut_accepts[drive_index] = cycle;
          abut_sample_at[cycle] = drive_index;
        end
        if (m_axis_tvalid && m_axis_tready) begin
          abut_beat_t beat;
          beat.cycle = cycle;
          beat.value = largest_metric(m_axis_tdata);
          beat.last = m_axis_tlast;
          beat.slot = m_axis_tuser[0];
          abut_taken.push_back(beat);
        end
      end
    join_none

    for (int trial = 0; trial < INSIDE_TRIALS; trial++) begin
      symbols = 1 + trial % 4;
      slot = int'($urandom % 2);
      configure(symbols, slot);
      dmt_wave_clear();
      wave_next = 0;
      abut_accepts.delete();
      abut_sample_at.delete();
      abut_taken.delete();
      abut_bursts.delete();
      x_symbols.delete();

      // W, then X from one chip period and a fraction of a sample after W's last chip
      add_noise(0.0, INSIDE_LEAD);
      start = dmt_uniform(0.0, 1.0);
      for (int b = 0; b < 2; b++) begin
        abut_burst_t burst;
        base = dmt_wave_length();
        ppm = dmt_uniform(-100.0, 100.0);
        chip[b] = 2.0 / (1.0 + ppm * 1e-6);
        first[b] = real'(base) + start;
        next = first[b] + real'((reps + 2 + symbols) * CHIPS) * chip[b] + dmt_uniform(0.0, 1.0);
        count = int'($floor(next)) - base + (b == 1 ? INSIDE_TAIL : 0);
        if (dmt_wave_burst(int'($urandom), 10.0, dmt_uniform(-0.004, 0.004),
                           dmt_uniform(0.0, TWO_PI), ppm, start,
                           (1.0 / 16.0) * (4.0 ** dmt_uniform(0.0, 1.0)), reps, symbols,
                           count) == 0) begin
          fail("the waveform does not fit the generator's buffer");
        end
        burst.group = trial;
        burst.index = b;
        burst.symbols = symbols;
        burst.first_chip = first[b];
        burst.chip_period = chip[b];
        abut_bursts.push_back(burst);
        start = next - $floor(next);
      end
      for (int j = 0; j < symbols; j++) begin
        abut_symbol_t symbol;
        symbol.burst = 1;
        symbol.symbol = j;
        symbol.value = dmt_sent_symbol(j);
        symbol.last = j == symbols - 1;
        symbol.slot = slot[0];
        symbol.k_last = int'($floor(first[1] + real'((reps + 2 + j) * CHIPS + CHIPS - 1) *
                                    chip[1])) + ABUT_LOOK_AHEAD;
        x_symbols.push_back(symbol);
      end

      enable_rep = real'(INSIDE_ENABLE_FIRST) +
          dmt_uniform(0.0, real'(INSIDE_ENABLE_LAST - INSIDE_ENABLE_FIRST + 1));
      enable_at = int'($floor(first[0] + enable_rep * real'(CHIPS) * chip[0]));
      fork
        feed_rest();
        write_at_sample(enable_at, ADDR_CTRL, 32'h1);
      join

      // the restart of the next trial, with every beat of this one out
      apb_write(ADDR_CTRL, 32'h0);
      apb_read(ADDR_STATUS, state);
      for (int tries = 0; tries < 8 && state != APB_DATA_W'(STATE_IDLE); tries++) begin
        add_noise(ABUT_NOISE, 500);
        feed_rest();
        apb_read(ADDR_STATUS, state);
      end
      if (state != APB_DATA_W'(STATE_IDLE)) fail($sformatf("trial %0d: no return to IDLE", trial));
      settle();
      drain(2 * LATENCY);

      // frames in order: W's is the first one before X's that is not X's
      x_first = -1;
      w_last = -1;
      others = 0;
      other_frames = "";
      frame_first = 0;
      foreach (abut_taken[t]) begin
        if (!abut_taken[t].last && t != abut_taken.size() - 1) continue;
        if (x_first < 0 && inside_x_frame(frame_first, t, x_symbols)) begin
          x_first = frame_first;
        end else if (x_first < 0 && w_last < 0) begin
          w_last = t;
        end else begin
          others += t - frame_first + 1;
          other_frames = {other_frames, $sformatf(", a frame of %0d ending at %s",
                                                  t - frame_first + 1,
                                                  abut_place(inside_sample_of(abut_taken[t]),
                                                             reps))};
        end
        frame_first = t + 1;
      end
      taken_total += abut_taken.size();

      x_outcome = x_first >= 0 ? "received" : "lost";
      leave_rep = 0;
      if (w_last < 0) begin
        silent++;
        if (x_first >= 0) silent_received++;
        w_outcome = "W gave no beat";
      end else begin
        leave = inside_sample_of(abut_taken[w_last]);
        if (leave < 0) fail($sformatf("trial %0d: no sample accepted at the latency of W's last beat",
                                      trial));
        if (symbols == 1) leave += int'(PHASES);
        leave_rep = int'($floor((real'(leave - ABUT_LOOK_AHEAD) - first[1]) /
                                (real'(CHIPS) * chip[1])));
        w_outcome = $sformatf("W left in X's preamble repetition %0d", leave_rep);
        if (leave_rep < bound) begin
          checked++;
          if (!by_rep.exists(leave_rep)) begin
            by_rep[leave_rep] = 0;
            received_by_rep[leave_rep] = 0;
          end
          by_rep[leave_rep]++;
          if (x_first >= 0) begin
            received_by_rep[leave_rep]++;
          end else begin
            checked_lost++;
            fail($sformatf("trial %0d, N=%0d, ENABLE in W's preamble repetition %.1f: %s, X lost%s",
                           trial, symbols, enable_rep, w_outcome, other_frames));
          end
        end else begin
          later++;
          if (x_first >= 0) later_received++;
        end
      end
      $display("trial %0d: N=%0d, ENABLE in W's preamble repetition %.1f, %s, X %s, %0d other beats%s",
               trial, symbols, enable_rep, w_outcome, x_outcome, others, other_frames);
    end

    histogram = "";
    foreach (by_rep[r]) histogram = {histogram, $sformatf(" %0d:%0d/%0d", r, received_by_rep[r], by_rep[r])};
    if (taken_total != beats_out) begin
      fail($sformatf("%0d beats sorted into frames, %0d taken", taken_total, beats_out));
    end
    apb_read_expect(ADDR_STATUS, APB_DATA_W'(STATE_IDLE), 1'b0, "STATUS at the end");
    $display("RESULT %s: W left before X's preamble repetition %0d in %0d of %0d trials, X lost in %0d; left later in %0d (X received in %0d); W gave no beat in %0d (X received in %0d); received/trials by repetition:%s",
             test_name, bound, checked, INSIDE_TRIALS, checked_lost, later, later_received,
             silent, silent_received, histogram);
    finish_test();
  endtask

  // short bursts back to back at small DET_REPS, R at the least that the sum rule allows

  localparam int DET_GROUP_BURSTS = 12;
  localparam int DET_PASSES = 2;
  localparam int DET_LEAD = 1200;
  localparam int DET_TAIL = 3000;
  localparam real DET_ECN0 = 60.0;
  localparam int DET_PULL_REPS = 6;
  localparam int DET_AMP_REPS = 8;
  // At DET_REPS 2 noise at ABUT_NOISE crossed about once a tail in a model run. At this level,
  // about 4 LSB, 200 tails gave the same detections as zeros.
  localparam real DET_TAIL_NOISE = 1.0 / 512.0;
  localparam int END_BY_SIGNAL_TEST = 1;

  typedef struct {
    int det;
    int symbols;
    int groups;
  } det_setting_t;

  typedef struct {
    int setting;
    int pass;
    int group;
    int index;
    int slot;
    real freq;
    real ppm;
    real level;
    real first_chip;
  } det_burst_t;

  typedef struct {
    longint crossing;
    longint end_sample;
    int cause;
    int freq_est;
    int marker_rep;
  } det_detection_t;

  // groups of each setting in one pass, weighted to the settings that lose the most
  det_setting_t det_settings[4] = '{'{2, 2, 8}, '{4, 5, 8}, '{5, 6, 3}, '{6, 7, 2}};
  det_burst_t det_bursts[$];
  det_detection_t det_detections[$];
  int det_bursts_logged = 0;

  task automatic wait_for_state(dm_state_e want, string what);
    logic [APB_DATA_W-1:0] state;
    settle();
    apb_read(ADDR_STATUS, state);
    for (int tries = 0; tries < 8 && state != APB_DATA_W'(want); tries++) begin
      add_noise(DET_TAIL_NOISE, 500);
      feed_rest();
      settle();
      apb_read(ADDR_STATUS, state);
    end
    if (state != APB_DATA_W'(want)) fail($sformatf("no return to %s", what));
  endtask

  function automatic string det_detections_in(int b, real next_chip);
    string text;
    text = "";
    foreach (det_detections[d]) begin
      det_detection_t found;
      found = det_detections[d];
      if (real'(found.end_sample - 3) < det_bursts[b].first_chip ||
          real'(found.crossing) >= next_chip) begin
        continue;
      end
      text = {text, $sformatf("; crossing at %s, FREQ_EST %0d",
                              abut_place(int'(found.crossing) + ABUT_LOOK_AHEAD, int'(regs[4])),
                              found.freq_est)};
      if (found.cause == END_BY_PAYLOAD) begin
        text = {text, $sformatf(", marker at repetition %0d, payload ended at %s",
                                found.marker_rep,
                                abut_place(int'(found.end_sample) + MF_HALF, int'(regs[4])))};
      end else if (found.cause == END_BY_SIGNAL_TEST) begin
        text = {text, $sformatf(", failed the signal test, ended at %s",
                                abut_place(int'(found.end_sample) + MF_HALF, int'(regs[4])))};
      end else begin
        text = {text, $sformatf(", marker timeout, ended at %s",
                                abut_place(int'(found.end_sample) + MF_HALF, int'(regs[4])))};
      end
    end
    return text == "" ? "; no detection" : text;
  endfunction

  task automatic test_abut_det_reps();
    int symbols;
    int reps;
    int slot;
    int base;
    int count;
    int frame_beat;
    int bursts_before;
    int block_strays;
    int sent_total;
    int received[4];
    int lost[4];
    int strays[4];
    int sent_count[4];
    real ppm;
    real chip;
    real start;
    real first;
    real next;
    real next_chip;
    string level_step;
    bit claimed[];
    bit wrong[];
    bit stray_open;
    string summary;
    string sent_values;
    string stray_frames[$];
    logic [APB_DATA_W-1:0] design_bursts;
    abut_symbol_t sent[$];

    foreach (received[s]) begin
      received[s] = 0;
      lost[s] = 0;
      strays[s] = 0;
      sent_count[s] = 0;
    end
    sent_total = 0;
    det_bursts_logged = model_bursts_seen;

    fork
      forever begin
        @(posedge clk);
        if (s_axis_tvalid && s_axis_tready && drive_index >= 0) begin
          abut_accepts[drive_index] = cycle;
          abut_sample_at[cycle] = drive_index;
        end
        if (m_axis_tvalid && m_axis_tready) begin
          abut_beat_t beat;
          beat.cycle = cycle;
          beat.value = largest_metric(m_axis_tdata);
          beat.last = m_axis_tlast;
          beat.slot = m_axis_tuser[0];
          abut_taken.push_back(beat);
        end
      end
      // the model's record of each ended detection, read before the next one can start
      forever begin
        @(negedge clk);
        if (model_bursts_seen != det_bursts_logged) begin
          det_detection_t found;
          det_bursts_logged = model_bursts_seen;
          found.crossing = dmt_burst(BURST_CROSS);
          found.end_sample = dmt_burst(BURST_END_SAMPLE);
          found.cause = int'(dmt_burst(BURST_END));
          found.freq_est = int'(dmt_burst(BURST_FREQ_EST));
          found.marker_rep = int'(dmt_burst(BURST_MARKER_REP));
          det_detections.push_back(found);
        end
      end
    join_none

    for (int pass = 0; pass < DET_PASSES; pass++) begin
      foreach (det_settings[setting]) begin
        symbols = det_settings[setting].symbols;

        // K_det is taken at the rising enable
        apb_write(ADDR_CTRL, 32'h0);
        wait_for_state(STATE_IDLE, "IDLE before a new DET_REPS");
        set_reps(det_settings[setting].det + DET_PULL_REPS + DET_AMP_REPS + int'(REPS_SLACK),
                 det_settings[setting].det, DET_PULL_REPS, DET_AMP_REPS);
        apb_write(ADDR_BURST_SYMS, APB_DATA_W'(symbols));
        apb_write(ADDR_THRESH, APB_DATA_W'(THRESH_DEFAULT));
        reps = int'(regs[4]);
        abut_bursts.delete();
        abut_taken.delete();
        abut_accepts.delete();
        abut_sample_at.delete();
        det_bursts.delete();
        det_detections.delete();
        sent.delete();
        apb_read(ADDR_BURSTS, design_bursts);
        bursts_before = int'(design_bursts);
        enable();

        for (int group = 0; group < det_settings[setting].groups; group++) begin
          // a group's detections take the slot written while STATUS reads SEARCH
          wait_for_state(STATE_SEARCH, "SEARCH before the next group");
          slot = int'($urandom % 2);
          configure(symbols, slot);

          add_noise(0.0, DET_LEAD);
          start = dmt_uniform(0.0, 1.0);
          for (int b = 0; b < DET_GROUP_BURSTS; b++) begin
            abut_burst_t burst;
            det_burst_t record;
            base = dmt_wave_length();
            ppm = dmt_uniform(-100.0, 100.0);
            chip = 2.0 / (1.0 + ppm * 1e-6);
            first = real'(base) + start;
            next = first + real'((reps + 2 + symbols) * CHIPS) * chip + dmt_uniform(0.0, 1.0);
            count = int'($floor(next)) - base;
            record.setting = setting;
            record.pass = pass;
            record.group = group;
            record.index = b;
            record.slot = slot;
            record.freq = dmt_uniform(-0.004, 0.004);
            record.ppm = ppm;
            record.level = (1.0 / 16.0) * (4.0 ** dmt_uniform(0.0, 1.0));
            record.first_chip = first;
            if (dmt_wave_burst(int'($urandom), DET_ECN0, record.freq, dmt_uniform(0.0, TWO_PI), ppm,
                               start, record.level, reps, symbols, count) == 0) begin
              fail("the waveform does not fit the generator's buffer");
            end
            for (int j = 0; j < symbols; j++) begin
              abut_symbol_t symbol;
              symbol.burst = abut_bursts.size();
              symbol.symbol = j;
              symbol.value = dmt_sent_symbol(j);
              symbol.last = j == symbols - 1;
              symbol.slot = slot[0];
              symbol.k_last = int'($floor(first + real'((reps + 2 + j) * CHIPS + CHIPS - 1) *
                                          chip)) + ABUT_LOOK_AHEAD;
              sent.push_back(symbol);
            end
            burst.group = group;
            burst.index = b;
            burst.symbols = symbols;
            burst.first_chip = first;
            burst.chip_period = chip;
            abut_bursts.push_back(burst);
            det_bursts.push_back(record);
            start = next - $floor(next);
          end
          add_noise(DET_TAIL_NOISE, DET_TAIL);
          feed_rest();
        end
        wait_for_state(STATE_SEARCH, "SEARCH after the last group");
        drain(2 * LATENCY);

        // each beat against the symbols sent
        claimed = new[sent.size()];
        wrong = new[sent.size()];
        stray_frames.delete();
        block_strays = 0;
        frame_beat = 0;
        stray_open = 1'b0;
        foreach (abut_taken[t]) begin
          abut_beat_t beat;
          longint expected;
          int match;
          int k;
          beat = abut_taken[t];
          match = -1;
          foreach (sent[s]) begin
            if (sent[s].symbol == frame_beat && abut_accepts.exists(sent[s].k_last)) begin
              expected = abut_accepts[sent[s].k_last] + longint'(LATENCY);
              if (beat.cycle > expected - 64 && beat.cycle < expected + 64) match = s;
            end
          end
          expected = beat.cycle - longint'(LATENCY);
          k = abut_sample_at.exists(expected) ? abut_sample_at[expected] : -1;
          if (match >= 0 && !claimed[match]) begin
            claimed[match] = 1'b1;
            stray_open = 1'b0;
            if (beat.value != sent[match].value || beat.last != sent[match].last ||
                beat.slot != sent[match].slot) begin
              wrong[match] = 1'b1;
              $display("wrong beat: %s: largest metric at row %0d, tlast %0d, tuser %0d; sent symbol %0d, tlast %0d, tuser %0d",
                       abut_place(k, reps), beat.value, beat.last, beat.slot, sent[match].value,
                       sent[match].last, sent[match].slot);
            end
          end else begin
            block_strays++;
            if (!stray_open) begin
              stray_frames.push_back($sformatf("beat %0d of a frame at no burst, from %s",
                                               frame_beat, abut_place(k, reps)));
            end
            stray_open = !beat.last;
          end
          frame_beat = beat.last ? 0 : frame_beat + 1;
        end

        // whole bursts, with the detections around each one lost
        foreach (abut_bursts[b]) begin
          int beats;
          beats = 0;
          sent_values = "";
          foreach (sent[s]) begin
            if (sent[s].burst == b) begin
              if (claimed[s] && !wrong[s]) beats++;
              sent_values = {sent_values, $sformatf(" %0d", sent[s].value)};
            end
          end
          sent_count[setting]++;
          if (beats == symbols) begin
            received[setting]++;
            continue;
          end
          lost[setting]++;
          next_chip = b + 1 < abut_bursts.size() ? abut_bursts[b+1].first_chip :
              abut_bursts[b].first_chip + real'((reps + 2 + symbols) * CHIPS) * 2.0;
          if (det_bursts[b].index == 0) begin
            level_step = "first of its group";
          end else begin
            level_step = $sformatf("%.1f dB against the burst before",
                                   20.0 * $log10(det_bursts[b].level / det_bursts[b-1].level));
          end
          fail($sformatf("DET_REPS %0d, N=%0d, pass %0d, group %0d, burst %0d: %0d of %0d beats right",
                         det_settings[setting].det, symbols, pass, det_bursts[b].group,
                         det_bursts[b].index, beats, symbols));
          $display("lost: DET_REPS %0d, N=%0d, pass %0d, group %0d, burst %0d, first chip at sample %.2f, slot %0d, symbols%s, frequency %.5f (FREQ_EST %0d), %.1f ppm, level %.4f (%s)%s",
                   det_settings[setting].det, symbols, pass, det_bursts[b].group,
                   det_bursts[b].index, det_bursts[b].first_chip, det_bursts[b].slot,
                   sent_values, det_bursts[b].freq,
                   int'(det_bursts[b].freq * real'(1 << 22)), det_bursts[b].ppm,
                   det_bursts[b].level, level_step,
                   det_detections_in(b, next_chip));
        end
        foreach (stray_frames[f]) begin
          fail(stray_frames[f]);
          $display("stray: DET_REPS %0d, N=%0d, pass %0d: %s", det_settings[setting].det, symbols,
                   pass, stray_frames[f]);
        end
        strays[setting] += block_strays;

        apb_read(ADDR_BURSTS, design_bursts);
        if (int'(design_bursts) - bursts_before != abut_bursts.size()) begin
          fail($sformatf("DET_REPS %0d, N=%0d, pass %0d: BURSTS counted %0d for %0d bursts sent",
                         det_settings[setting].det, symbols, pass,
                         int'(design_bursts) - bursts_before, abut_bursts.size()));
        end
        sent_total += abut_bursts.size();
        $display("DET_REPS %0d, N=%0d, pass %0d: %0d bursts sent, BURSTS counted %0d, %0d beats at no burst",
                 det_settings[setting].det, symbols, pass, abut_bursts.size(),
                 int'(design_bursts) - bursts_before, block_strays);
      end
    end

    summary = "";
    foreach (det_settings[setting]) begin
      summary = {summary, $sformatf("; DET_REPS %0d N=%0d: %0d of %0d received, %0d lost, %0d beats at no burst",
                                    det_settings[setting].det, det_settings[setting].symbols,
                                    received[setting], sent_count[setting], lost[setting],
                                    strays[setting])};
    end
    apb_read(ADDR_BURSTS, design_bursts);
    $display("RESULT %s: %0d bursts sent, BURSTS %0d%s", test_name, sent_total, design_bursts,
             summary);
    finish_test();
  endtask
