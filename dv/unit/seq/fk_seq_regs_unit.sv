// sequencer registers behind the reset synchronizer, connected as in the top,
// with the frame inputs idle
module fk_seq_regs_unit
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic       [APB_ADDR_W-1:0] paddr,
    input  logic                        psel,
    input  logic                        penable,
    input  logic                        pwrite,
    input  logic       [APB_DATA_W-1:0] pwdata,
    input  logic       [           3:0] pstrb,
    output logic       [APB_DATA_W-1:0] prdata,
    output logic                        pready,
    output logic                        pslverr,
    output code_slot_t [           1:0] code_slots,
    output logic       [    ITER_W-1:0] imax,
    output logic       [     TAU_W-1:0] tau
);

  logic rst_sync_n;
  logic ports_open;

  fk_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n),
      .ports_open(ports_open)
  );

  fk_seq_regs u_regs (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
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
      .code_slots            (code_slots),
      .imax                  (imax),
      .tau                   (tau),
      .frame_start           (1'b0),
      .frame_errors          (2'b00),
      .ingest_seq_first_valid(1'b0),
      .ingest_seq_first_slot (1'b0),
      .term_seq_done         ('0)
  );

endmodule
