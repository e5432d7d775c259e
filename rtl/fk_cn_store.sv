module fk_cn_store
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  store_read_t seq_store_read_ahead,
    /* verilator lint_off UNUSEDSIGNAL */
    input  layer_desc_t seq_store_desc_s0,
    /* verilator lint_on UNUSEDSIGNAL */
    output cn_msg_t     store_vn_msg_s1,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cn_write_t   cn_store_write_s7
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic [CN_MSG_W-1:0] read_data_s0;
  logic [CN_MSG_W-1:0] read_data_s1;
`ifndef SYNTHESIS
  cn_row_t             read_row_s0;
  cn_row_t             read_row_s1;
`endif

  fk_ram_1r1w #(
      .WIDTH(CN_MSG_W),
      .DEPTH(M_MAX)
  ) u_ram (
      .clk    (clk),
      .wr_en  (cn_store_write_s7.valid),
      .wr_addr(cn_store_write_s7.cn_row),
      .wr_data(cn_store_write_s7.msg),
      .rd_en  (seq_store_read_ahead.valid),
      .rd_addr(seq_store_read_ahead.cn_row),
      .rd_data(read_data_s0)
  );

  // The macro's output is registered before the lanes, so S1 starts from a
  // flop and not from the macro's access time.
  always_ff @(posedge clk) begin
    read_data_s1 <= read_data_s0;
`ifndef SYNTHESIS
    read_row_s1 <= read_row_s0;
`endif
  end

  assign store_vn_msg_s1 = cn_msg_t'(read_data_s1);

`ifndef SYNTHESIS
  // The read of an issued layer is the one made at the edge before its S0.
  // A row is read again at least M - 8 cycles after its write, so only the
  // first layers of a new frame can meet the last writes of the frame before,
  // and iteration 0 ignores the old message.
  a_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_store_read_ahead.valid && cn_store_write_s7.valid
      && seq_store_read_ahead.cn_row == cn_store_write_s7.cn_row
      |=> !seq_store_desc_s0.valid || seq_store_desc_s0.iter == '0);

  // row of the data in S1, tracked beside the macro's address latch
  always_ff @(posedge clk) begin
    if (seq_store_read_ahead.valid) begin
      read_row_s0 <= seq_store_read_ahead.cn_row;
    end
  end

  a_read_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(seq_store_desc_s0.valid) |-> read_row_s1 == $past(seq_store_desc_s0.cn_row));

  // the read made ahead is the row of the layer in S0
  a_read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_store_desc_s0.valid |-> $past(seq_store_read_ahead.valid)
      && $past(seq_store_read_ahead.cn_row) == seq_store_desc_s0.cn_row);
`endif

endmodule
