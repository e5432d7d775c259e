module fk_event_counter #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             count_event,
    output logic [WIDTH-1:0] count_value
);

  localparam int unsigned HALF_W = WIDTH / 2;

  typedef logic [WIDTH-1:0] count_t;
  typedef logic [HALF_W-1:0] half_t;

  logic   step;
  count_t base;
  count_t plus;
  logic   base_low_full;
  logic   plus_low_full;
  logic   value_low_full;
  half_t  value_high;
  half_t  value_low;

  // An event only sets step. The value takes it one cycle later from plus,
  // which holds the value + 1, and the low half's carry is registered, so no
  // carry chain of the full width follows an event.
  assign count_value = step ? plus : base;
  assign value_low_full = step ? plus_low_full : base_low_full;
  assign {value_high, value_low} = count_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step          <= 1'b0;
      base          <= '0;
      plus          <= count_t'(1);
      base_low_full <= 1'b0;
      plus_low_full <= 1'b0;
    end else begin
      step          <= count_event;
      base          <= count_value;
      base_low_full <= value_low_full;
      plus          <= {value_low_full ? value_high + 1'b1 : value_high, value_low + 1'b1};
      plus_low_full <= value_low == {{(HALF_W - 1) {1'b1}}, 1'b0};
    end
  end

endmodule
