module fk_min_find #(
    parameter int unsigned COUNT = 8,
    parameter int unsigned WIDTH = 8
) (
    input  logic [COUNT-1:0][WIDTH-1:0] value,
    output logic [COUNT-1:0]            winner
);

  if (COUNT < 2) begin : g_count_check
    $error("fk_min_find needs at least two entries");
  end

  // all pairs compared at once, each once with k < m
  logic [COUNT-1:0][COUNT-1:0] not_above;

  for (genvar k = 0; k < COUNT; k++) begin : g_row
    for (genvar m = 0; m < COUNT; m++) begin : g_column
      if (k < m) begin : g_pair
        assign not_above[k][m] = value[k] <= value[m];
      end else begin : g_none
        assign not_above[k][m] = 1'b0;
      end
    end
  end

  // the first minimum wins, as no later entry is smaller and every earlier one is larger
  always_comb begin
    for (int k = 0; k < COUNT; k++) begin
      winner[k] = 1'b1;
      for (int m = 0; m < COUNT; m++) begin
        if (m > k) begin
          winner[k] = winner[k] & not_above[k][m];
        end else if (m < k) begin
          winner[k] = winner[k] & !not_above[m][k];
        end
      end
    end
  end

endmodule
