// synthesis stand-in for the behavioral wrapper, so it keeps that module name
/* verilator lint_off DECLFILENAME */
module fk_ram_1r1w #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 16
) (
    input  logic                     clk,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data
);

  // tiles of the 256 x 32 two-port macro, port A writes and port B reads
  localparam int unsigned TILE_W = 32;
  localparam int unsigned TILE_ADDR_W = 8;
  localparam int unsigned TILE_DEPTH = 2 ** TILE_ADDR_W;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned WIDE_ADDR_W = ADDR_W + TILE_ADDR_W;
  localparam int unsigned COLUMNS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned PAD_W = COLUMNS * TILE_W;

  logic [WIDE_ADDR_W-1:0] wr_addr_wide;
  logic [WIDE_ADDR_W-1:0] rd_addr_wide;
  logic [      PAD_W-1:0] wr_data_pad;
  logic [      PAD_W-1:0] rd_data_row   [ROWS];
  /* verilator lint_off UNUSEDSIGNAL */
  logic [      PAD_W-1:0] rd_data_pad;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WIDE_ADDR_W-1:0] rd_row_q;
  logic                   rd_in_range_q;

  assign wr_addr_wide = WIDE_ADDR_W'(wr_addr);
  assign rd_addr_wide = WIDE_ADDR_W'(rd_addr);
  assign wr_data_pad  = PAD_W'(wr_data);

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic wr_sel;
    logic rd_sel;

    assign wr_sel = wr_en && ((wr_addr_wide >> TILE_ADDR_W) == WIDE_ADDR_W'(row));
    assign rd_sel = rd_en && ((rd_addr_wide >> TILE_ADDR_W) == WIDE_ADDR_W'(row));

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (wr_sel),
          .A_WEN      (wr_sel),
          .A_REN      (1'b0),
          .A_ADDR     (wr_addr_wide[TILE_ADDR_W-1:0]),
          .A_DIN      (wr_data_pad[column*TILE_W+:TILE_W]),
          .A_DLY      (1'b1),
          /* verilator lint_off PINCONNECTEMPTY */
          .A_DOUT     (),
          /* verilator lint_on PINCONNECTEMPTY */
          .A_BM       ({TILE_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0),
          .B_CLK      (clk),
          .B_MEN      (rd_sel),
          .B_WEN      (1'b0),
          .B_REN      (rd_sel),
          .B_ADDR     (rd_addr_wide[TILE_ADDR_W-1:0]),
          .B_DIN      ('0),
          .B_DLY      (1'b1),
          .B_DOUT     (rd_data_row[row][column*TILE_W+:TILE_W]),
          .B_BM       ('0),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR('0),
          .B_BIST_DIN ('0),
          .B_BIST_BM  ('0)
      );
    end
  end

  // An address past the end reads zero, as in the behavioral wrapper, so the
  // unwritten words of the last tile never reach the reader.
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_row_q <= rd_addr_wide >> TILE_ADDR_W;
      rd_in_range_q <= 32'(rd_addr) < DEPTH;
    end
  end

  // row select
  always_comb begin
    rd_data_pad = '0;
    for (int row = 0; row < ROWS; row++) begin
      if (rd_in_range_q && (rd_row_q == WIDE_ADDR_W'(row))) begin
        rd_data_pad = rd_data_row[row];
      end
    end
  end

  assign rd_data = rd_data_pad[WIDTH-1:0];

endmodule
