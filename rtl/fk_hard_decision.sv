module fk_hard_decision
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  llr_write_t              llr_term_write_s8,
    output logic                    decision_write_valid,
    output logic                    decision_write_tag,
    output logic       [NB_MAX-1:0] decision_write_lane_en,
    output addr_t      [NB_MAX-1:0] decision_write_addr,
    output sym_t       [NB_MAX-1:0] decision_write_sym
);

  // S9 narrows the q candidates to four, in groups of four and then of
  // four (gf64) or two (gf32); S10 picks one of the four
  localparam int unsigned KEPT = 4;
  localparam int unsigned QUARTERS = Q / 4;
  localparam int unsigned SECOND_GROUP = QUARTERS / KEPT;
  localparam int unsigned KEY_W = LLR_W + 1;

  // the low key bit is set for every symbol but the reference, so that the
  // reference wins a tie on its LLR; a remaining tie goes to the lower symbol
  typedef logic [KEY_W-1:0] key_t;

  // write-back registered at the end of S8
  logic valid_s9;
  logic tag_s9;
  logic [NB_MAX-1:0] lane_en_s9;
  addr_t [NB_MAX-1:0] addr_s9;
  sym_t [NB_MAX-1:0] zref_s9;
  llr_vec_t [NB_MAX-1:0] llr_s9;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s9 <= 1'b0;
    end else begin
      valid_s9 <= llr_term_write_s8.valid;
    end
  end

  // a write-back comes nearly every cycle, so the data registers load without an enable
  always_ff @(posedge clk) begin
    tag_s9     <= llr_term_write_s8.tag;
    lane_en_s9 <= llr_term_write_s8.lane_en;
    addr_s9    <= llr_term_write_s8.lane_addr;
    zref_s9    <= llr_term_write_s8.zref;
    llr_s9     <= llr_term_write_s8.llr;
  end

  // first part of the argmin in S9
  key_t [NB_MAX-1:0][KEPT-1:0] kept_key_s9;
  sym_t [NB_MAX-1:0][KEPT-1:0] kept_symbol_s9;

  for (genvar lane = 0; lane < NB_MAX; lane++) begin : g_first
    key_t [Q-1:0] start_key;
    sym_t [Q-1:0] start_symbol;
    key_t [QUARTERS-1:0] quarter_key;
    sym_t [QUARTERS-1:0] quarter_symbol;

    for (genvar a = 0; a < Q; a++) begin : g_symbol
      assign start_key[a]    = {llr_s9[lane][a], zref_s9[lane] != sym_t'(a)};
      assign start_symbol[a] = sym_t'(a);
    end

    for (genvar k = 0; k < QUARTERS; k++) begin : g_quarter
      fk_min_select #(
          .COUNT(4),
          .WIDTH(KEY_W),
          .TAG_W(SYM_W)
      ) u_quarter_min (
          .value    (start_key[4*k+:4]),
          .tag      (start_symbol[4*k+:4]),
          .min_value(quarter_key[k]),
          .min_tag  (quarter_symbol[k])
      );
    end

    for (genvar k = 0; k < KEPT; k++) begin : g_kept
      fk_min_select #(
          .COUNT(SECOND_GROUP),
          .WIDTH(KEY_W),
          .TAG_W(SYM_W)
      ) u_kept_min (
          .value    (quarter_key[SECOND_GROUP*k+:SECOND_GROUP]),
          .tag      (quarter_symbol[SECOND_GROUP*k+:SECOND_GROUP]),
          .min_value(kept_key_s9[lane][k]),
          .min_tag  (kept_symbol_s9[lane][k])
      );
    end
  end

  // argmin carried to S10
  logic valid_s10;
  logic tag_s10;
  logic [NB_MAX-1:0] lane_en_s10;
  addr_t [NB_MAX-1:0] addr_s10;
  key_t [NB_MAX-1:0][KEPT-1:0] kept_key_s10;
  sym_t [NB_MAX-1:0][KEPT-1:0] kept_symbol_s10;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s10 <= 1'b0;
    end else begin
      valid_s10 <= valid_s9;
    end
  end

  always_ff @(posedge clk) begin
    tag_s10         <= tag_s9;
    lane_en_s10     <= lane_en_s9;
    addr_s10        <= addr_s9;
    kept_key_s10    <= kept_key_s9;
    kept_symbol_s10 <= kept_symbol_s9;
  end

  // second part of the argmin in S10
  for (genvar lane = 0; lane < NB_MAX; lane++) begin : g_second
    key_t picked_key;

    fk_min_select #(
        .COUNT(KEPT),
        .WIDTH(KEY_W),
        .TAG_W(SYM_W)
    ) u_picked_min (
        .value    (kept_key_s10[lane]),
        .tag      (kept_symbol_s10[lane]),
        .min_value(picked_key),
        .min_tag  (decision_write_sym[lane])
    );

    logic unused_picked;
    assign unused_picked = ^picked_key;
  end

  assign decision_write_valid   = valid_s10;
  assign decision_write_tag     = tag_s10;
  assign decision_write_lane_en = lane_en_s10;
  assign decision_write_addr    = addr_s10;

  logic unused_write;
  assign unused_write = ^{llr_term_write_s8.layer};

endmodule
