module fk_dm_front
  import fk_dm_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  ports_open,
    input  logic                  ctrl_all_restart,
    input  logic                  s_axis_tvalid,
    output logic                  s_axis_tready,
    input  logic       [IN_W-1:0] s_axis_tdata,
    output dm_sample_t            front_all_sample_s5
);

  localparam int unsigned PARTS = 2;
  localparam int unsigned PAIR_W = SAMPLE_W + 1;
  localparam int unsigned PRODUCT_W = PAIR_W + MF_TAP_W;
  localparam int unsigned ACC_W = PRODUCT_W + $clog2(MF_HALF + 1);
  localparam int unsigned ROUND_SHIFT = 9;
  localparam int unsigned FILL_W = $clog2(MF_HALF + 1);
  localparam logic signed [ACC_W-1:0] ROUND_HALF = ACC_W'(1 << (ROUND_SHIFT - 1));
  localparam logic signed [ACC_W-1:0] FILT_MAX = ACC_W'((1 << (FILT_W - 1)) - 1);

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [FILT_W-1:0] filt_t;

  logic accept_s0;
  logic produce_s0;
  input_iq_t sample_s0;

  logic [FILL_W-1:0] fill_q;
  sample_index_t index_q;
  input_iq_t [MF_TAPS-1:0] line_q;

  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  logic valid_s5;
  sample_index_t index_s1;
  sample_index_t index_s2;
  sample_index_t index_s3;
  sample_index_t index_s4;
  sample_index_t index_s5;
  filt_t [PARTS-1:0] value_s5;

  // input handshake
  assign s_axis_tready = ports_open;
  assign accept_s0 = s_axis_tvalid && ports_open && !ctrl_all_restart;
  assign produce_s0 = accept_s0 && (fill_q == FILL_W'(MF_HALF));
  assign sample_s0.i = s_axis_tdata[IN_I_LSB+:SAMPLE_W];
  assign sample_s0.q = s_axis_tdata[IN_Q_LSB+:SAMPLE_W];

  logic unused_tdata;
  assign unused_tdata = ^{s_axis_tdata[IN_I_LSB+SAMPLE_W+:IN_Q_LSB-IN_I_LSB-SAMPLE_W],
                          s_axis_tdata[IN_Q_LSB+SAMPLE_W+:IN_W-IN_Q_LSB-SAMPLE_W]};

  // fill count and sample numbering
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q  <= '0;
      index_q <= '0;
    end else if (ctrl_all_restart) begin
      fill_q  <= '0;
      index_q <= '0;
    end else begin
      if (accept_s0 && (fill_q != FILL_W'(MF_HALF))) begin
        fill_q <= fill_q + FILL_W'(1);
      end
      if (produce_s0) begin
        index_q <= index_q + sample_index_t'(1);
      end
    end
  end

  // filter delay line, newest sample at 0
  always_ff @(posedge clk) begin
    if (ctrl_all_restart) begin
      line_q <= '0;
    end else if (accept_s0) begin
      line_q <= {line_q[MF_TAPS-2:0], sample_s0};
    end
  end

  // valid bits, a restart drops the samples in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else begin
      valid_s1 <= produce_s0;
      valid_s2 <= valid_s1 && !ctrl_all_restart;
      valid_s3 <= valid_s2 && !ctrl_all_restart;
      valid_s4 <= valid_s3 && !ctrl_all_restart;
      valid_s5 <= valid_s4 && !ctrl_all_restart;
    end
  end

  always_ff @(posedge clk) begin
    if (produce_s0) begin
      index_s1 <= index_q;
    end
    if (valid_s1) begin
      index_s2 <= index_s1;
    end
    if (valid_s2) begin
      index_s3 <= index_s2;
    end
    if (valid_s3) begin
      index_s4 <= index_s3;
    end
    if (valid_s4) begin
      index_s5 <= index_s4;
    end
  end

  // matched filter, I and Q alike
  for (genvar part = 0; part < PARTS; part++) begin : g_part
    sample_t [MF_TAPS-1:0] tap_s1;
    pair_t [MF_HALF:0] pair_s2;
    product_t [MF_HALF:0] product_s3;
    acc_t acc_s4;
    acc_t sum_s3;
    acc_t rounded_s4;

    always_comb begin
      for (int t = 0; t < MF_TAPS; t++) begin
        tap_s1[t] = (part == 0) ? line_q[t].i : line_q[t].q;
      end
    end

    // symmetric pre-add
    always_ff @(posedge clk) begin
      if (valid_s1) begin
        pair_s2[0] <= PAIR_W'(tap_s1[MF_HALF]);
        for (int k = 1; k <= MF_HALF; k++) begin
          pair_s2[k] <= PAIR_W'(tap_s1[MF_HALF-k]) + PAIR_W'(tap_s1[MF_HALF+k]);
        end
      end
    end

    // constant products
    always_ff @(posedge clk) begin
      if (valid_s2) begin
        for (int k = 0; k <= MF_HALF; k++) begin
          product_s3[k] <= PRODUCT_W'(pair_s2[k]) * PRODUCT_W'($signed(MF_COEFFS[k]));
        end
      end
    end

    // adder tree
    always_comb begin
      sum_s3 = '0;
      for (int k = 0; k <= MF_HALF; k++) begin
        sum_s3 = sum_s3 + ACC_W'(product_s3[k]);
      end
    end

    always_ff @(posedge clk) begin
      if (valid_s3) begin
        acc_s4 <= sum_s3;
      end
    end

    // rounding and symmetric clamp
    assign rounded_s4 = (acc_s4 + ROUND_HALF) >>> ROUND_SHIFT;

    always_ff @(posedge clk) begin
      if (valid_s4) begin
        if (rounded_s4 > FILT_MAX) begin
          value_s5[part] <= filt_t'(FILT_MAX);
        end else if (rounded_s4 < -FILT_MAX) begin
          value_s5[part] <= filt_t'(-FILT_MAX);
        end else begin
          value_s5[part] <= filt_t'(rounded_s4);
        end
      end
    end
  end

  assign front_all_sample_s5.valid   = valid_s5;
  assign front_all_sample_s5.index   = index_s5;
  assign front_all_sample_s5.value.i = value_s5[0];
  assign front_all_sample_s5.value.q = value_s5[1];

endmodule
