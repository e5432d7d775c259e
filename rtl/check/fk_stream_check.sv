module fk_stream_check #(
    parameter int unsigned DATA_W = 8,
    parameter int unsigned USER_W = 1,
    parameter string PORT = "axis"
) (
    input logic              clk,
    input logic              rst_n,
    input logic              tvalid,
    input logic              tready,
    input logic [DATA_W-1:0] tdata,
    input logic [USER_W-1:0] tuser,
    input logic              tlast
);

  default clocking cb @(posedge clk);
  endclocking

  // the design resets asynchronously and the checks sample the same net
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  a_valid_held :
  assert property (tvalid && !tready |=> tvalid)
  else $error("%s: tvalid fell before its handshake", PORT);

  a_data_stable :
  assert property (tvalid && !tready |=> $stable(tdata) && $stable(tuser) && $stable(tlast))
  else $error("%s: tdata, tuser or tlast changed before the handshake", PORT);

endmodule
