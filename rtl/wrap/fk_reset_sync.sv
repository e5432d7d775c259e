module fk_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n,
    output logic ports_open
);

  localparam int unsigned SYNC_STAGES = 2;

  logic [SYNC_STAGES-1:0] sync_q;
  logic ports_open_q;

  // release synchronizer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[SYNC_STAGES-2:0], 1'b1};
    end
  end

  // Both outputs also take the reset level itself. A reset that begins
  // without a falling edge, as at power-up, would otherwise leave them at the
  // flops' start values until the first clock edge.
  assign rst_sync_n = sync_q[SYNC_STAGES-1] && rst_n;

  // port gate, one cycle behind the internal reset
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      ports_open_q <= 1'b0;
    end else begin
      ports_open_q <= 1'b1;
    end
  end

  assign ports_open = ports_open_q && rst_sync_n;

endmodule
