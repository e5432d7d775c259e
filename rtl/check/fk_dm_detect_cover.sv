module fk_dm_detect_cover (
    input logic clk,
    input logic rst_n,
    input logic ctrl_detect_received_end,
    input logic preamble_before
);

  logic in_reset;
  assign in_reset = !rst_n;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (in_reset);

  // a received end cleared past the last chip, and one inside the next preamble
  c_end_cleared :
  cover property (ctrl_detect_received_end && !preamble_before);

  c_end_inside_preamble :
  cover property (ctrl_detect_received_end && preamble_before);

endmodule

bind fk_dm_detect fk_dm_detect_cover u_detect_cover (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .ctrl_detect_received_end(ctrl_detect_received_end),
    .preamble_before         (preamble_before)
);
