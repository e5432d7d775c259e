// the checker reads parts of the descriptors, and disable iff samples the reset
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module fk_hazard_order_check
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input layer_desc_t seq_pipe_desc_s0,
    input layer_desc_t pipe_all_desc_s1,
    input layer_desc_t pipe_all_desc_s2,
    input layer_desc_t pipe_all_desc_s4,
    input layer_desc_t pipe_all_desc_s8
);

  // the a posteriori read is registered at the end of S1 and the decisions are read in S4
  localparam int unsigned LLR_READ_STAGE = 1;
  localparam int unsigned DEC_READ_STAGE = 4;
  localparam int unsigned LAST_STAGE = STAGE_DEC_WRITE;

  // descriptor in each stage, from S1 on
  layer_desc_t [LAST_STAGE:LLR_READ_STAGE] stage;
  logic [LAST_STAGE:LLR_READ_STAGE+1] stage_valid;
  layer_desc_t [LAST_STAGE:LLR_READ_STAGE+1] stage_body;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      for (int k = LLR_READ_STAGE + 1; k <= LAST_STAGE; k++) begin
        stage_valid[k] <= stage[k-1].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = LLR_READ_STAGE + 1; k <= LAST_STAGE; k++) begin
      stage_body[k] <= stage[k-1];
    end
  end

  always_comb begin
    stage[LLR_READ_STAGE] = pipe_all_desc_s1;
    for (int k = LLR_READ_STAGE + 1; k <= LAST_STAGE; k++) begin
      stage[k] = stage_body[k];
      stage[k].valid = stage_valid[k];
    end
  end

  // a layer that reads stored values and a layer of its frame that writes the same symbol
  function automatic logic same_symbol(layer_desc_t reader, layer_desc_t writer);
    logic meet;
    meet = 1'b0;
    for (int j = 0; j < NB_MAX; j++) begin
      if (reader.lane_en[j] && writer.lane_en[j] && reader.lane_addr[j] == writer.lane_addr[j]) begin
        meet = 1'b1;
      end
    end
    return writer.valid && writer.tag == reader.tag && meet;
  endfunction

  function automatic logic reads_stored(layer_desc_t reader);
    return reader.valid && !reader.first;
  endfunction

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // the pipeline outputs are the stages, compared with === because lanes past the frame's Nb
  // can carry unknown addresses in a four-state simulator
  a_stage_s1 :
  assert property (pipe_all_desc_s1.valid == $past(seq_pipe_desc_s0.valid));

  a_stage_s2 :
  assert property (pipe_all_desc_s2.valid == stage[2].valid &&
                   (!stage[2].valid || pipe_all_desc_s2 === stage[2]));

  a_stage_s4 :
  assert property (pipe_all_desc_s4.valid == stage[DEC_READ_STAGE].valid &&
                   (!stage[DEC_READ_STAGE].valid || pipe_all_desc_s4 === stage[DEC_READ_STAGE]));

  a_stage_s8 :
  assert property (pipe_all_desc_s8.valid == stage[STAGE_LLR_WRITE].valid &&
                   (!stage[STAGE_LLR_WRITE].valid ||
                    pipe_all_desc_s8 === stage[STAGE_LLR_WRITE]));

  // no read of a symbol before the write edge of an earlier layer that writes it
  for (genvar k = LLR_READ_STAGE + 1; k < STAGE_LLR_WRITE; k++) begin : g_llr
    a_llr_read_after_write :
    assert property (reads_stored(stage[LLR_READ_STAGE]) |->
                     !same_symbol(stage[LLR_READ_STAGE], stage[k]));
  end

  for (genvar k = DEC_READ_STAGE + 1; k <= STAGE_DEC_WRITE; k++) begin : g_dec
    a_dec_read_after_write :
    assert property (reads_stored(stage[DEC_READ_STAGE]) |->
                     !same_symbol(stage[DEC_READ_STAGE], stage[k]));
  end

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind fk_desc_pipe fk_hazard_order_check u_hazard_order_check (
    .clk             (clk),
    .rst_n           (rst_n),
    .seq_pipe_desc_s0(seq_pipe_desc_s0),
    .pipe_all_desc_s1(pipe_all_desc_s1),
    .pipe_all_desc_s2(pipe_all_desc_s2),
    .pipe_all_desc_s4(pipe_all_desc_s4),
    .pipe_all_desc_s8(pipe_all_desc_s8)
);
