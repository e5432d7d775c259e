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

  // a candidate that is not the reference symbol loses a tie on its LLR
  typedef struct packed {
    llr_t value;
    logic other;
    sym_t symbol;
  } candidate_t;

  // The group is compared pairwise in one level rather than as a tree of
  // two, to halve the depth. A remaining tie goes to the lower symbol.
  function automatic candidate_t pick(candidate_t [3:0] group, int unsigned count);
    logic [3:0][LLR_W:0] key;
    logic [3:0] win;
    candidate_t picked;
    for (int unsigned i = 0; i < 4; i++) begin
      key[i] = {group[i].value, group[i].other};
    end
    win = '0;
    picked = '0;
    for (int unsigned i = 0; i < count; i++) begin
      win[i] = 1'b1;
      for (int unsigned j = 0; j < count; j++) begin
        if (j < i) begin
          win[i] = win[i] && key[i] < key[j];
        end else if (j > i) begin
          win[i] = win[i] && !(key[j] < key[i]);
        end
      end
    end
    for (int unsigned i = 0; i < count; i++) begin
      if (win[i]) begin
        picked = picked | group[i];
      end
    end
    return picked;
  endfunction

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
  candidate_t [NB_MAX-1:0][KEPT-1:0] kept_s9;

  for (genvar lane = 0; lane < NB_MAX; lane++) begin : g_first
    candidate_t [Q-1:0] start;
    candidate_t [QUARTERS-1:0] quarter;

    for (genvar a = 0; a < Q; a++) begin : g_symbol
      assign start[a] = '{
              value: llr_s9[lane][a],
              other: zref_s9[lane] != sym_t'(a),
              symbol: sym_t'(a)
          };
    end

    for (genvar k = 0; k < QUARTERS; k++) begin : g_quarter
      assign quarter[k] = pick(start[4*k+:4], 4);
    end

    for (genvar k = 0; k < KEPT; k++) begin : g_kept
      candidate_t [3:0] group;

      always_comb begin
        group = '0;
        group[SECOND_GROUP-1:0] = quarter[SECOND_GROUP*k+:SECOND_GROUP];
      end

      assign kept_s9[lane][k] = pick(group, SECOND_GROUP);
    end
  end

  // argmin carried to S10
  logic valid_s10;
  logic tag_s10;
  logic [NB_MAX-1:0] lane_en_s10;
  addr_t [NB_MAX-1:0] addr_s10;
  candidate_t [NB_MAX-1:0][KEPT-1:0] kept_s10;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s10 <= 1'b0;
    end else begin
      valid_s10 <= valid_s9;
    end
  end

  always_ff @(posedge clk) begin
    tag_s10     <= tag_s9;
    lane_en_s10 <= lane_en_s9;
    addr_s10    <= addr_s9;
    kept_s10    <= kept_s9;
  end

  // second part of the argmin in S10
  for (genvar lane = 0; lane < NB_MAX; lane++) begin : g_second
    candidate_t picked;

    assign picked = pick(kept_s10[lane], KEPT);
    assign decision_write_sym[lane] = picked.symbol;

    logic unused_picked;
    assign unused_picked = ^{picked.value, picked.other};
  end

  assign decision_write_valid   = valid_s10;
  assign decision_write_tag     = tag_s10;
  assign decision_write_lane_en = lane_en_s10;
  assign decision_write_addr    = addr_s10;

  logic unused_write;
  assign unused_write = ^{llr_term_write_s8.layer};

endmodule
