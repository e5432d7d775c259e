module fk_dm_timing
  import fk_dm_pkg::*;
#(
    localparam int unsigned TAU_W = SAMPLE_INDEX_W + NCO_FRAC_W
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 ctrl_all_restart,
    input  dm_burst_cfg_t                        ctrl_all_config,
    input  dm_timing_start_t                     ctrl_timing_start,
    input  logic                                 ctrl_timing_ending,
    input  dm_loop_error_t                       decide_timing_error_c26,
    input  dm_sample_t                           front_all_sample_s5,
    output dm_chip_t                             timing_all_chip_s10,
    output logic                                 timing_nco_valid_s10,
    output logic             [        TAU_W-1:0] timing_nco_tau_s10,
    output logic signed      [TIMING_RATE_W-1:0] timing_nco_rate_s10
);

  localparam int unsigned WINDOW = 5;
  localparam int unsigned LOOK_AHEAD = 3;
  localparam int unsigned D_W = FILT_W + 4;
  localparam int unsigned T1_W = D_W + 3;
  localparam int unsigned T2_W = T1_W + 1;
  localparam int unsigned T3_W = T2_W;
  localparam int unsigned THIRD_SHIFT = 20;
  localparam logic [15:0] THIRD = 16'd43691;
  localparam int unsigned ERROR_SCALE_SHIFT = 12;
  localparam int unsigned LOOP_W = GAIN_MANT_W + ERROR_SCALE_SHIFT + LOOP_ERROR_W + 1;
  localparam int unsigned STEP_W = NCO_FRAC_W + 1;
  localparam logic signed [LOOP_W-1:0] STEP_MAX = LOOP_W'(1 << (NCO_FRAC_W - 1));
  localparam logic signed [LOOP_W:0] RATE_MAX = (LOOP_W + 1)'((1 << (TIMING_RATE_W - 1)) - 1);
  localparam logic signed [CHIP_W+3:0] CHIP_MAX = (CHIP_W + 4)'((1 << (CHIP_W - 1)) - 1);

  typedef logic signed [FILT_W-1:0] filt_t;
  typedef logic signed [D_W-1:0] coeff_t;
  typedef logic [TAU_W-1:0] tau_t;
  typedef logic signed [TIMING_RATE_W-1:0] rate_t;
  typedef logic signed [LOOP_W-1:0] loop_t;
  typedef logic [CHIP_INDEX_W-1:0] chip_index_t;

  // Farrow state of one part
  typedef struct packed {
    coeff_t d1;
    coeff_t d2;
    coeff_t d3;
    filt_t  b;
  } farrow_coeffs_t;

  function automatic farrow_coeffs_t farrow_coeffs(filt_t a, filt_t b, filt_t c, filt_t d);
    farrow_coeffs_t f;
    f.d1 = -2 * D_W'(a) - 3 * D_W'(b) + 6 * D_W'(c) - D_W'(d);
    f.d2 = 3 * D_W'(a) - 6 * D_W'(b) + 3 * D_W'(c);
    f.d3 = -D_W'(a) + 3 * D_W'(b) - 3 * D_W'(c) + D_W'(d);
    f.b  = b;
    return f;
  endfunction

  function automatic logic signed [CHIP_W-1:0] farrow_out(filt_t b, logic signed [T3_W-1:0] t);
    logic signed [ T3_W+17:0] scaled;
    logic signed [CHIP_W+3:0] sum;
    scaled = (T3_W + 18)'(t) * $signed({2'b00, THIRD}) + (T3_W + 18)'(1 << (THIRD_SHIFT - 1));
    sum = (CHIP_W + 4)'(b) + (CHIP_W + 4)'(scaled >>> THIRD_SHIFT);
    if (sum > CHIP_MAX) begin
      return CHIP_W'(CHIP_MAX);
    end else if (sum < -CHIP_MAX) begin
      return CHIP_W'(-CHIP_MAX);
    end
    return CHIP_W'(sum);
  endfunction

  function automatic loop_t gain_step(dm_gain_t gain, logic signed [LOOP_ERROR_W-1:0] error);
    loop_t product;
    product = LOOP_W'($signed({1'b0, gain.mant})) * (LOOP_W'(error) <<< ERROR_SCALE_SHIFT);
    return product >>> gain.shift;
  endfunction

  logic restart;
  logic running_q;
  tau_t tau_q;
  rate_t rate_q;
  chip_index_t chip_q;
  logic update_valid_q;
  logic signed [STEP_W-1:0] update_step_q;
  loop_t update_rate_q;
  filt_iq_t [WINDOW-2:0] history_q;

  logic strobe_s5;
  logic advance_s5;
  logic last_chip_s5;
  tau_t tau_next;
  logic signed [LOOP_W:0] rate_sum;
  dm_loop_gains_t gains;
  loop_t step_raw;
  loop_t step_clamped;

  logic valid_s6;
  logic valid_s7;
  logic valid_s8;
  logic valid_s9;
  logic valid_s10;
  logic [MU_W-1:0] mu_s6;
  logic [MU_W-1:0] mu_s7;
  logic [MU_W-1:0] mu_s8;
  filt_iq_t [WINDOW-1:0] window_s6;
  sample_index_t sample_s6;
  sample_index_t sample_s7;
  sample_index_t sample_s8;
  sample_index_t sample_s9;
  sample_index_t sample_s10;
  chip_index_t chip_s6;
  chip_index_t chip_s7;
  chip_index_t chip_s8;
  chip_index_t chip_s9;
  chip_index_t chip_s10;
  tau_t tau_s6;
  tau_t tau_s7;
  tau_t tau_s8;
  tau_t tau_s9;
  tau_t tau_s10;
  rate_t rate_s6;
  rate_t rate_s7;
  rate_t rate_s8;
  rate_t rate_s9;
  rate_t rate_s10;
  chip_iq_t on_time_s10;
  chip_iq_t half_s10;

  assign restart = ctrl_all_restart;

  // strobe decision, both four-sample windows complete
  assign advance_s5 = running_q && front_all_sample_s5.valid
      && (front_all_sample_s5.index == tau_q[TAU_W-1:NCO_FRAC_W] + sample_index_t'(LOOK_AHEAD));
  assign strobe_s5 = advance_s5 && !restart;
  assign last_chip_s5 = chip_q == chip_index_t'(CHIPS - 1);

  // loop updates of a repetition, applied after chip 63 of the next one
  assign gains = decide_timing_error_c26.tracking ? ctrl_all_config.timing_trk
                                                  : ctrl_all_config.timing_acq;
  assign step_raw = gain_step(gains.kp, decide_timing_error_c26.value);
  logic unused_config;
  assign unused_config = ^{ctrl_all_config.burst_syms, ctrl_all_config.code_slot,
                           ctrl_all_config.pre_reps, ctrl_all_config.pull_reps,
                           ctrl_all_config.amp_reps, ctrl_all_config.carrier_acq,
                           ctrl_all_config.carrier_trk, step_clamped[LOOP_W-1:STEP_W]};
  assign step_clamped = (step_raw > STEP_MAX) ? STEP_MAX : (step_raw < -STEP_MAX) ? -STEP_MAX : step_raw;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_q <= 1'b0;
    end else if (restart || ctrl_timing_start.valid) begin
      update_valid_q <= 1'b0;
    end else if (decide_timing_error_c26.valid) begin
      update_valid_q <= 1'b1;
    end else if (strobe_s5 && last_chip_s5) begin
      update_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (decide_timing_error_c26.valid) begin
      update_step_q <= STEP_W'(step_clamped);
      update_rate_q <= gain_step(gains.ki, decide_timing_error_c26.value);
    end
  end

  // timing NCO
  assign rate_sum = (LOOP_W + 1)'(rate_q) + (LOOP_W + 1)'(update_rate_q);

  always_comb begin
    tau_next = tau_q + (tau_t'(SAMPLES_PER_CHIP) << NCO_FRAC_W) + tau_t'(rate_q);
    if (last_chip_s5 && update_valid_q) begin
      tau_next = tau_next + tau_t'(update_step_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      chip_q <= '0;
    end else if (restart) begin
      running_q <= 1'b0;
      chip_q <= '0;
    end else if (ctrl_timing_start.valid) begin
      running_q <= 1'b1;
      chip_q <= '0;
    end else if (strobe_s5) begin
      chip_q <= chip_q + chip_index_t'(1);
      if (last_chip_s5 && ctrl_timing_ending) begin
        running_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_timing_start.valid) begin
      tau_q <= {ctrl_timing_start.start_index, NCO_FRAC_W'(0)} + tau_t'($signed(
          {ctrl_timing_start.quarter, (NCO_FRAC_W - 2)'(0)}
      ));
      rate_q <= '0;
    end else if (advance_s5) begin
      // A restart stops the NCO, and the start that runs it again loads tau
      // and the rate, so the restart is left out of this enable to keep the
      // APB write out of the NCO's path.
      tau_q <= tau_next;
      if (last_chip_s5 && update_valid_q) begin
        if (rate_sum > RATE_MAX) begin
          rate_q <= rate_t'(RATE_MAX);
        end else if (rate_sum < -RATE_MAX) begin
          rate_q <= rate_t'(-RATE_MAX);
        end else begin
          rate_q <= rate_t'(rate_sum);
        end
      end
    end
  end

  // interpolator window, the last four filtered samples
  always_ff @(posedge clk) begin
    if (restart) begin
      history_q <= '0;
    end else if (front_all_sample_s5.valid) begin
      history_q <= {history_q[WINDOW-3:0], front_all_sample_s5.value};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6  <= 1'b0;
      valid_s7  <= 1'b0;
      valid_s8  <= 1'b0;
      valid_s9  <= 1'b0;
      valid_s10 <= 1'b0;
    end else begin
      valid_s6  <= strobe_s5;
      valid_s7  <= valid_s6 && !restart;
      valid_s8  <= valid_s7 && !restart;
      valid_s9  <= valid_s8 && !restart;
      valid_s10 <= valid_s9 && !restart;
    end
  end

  always_ff @(posedge clk) begin
    if (strobe_s5) begin
      for (int j = 0; j < WINDOW - 1; j++) begin
        window_s6[j] <= history_q[WINDOW-2-j];
      end
      window_s6[WINDOW-1] <= front_all_sample_s5.value;
      mu_s6 <= tau_q[NCO_FRAC_W-1-:MU_W];
      sample_s6 <= front_all_sample_s5.index;
      chip_s6 <= chip_q;
      tau_s6 <= tau_q;
      rate_s6 <= rate_q;
    end
    if (valid_s6) begin
      mu_s7 <= mu_s6;
      sample_s7 <= sample_s6;
      chip_s7 <= chip_s6;
      tau_s7 <= tau_s6;
      rate_s7 <= rate_s6;
    end
    if (valid_s7) begin
      mu_s8 <= mu_s7;
      sample_s8 <= sample_s7;
      chip_s8 <= chip_s7;
      tau_s8 <= tau_s7;
      rate_s8 <= rate_s7;
    end
    if (valid_s8) begin
      sample_s9 <= sample_s8;
      chip_s9 <= chip_s8;
      tau_s9 <= tau_s8;
      rate_s9 <= rate_s8;
    end
    if (valid_s9) begin
      sample_s10 <= sample_s9;
      chip_s10 <= chip_s9;
      tau_s10 <= tau_s9;
      rate_s10 <= rate_s9;
    end
  end

  // window_s6[j] holds filtered sample m - 4 + j of strobe sample m
  // two cubic interpolators, on time from the oldest sample and half a chip later
  for (genvar lane = 0; lane < 4; lane++) begin : g_lane
    localparam int unsigned OFFSET = (lane / 2 == 0) ? 0 : 1;
    localparam bit QUAD = (lane % 2) == 1;

    filt_t a_s6;
    filt_t b_s6;
    filt_t c_s6;
    filt_t d_s6;
    farrow_coeffs_t coeffs_s6;
    logic signed [D_W-1:0] d1_s7;
    logic signed [D_W-1:0] d2_s7;
    filt_t b_s7;
    logic signed [T1_W-1:0] t1_part_s7;
    logic signed [T1_W-1:0] t1_s7;
    logic signed [T2_W-1:0] t2_part_s8;
    logic signed [D_W-1:0] d1_s8;
    filt_t b_s8;
    logic signed [T2_W-1:0] t2_s8;
    logic signed [T3_W-1:0] t3_s9;
    filt_t b_s9;
    logic signed [T2_W+MU_W:0] t1_product;
    logic signed [T2_W+MU_W:0] t2_product;
    logic signed [T3_W+MU_W:0] t3_product;
    logic signed [CHIP_W-1:0] out_s10;

    assign a_s6 = QUAD ? window_s6[OFFSET].q : window_s6[OFFSET].i;
    assign b_s6 = QUAD ? window_s6[OFFSET+1].q : window_s6[OFFSET+1].i;
    assign c_s6 = QUAD ? window_s6[OFFSET+2].q : window_s6[OFFSET+2].i;
    assign d_s6 = QUAD ? window_s6[OFFSET+3].q : window_s6[OFFSET+3].i;

    // Each product is taken a stage early, beside the sum that feeds it, so
    // that the last stage holds only the scaling by one third.
    assign coeffs_s6 = farrow_coeffs(a_s6, b_s6, c_s6, d_s6);
    assign t1_product = (T2_W + MU_W + 1)'(4 * (T2_W + MU_W + 1)'(coeffs_s6.d3)) * $signed(
        {1'b0, mu_s6}
    );
    assign t1_s7 = t1_part_s7 + 4 * T1_W'(d2_s7);
    assign t2_product = (T2_W + MU_W + 1)'(t1_s7) * $signed({1'b0, mu_s7});
    assign t2_s8 = t2_part_s8 + 4 * T2_W'(d1_s8);
    assign t3_product = (T3_W + MU_W + 1)'(t2_s8) * $signed({1'b0, mu_s8});

    always_ff @(posedge clk) begin
      if (valid_s6) begin
        d1_s7 <= coeffs_s6.d1;
        d2_s7 <= coeffs_s6.d2;
        b_s7 <= coeffs_s6.b;
        t1_part_s7 <= T1_W'(t1_product >>> MU_W);
      end
      if (valid_s7) begin
        t2_part_s8 <= T2_W'(t2_product >>> MU_W);
        d1_s8 <= d1_s7;
        b_s8 <= b_s7;
      end
      if (valid_s8) begin
        t3_s9 <= T3_W'(t3_product >>> MU_W);
        b_s9  <= b_s8;
      end
      if (valid_s9) begin
        out_s10 <= farrow_out(b_s9, t3_s9);
      end
    end
  end

  assign on_time_s10.i = g_lane[0].out_s10;
  assign on_time_s10.q = g_lane[1].out_s10;
  assign half_s10.i = g_lane[2].out_s10;
  assign half_s10.q = g_lane[3].out_s10;

  assign timing_all_chip_s10.valid = valid_s10;
  assign timing_all_chip_s10.sample = sample_s10;
  assign timing_all_chip_s10.chip = chip_s10;
  assign timing_all_chip_s10.on_time = on_time_s10;
  assign timing_all_chip_s10.half = half_s10;
  assign timing_nco_valid_s10 = valid_s10 && (chip_s10 == '0);
  assign timing_nco_tau_s10 = tau_s10;
  assign timing_nco_rate_s10 = rate_s10;

endmodule
