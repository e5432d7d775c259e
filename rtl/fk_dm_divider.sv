module fk_dm_divider #(
    parameter int unsigned DIVIDEND_W = 48,
    parameter int unsigned DIVISOR_W  = 42,
    parameter int unsigned QUOTIENT_W = 24
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  start,
    input  logic [DIVIDEND_W-1:0] dividend,
    input  logic [ DIVISOR_W-1:0] divisor,
    input  logic [           4:0] quotient_bits,
    output logic                  busy,
    output logic                  done,
    output logic [QUOTIENT_W-1:0] quotient
);

  localparam int unsigned INDEX_W = $clog2(DIVIDEND_W);

  logic [DIVIDEND_W-1:0] dividend_q;
  logic [DIVISOR_W-1:0] divisor_q;
  logic [DIVISOR_W-1:0] remainder_q;
  logic [DIVISOR_W:0] remainder_shifted;
  logic [4:0] bits_left_q;
  logic [4:0] dividend_bit;
  logic running_q;
  logic [DIVIDEND_W-1:0] dividend_high;
  logic saturate;

  // a quotient beyond the requested bits saturates, and so does a zero divisor
  assign dividend_high = dividend >> quotient_bits;
  assign saturate = dividend_high >= DIVIDEND_W'(divisor);

  // the bit index wraps within five bits, so it stays inside the dividend also while idle
  assign dividend_bit = bits_left_q - 5'd1;
  assign remainder_shifted = {remainder_q, dividend_q[INDEX_W'(dividend_bit)]};

  always_ff @(posedge clk) begin
    if (start) begin
      dividend_q <= dividend;
      divisor_q <= divisor;
      remainder_q <= DIVISOR_W'(dividend_high);
      quotient <= saturate ? QUOTIENT_W'((1 << quotient_bits) - 1) : '0;
    end else if (running_q) begin
      if (remainder_shifted >= {1'b0, divisor_q}) begin
        remainder_q <= DIVISOR_W'(remainder_shifted - {1'b0, divisor_q});
        quotient <= {quotient[QUOTIENT_W-2:0], 1'b1};
      end else begin
        remainder_q <= DIVISOR_W'(remainder_shifted);
        quotient <= {quotient[QUOTIENT_W-2:0], 1'b0};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      bits_left_q <= '0;
      done <= 1'b0;
    end else begin
      done <= (start && saturate) || (running_q && bits_left_q == 5'd1);
      if (start) begin
        running_q   <= !saturate;
        bits_left_q <= quotient_bits;
      end else if (running_q) begin
        bits_left_q <= bits_left_q - 5'd1;
        running_q   <= bits_left_q != 5'd1;
      end
    end
  end

  assign busy = running_q;

endmodule
