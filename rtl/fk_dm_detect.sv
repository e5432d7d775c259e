module fk_dm_detect
  import fk_dm_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         ctrl_all_restart,
    input  logic          [  REPS_W-1:0] ctrl_detect_det_reps,
    input  logic          [THRESH_W-1:0] ctrl_detect_thresh,
    input  logic                         ctrl_detect_search,
    input  sample_index_t                ctrl_detect_resume_index,
    input  logic                         ctrl_detect_received_end,
    input  dm_sample_t                   front_all_sample_s5,
    output det_corr_iq_t                 detect_corr_s8,
    output logic          [ENERGY_W-1:0] detect_energy_s9,
    output diff_iq_t                     detect_diff_s11,
    output sum_iq_t                      detect_sum_s12,
    output dm_cross_t                    detect_ctrl_cross_s15,
    output dm_peak_t                     detect_all_peak_s15
);

  localparam int unsigned TREE_GROUPS = 8;
  localparam int unsigned TREE_GROUP_SIZE = CHIPS / TREE_GROUPS;
  localparam int unsigned PARTIAL_W = FILT_W + $clog2(TREE_GROUP_SIZE);
  localparam int unsigned SEEN_W = RING_ADDR_W + 1;
  localparam int unsigned CQ_SHIFT = 4;
  localparam int unsigned DIFF_SHIFT = 4;
  localparam int unsigned PRODUCT_W = 2 * CQ_W;
  localparam int unsigned LEVEL_SHIFT = 22;
  localparam int unsigned LEVEL_W = THRESH_W + ENERGY_W - LEVEL_SHIFT;
  localparam int unsigned SCALED_W = THRESH_W + ENERGY_W;
  localparam int unsigned RATIO_W = POWER_W + 2;
  localparam int unsigned HELD_BLOCKS = 5;
  // A product's two windows lie after the on-time point of the burst's last chip, three
  // samples before the end sample, from 2 x 128 - 4 samples past the end on.
  localparam int unsigned CLEAR_GAP = 2 * PHASES - 5;
  localparam int unsigned CLEAR_SPAN = CLEAR_GAP + PHASES * REPS_MAX;
  localparam int unsigned CLEAR_W = $clog2(CLEAR_SPAN + 1);
  localparam int unsigned CQ_SQUARE_W = 2 * CQ_W;
  localparam int unsigned ALIGN_SCALE_W = REPS_W + 4;
  localparam int unsigned ALIGN_W = CQ_SQUARE_W + ALIGN_SCALE_W;
  localparam int unsigned ALIGN_AGE_W = $clog2(PHASES);
  localparam logic [CLEAR_W-1:0] CLEAR_MAX = CLEAR_W'(CLEAR_SPAN);
  localparam logic [ALIGN_AGE_W-1:0] ALIGN_AGE_MAX = '1;
  localparam logic [SEEN_W-1:0] SEEN_MAX = SEEN_W'(RING_DEPTH);
  localparam int signed CQ_MAX = (1 << (CQ_W - 1)) - 1;

  typedef logic signed [FILT_W-1:0] filt_t;
  typedef logic signed [PARTIAL_W-1:0] partial_t;
  typedef logic signed [CQ_W-1:0] cq_t;
  typedef logic signed [PRODUCT_W:0] product_sum_t;
  typedef logic [POWER_W-1:0] power_t;
  typedef logic [SQUARE_W-1:0] square_t;
  typedef logic [ENERGY_W-1:0] energy_t;
  typedef logic [SEEN_W-1:0] seen_t;
  typedef logic [CLEAR_W-1:0] clear_count_t;
  typedef logic [CQ_SQUARE_W-1:0] cq_square_t;

  // product pair of one complex multiply by a conjugate
  typedef struct packed {
    logic signed [PRODUCT_W-1:0] re_re;
    logic signed [PRODUCT_W-1:0] im_im;
    logic signed [PRODUCT_W-1:0] im_re;
    logic signed [PRODUCT_W-1:0] re_im;
  } conj_products_t;

  function automatic conj_products_t conj_products(cq_iq_t a, cq_iq_t b);
    conj_products_t p;
    p.re_re = PRODUCT_W'(a.i) * PRODUCT_W'(b.i);
    p.im_im = PRODUCT_W'(a.q) * PRODUCT_W'(b.q);
    p.im_re = PRODUCT_W'(a.q) * PRODUCT_W'(b.i);
    p.re_im = PRODUCT_W'(a.i) * PRODUCT_W'(b.q);
    return p;
  endfunction

  function automatic diff_iq_t round_diff(conj_products_t p);
    product_sum_t re;
    product_sum_t im;
    diff_iq_t d;
    re  = (PRODUCT_W + 1)'(p.re_re) + (PRODUCT_W + 1)'(p.im_im);
    im  = (PRODUCT_W + 1)'(p.im_re) - (PRODUCT_W + 1)'(p.re_im);
    d.i = DIFF_W'((re + (PRODUCT_W + 1)'(1 << (DIFF_SHIFT - 1))) >>> DIFF_SHIFT);
    d.q = DIFF_W'((im + (PRODUCT_W + 1)'(1 << (DIFF_SHIFT - 1))) >>> DIFF_SHIFT);
    return d;
  endfunction

  function automatic cq_square_t cq_square(cq_iq_t c);
    return CQ_SQUARE_W'(c.i * c.i) + CQ_SQUARE_W'(c.q * c.q);
  endfunction

  function automatic cq_t round_corr(logic signed [DET_CORR_W-1:0] c);
    logic signed [DET_CORR_W-1:0] rounded;
    rounded = (c + DET_CORR_W'(1 << (CQ_SHIFT - 1))) >>> CQ_SHIFT;
    if (rounded > DET_CORR_W'(CQ_MAX)) begin
      return cq_t'(CQ_MAX);
    end else if (rounded < -DET_CORR_W'(CQ_MAX)) begin
      return cq_t'(-CQ_MAX);
    end
    return cq_t'(rounded);
  endfunction

  logic restart;
  logic [REPS_W-1:0] det_reps_q;
  seen_t seen_q;
  filt_iq_t [CORR_SPAN-1:0] line_q;
  energy_t [SAMPLES_PER_CHIP-1:0] energy_q;
  energy_t [HELD_BLOCKS-1:0][SAMPLES_PER_CHIP-1:0] held_q;

  logic valid_s6;
  logic valid_s7;
  logic valid_s8;
  logic valid_s9;
  logic valid_s10;
  logic valid_s11;
  logic valid_s12;
  logic valid_s13;
  logic valid_s14;

  sample_index_t index_s6;
  sample_index_t index_s7;
  sample_index_t index_s8;
  sample_index_t index_s9;
  sample_index_t index_s10;
  sample_index_t index_s11;
  sample_index_t index_s12;
  sample_index_t index_s13;
  sample_index_t index_s14;

  // per-sample flags from the count at the sample
  logic phase_live_s6;
  logic ring_live_s6;
  logic test_live_s6;
  logic phase_live_s7;
  logic ring_live_s7;
  logic test_live_s7;
  logic phase_live_s8;
  logic ring_live_s8;
  logic test_live_s8;
  logic [13:9] test_live;

  square_t square_s6;
  square_t square_s7;
  square_t square_s8;
  partial_t [TREE_GROUPS-1:0] partial_i_s7;
  partial_t [TREE_GROUPS-1:0] partial_q_s7;
  det_corr_iq_t corr_s8;
  det_corr_iq_t [14:9] corr_d;

  ring_word_t ring_rd_data;
  phase_word_t phase_rd_data;
  ring_word_t ring_old_s8;
  phase_word_t phase_old_s8;
  cq_iq_t cq_s9;
  cq_iq_t last_s9;
  cq_iq_t leaving_new_s9;
  cq_iq_t leaving_old_s9;
  sum_iq_t sum_old_s9;
  sum_iq_t sum_old_s10;
  sum_iq_t sum_old_s11;
  cq_iq_t cq_s10;
  cq_iq_t cq_s11;
  cq_iq_t cq_s12;
  cq_iq_t ring_cq_s10;
  cq_iq_t ring_cq_s11;
  cq_iq_t ring_cq_s12;
  square_t square_s9;
  energy_t energy_s9;
  logic block_start_s9;
  energy_t older_s9;
  energy_t [12:10] reference_d;
  conj_products_t entering_s10;
  conj_products_t leaving_s10;
  diff_iq_t diff_s11;
  diff_iq_t leaving_s11;
  cq_square_t cq_square_s10;
  cq_square_t last_square_s10;
  energy_t energy_s10;
  logic [ALIGN_SCALE_W-1:0] align_scale;
  logic aligned_s11;
  logic [ALIGN_AGE_W-1:0] since_aligned_q;
  logic preamble_before;
  clear_count_t since_clear_q;
  clear_count_t since_clear_next;
  logic drop_new_q;
  logic drop_old_q;
  logic drop_leaving_q;
  sum_iq_t sum_kept_s11;
  diff_iq_t diff_kept_s11;
  diff_iq_t leaving_kept_s11;
  sum_iq_t sum_s12;
  sum_iq_t sum_s13;
  sum_iq_t sum_s14;

  logic [POWER_W-1:0] square_re_s13;
  logic [POWER_W-1:0] square_im_s13;
  logic [SCALED_W-1:0] scaled_s13;
  power_t power_s14;
  power_t level_square_s14;
  logic [LEVEL_W-1:0] level_s13;

  logic threshold_s14;
  logic threshold_s14_live;
  logic cross_s14;
  logic resume_after_s14;
  logic armed_q;
  logic counting_s14;

  logic active_q;
  logic window_q;
  sample_index_t window_end_q;
  sample_index_t peak_index_q;
  power_t peak_power_q;
  power_t peak_before_q;
  power_t peak_after_q;
  power_t last_power_q;
  logic signed [1:0] quarter_q;
  logic new_peak_s14;
  logic peak_event_s14;

  logic cross_valid_s15;
  logic peak_valid_s15;
  sample_index_t cross_index_s15;
  sample_index_t peak_index_s15;
  logic signed [1:0] quarter_s15;
  sum_iq_t peak_sum_s15;
  det_corr_iq_t peak_corr_s15;

  assign restart = ctrl_all_restart;

  // repetition count of the detector, taken at the restart
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_reps_q <= REPS_W'(DET_REPS_DEFAULT);
    end else if (restart) begin
      det_reps_q <= ctrl_detect_det_reps;
    end
  end

  // samples since the restart, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else if (restart) begin
      seen_q <= '0;
    end else if (front_all_sample_s5.valid && (seen_q != SEEN_MAX)) begin
      seen_q <= seen_q + seen_t'(1);
    end
  end

  // valid bits, a restart drops the samples in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6  <= 1'b0;
      valid_s7  <= 1'b0;
      valid_s8  <= 1'b0;
      valid_s9  <= 1'b0;
      valid_s10 <= 1'b0;
      valid_s11 <= 1'b0;
      valid_s12 <= 1'b0;
      valid_s13 <= 1'b0;
      valid_s14 <= 1'b0;
    end else begin
      valid_s6  <= front_all_sample_s5.valid && !restart;
      valid_s7  <= valid_s6 && !restart;
      valid_s8  <= valid_s7 && !restart;
      valid_s9  <= valid_s8 && !restart;
      valid_s10 <= valid_s9 && !restart;
      valid_s11 <= valid_s10 && !restart;
      valid_s12 <= valid_s11 && !restart;
      valid_s13 <= valid_s12 && !restart;
      valid_s14 <= valid_s13 && !restart;
    end
  end

  always_ff @(posedge clk) begin
    if (front_all_sample_s5.valid) begin
      index_s6 <= front_all_sample_s5.index;
      square_s6 <= SQUARE_W'(front_all_sample_s5.value.i * front_all_sample_s5.value.i)
          + SQUARE_W'(front_all_sample_s5.value.q * front_all_sample_s5.value.q);
      phase_live_s6 <= seen_q >= seen_t'(PHASES);
      ring_live_s6 <= seen_q >= seen_t'(PHASES * 32'(det_reps_q));
      test_live_s6 <= seen_q >= seen_t'(PHASES * (32'(det_reps_q) + 1));
    end
    if (valid_s6) begin
      index_s7 <= index_s6;
      square_s7 <= square_s6;
      phase_live_s7 <= phase_live_s6;
      ring_live_s7 <= ring_live_s6;
      test_live_s7 <= test_live_s6;
    end
    if (valid_s7) begin
      index_s8 <= index_s7;
      square_s8 <= square_s7;
      phase_live_s8 <= phase_live_s7;
      ring_live_s8 <= ring_live_s7;
      test_live_s8 <= test_live_s7;
    end
    if (valid_s8) begin
      index_s9 <= index_s8;
      test_live[9] <= test_live_s8;
    end
    if (valid_s9) begin
      index_s10 <= index_s9;
      test_live[10] <= test_live[9];
    end
    if (valid_s10) begin
      index_s11 <= index_s10;
      test_live[11] <= test_live[10];
    end
    if (valid_s11) begin
      index_s12 <= index_s11;
      test_live[12] <= test_live[11];
    end
    if (valid_s12) begin
      index_s13 <= index_s12;
      test_live[13] <= test_live[12];
    end
    if (valid_s13) begin
      index_s14 <= index_s13;
    end
  end

  // correlator delay line, newest sample at 0
  always_ff @(posedge clk) begin
    if (restart) begin
      line_q <= '0;
    end else if (front_all_sample_s5.valid) begin
      line_q <= {line_q[CORR_SPAN-2:0], front_all_sample_s5.value};
    end
  end

  // correlator, first adder level; tap k reads the sample 126 - 2k back
  always_ff @(posedge clk) begin
    if (valid_s6) begin
      for (int group = 0; group < TREE_GROUPS; group++) begin
        partial_t sum_i;
        partial_t sum_q;
        sum_i = '0;
        sum_q = '0;
        for (int member = 0; member < TREE_GROUP_SIZE; member++) begin
          int k;
          filt_iq_t tap;
          k   = group * TREE_GROUP_SIZE + member;
          tap = (k == CHIPS - 1) ? line_q[0] : line_q[CORR_SPAN-1-2*k];
          if (PREAMBLE_NEGATIVE[k]) begin
            sum_i = sum_i - PARTIAL_W'(tap.i);
            sum_q = sum_q - PARTIAL_W'(tap.q);
          end else begin
            sum_i = sum_i + PARTIAL_W'(tap.i);
            sum_q = sum_q + PARTIAL_W'(tap.q);
          end
        end
        partial_i_s7[group] <= sum_i;
        partial_q_s7[group] <= sum_q;
      end
    end
  end

  // correlator, second adder level
  always_ff @(posedge clk) begin
    if (valid_s7) begin
      logic signed [DET_CORR_W-1:0] total_i;
      logic signed [DET_CORR_W-1:0] total_q;
      total_i = '0;
      total_q = '0;
      for (int group = 0; group < TREE_GROUPS; group++) begin
        total_i = total_i + DET_CORR_W'(partial_i_s7[group]);
        total_q = total_q + DET_CORR_W'(partial_q_s7[group]);
      end
      corr_s8.i <= total_i;
      corr_s8.q <= total_q;
    end
  end

  // ring of cq and |y|^2, by sample number
  fk_ram_1r1w #(
      .WIDTH($bits(ring_word_t)),
      .DEPTH(RING_DEPTH)
  ) u_ring (
      .clk    (clk),
      .wr_en  (valid_s9),
      .wr_addr(index_s9[RING_ADDR_W-1:0]),
      .wr_data({cq_s9, square_s9}),
      .rd_en  (valid_s7),
      .rd_addr(index_s7[RING_ADDR_W-1:0] - RING_ADDR_W'(PHASES * det_reps_q)),
      .rd_data(ring_rd_data)
  );

  // phase memory, one word for each of the 128 sample phases
  fk_ram_1r1w #(
      .WIDTH($bits(phase_word_t)),
      .DEPTH(PHASES)
  ) u_phase (
      .clk    (clk),
      .wr_en  (valid_s12),
      .wr_addr(index_s12[PHASE_W-1:0]),
      .wr_data({cq_s12, ring_cq_s12, sum_s12}),
      .rd_en  (valid_s7),
      .rd_addr(index_s7[PHASE_W-1:0]),
      .rd_data(phase_rd_data)
  );

  // memory words read as zero until they hold samples of this restart
  assign ring_old_s8  = ring_live_s8 ? ring_rd_data : '0;
  assign phase_old_s8 = phase_live_s8 ? phase_rd_data : '0;

  // rounded correlation, energy, memory words
  always_ff @(posedge clk) begin
    if (valid_s8) begin
      cq_s9.i <= round_corr(corr_s8.i);
      cq_s9.q <= round_corr(corr_s8.q);
      square_s9 <= square_s8;
      last_s9 <= phase_old_s8.last;
      leaving_new_s9 <= ring_old_s8.cq;
      leaving_old_s9 <= phase_old_s8.ring_old;
      sum_old_s9 <= phase_old_s8.sum;
      corr_d[9] <= corr_s8;
    end
  end

  always_ff @(posedge clk) begin
    if (restart) begin
      energy_q <= '0;
    end else if (valid_s8) begin
      energy_q[index_s8[0]] <= energy_q[index_s8[0]] + ENERGY_W'(square_s8)
          - ENERGY_W'(ring_old_s8.square);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s8) begin
      energy_s9 <= energy_q[index_s8[0]] + ENERGY_W'(square_s8) - ENERGY_W'(ring_old_s8.square);
    end
  end

  // energy of the parity at the start of each block of 128 samples, the last five blocks;
  // the first sample of a block reads one register lower, because the shift comes at its edge
  assign block_start_s9 = index_s9[PHASE_W-1:1] == '0;
  assign older_s9 = block_start_s9 ? held_q[HELD_BLOCKS-2][index_s9[0]]
                                   : held_q[HELD_BLOCKS-1][index_s9[0]];

  always_ff @(posedge clk) begin
    if (restart) begin
      held_q <= '0;
    end else if (valid_s9 && block_start_s9) begin
      held_q[0][index_s9[0]] <= energy_s9;
      for (int block = 1; block < HELD_BLOCKS; block++) begin
        held_q[block][index_s9[0]] <= held_q[block-1][index_s9[0]];
      end
    end
  end

  // entering and leaving products
  always_ff @(posedge clk) begin
    if (valid_s9) begin
      entering_s10 <= conj_products(cq_s9, last_s9);
      cq_square_s10 <= cq_square(cq_s9);
      last_square_s10 <= cq_square(last_s9);
      energy_s10 <= energy_s9;
      leaving_s10 <= conj_products(leaving_new_s9, leaving_old_s9);
      cq_s10 <= cq_s9;
      ring_cq_s10 <= leaving_new_s9;
      sum_old_s10 <= sum_old_s9;
      reference_d[10] <= (energy_s9 > older_s9) ? energy_s9 : older_s9;
      corr_d[10] <= corr_d[9];
    end
    if (valid_s10) begin
      diff_s11 <= round_diff(entering_s10);
      leaving_s11 <= round_diff(leaving_s10);
      cq_s11 <= cq_s10;
      ring_cq_s11 <= ring_cq_s10;
      sum_old_s11 <= sum_old_s10;
      reference_d[11] <= reference_d[10];
      corr_d[11] <= corr_d[10];
    end
  end

  // both correlations of the product more than half a preamble's at this energy
  assign align_scale = ALIGN_SCALE_W'(det_reps_q) << 4;

  always_ff @(posedge clk) begin
    if (valid_s10) begin
      aligned_s11 <= (ALIGN_W'(align_scale) * ALIGN_W'(cq_square_s10) > ALIGN_W'(energy_s10))
          && (ALIGN_W'(align_scale) * ALIGN_W'(last_square_s10) > ALIGN_W'(energy_s10));
    end
  end

  // samples past cycle 11 since the last aligned one, saturating below 128
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_aligned_q <= ALIGN_AGE_MAX;
    end else if (restart) begin
      since_aligned_q <= ALIGN_AGE_MAX;
    end else if (valid_s11) begin
      if (aligned_s11) begin
        since_aligned_q <= '0;
      end else if (since_aligned_q != ALIGN_AGE_MAX) begin
        since_aligned_q <= since_aligned_q + 1'b1;
      end
    end
  end

  // an aligned product among the last 128 up to the end sample, which is in cycle 11
  assign preamble_before = aligned_s11 || (since_aligned_q != ALIGN_AGE_MAX);

  // samples past cycle 11 since the sum was cleared, saturating
  always_comb begin
    if (restart) begin
      since_clear_next = CLEAR_MAX;
    end else if (ctrl_detect_received_end) begin
      since_clear_next = preamble_before ? clear_count_t'(CLEAR_GAP) : '0;
    end else if (valid_s11 && (since_clear_q != CLEAR_MAX)) begin
      since_clear_next = since_clear_q + clear_count_t'(1);
    end else begin
      since_clear_next = since_clear_q;
    end
  end

  // The flags are registered from the next count, so that the adder of cycle 11 waits on no
  // compare. A restart saturates the count past every span, so the old K_det does no harm there.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_clear_q <= CLEAR_MAX;
      drop_new_q <= 1'b0;
      drop_old_q <= 1'b0;
      drop_leaving_q <= 1'b0;
    end else begin
      since_clear_q <= since_clear_next;
      drop_new_q <= since_clear_next < clear_count_t'(CLEAR_GAP);
      drop_old_q <= since_clear_next < clear_count_t'(CLEAR_GAP + PHASES);
      drop_leaving_q <= since_clear_next < clear_count_t'(CLEAR_GAP + PHASES * 32'(det_reps_q));
    end
  end

  // terms inside the cleared span read as zero
  assign sum_kept_s11 = drop_old_q ? '0 : sum_old_s11;
  assign diff_kept_s11 = drop_new_q ? '0 : diff_s11;
  assign leaving_kept_s11 = drop_leaving_q ? '0 : leaving_s11;

  // repetition sum
  always_ff @(posedge clk) begin
    if (valid_s11) begin
      sum_s12.i <= sum_kept_s11.i + SUM_W'(diff_kept_s11.i) - SUM_W'(leaving_kept_s11.i);
      sum_s12.q <= sum_kept_s11.q + SUM_W'(diff_kept_s11.q) - SUM_W'(leaving_kept_s11.q);
      cq_s12 <= cq_s11;
      ring_cq_s12 <= ring_cq_s11;
      reference_d[12] <= reference_d[11];
      corr_d[12] <= corr_d[11];
    end
  end

  // power and level products
  always_ff @(posedge clk) begin
    if (valid_s12) begin
      square_re_s13 <= POWER_W'(sum_s12.i * sum_s12.i);
      square_im_s13 <= POWER_W'(sum_s12.q * sum_s12.q);
      scaled_s13 <= SCALED_W'(ctrl_detect_thresh) * SCALED_W'(reference_d[12]);
      sum_s13 <= sum_s12;
      corr_d[13] <= corr_d[12];
    end
  end

  assign level_s13 = LEVEL_W'(scaled_s13 >> LEVEL_SHIFT);

  always_ff @(posedge clk) begin
    if (valid_s13) begin
      power_s14 <= square_re_s13 + square_im_s13;
      level_square_s14 <= POWER_W'(level_s13) * POWER_W'(level_s13);
      sum_s14 <= sum_s13;
      corr_d[14] <= corr_d[13];
      threshold_s14_live <= test_live[13];
    end
  end

  // threshold test and crossings in SEARCH after the resume sample
  assign threshold_s14 = threshold_s14_live && (power_s14 > level_square_s14);
  assign resume_after_s14 = $signed(index_s14 - ctrl_detect_resume_index) > 0;
  assign counting_s14 = ctrl_detect_search && !active_q && (armed_q || resume_after_s14);
  assign cross_s14 = valid_s14 && threshold_s14 && counting_s14;

  // armed from the first sample after the resume sample until SEARCH ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else if (!ctrl_detect_search) begin
      armed_q <= 1'b0;
    end else if (valid_s14 && resume_after_s14) begin
      armed_q <= 1'b1;
    end
  end

  // peak window of 128 samples from the crossing, estimates one repetition after the peak
  assign new_peak_s14 = cross_s14 || (window_q && (power_s14 > peak_power_q));
  assign peak_event_s14 = valid_s14 && active_q && !cross_s14
      && (index_s14 == peak_index_q + sample_index_t'(PHASES));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      window_q <= 1'b0;
    end else if (restart) begin
      active_q <= 1'b0;
      window_q <= 1'b0;
    end else if (valid_s14) begin
      if (cross_s14) begin
        active_q <= 1'b1;
        window_q <= 1'b1;
      end else begin
        if (peak_event_s14) begin
          active_q <= 1'b0;
        end
        if (index_s14 == window_end_q) begin
          window_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (restart) begin
      last_power_q <= '0;
    end else if (valid_s14) begin
      last_power_q <= power_s14;
      if (cross_s14) begin
        window_end_q <= index_s14 + sample_index_t'(PEAK_WINDOW - 1);
      end
      if (new_peak_s14) begin
        peak_index_q  <= index_s14;
        peak_power_q  <= power_s14;
        peak_before_q <= last_power_q;
      end else if (active_q && (index_s14 == peak_index_q + sample_index_t'(1))) begin
        peak_after_q <= power_s14;
      end
    end
  end

  // quarter step toward the larger neighbour, settled long before the estimates
  always_ff @(posedge clk) begin
    logic [RATIO_W-1:0] after_test;
    logic [RATIO_W-1:0] before_test;
    logic [RATIO_W-1:0] centre;
    after_test = RATIO_W'(peak_after_q) * RATIO_W'(3);
    before_test = RATIO_W'(peak_before_q) * RATIO_W'(3);
    centre = RATIO_W'(peak_power_q) * RATIO_W'(2);
    if (after_test > centre + RATIO_W'(peak_before_q)) begin
      quarter_q <= 2'sd1;
    end else if (before_test > centre + RATIO_W'(peak_after_q)) begin
      quarter_q <= -2'sd1;
    end else begin
      quarter_q <= 2'sd0;
    end
  end

  // events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cross_valid_s15 <= 1'b0;
      peak_valid_s15  <= 1'b0;
    end else begin
      cross_valid_s15 <= cross_s14 && !restart;
      peak_valid_s15  <= peak_event_s14 && !restart;
    end
  end

  always_ff @(posedge clk) begin
    if (cross_s14) begin
      cross_index_s15 <= index_s14;
    end
    if (peak_event_s14) begin
      peak_index_s15 <= peak_index_q;
      quarter_s15 <= quarter_q;
      peak_sum_s15 <= sum_s14;
      peak_corr_s15 <= corr_d[14];
    end
  end

  assign detect_corr_s8 = corr_s8;
  assign detect_energy_s9 = energy_s9;
  assign detect_diff_s11 = diff_s11;
  assign detect_sum_s12 = sum_s12;
  assign detect_ctrl_cross_s15.valid = cross_valid_s15;
  assign detect_ctrl_cross_s15.index = cross_index_s15;
  assign detect_all_peak_s15.valid = peak_valid_s15;
  assign detect_all_peak_s15.peak_index = peak_index_s15;
  assign detect_all_peak_s15.quarter = quarter_s15;
  assign detect_all_peak_s15.sum = peak_sum_s15;
  assign detect_all_peak_s15.corr = peak_corr_s15;

endmodule
