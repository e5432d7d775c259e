module fk_dm_cordic
  import fk_dm_pkg::*;
#(
    parameter int unsigned VALUE_W = SUM_W
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          start,
    input  logic                          folded,
    input  logic signed [    VALUE_W-1:0] x_in,
    input  logic signed [    VALUE_W-1:0] y_in,
    output logic                          busy,
    output logic                          done,
    output logic signed [    ANGLE_W-1:0] angle,
    output logic        [MAGNITUDE_W-1:0] magnitude
);

  localparam int unsigned GUARD = 4;
  localparam int unsigned WORK_W = VALUE_W + GUARD + 3;
  localparam int unsigned Z_W = CORDIC_ANGLE_W + 2;
  localparam int unsigned STEP_W = $clog2(CORDIC_STEPS + 1);

  typedef logic signed [WORK_W-1:0] work_t;
  typedef logic signed [Z_W-1:0] z_t;
  typedef logic [STEP_W-1:0] step_t;

  work_t x_q;
  work_t y_q;
  z_t z_q;
  step_t step_q;
  logic rotating_q;
  logic finish_q;

  work_t x_start;
  work_t y_start;
  work_t x_shifted;
  work_t y_shifted;
  z_t angle_step;
  z_t z_rounded;

  // half-plane fold, then the guard bits
  always_comb begin
    work_t x_wide;
    work_t y_wide;
    x_wide = WORK_W'(x_in);
    y_wide = WORK_W'(y_in);
    if (x_in < 0) begin
      x_wide = -x_wide;
      y_wide = -y_wide;
    end
    x_start = x_wide <<< GUARD;
    y_start = y_wide <<< GUARD;
  end

  assign x_shifted  = x_q >>> step_q;
  assign y_shifted  = y_q >>> step_q;
  assign angle_step = Z_W'(CORDIC_ANGLES[step_q[$clog2(CORDIC_STEPS)-1:0]]);

  always_ff @(posedge clk) begin
    if (start) begin
      x_q <= x_start;
      y_q <= y_start;
      z_q <= (x_in < 0 && !folded) ? z_t'(1 << (CORDIC_ANGLE_W - 1)) : '0;
    end else if (rotating_q) begin
      if (y_q >= 0) begin
        x_q <= x_q + y_shifted;
        y_q <= y_q - x_shifted;
        z_q <= z_q + angle_step;
      end else begin
        x_q <= x_q - y_shifted;
        y_q <= y_q + x_shifted;
        z_q <= z_q - angle_step;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
      rotating_q <= 1'b0;
      finish_q <= 1'b0;
      done <= 1'b0;
    end else begin
      finish_q <= rotating_q && step_q == step_t'(CORDIC_STEPS - 1);
      done <= finish_q;
      if (start) begin
        step_q <= '0;
        rotating_q <= 1'b1;
      end else if (rotating_q) begin
        step_q <= step_q + step_t'(1);
        rotating_q <= step_q != step_t'(CORDIC_STEPS - 1);
      end
    end
  end

  // angle rounded to 2^-16 cycle, and the magnitude without the guard bits
  assign z_rounded = z_q + z_t'(1 << (GUARD - 1));

  always_ff @(posedge clk) begin
    if (finish_q) begin
      angle <= z_rounded[GUARD+:ANGLE_W];
      magnitude <= MAGNITUDE_W'(x_q >>> GUARD);
    end
  end

  assign busy = rotating_q || finish_q;

  // the angle wraps at a full cycle, and the guard bits of x are rounded away
  logic unused_bits;
  assign unused_bits = ^{z_rounded[Z_W-1:GUARD+ANGLE_W], z_rounded[GUARD-1:0]};

endmodule
