module fk_min_select #(
    parameter int unsigned COUNT = 8,
    parameter int unsigned WIDTH = 8,
    parameter int unsigned TAG_W = 3
) (
    input  logic [COUNT-1:0][WIDTH-1:0] value,
    input  logic [COUNT-1:0][TAG_W-1:0] tag,
    output logic [WIDTH-1:0]            min_value,
    output logic [TAG_W-1:0]            min_tag
);

  logic [COUNT-1:0] winner;

  fk_min_find #(
      .COUNT(COUNT),
      .WIDTH(WIDTH)
  ) u_find (
      .value (value),
      .winner(winner)
  );

  // one-hot select
  always_comb begin
    min_value = '0;
    min_tag   = '0;
    for (int k = 0; k < COUNT; k++) begin
      min_value = min_value | (value[k] & {WIDTH{winner[k]}});
      min_tag   = min_tag | (tag[k] & {TAG_W{winner[k]}});
    end
  end

endmodule
