module fk_dm_decide
  import fk_dm_pkg::*;
#(
    parameter int unsigned TIMING_PRODUCT_W = ROW_VALUE_W + TIMING_SUM_W + 1
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  dm_burst_cfg_t                         ctrl_all_config,
    input  logic           [          REPS_W-1:0] ctrl_decide_det_reps,
    input  dm_peak_t                              detect_all_peak_s15,
    input  dm_symbol_t                            corr_all_symbol_c7,
    input  rows_t                                 corr_all_rows_c7,
    input  dm_timing_sum_t                        corr_decide_timing_sum_c23,
    output dm_winner_t                            decide_corr_winner_c15,
    output logic signed    [TIMING_PRODUCT_W-1:0] decide_timing_product_c25,
    output dm_loop_error_t                        decide_timing_error_c26,
    output dm_loop_error_t                        decide_carrier_error_c33,
    output dm_acquire_t                           decide_all_acquire,
    output dm_estimate_t                          decide_ctrl_estimate,
    output logic           [          GAIN_W-1:0] decide_out_gain
);

  localparam int unsigned CYCLE_W = 7;
  localparam int unsigned CYCLE_LAST = 100;
  localparam int unsigned ARGMAX_LAST = ROWS_VALID_CYCLE + ROWS / ROWS_PER_CYCLE - 1;
  localparam int unsigned NOISE_LAST = ROWS_VALID_CYCLE + ROWS - 2;
  localparam int unsigned Z_START = PHASE_ERROR_CYCLE;
  localparam int unsigned TEST_CYCLE = NOISE_LAST + 2;
  localparam int unsigned ROW_SQUARE_W = 2 * ROW_VALUE_W - 1;
  localparam int unsigned POWER_Z_W = 2 * Z_SUM_W;
  localparam int unsigned NOISE_K_W = NOISE_W + REPS_W;
  localparam int unsigned DIVIDEND_W = 6 + AMPLITUDE_W + GAIN_FRAC;
  localparam int unsigned SCALE_SHIFT = 30;
  localparam int unsigned AMPLITUDE_PRODUCT_W = MAGNITUDE_W + 16;
  localparam int unsigned TIMING_SHIFT = 33;
  localparam int unsigned ERROR_MAX = (1 << (LOOP_ERROR_W - 1)) - 1;
  localparam int unsigned FREQ_MAX = (1 << (CARRIER_FREQ_W - 1)) - 1;

  typedef logic [CYCLE_W-1:0] cycle_t;
  typedef logic signed [ROW_VALUE_W-1:0] row_value_t;
  typedef logic signed [TIMING_PRODUCT_W-1:0] product_t;

  typedef enum logic [2:0] {
    JOB_NONE,
    JOB_SUM,
    JOB_PEAK,
    JOB_PHASE,
    JOB_Z
  } cordic_job_e;

  // symbol schedule
  cycle_t cycle_q;
  logic start_c7;
  dm_symbol_kind_e kind_q;
  logic payload;
  logic tracking;

  // argmax
  logic [2:0] argmax_group;
  row_t group_row;
  row_value_t group_re;
  row_value_t group_im;
  row_t best_row_q;
  row_value_t best_re_q;
  row_value_t best_im_q;
  row_t winner_row;
  row_value_t winner_re_q;
  row_value_t winner_im_q;

  // timing error
  timing_sum_iq_t timing_sum_in;
  sum_iq_t peak_sum_in;
  logic signed [TIMING_PRODUCT_W-2:0] product_re_q;
  logic signed [TIMING_PRODUCT_W-2:0] product_im_q;
  product_t timing_product_q;
  logic [1:0] timing_valid_q;
  logic signed [TIMING_PRODUCT_W+TIMING_SCALE_W:0] timing_full;
  logic signed [TIMING_PRODUCT_W+TIMING_SCALE_W-TIMING_SHIFT:0] timing_scaled;

  // estimate
  logic [REPS_W-1:0] estimate_count_q;
  logic last_estimate_q;
  logic signed [Z_SUM_W-1:0] z_re_q;
  logic signed [Z_SUM_W-1:0] z_im_q;
  row_t noise_row;
  logic noise_square_load;
  logic noise_square_valid_q;
  logic [ROW_SQUARE_W-1:0] noise_square_q;
  logic [NOISE_W-1:0] noise_sum_q;
  logic [AMPLITUDE_W-1:0] amplitude_q;
  logic [POWER_Z_W:0] power_z_q;
  logic [NOISE_K_W-1:0] noise_k_q;
  logic [2*AMPLITUDE_W-1:0] amplitude_square_q;
  logic pass_q;
  logic plain_gain_q;
  logic estimate_done_q;

  // registered outputs
  logic timing_error_valid_q;
  dm_loop_error_t timing_error_q;
  logic acquire_valid_q;
  dm_acquire_t acquire_q;
  logic estimate_valid_q;
  dm_estimate_t estimate_q;

  // CORDIC and divider
  cordic_job_e cordic_job_q;
  logic cordic_start;
  logic cordic_folded;
  logic signed [SUM_W-1:0] cordic_x;
  logic signed [SUM_W-1:0] cordic_y;
  logic cordic_busy;
  logic cordic_done;
  logic signed [ANGLE_W-1:0] cordic_angle;
  logic [MAGNITUDE_W-1:0] cordic_magnitude;
  logic divide_start;
  logic divide_gain_q;
  logic [DIVIDEND_W-1:0] divide_dividend;
  logic [NOISE_W-1:0] divide_divisor;
  logic [4:0] divide_bits;
  logic divide_busy;
  logic divide_done;
  logic [TIMING_SCALE_W-1:0] divide_quotient;

  // acquisition
  dm_peak_t peak_q;
  logic acquire_angle_q;
  logic acquire_scale_q;
  logic acquire_pending_q;
  logic signed [ANGLE_W-1:0] theta_q;
  logic signed [ANGLE_W-1:0] psi_q;
  logic [MAGNITUDE_W-1:0] sum_magnitude_q;
  logic [TIMING_SCALE_W-1:0] timing_scale_q;
  logic signed [CARRIER_FREQ_W-1:0] freq_word;
  logic [CARRIER_PHASE_W-1:0] phase_start;
  logic [GAIN_W-1:0] gain_q;

  // cycle count from c7, idle at zero
  assign start_c7 = corr_all_symbol_c7.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else if (start_c7) begin
      cycle_q <= cycle_t'(ROWS_VALID_CYCLE + 1);
    end else if (cycle_q == cycle_t'(CYCLE_LAST)) begin
      cycle_q <= '0;
    end else if (cycle_q != '0) begin
      cycle_q <= cycle_q + cycle_t'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (start_c7) begin
      kind_q <= corr_all_symbol_c7.info.kind;
    end
  end

  assign payload = kind_q == SYMBOL_PAYLOAD;
  assign tracking = kind_q == SYMBOL_MARKER || payload;

  // argmax of Re c(a), eight rows a cycle in c7 to c14, the lowest row on a tie
  assign argmax_group = start_c7 ? 3'd0 : 3'(cycle_q - cycle_t'(ROWS_VALID_CYCLE));

  // pairwise tree, the right entry wins only when strictly larger
  always_comb begin
    row_t [ROWS_PER_CYCLE-1:0] tree_row;
    row_value_t [ROWS_PER_CYCLE-1:0] tree_re;
    row_value_t [ROWS_PER_CYCLE-1:0] tree_im;
    for (int j = 0; j < ROWS_PER_CYCLE; j++) begin
      tree_row[j] = {argmax_group, 3'(j)};
      tree_re[j]  = corr_all_rows_c7[tree_row[j]].i;
      tree_im[j]  = corr_all_rows_c7[tree_row[j]].q;
    end
    for (int span = 1; span < ROWS_PER_CYCLE; span = 2 * span) begin
      for (int j = 0; j < ROWS_PER_CYCLE; j = j + 2 * span) begin
        if (tree_re[j+span] > tree_re[j]) begin
          tree_row[j] = tree_row[j+span];
          tree_re[j]  = tree_re[j+span];
          tree_im[j]  = tree_im[j+span];
        end
      end
    end
    group_row = tree_row[0];
    group_re  = tree_re[0];
    group_im  = tree_im[0];
  end

  always_ff @(posedge clk) begin
    if (start_c7 || (group_re > best_re_q && cycle_q <= cycle_t'(ARGMAX_LAST) && cycle_q != '0))
        begin
      best_row_q <= group_row;
      best_re_q  <= group_re;
      best_im_q  <= group_im;
    end
  end

  // winner in c15, row 0 before the payload
  assign winner_row = payload ? best_row_q : '0;

  always_ff @(posedge clk) begin
    if (cycle_q == cycle_t'(WINNER_CYCLE)) begin
      winner_re_q <= payload ? best_re_q : corr_all_rows_c7[0].i;
      winner_im_q <= payload ? best_im_q : corr_all_rows_c7[0].q;
    end
  end

  assign decide_corr_winner_c15.valid = cycle_q == cycle_t'(WINNER_CYCLE);
  assign decide_corr_winner_c15.row   = winner_row;

  // timing error: products in c23, X in c24, scaled in c25
  assign timing_sum_in = corr_decide_timing_sum_c23.sum;

  always_ff @(posedge clk) begin
    if (corr_decide_timing_sum_c23.valid) begin
      product_re_q <= winner_re_q * timing_sum_in.i;
      product_im_q <= winner_im_q * timing_sum_in.q;
    end
    if (timing_valid_q[0]) begin
      timing_product_q <= product_t'(product_re_q) + product_t'(product_im_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_valid_q <= '0;
      timing_error_valid_q <= 1'b0;
    end else begin
      timing_valid_q <= {timing_valid_q[0], corr_decide_timing_sum_c23.valid};
      timing_error_valid_q <= timing_valid_q[1];
    end
  end

  assign timing_full   = timing_product_q * $signed({1'b0, timing_scale_q});
  assign timing_scaled = $bits(timing_scaled)'(timing_full >>> TIMING_SHIFT);

  always_ff @(posedge clk) begin
    if (timing_valid_q[1]) begin
      timing_error_q.tracking <= tracking;
      if (int'(timing_scaled) > int'(ERROR_MAX)) begin
        timing_error_q.value <= LOOP_ERROR_W'(ERROR_MAX);
      end else if (int'(timing_scaled) < -int'(ERROR_MAX)) begin
        timing_error_q.value <= -LOOP_ERROR_W'(ERROR_MAX);
      end else begin
        timing_error_q.value <= LOOP_ERROR_W'(timing_scaled);
      end
    end
  end

  assign timing_error_q.valid = timing_error_valid_q;
  assign decide_timing_error_c26 = timing_error_q;
  assign decide_timing_product_c25 = timing_product_q;

  // phase error, CORDIC in c15 to c32
  assign decide_carrier_error_c33.valid = cordic_done && cordic_job_q == JOB_PHASE;
  assign decide_carrier_error_c33.tracking = tracking;
  assign decide_carrier_error_c33.value = cordic_angle;

  // Z and the noise sum over the ESTIMATE repetitions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      estimate_count_q <= '0;
      last_estimate_q  <= 1'b0;
    end else if (detect_all_peak_s15.valid) begin
      estimate_count_q <= '0;
      last_estimate_q  <= 1'b0;
    end else if (start_c7) begin
      last_estimate_q <= corr_all_symbol_c7.info.kind == SYMBOL_ESTIMATE &&
          estimate_count_q == ctrl_all_config.amp_reps - 1'b1;
      if (corr_all_symbol_c7.info.kind == SYMBOL_ESTIMATE) begin
        estimate_count_q <= estimate_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_c7 && corr_all_symbol_c7.info.kind == SYMBOL_ESTIMATE) begin
      if (estimate_count_q == '0) begin
        z_re_q <= Z_SUM_W'(corr_all_rows_c7[0].i);
        z_im_q <= Z_SUM_W'(corr_all_rows_c7[0].q);
      end else begin
        z_re_q <= z_re_q + Z_SUM_W'(corr_all_rows_c7[0].i);
        z_im_q <= z_im_q + Z_SUM_W'(corr_all_rows_c7[0].q);
      end
    end
  end

  // rows 1 to 63 squared in c7 to c69, added a cycle later
  assign noise_square_load = start_c7 ? corr_all_symbol_c7.info.kind == SYMBOL_ESTIMATE :
      (noise_square_valid_q && cycle_q <= cycle_t'(NOISE_LAST));
  assign noise_row = start_c7 ? row_t'(1) : row_t'(cycle_q - cycle_t'(ROWS_VALID_CYCLE - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_square_valid_q <= 1'b0;
    end else begin
      noise_square_valid_q <= noise_square_load;
    end
  end

  always_ff @(posedge clk) begin
    if (noise_square_load) begin
      noise_square_q <= ROW_SQUARE_W'(corr_all_rows_c7[noise_row].i * corr_all_rows_c7[noise_row].i);
    end
    if (noise_square_valid_q) begin
      if (estimate_count_q == 4'd1 && cycle_q == cycle_t'(ROWS_VALID_CYCLE + 1)) begin
        noise_sum_q <= NOISE_W'(noise_square_q);
      end else begin
        noise_sum_q <= noise_sum_q + NOISE_W'(noise_square_q);
      end
    end
  end

  // amplitude from the CORDIC magnitude of Z
  always_ff @(posedge clk) begin
    if (cordic_done && cordic_job_q == JOB_Z) begin
      amplitude_q <= AMPLITUDE_W'((AMPLITUDE_PRODUCT_W'(cordic_magnitude) * AMPLITUDE_PRODUCT_W'(CORDIC_GAIN_INVERSE)) >> 16);
    end
  end

  // signal test and choice of the smaller gain quotient
  always_ff @(posedge clk) begin
    if (cycle_q == cycle_t'(TEST_CYCLE) && last_estimate_q) begin
      power_z_q <= (POWER_Z_W + 1)'(z_re_q * z_re_q) + (POWER_Z_W + 1)'(z_im_q * z_im_q);
      noise_k_q <= noise_sum_q * ctrl_all_config.amp_reps;
      amplitude_square_q <= amplitude_q * amplitude_q;
    end
    if (cycle_q == cycle_t'(TEST_CYCLE + 1) && last_estimate_q) begin
      pass_q <= (z_re_q != '0 || z_im_q != '0) &&
          64'(power_z_q) * 64'(63 * 16) >= 64'(noise_k_q) * 64'(SIGNAL_S2_X16);
      plain_gain_q <= 64'(amplitude_square_q) * 64'(63) <= 64'(noise_k_q) * 64'(GAIN_CAP);
    end
  end

  // jobs of the CORDIC, never more than one at a time
  assign peak_sum_in = detect_all_peak_s15.sum;

  always_comb begin
    cordic_start = 1'b0;
    cordic_folded = 1'b0;
    cordic_x = '0;
    cordic_y = '0;
    if (detect_all_peak_s15.valid) begin
      cordic_start = 1'b1;
      cordic_x = peak_sum_in.i;
      cordic_y = peak_sum_in.q;
    end else if (cordic_done && cordic_job_q == JOB_SUM) begin
      cordic_start = 1'b1;
      cordic_x = SUM_W'(peak_q.corr.i);
      cordic_y = SUM_W'(peak_q.corr.q);
    end else if (cycle_q == cycle_t'(WINNER_CYCLE)) begin
      cordic_start = 1'b1;
      cordic_folded = tracking;
      cordic_x = SUM_W'(payload ? best_re_q : corr_all_rows_c7[0].i);
      cordic_y = SUM_W'(payload ? best_im_q : corr_all_rows_c7[0].q);
    end else if (cycle_q == cycle_t'(Z_START) && last_estimate_q) begin
      cordic_start = 1'b1;
      cordic_x = SUM_W'(z_re_q);
      cordic_y = SUM_W'(z_im_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_job_q <= JOB_NONE;
    end else if (detect_all_peak_s15.valid) begin
      cordic_job_q <= JOB_SUM;
    end else if (cordic_done && cordic_job_q == JOB_SUM) begin
      cordic_job_q <= JOB_PEAK;
    end else if (cycle_q == cycle_t'(WINNER_CYCLE)) begin
      cordic_job_q <= JOB_PHASE;
    end else if (cycle_q == cycle_t'(Z_START) && last_estimate_q) begin
      cordic_job_q <= JOB_Z;
    end else if (cordic_done) begin
      cordic_job_q <= JOB_NONE;
    end
  end

  fk_dm_cordic #(
      .VALUE_W(SUM_W)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (cordic_start),
      .folded   (cordic_folded),
      .x_in     (cordic_x),
      .y_in     (cordic_y),
      .busy     (cordic_busy),
      .done     (cordic_done),
      .angle    (cordic_angle),
      .magnitude(cordic_magnitude)
  );

  // divider: the timing scale in ACQUIRE, G after a passing signal test
  always_comb begin
    divide_start = 1'b0;
    divide_dividend = '0;
    divide_divisor = '0;
    divide_bits = 5'(TIMING_SCALE_W);
    if (cordic_done && cordic_job_q == JOB_SUM) begin
      divide_start = 1'b1;
      divide_dividend = DIVIDEND_W'(ctrl_decide_det_reps) << SCALE_SHIFT;
      divide_divisor = NOISE_W'(cordic_magnitude);
    end else if (cycle_q == cycle_t'(TEST_CYCLE + 2) && last_estimate_q && pass_q) begin
      divide_start = 1'b1;
      divide_bits  = 5'(GAIN_W);
      if (plain_gain_q) begin
        divide_dividend = DIVIDEND_W'(amplitude_q * 63) << GAIN_FRAC;
        divide_divisor  = noise_sum_q;
      end else begin
        divide_dividend = DIVIDEND_W'(ctrl_all_config.amp_reps * GAIN_CAP) << GAIN_FRAC;
        divide_divisor  = NOISE_W'(amplitude_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (divide_start) begin
      divide_gain_q <= divide_bits == 5'(GAIN_W);
    end
  end

  fk_dm_divider #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (NOISE_W),
      .QUOTIENT_W(TIMING_SCALE_W)
  ) u_divider (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (divide_start),
      .dividend     (divide_dividend),
      .divisor      (divide_divisor),
      .quotient_bits(divide_bits),
      .busy         (divide_busy),
      .done         (divide_done),
      .quotient     (divide_quotient)
  );

  // acquisition: angle and magnitude of S, then the angle of c while the divider forms U
  always_ff @(posedge clk) begin
    if (detect_all_peak_s15.valid) begin
      peak_q <= detect_all_peak_s15;
    end
    if (cordic_done && cordic_job_q == JOB_SUM) begin
      theta_q <= cordic_angle;
      sum_magnitude_q <= cordic_magnitude;
    end
    if (cordic_done && cordic_job_q == JOB_PEAK) begin
      psi_q <= cordic_angle;
    end
    if (divide_done && !divide_gain_q) begin
      timing_scale_q <= divide_quotient;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acquire_pending_q <= 1'b0;
      acquire_angle_q   <= 1'b0;
      acquire_scale_q   <= 1'b0;
    end else if (detect_all_peak_s15.valid) begin
      acquire_pending_q <= 1'b1;
      acquire_angle_q   <= 1'b0;
      acquire_scale_q   <= 1'b0;
    end else if (acquire_pending_q && acquire_angle_q && acquire_scale_q) begin
      acquire_pending_q <= 1'b0;
    end else begin
      if (cordic_done && cordic_job_q == JOB_PEAK) begin
        acquire_angle_q <= 1'b1;
      end
      if (divide_done && !divide_gain_q) begin
        acquire_scale_q <= 1'b1;
      end
    end
  end

  // F = sat_18(4 theta), and the phase of chip 0 is 96.5 chips of F past psi
  always_comb begin
    logic signed [CARRIER_FREQ_W:0] freq_full;
    freq_full = (CARRIER_FREQ_W + 1)'(theta_q) <<< 2;
    if (int'(freq_full) < -int'(FREQ_MAX)) begin
      freq_word = -CARRIER_FREQ_W'(FREQ_MAX);
    end else begin
      freq_word = CARRIER_FREQ_W'(freq_full);
    end
    phase_start = (CARRIER_PHASE_W'(psi_q) << 8) + (CARRIER_PHASE_W'(freq_word) << 6) +
        (CARRIER_PHASE_W'(freq_word) << 5) + CARRIER_PHASE_W'(freq_word >>> 1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acquire_valid_q <= 1'b0;
    end else begin
      acquire_valid_q <= acquire_pending_q && acquire_angle_q && acquire_scale_q;
    end
  end

  always_ff @(posedge clk) begin
    if (acquire_pending_q && acquire_angle_q && acquire_scale_q) begin
      acquire_q.freq_est <= theta_q;
      acquire_q.sum_magnitude <= sum_magnitude_q;
      acquire_q.freq <= freq_word;
      acquire_q.phase <= phase_start;
      acquire_q.timing_scale <= timing_scale_q;
    end
  end

  assign acquire_q.valid = acquire_valid_q;
  assign decide_all_acquire = acquire_q;

  // estimate record after the test, and G after the division
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      estimate_done_q  <= 1'b0;
      estimate_valid_q <= 1'b0;
    end else begin
      estimate_done_q <= (cycle_q == cycle_t'(TEST_CYCLE + 2) && last_estimate_q && !pass_q) ||
          (divide_done && divide_gain_q);
      estimate_valid_q <= estimate_done_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_q <= '0;
    end else if (divide_done && divide_gain_q) begin
      gain_q <= GAIN_W'(divide_quotient);
    end else if (cycle_q == cycle_t'(TEST_CYCLE + 2) && last_estimate_q && !pass_q) begin
      gain_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (estimate_done_q) begin
      estimate_q.pass <= pass_q;
      estimate_q.z_i <= z_re_q;
      estimate_q.z_q <= z_im_q;
      estimate_q.amplitude <= amplitude_q;
      estimate_q.noise_sum <= noise_sum_q;
      estimate_q.gain <= gain_q;
    end
  end

  assign estimate_q.valid = estimate_valid_q;
  assign decide_ctrl_estimate = estimate_q;
  assign decide_out_gain = gain_q;

  // fields the decision does not read
  logic unused_inputs;
  assign unused_inputs = ^{
      corr_all_symbol_c7.info.index,
      corr_all_symbol_c7.info.last,
      corr_all_symbol_c7.info.code_slot,
      peak_q.valid,
      peak_q.peak_index,
      peak_q.quarter,
      peak_q.sum,
      ctrl_all_config.burst_syms,
      ctrl_all_config.code_slot,
      ctrl_all_config.pre_reps,
      ctrl_all_config.pull_reps,
      ctrl_all_config.timing_acq,
      ctrl_all_config.timing_trk,
      ctrl_all_config.carrier_acq,
      ctrl_all_config.carrier_trk,
      cordic_busy,
      divide_busy,
      timing_full[TIMING_SHIFT-1:0]
  };

endmodule
