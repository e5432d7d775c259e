module fk_seq
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          ports_open,
    input  logic         [APB_ADDR_W-1:0] paddr,
    input  logic                          psel,
    input  logic                          penable,
    input  logic                          pwrite,
    input  logic         [APB_DATA_W-1:0] pwdata,
    input  logic         [           3:0] pstrb,
    input  logic         [           2:0] pprot,
    output logic         [APB_DATA_W-1:0] prdata,
    output logic                          pready,
    output logic                          pslverr,
    output code_slot_t   [           1:0] seq_all_code_slots,
    input  frame_start_t                  ingest_seq_start,
    output logic                          seq_ingest_start_ok,
    input  logic                          ingest_seq_first_valid,
    input  logic                          ingest_seq_first_slot,
    output logic                          seq_ingest_release_valid,
    output logic                          seq_ingest_release_slot,
    output frame_info_t                   seq_term_frame,
    input  frame_done_t                   term_seq_done,
    input  stop_table_t                   term_all_stops,
    output layer_desc_t                   seq_pipe_desc_s0,
    output store_read_t                   seq_store_read_ahead
);

  logic [ITER_W-1:0] imax;
  logic [TAU_W-1:0] tau;
  logic [1:0] tag_stopped;
  logic [1:0][NB_W-1:0] slot_nb;
  logic [1:0][MB_W-1:0] slot_mb;
  addr_t [1:0][MB_MAX-1:0][NB_MAX-1:0] slot_shift;
  logic unused_inputs;

  // byte lanes and pprot are ignored, and the stop layer is for the squash downstream
  assign unused_inputs = ^{paddr[1:0], pprot, term_all_stops[0].layer, term_all_stops[1].layer};

  for (genvar tag = 0; tag < 2; tag++) begin : g_tag
    assign tag_stopped[tag] = term_all_stops[tag].stopped;
  end

  for (genvar s = 0; s < 2; s++) begin : g_slot
    assign slot_nb[s] = seq_all_code_slots[s].nb;
    assign slot_mb[s] = seq_all_code_slots[s].mb;
    assign slot_shift[s] = seq_all_code_slots[s].shift;
  end

  // registers and code slots
  fk_seq_regs u_regs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ports_open            (ports_open),
      .word_addr             (paddr[APB_ADDR_W-1:2]),
      .psel                  (psel),
      .penable               (penable),
      .pwrite                (pwrite),
      .pwdata                (pwdata),
      .pstrb                 (pstrb),
      .prdata                (prdata),
      .pready                (pready),
      .pslverr               (pslverr),
      .code_slots            (seq_all_code_slots),
      .imax                  (imax),
      .tau                   (tau),
      .frame_start           (ingest_seq_start.valid),
      .frame_errors          ({ingest_seq_start.err_slot, ingest_seq_start.err_len}),
      .ingest_seq_first_valid(ingest_seq_first_valid),
      .ingest_seq_first_slot (ingest_seq_first_slot),
      .term_seq_done         (term_seq_done)
  );

  // frame ring and layer issue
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
      .frame_done              (term_seq_done.valid),
      .tag_stopped             (tag_stopped),
      .seq_pipe_desc_s0        (seq_pipe_desc_s0),
      .seq_store_read_ahead    (seq_store_read_ahead)
  );

endmodule
