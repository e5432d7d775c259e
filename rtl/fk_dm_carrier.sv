module fk_dm_carrier
  import fk_dm_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 ctrl_all_restart,
    input  dm_burst_cfg_t                        ctrl_all_config,
    input  dm_acquire_t                          decide_all_acquire,
    input  dm_loop_error_t                       decide_carrier_error_c33,
    input  dm_chip_t                             timing_all_chip_s10,
    output dm_chip_t                             carrier_corr_chip_s14,
    output logic                                 carrier_nco_valid_s10,
    output logic           [CARRIER_PHASE_W-1:0] carrier_nco_phase_s10,
    output logic signed    [ CARRIER_FREQ_W-1:0] carrier_nco_freq_s10
);

  localparam int unsigned TABLE_SIZE = 1 << COS_TABLE_W;
  localparam int unsigned COS_W = 12;
  localparam real COS_AMPLITUDE = 2047.0;
  localparam real TWO_PI = 6.283185307179586;
  localparam int unsigned ERROR_SCALE_SHIFT = 8;
  localparam int unsigned LOOP_W = GAIN_MANT_W + ERROR_SCALE_SHIFT + LOOP_ERROR_W + 1;
  localparam int unsigned PRODUCT_W = CHIP_W + COS_W;
  localparam int unsigned ROUND_SHIFT = 11;
  localparam logic signed [LOOP_W:0] FREQ_MAX = (LOOP_W + 1)'((1 << (CARRIER_FREQ_W - 1)) - 1);
  localparam logic signed [PRODUCT_W:0] CHIP_MAX = (PRODUCT_W + 1)'((1 << (CHIP_W - 1)) - 1);

  typedef logic [CARRIER_PHASE_W-1:0] phase_t;
  typedef logic signed [CARRIER_FREQ_W-1:0] freq_t;
  typedef logic signed [COS_W-1:0] cos_t;
  typedef logic [COS_TABLE_W-1:0] table_index_t;
  typedef logic signed [LOOP_W-1:0] loop_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic [TABLE_SIZE-1:0][COS_W-1:0] cos_table_t;

  typedef struct packed {
    cos_t cosine;
    cos_t sine;
  } rotation_t;

  typedef struct packed {
    product_t re_cos;
    product_t im_sin;
    product_t im_cos;
    product_t re_sin;
  } rotation_products_t;

  // constant table, floor(2047 cos(2 pi i / 1024) + 0.5)
  function automatic cos_table_t make_cos_table();
    cos_table_t entries;
    for (int i = 0; i < TABLE_SIZE; i++) begin
      entries[i] = COS_W'($rtoi($floor(COS_AMPLITUDE * $cos(TWO_PI * i / TABLE_SIZE) + 0.5)));
    end
    return entries;
  endfunction

  localparam cos_table_t COS_TABLE = make_cos_table();

  function automatic rotation_t rotation(table_index_t index);
    rotation_t r;
    r.cosine = cos_t'(COS_TABLE[index]);
    r.sine   = cos_t'(COS_TABLE[index-table_index_t'(TABLE_SIZE/4)]);
    return r;
  endfunction

  function automatic rotation_products_t rotation_products(chip_iq_t chip, rotation_t r);
    rotation_products_t p;
    p.re_cos = PRODUCT_W'(chip.i) * PRODUCT_W'(r.cosine);
    p.im_sin = PRODUCT_W'(chip.q) * PRODUCT_W'(r.sine);
    p.im_cos = PRODUCT_W'(chip.q) * PRODUCT_W'(r.cosine);
    p.re_sin = PRODUCT_W'(chip.i) * PRODUCT_W'(r.sine);
    return p;
  endfunction

  function automatic logic signed [CHIP_W-1:0] round_part(logic signed [PRODUCT_W:0] sum);
    logic signed [PRODUCT_W:0] rounded;
    rounded = (sum + (PRODUCT_W + 1)'(1 << (ROUND_SHIFT - 1))) >>> ROUND_SHIFT;
    if (rounded > CHIP_MAX) begin
      return CHIP_W'(CHIP_MAX);
    end else if (rounded < -CHIP_MAX) begin
      return CHIP_W'(-CHIP_MAX);
    end
    return CHIP_W'(rounded);
  endfunction

  function automatic chip_iq_t derotate(rotation_products_t p);
    chip_iq_t z;
    z.i = round_part((PRODUCT_W + 1)'(p.re_cos) + (PRODUCT_W + 1)'(p.im_sin));
    z.q = round_part((PRODUCT_W + 1)'(p.im_cos) - (PRODUCT_W + 1)'(p.re_sin));
    return z;
  endfunction

  function automatic loop_t gain_step(dm_gain_t gain, logic signed [LOOP_ERROR_W-1:0] error);
    loop_t product;
    product = LOOP_W'($signed({1'b0, gain.mant})) * (LOOP_W'(error) <<< ERROR_SCALE_SHIFT);
    return product >>> gain.shift;
  endfunction

  logic restart;
  logic strobe_s10;
  logic last_chip_s10;
  phase_t phase_q;
  freq_t freq_q;
  logic update_valid_q;
  phase_t update_phase_q;
  loop_t update_freq_q;
  dm_loop_gains_t gains;
  phase_t phase_next;
  phase_t half_phase_s10;
  freq_t half_freq;
  logic signed [LOOP_W:0] freq_sum;

  logic valid_s11;
  logic valid_s12;
  logic valid_s13;
  logic valid_s14;
  sample_index_t sample_s11;
  sample_index_t sample_s12;
  sample_index_t sample_s13;
  sample_index_t sample_s14;
  logic [CHIP_INDEX_W-1:0] chip_s11;
  logic [CHIP_INDEX_W-1:0] chip_s12;
  logic [CHIP_INDEX_W-1:0] chip_s13;
  logic [CHIP_INDEX_W-1:0] chip_s14;
  chip_iq_t on_time_s11;
  chip_iq_t half_s11;
  chip_iq_t on_time_s12;
  chip_iq_t half_s12;
  table_index_t on_index_s11;
  table_index_t half_index_s11;
  rotation_t on_rotation_s12;
  rotation_t half_rotation_s12;
  rotation_products_t on_products_s13;
  rotation_products_t half_products_s13;
  chip_iq_t on_time_s14;
  chip_iq_t half_s14;

  assign restart = ctrl_all_restart;
  assign strobe_s10 = timing_all_chip_s10.valid;
  assign last_chip_s10 = timing_all_chip_s10.chip == CHIP_INDEX_W'(CHIPS - 1);

  logic unused_config;
  assign unused_config = ^{ctrl_all_config.burst_syms, ctrl_all_config.code_slot,
                           ctrl_all_config.pre_reps, ctrl_all_config.pull_reps,
                           ctrl_all_config.amp_reps, ctrl_all_config.timing_acq,
                           ctrl_all_config.timing_trk, decide_all_acquire.freq_est,
                           decide_all_acquire.sum_magnitude, decide_all_acquire.timing_scale,
                           half_phase_s10[CARRIER_PHASE_W-COS_TABLE_W-1:0]};

  // loop updates of a repetition, applied after chip 63 of the next one
  assign gains = decide_carrier_error_c33.tracking ? ctrl_all_config.carrier_trk
                                                   : ctrl_all_config.carrier_acq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_q <= 1'b0;
    end else if (restart || decide_all_acquire.valid) begin
      update_valid_q <= 1'b0;
    end else if (decide_carrier_error_c33.valid) begin
      update_valid_q <= 1'b1;
    end else if (strobe_s10 && last_chip_s10) begin
      update_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (decide_carrier_error_c33.valid) begin
      update_phase_q <= phase_t'(gain_step(gains.kp, decide_carrier_error_c33.value));
      update_freq_q  <= gain_step(gains.ki, decide_carrier_error_c33.value);
    end
  end

  // carrier NCO, one step a chip
  assign half_freq = freq_q >>> 1;
  assign half_phase_s10 = phase_q + phase_t'(half_freq);
  assign freq_sum = (LOOP_W + 1)'(freq_q) + (LOOP_W + 1)'(update_freq_q);

  always_comb begin
    phase_next = phase_q + phase_t'(freq_q);
    if (last_chip_s10 && update_valid_q) begin
      phase_next = phase_next + update_phase_q;
    end
  end

  always_ff @(posedge clk) begin
    if (decide_all_acquire.valid) begin
      phase_q <= decide_all_acquire.phase;
      freq_q  <= decide_all_acquire.freq;
    end else if (strobe_s10) begin
      phase_q <= phase_next;
      if (last_chip_s10 && update_valid_q) begin
        if (freq_sum > FREQ_MAX) begin
          freq_q <= freq_t'(FREQ_MAX);
        end else if (freq_sum < -FREQ_MAX) begin
          freq_q <= freq_t'(-FREQ_MAX);
        end else begin
          freq_q <= freq_t'(freq_sum);
        end
      end
    end
  end

  // A restart leaves these bits alone. The only chips in flight at a restart
  // are the last ones of the burst that just ended, and its beat must leave.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s11 <= 1'b0;
      valid_s12 <= 1'b0;
      valid_s13 <= 1'b0;
      valid_s14 <= 1'b0;
    end else begin
      valid_s11 <= strobe_s10;
      valid_s12 <= valid_s11;
      valid_s13 <= valid_s12;
      valid_s14 <= valid_s13;
    end
  end

  // table address, sine and cosine, products, rounding
  always_ff @(posedge clk) begin
    if (strobe_s10) begin
      sample_s11 <= timing_all_chip_s10.sample;
      chip_s11 <= timing_all_chip_s10.chip;
      on_time_s11 <= timing_all_chip_s10.on_time;
      half_s11 <= timing_all_chip_s10.half;
      on_index_s11 <= phase_q[CARRIER_PHASE_W-1-:COS_TABLE_W];
      half_index_s11 <= half_phase_s10[CARRIER_PHASE_W-1-:COS_TABLE_W];
    end
    if (valid_s11) begin
      sample_s12 <= sample_s11;
      chip_s12 <= chip_s11;
      on_time_s12 <= on_time_s11;
      half_s12 <= half_s11;
      on_rotation_s12 <= rotation(on_index_s11);
      half_rotation_s12 <= rotation(half_index_s11);
    end
    if (valid_s12) begin
      sample_s13 <= sample_s12;
      chip_s13 <= chip_s12;
      on_products_s13 <= rotation_products(on_time_s12, on_rotation_s12);
      half_products_s13 <= rotation_products(half_s12, half_rotation_s12);
    end
    if (valid_s13) begin
      sample_s14 <= sample_s13;
      chip_s14 <= chip_s13;
      on_time_s14 <= derotate(on_products_s13);
      half_s14 <= derotate(half_products_s13);
    end
  end

  assign carrier_corr_chip_s14.valid = valid_s14;
  assign carrier_corr_chip_s14.sample = sample_s14;
  assign carrier_corr_chip_s14.chip = chip_s14;
  assign carrier_corr_chip_s14.on_time = on_time_s14;
  assign carrier_corr_chip_s14.half = half_s14;
  assign carrier_nco_valid_s10 = strobe_s10 && (timing_all_chip_s10.chip == '0);
  assign carrier_nco_phase_s10 = phase_q;
  assign carrier_nco_freq_s10 = freq_q;

endmodule
