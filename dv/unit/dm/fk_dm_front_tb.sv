module fk_dm_front_tb;

  import fk_dm_pkg::*;

  localparam int ERROR_PRINTS = 20;
  localparam int WATCHDOG_CYCLES = 2_000_000;

  import "DPI-C" function void dm_front_model_restart();
  import "DPI-C" function int dm_front_model_sample(
    input int in_i,
    input int in_q,
    output int y_re,
    output int y_im,
    output longint index
  );

  typedef struct {
    int y_re;
    int y_im;
    longint index;
  } expect_t;

  logic clk;
  logic rst_n;
  logic rst_sync_n;
  logic ports_open;
  logic ctrl_all_restart;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [IN_W-1:0] s_axis_tdata;
  dm_sample_t front_all_sample_s5;

  fk_reset_sync u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n),
      .ports_open(ports_open)
  );

  fk_dm_front u_dut (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .ports_open         (ports_open),
      .ctrl_all_restart   (ctrl_all_restart),
      .s_axis_tvalid      (s_axis_tvalid),
      .s_axis_tready      (s_axis_tready),
      .s_axis_tdata       (s_axis_tdata),
      .front_all_sample_s5(front_all_sample_s5)
  );

  int seed;
  int errors;
  int compared;
  int clamped;
  int accepted;
  int gap_percent;
  int cycles;
  bit armed;
  expect_t expected[$];

  `include "fk_dm_unit_tb.svh"

  function automatic logic [IN_W-1:0] pack_sample(logic [SAMPLE_W-1:0] in_i,
                                                  logic [SAMPLE_W-1:0] in_q, logic [7:0] filler);
    logic [IN_W-1:0] word;
    word = '0;
    word[IN_I_LSB+:SAMPLE_W] = in_i;
    word[IN_Q_LSB+:SAMPLE_W] = in_q;
    word[IN_I_LSB+SAMPLE_W+:4] = filler[3:0];
    word[IN_Q_LSB+SAMPLE_W+:4] = filler[7:4];
    return word;
  endfunction

  function automatic void mismatch(string what);
    errors++;
    if (errors <= ERROR_PRINTS) begin
      $display("fk_dm_front_tb: mismatch at cycle %0d: %s", cycles, what);
    end
  endfunction

  // monitor and reference
  initial
    forever begin
      int y_re;
      int y_im;
      longint index;
      expect_t want;
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) begin
        $fatal(1, "fk_dm_front_tb: watchdog after %0d cycles", cycles);
      end
      if (armed && front_all_sample_s5.valid) begin
        if (expected.size() == 0) begin
          mismatch($sformatf("filtered sample %0d with none expected", front_all_sample_s5.index));
        end else begin
          want = expected.pop_front();
          compared++;
          if ((front_all_sample_s5.index != sample_index_t'(want.index)) ||
            (int'(front_all_sample_s5.value.i) != want.y_re) ||
            (int'(front_all_sample_s5.value.q) != want.y_im)) begin
            mismatch($sformatf(
                     "sample %0d (%0d, %0d), model sample %0d (%0d, %0d)",
                     front_all_sample_s5.index,
                     front_all_sample_s5.value.i,
                     front_all_sample_s5.value.q,
                     want.index,
                     want.y_re,
                     want.y_im
                     ));
          end
          if ((want.y_re == FILT_MAX_VALUE) || (want.y_re == -FILT_MAX_VALUE)) begin
            clamped++;
          end
        end
      end
      if (ctrl_all_restart) begin
        dm_front_model_restart();
        expected.delete();
        armed = 1'b1;
      end else if (armed && s_axis_tvalid && s_axis_tready) begin
        accepted++;
        if (dm_front_model_sample(
                int'($signed(
                    s_axis_tdata[IN_I_LSB+:SAMPLE_W]
                )),
                int'($signed(
                    s_axis_tdata[IN_Q_LSB+:SAMPLE_W]
                )),
                y_re,
                y_im,
                index
            ) != 0) begin
          expected.push_back('{y_re, y_im, index});
        end
      end
    end

  localparam int FILT_MAX_VALUE = (1 << (FILT_W - 1)) - 1;

  // one beat offered until taken, after a random gap
  task automatic offer(logic [SAMPLE_W-1:0] in_i, logic [SAMPLE_W-1:0] in_q);
    int gap;
    gap = 0;
    if (($urandom % 100) < gap_percent) begin
      gap = 1 + ($urandom % 6);
    end
    repeat (gap) begin
      s_axis_tvalid = 1'b0;
      s_axis_tdata  = $urandom;
      @(negedge clk);
    end
    s_axis_tvalid = 1'b1;
    s_axis_tdata  = pack_sample(in_i, in_q, 8'($urandom));
    @(posedge clk);
    while (!s_axis_tready) begin
      @(posedge clk);
    end
    @(negedge clk);
    s_axis_tvalid = 1'b0;
  endtask

  task automatic restart();
    ctrl_all_restart = 1'b1;
    @(negedge clk);
    ctrl_all_restart = 1'b0;
  endtask

  // sample offered in the restart cycle is forgotten
  task automatic restart_with_sample();
    ctrl_all_restart = 1'b1;
    s_axis_tvalid = 1'b1;
    s_axis_tdata = pack_sample(SAMPLE_W'(SAMPLE_MAX), SAMPLE_W'(SAMPLE_MIN), 8'hff);
    @(negedge clk);
    ctrl_all_restart = 1'b0;
    s_axis_tvalid = 1'b0;
  endtask

  task automatic random_samples(int count);
    for (int k = 0; k < count; k++) begin
      offer(SAMPLE_W'($urandom), SAMPLE_W'($urandom));
    end
  endtask

  // full scale with the signs of the taps, to reach the clamp
  task automatic extreme_samples(int count);
    for (int k = 0; k < count; k++) begin
      logic signed [SAMPLE_W-1:0] in_i;
      logic signed [SAMPLE_W-1:0] in_q;
      in_i = ($urandom % 2) != 0 ? SAMPLE_W'(SAMPLE_MAX) : SAMPLE_W'(SAMPLE_MIN);
      in_q = ($urandom % 2) != 0 ? SAMPLE_W'(SAMPLE_MAX) : SAMPLE_W'(SAMPLE_MIN);
      if ((k % 16) < 8) begin
        in_i = ((k % 4) < 2) ? SAMPLE_W'(SAMPLE_MAX) : SAMPLE_W'(SAMPLE_MIN);
        in_q = ~in_i;
      end
      offer(in_i, in_q);
    end
  endtask

  task automatic wave_samples(longint wave_seed, real ecn0_db, real freq, real phase, real ppm,
                              real start, real level, int noise_only, int reps, int symbols,
                              int count);
    logic signed [SAMPLE_W-1:0] in_i;
    logic signed [SAMPLE_W-1:0] in_q;
    wave_generate(wave_seed, ecn0_db, freq, phase, ppm, start, level, noise_only, reps,
                  symbols, count);
    for (int k = 0; k < count; k++) begin
      wave_read(k, in_i, in_q);
      offer(SAMPLE_W'(in_i), SAMPLE_W'(in_q));
    end
  endtask

  task automatic reset_and_check();
    s_axis_tvalid = 1'b1;
    s_axis_tdata = '0;
    rst_n = 1'b0;
    repeat (4) begin
      @(negedge clk);
      if (s_axis_tready) mismatch("s_axis_tready high in reset");
    end
    rst_n = 1'b1;
    for (int k = 0; k < 2; k++) begin
      @(negedge clk);
      if (s_axis_tready) mismatch($sformatf("s_axis_tready high %0d cycles after reset", k + 1));
    end
    @(negedge clk);
    if (!s_axis_tready) mismatch("s_axis_tready low three cycles after reset");
    s_axis_tvalid = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    // an edge on rst_n, whatever its random start value
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    ctrl_all_restart = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    armed = 1'b0;
    @(negedge clk);
    reset_and_check();

    // samples before the first restart are forgotten
    gap_percent = 0;
    random_samples(20);
    restart();

    gap_percent = 0;
    random_samples(3000);
    gap_percent = 40;
    random_samples(3000);
    gap_percent = 0;
    extreme_samples(400);
    gap_percent = 30;
    extreme_samples(400);

    // restarts inside the fill and with samples in flight
    for (int r = 0; r < 40; r++) begin
      gap_percent = (r % 2) * 50;
      random_samples(int'($urandom % 24));
      if ((r % 3) == 0) begin
        restart_with_sample();
      end else begin
        restart();
      end
    end

    // bursts and noise from the waveform generator
    gap_percent = 0;
    wave_samples(longint'(seed) + 11, -10.0, 0.0031, 1.1, 80.0, 40.3, 1.0 / 16.0, 0, 12, 4, 2400);
    gap_percent = 35;
    wave_samples(longint'(seed) + 12, 10.0, -0.0038, -2.5, -95.0, 17.7, 0.25, 0, 12, 4, 2400);
    gap_percent = 0;
    wave_samples(longint'(seed) + 13, 10.0, 0.0, 0.0, 0.0, 3.0, 0.25, 1, 0, 0, 1500);
    gap_percent = 20;
    wave_samples(longint'(seed) + 14, 10.0, 0.0, 0.0, 0.0, 3.0, 1.0 / 16.0, 1, 0, 0, 1500);
    gap_percent = 0;
    wave_samples(longint'(seed) + 15, 10.0, 0.002, 0.3, 0.0, 9.5, 0.25, 0, 12, 4, 2400);
    restart();
    gap_percent = 10;
    wave_samples(longint'(seed) + 16, -8.0, -0.001, 2.0, 100.0, 5.25, 0.125, 0, 12, 4, 2400);

    // reset in mid-stream, then a restart
    random_samples(30);
    armed = 1'b0;
    reset_and_check();
    random_samples(10);
    restart();
    gap_percent = 25;
    random_samples(2000);

    repeat (FRONT_DEPTH + 4) @(negedge clk);
    if (expected.size() != 0)
      mismatch($sformatf("%0d filtered samples never came", expected.size()));
    if (compared < 20000) mismatch($sformatf("only %0d filtered samples compared", compared));
    if (clamped == 0) mismatch("the clamp was never reached");
    $display(
        "fk_dm_front_tb: seed %0d, %0d samples accepted, %0d filtered samples compared, %0d clamped, %0d mismatches",
        seed, accepted, compared, clamped, errors);
    if (errors != 0) begin
      $fatal(1, "fk_dm_front_tb: FAIL");
    end
    $display("fk_dm_front_tb: PASS");
    $finish;
  end

endmodule
