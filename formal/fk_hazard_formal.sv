module fk_hazard_formal
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic         [       1:0][  NB_W-1:0]             slot_nb,
    input logic         [       1:0][  MB_W-1:0]             slot_mb,
    input addr_t        [       1:0][MB_MAX-1:0][NB_MAX-1:0] slot_shift,
    input logic         [ITER_W-1:0]                         imax,
    input logic         [ TAU_W-1:0]                         tau,
    input frame_start_t                                      ingest_seq_start,
    input logic                                              frame_done,
    input logic         [       1:0]                         tag_stopped
);

  // the a posteriori read is registered at the end of S1 and the decisions are read in S4
  localparam int unsigned LLR_READ_STAGE = 1;
  localparam int unsigned DEC_READ_STAGE = 4;
  localparam int unsigned LAST_STAGE = STAGE_DEC_WRITE + 1;

  logic seq_ingest_start_ok;
  logic seq_ingest_release_valid;
  logic seq_ingest_release_slot;
  frame_info_t seq_term_frame;
  layer_desc_t seq_pipe_desc_s0;
  store_read_t seq_store_read_ahead;
  layer_desc_t pipe_all_desc_s1;
  layer_desc_t pipe_all_desc_s2;
  layer_desc_t pipe_all_desc_s4;
  layer_desc_t pipe_all_desc_s8;

  fk_seq_issue u_issue (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .slot_nb                 (slot_nb),
      .slot_mb                 (slot_mb),
      .slot_shift              (slot_shift),
      .imax                    (imax),
      .tau                     (tau),
      .ingest_seq_start        (ingest_seq_start),
      .seq_ingest_start_ok     (seq_ingest_start_ok),
      .seq_ingest_release_valid(seq_ingest_release_valid),
      .seq_ingest_release_slot (seq_ingest_release_slot),
      .seq_term_frame          (seq_term_frame),
      .frame_done              (frame_done),
      .tag_stopped             (tag_stopped),
      .seq_pipe_desc_s0        (seq_pipe_desc_s0),
      .seq_store_read_ahead    (seq_store_read_ahead)
  );

  fk_desc_pipe u_pipe (
      .clk             (clk),
      .rst_n           (rst_n),
      .seq_pipe_desc_s0(seq_pipe_desc_s0),
      .pipe_all_desc_s1(pipe_all_desc_s1),
      .pipe_all_desc_s2(pipe_all_desc_s2),
      .pipe_all_desc_s4(pipe_all_desc_s4),
      .pipe_all_desc_s8(pipe_all_desc_s8)
  );

  // reset in the first cycle only
  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init);
  end

  // frames start only when allowed, and are done only while in the ring
  logic [1:0] frames;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frames <= '0;
    end else begin
      frames <= frames + 2'(ingest_seq_start.valid) - 2'(frame_done);
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!ingest_seq_start.valid || seq_ingest_start_ok);
      assume (!frame_done || frames != '0);
    end
  end

  // descriptor in each stage, from S1 on
  layer_desc_t [LAST_STAGE:LLR_READ_STAGE] stage;
  logic [LAST_STAGE:LLR_READ_STAGE+1] stage_valid;
  layer_desc_t [LAST_STAGE:LLR_READ_STAGE+1] stage_body;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      for (int k = LLR_READ_STAGE + 1; k <= LAST_STAGE; k++) begin
        stage_valid[k] <= stage[k-1].valid;
      end
    end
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

  function automatic logic same_symbol(layer_desc_t reader, layer_desc_t writer);
    logic meet;
    meet = 1'b0;
    for (int j = 0; j < NB_MAX; j++) begin
      if (reader.lane_en[j] && writer.lane_en[j] && reader.lane_addr[j] == writer.lane_addr[j]) begin
        meet = 1'b1;
      end
    end
    return reader.valid && !reader.first && writer.valid && writer.tag == reader.tag && meet;
  endfunction

  logic [LAST_STAGE:0] llr_pending;
  logic [LAST_STAGE:0] dec_pending;

  always_comb begin
    llr_pending = '0;
    dec_pending = '0;
    for (int k = LLR_READ_STAGE + 1; k < STAGE_LLR_WRITE; k++) begin
      llr_pending[k] = same_symbol(stage[LLR_READ_STAGE], stage[k]);
    end
    for (int k = DEC_READ_STAGE + 1; k <= STAGE_DEC_WRITE; k++) begin
      dec_pending[k] = same_symbol(stage[DEC_READ_STAGE], stage[k]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // the pipeline outputs are the stages
      assert (pipe_all_desc_s2.valid == stage[2].valid);
      assert (pipe_all_desc_s4.valid == stage[DEC_READ_STAGE].valid);
      assert (pipe_all_desc_s8.valid == stage[STAGE_LLR_WRITE].valid);
      assert (!stage[2].valid || pipe_all_desc_s2 == stage[2]);
      assert (!stage[DEC_READ_STAGE].valid || pipe_all_desc_s4 == stage[DEC_READ_STAGE]);
      assert (!stage[STAGE_LLR_WRITE].valid || pipe_all_desc_s8 == stage[STAGE_LLR_WRITE]);

      // no read of a symbol whose write is pending
      assert (llr_pending == '0);
      assert (dec_pending == '0);

      // reads right after the write edge
      cover (same_symbol(stage[LLR_READ_STAGE], stage[STAGE_LLR_WRITE]));
      cover (same_symbol(stage[DEC_READ_STAGE], stage[STAGE_DEC_WRITE+1]));
    end
  end

endmodule
