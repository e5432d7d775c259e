module fk_dm_corr
  import fk_dm_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  dm_chip_t                          carrier_corr_chip_s14,
    input  dm_burst_cfg_t                     ctrl_all_config,
    input  dm_symbol_info_t                   ctrl_corr_symbol,
    input  logic                              ctrl_corr_marker_test,
    input  logic            [AMPLITUDE_W-1:0] ctrl_corr_amplitude,
    input  dm_winner_t                        decide_corr_winner_c15,
    output dm_marker_t                        corr_ctrl_marker_c1,
    output dm_symbol_t                        corr_all_symbol_c7,
    output rows_t                             corr_all_rows_c7,
    output dm_timing_sum_t                    corr_decide_timing_sum_c23
);

  localparam int unsigned CYCLE_W = 7;
  localparam int unsigned STAGES = ROW_W;
  localparam int unsigned SUM_CHIPS = 9;
  localparam int unsigned SUM_FIRST = WINNER_CYCLE + 1;
  localparam int unsigned SUM_LAST = SUM_FIRST + (CHIPS - 1) / SUM_CHIPS - 1;
  localparam int unsigned COVER_FIRST = SUM_LAST + 1;
  localparam int unsigned COVER_LAST = COVER_FIRST + CHIPS - 1;
  localparam logic [COVER_LEN-1:0] COVER_SEED = '1;

  typedef logic [CYCLE_W-1:0] cycle_t;
  typedef logic signed [MARKER_CORR_W-1:0] marker_corr_t;
  typedef logic signed [MARKER_BOUND_W-1:0] marker_bound_t;

  function automatic rows_t butterfly(rows_t x);
    rows_t y;
    for (int i = 0; i < ROWS / 2; i++) begin
      y[i].i = x[2*i].i + x[2*i+1].i;
      y[i].q = x[2*i].q + x[2*i+1].q;
      y[i+ROWS/2].i = x[2*i].i - x[2*i+1].i;
      y[i+ROWS/2].q = x[2*i].q - x[2*i+1].q;
    end
    return y;
  endfunction

  // chip buffers
  logic fill_bank_q;
  chip_block_t [1:0] on_time_q;
  chip_block_t [1:0] half_q;
  chip_block_t on_time_hold;
  chip_block_t half_hold;

  // marker test
  logic signed [REPS_W+1:0] marker_scale;
  logic signed [CHIP_W:0] marker_chip;
  marker_corr_t marker_term;
  marker_corr_t marker_sum_q;
  marker_corr_t marker_old_q;
  marker_corr_t marker_older_q;
  marker_bound_t marker_single;
  marker_bound_t marker_pair;
  marker_bound_t marker_low_q;
  marker_bound_t marker_high_q;
  logic marker_found;
  dm_marker_t marker_q;

  // symbol schedule
  logic start_c0;
  cycle_t cycle_q;
  dm_symbol_info_t info;
  dm_symbol_info_t info_q;
  logic [CHIPS-1:0] despread_negative;
  logic [CHIPS-1:0] despread_negative_q;

  // transform
  rows_t transform_load;
  rows_t transform_q;

  // timing error sum
  row_t timing_row_q;
  row_t timing_row;
  logic [2:0] timing_group;
  logic terms_load;
  logic sum_first_q;
  logic sum_more_q;
  chip_iq_t [SUM_CHIPS-1:0] term_half_q;
  logic [SUM_CHIPS-1:0] term_on_q;
  logic [SUM_CHIPS-1:0] term_negative_q;
  timing_sum_iq_t timing_step;
  timing_sum_iq_t timing_sum_q;
  logic timing_valid_q;

  // cover generator
  logic [COVER_LEN-1:0] lfsr_q;
  logic [COVER_LEN-1:0] lfsr_now;
  logic [CHIPS-1:0] cover_negative_q;
  logic cover_step;

  // chip write and swap
  always_ff @(posedge clk) begin
    if (carrier_corr_chip_s14.valid) begin
      on_time_q[fill_bank_q][carrier_corr_chip_s14.chip] <= carrier_corr_chip_s14.on_time;
      half_q[fill_bank_q][carrier_corr_chip_s14.chip] <= carrier_corr_chip_s14.half;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_bank_q <= 1'b0;
      start_c0 <= 1'b0;
    end else begin
      start_c0 <= carrier_corr_chip_s14.valid && (carrier_corr_chip_s14.chip == '1);
      if (carrier_corr_chip_s14.valid && (carrier_corr_chip_s14.chip == '1)) begin
        fill_bank_q <= ~fill_bank_q;
      end
    end
  end

  // correlation of the on-time chips with p, scaled by 2 K_a
  assign marker_scale = signed'({1'b0, ctrl_all_config.amp_reps, 1'b0});
  assign marker_chip = PREAMBLE_NEGATIVE[carrier_corr_chip_s14.chip] ?
      -(CHIP_W + 1)'(carrier_corr_chip_s14.on_time.i) :
      (CHIP_W + 1)'(carrier_corr_chip_s14.on_time.i);
  assign marker_term = MARKER_CORR_W'(marker_chip) * MARKER_CORR_W'(marker_scale);

  always_ff @(posedge clk) begin
    if (carrier_corr_chip_s14.valid) begin
      marker_sum_q <= (carrier_corr_chip_s14.chip == '0) ? marker_term :
          marker_sum_q + marker_term;
    end
  end

  // The sum holds the whole repetition at c0, and the two before it are kept,
  // so that the test needs one compare at c0 against bounds made in advance.
  always_ff @(posedge clk) begin
    if (start_c0) begin
      marker_old_q <= marker_sum_q;
      marker_older_q <= marker_old_q;
    end
  end

  assign marker_single = 2 * MARKER_BOUND_W'(marker_older_q) -
      MARKER_BOUND_W'(signed'({1'b0, ctrl_corr_amplitude}));
  assign marker_pair = 2 * (MARKER_BOUND_W'(marker_older_q) + MARKER_BOUND_W'(marker_old_q)) -
      MARKER_BOUND_W'(signed'({1'b0, ctrl_corr_amplitude}));

  always_ff @(posedge clk) begin
    marker_low_q <= (marker_single > marker_pair) ? marker_single : marker_pair;
    marker_high_q <= -marker_pair;
  end

  assign marker_found = ctrl_corr_marker_test && MARKER_BOUND_W'(marker_sum_q) > marker_low_q &&
      MARKER_BOUND_W'(marker_sum_q) < marker_high_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_q <= '0;
    end else begin
      marker_q.valid <= start_c0 && ctrl_corr_marker_test;
      marker_q.found <= start_c0 && marker_found;
    end
  end

  assign corr_ctrl_marker_c1 = marker_q;

  // the sample number is for the monitors only
  logic unused_inputs;
  assign unused_inputs = ^{carrier_corr_chip_s14.sample, ctrl_all_config.code_slot,
                           ctrl_all_config.pre_reps, ctrl_all_config.pull_reps,
                           ctrl_all_config.timing_acq, ctrl_all_config.timing_trk,
                           ctrl_all_config.carrier_acq, ctrl_all_config.carrier_trk};

  assign on_time_hold = on_time_q[~fill_bank_q];
  assign half_hold = half_q[~fill_bank_q];

  // cycle count from c0, idle at zero
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else if (start_c0) begin
      cycle_q <= cycle_t'(1);
    end else if (cycle_q == cycle_t'(COVER_LAST)) begin
      cycle_q <= '0;
    end else if (cycle_q != '0) begin
      cycle_q <= cycle_q + cycle_t'(1);
    end
  end

  // a repetition that completes the marker test is payload symbol 0
  always_comb begin
    info = ctrl_corr_symbol;
    if (marker_found) begin
      info.kind = SYMBOL_PAYLOAD;
      info.index = '0;
      info.last = ctrl_all_config.burst_syms == burst_syms_t'(1);
    end
  end

  // despreading at c0
  assign despread_negative = (info.kind == SYMBOL_PAYLOAD) ? cover_negative_q : PREAMBLE_NEGATIVE;

  always_comb begin
    for (int k = 0; k < CHIPS; k++) begin
      logic signed [ROW_VALUE_W-1:0] chip_i;
      logic signed [ROW_VALUE_W-1:0] chip_q;
      chip_i = ROW_VALUE_W'(on_time_hold[k].i);
      chip_q = ROW_VALUE_W'(on_time_hold[k].q);
      transform_load[k].i = despread_negative[k] ? -chip_i : chip_i;
      transform_load[k].q = despread_negative[k] ? -chip_q : chip_q;
    end
  end

  always_ff @(posedge clk) begin
    if (start_c0) begin
      info_q <= info;
      despread_negative_q <= despread_negative;
    end
  end

  // six butterfly stages in c1 to c6
  always_ff @(posedge clk) begin
    if (start_c0) begin
      transform_q <= transform_load;
    end else if (cycle_q != '0 && cycle_q <= cycle_t'(STAGES)) begin
      transform_q <= butterfly(transform_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_all_symbol_c7.valid <= 1'b0;
    end else begin
      corr_all_symbol_c7.valid <= cycle_q == cycle_t'(STAGES);
    end
  end

  assign corr_all_symbol_c7.info = info_q;
  assign corr_all_rows_c7 = transform_q;

  // timing error sum, nine chips a cycle in c16 to c22
  always_ff @(posedge clk) begin
    if (decide_corr_winner_c15.valid) begin
      timing_row_q <= decide_corr_winner_c15.row;
    end
  end

  assign timing_row = (cycle_q == cycle_t'(WINNER_CYCLE)) ? decide_corr_winner_c15.row : timing_row_q;
  assign timing_group = 3'(cycle_q - cycle_t'(WINNER_CYCLE));
  assign terms_load = cycle_q >= cycle_t'(WINNER_CYCLE) && cycle_q < cycle_t'(SUM_LAST);

  // The signs and chips of each step are registered a cycle ahead, in c15 to
  // c21, so that the Hadamard signs and the 64-to-1 selects stay out of the
  // accumulator's cycle. Seven steps of nine chips cover chips 0 to 62.
  // (w_k - w_(k+1)) is 0 or +/-2, and chip 63 has no successor
  always_ff @(posedge clk) begin
    if (terms_load) begin
      for (int j = 0; j < SUM_CHIPS; j++) begin
        logic [CHIP_INDEX_W-1:0] chip;
        logic [CHIP_INDEX_W-1:0] chip_next;
        logic negative_here;
        logic negative_next;
        chip = CHIP_INDEX_W'(SUM_CHIPS * 32'(timing_group) + j);
        chip_next = chip + 1'b1;
        negative_here = hadamard_negative(timing_row, chip) ^ despread_negative_q[chip];
        negative_next = hadamard_negative(timing_row, chip_next) ^ despread_negative_q[chip_next];
        term_on_q[j] <= negative_here != negative_next;
        term_negative_q[j] <= negative_here;
        term_half_q[j] <= half_hold[chip];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_first_q <= 1'b0;
      sum_more_q  <= 1'b0;
    end else begin
      sum_first_q <= !start_c0 && cycle_q == cycle_t'(SUM_FIRST - 1);
      sum_more_q  <= !start_c0 && cycle_q >= cycle_t'(SUM_FIRST) && cycle_q < cycle_t'(SUM_LAST);
    end
  end

  always_comb begin
    timing_step.i = '0;
    timing_step.q = '0;
    for (int j = 0; j < SUM_CHIPS; j++) begin
      if (term_on_q[j]) begin
        if (term_negative_q[j]) begin
          timing_step.i = timing_step.i - 2 * TIMING_SUM_W'(term_half_q[j].i);
          timing_step.q = timing_step.q - 2 * TIMING_SUM_W'(term_half_q[j].q);
        end else begin
          timing_step.i = timing_step.i + 2 * TIMING_SUM_W'(term_half_q[j].i);
          timing_step.q = timing_step.q + 2 * TIMING_SUM_W'(term_half_q[j].q);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sum_first_q) begin
      timing_sum_q <= timing_step;
    end else if (sum_more_q) begin
      timing_sum_q.i <= timing_sum_q.i + timing_step.i;
      timing_sum_q.q <= timing_sum_q.q + timing_step.q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_valid_q <= 1'b0;
    end else begin
      timing_valid_q <= cycle_q == cycle_t'(SUM_LAST);
    end
  end

  assign corr_decide_timing_sum_c23.valid = timing_valid_q;
  assign corr_decide_timing_sum_c23.sum = timing_sum_q;

  // cover of the next symbol in c23 to c86, from the seed unless this one is payload
  assign cover_step = cycle_q >= cycle_t'(COVER_FIRST) && cycle_q <= cycle_t'(COVER_LAST);
  assign lfsr_now = (cycle_q == cycle_t'(COVER_FIRST) && info_q.kind != SYMBOL_PAYLOAD) ?
      COVER_SEED : lfsr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_q <= COVER_SEED;
    end else if (cover_step) begin
      lfsr_q <= {lfsr_now[0] ^ lfsr_now[COVER_TAP], lfsr_now[COVER_LEN-1:1]};
    end
  end

  always_ff @(posedge clk) begin
    if (cover_step) begin
      cover_negative_q <= {lfsr_now[0], cover_negative_q[CHIPS-1:1]};
    end
  end

endmodule
