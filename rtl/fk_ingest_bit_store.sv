module fk_ingest_bit_store
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   write_valid,
    input  logic                                                   write_slot,
    input  logic         [            NB_W-1:0]                    write_block,
    input  addr_t                                                  write_col,
    input  bit_llr_vec_t [IN_SYMS_PER_BEAT-1:0]                    write_syms,
    input  sym_t         [                 1:0][NB_MAX-1:0][Z-1:0] code_mult,
    input  logic                                                   read_valid_s0,
    input  logic                                                   read_slot_s0,
    input  logic                                                   read_code_slot_s0,
    input  logic         [          NB_MAX-1:0]                    read_lane_en_s0,
    input  addr_t        [          NB_MAX-1:0]                    read_lane_addr_s0,
    output llr_vec_t     [          NB_MAX-1:0]                    ingest_vn_llr_s2
);

  localparam int unsigned SYMS = IN_SYMS_PER_BEAT;
  localparam int unsigned SEL_W = $clog2(SYMS);
  localparam int unsigned COL_SUM_W = ADDR_W + 1;
  localparam int unsigned MAG_W = BIT_LLR_W - 1;
  localparam int unsigned MAG_MAX = (1 << MAG_W) - 1;
  localparam int unsigned COST_W = $clog2(GF_M * MAG_MAX + 1);
  localparam int unsigned LOW_BITS = 2;
  localparam int unsigned HIGH_BITS = GF_M - LOW_BITS;

  typedef logic [NB_W-1:0] block_t;
  typedef logic [COL_SUM_W-1:0] col_sum_t;
  typedef logic [MAG_W-1:0] mag_t;
  typedef logic [COST_W-1:0] cost_t;

  logic         [NB_MAX-1:0] block_first;
  logic         [NB_MAX-1:0] block_spill;
  logic         [     Z-1:0] col_first;
  logic         [     Z-1:0] col_spill;
  bit_llr_vec_t [  SYMS-1:0] syms_first;
  bit_llr_vec_t [  SYMS-1:0] syms_spill;

  bit_llr_vec_t              bank_q            [2][NB_MAX][Z];

  logic                      read_valid_s1;
  logic                      read_slot_s1;
  logic                      read_code_slot_s1;
  logic         [NB_MAX-1:0] read_lane_en_s1;
  addr_t        [NB_MAX-1:0] read_lane_addr_s1;
  logic         [NB_MAX-1:0][Z-1:0] read_entry_s1;

  bit_llr_vec_t [NB_MAX-1:0] bank_entry_s1;
  llr_vec_t     [NB_MAX-1:0] llr_x_s1;
  llr_vec_t     [NB_MAX-1:0] llr_y_s1;
  sym_t         [NB_MAX-1:0] log_h_s1;

  // channel LLR of x from the five bit LLRs
  function automatic llr_vec_t form_channel_llr(bit_llr_vec_t lambda);
    cost_t [GF_M-1:0][1:0] bit_cost;
    cost_t [(1 << LOW_BITS)-1:0] low_sum;
    cost_t [(1 << HIGH_BITS)-1:0] high_sum;
    llr_vec_t llr;

    // cost of each value of bit k, |lambda_k| where it differs from d_k
    for (int k = 0; k < GF_M; k++) begin
      logic negative;
      mag_t magnitude;
      negative = lambda[k][BIT_LLR_W-1];
      if (!negative) begin
        magnitude = lambda[k][MAG_W-1:0];
      end else if (lambda[k][MAG_W-1:0] == '0) begin
        magnitude = mag_t'(MAG_MAX);
      end else begin
        magnitude = -lambda[k][MAG_W-1:0];
      end
      bit_cost[k][0] = negative ? cost_t'(magnitude) : '0;
      bit_cost[k][1] = negative ? '0 : cost_t'(magnitude);
    end

    // partial sums over the low and the high bits
    for (int v = 0; v < (1 << LOW_BITS); v++) begin
      low_sum[v] = '0;
      for (int k = 0; k < LOW_BITS; k++) begin
        low_sum[v] = low_sum[v] + bit_cost[k][v[k]];
      end
    end
    for (int v = 0; v < (1 << HIGH_BITS); v++) begin
      high_sum[v] = '0;
      for (int k = 0; k < HIGH_BITS; k++) begin
        high_sum[v] = high_sum[v] + bit_cost[LOW_BITS+k][v[k]];
      end
    end

    for (int a = 0; a < Q; a++) begin
      cost_t total;
      total  = low_sum[a[LOW_BITS-1:0]] + high_sum[a>>LOW_BITS];
      llr[a] = (total > cost_t'(LLR_MAX)) ? llr_t'(LLR_MAX) : llr_t'(total);
    end
    return llr;
  endfunction

  // beat placement
  // Symbols of a beat go to entries write_col and up of write_block, and the
  // ones past Z - 1 spill into entries 0 and up of the next block.
  always_comb begin
    for (int j = 0; j < NB_MAX; j++) begin
      block_first[j] = (write_block == block_t'(j));
      block_spill[j] = (write_block + block_t'(1) == block_t'(j));
    end
    for (int c = 0; c < Z; c++) begin
      col_first[c] = (col_sum_t'(c) >= col_sum_t'(write_col))
          && (col_sum_t'(c) < col_sum_t'(write_col) + col_sum_t'(SYMS));
      col_spill[c] = (col_sum_t'(c + Z) < col_sum_t'(write_col) + col_sum_t'(SYMS));
    end
  end

  // entry c takes symbol c - write_col, or c + Z - write_col on a spill
  always_comb begin
    for (int r = 0; r < SYMS; r++) begin
      syms_first[r] = write_syms[SEL_W'(r)-write_col[SEL_W-1:0]];
      syms_spill[r] = write_syms[SEL_W'(r+Z)-write_col[SEL_W-1:0]];
    end
  end

  // bank write
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < 2; slot++) begin
      for (int j = 0; j < NB_MAX; j++) begin
        for (int c = 0; c < Z; c++) begin
          if (write_valid && (write_slot == 1'(slot))) begin
            if (block_first[j] && col_first[c]) begin
              bank_q[slot][j][c] <= syms_first[c[SEL_W-1:0]];
            end else if (block_spill[j] && col_spill[c]) begin
              bank_q[slot][j][c] <= syms_spill[c[SEL_W-1:0]];
            end
          end
        end
      end
    end
  end

  // first-touch read, S0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
    end else begin
      read_valid_s1 <= read_valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_s0) begin
      read_slot_s1 <= read_slot_s0;
      read_code_slot_s1 <= read_code_slot_s0;
      read_lane_en_s1 <= read_lane_en_s0;
      read_lane_addr_s1 <= read_lane_addr_s0;
    end
  end

  // The bank entry is selected one-hot from a register loaded with the
  // address, so that the decode is done in S0 and not ahead of the LLR forming
  // in S1.
  always_ff @(posedge clk) begin
    if (read_valid_s0) begin
      for (int j = 0; j < NB_MAX; j++) begin
        for (int c = 0; c < Z; c++) begin
          read_entry_s1[j][c] <= read_lane_addr_s0[j] == addr_t'(c);
        end
      end
    end
  end

  // LLR forming and multiply by h, S1
  // Address Z is never issued, and it reads zero so that the netlist and the
  // simulation agree on it.
  always_comb begin
    for (int j = 0; j < NB_MAX; j++) begin
      bit_llr_vec_t [1:0] slot_entry;
      for (int slot = 0; slot < 2; slot++) begin
        slot_entry[slot] = '0;
        for (int c = 0; c < Z; c++) begin
          slot_entry[slot] = slot_entry[slot]
              | (bank_q[slot][j][c] & {$bits(bit_llr_vec_t){read_entry_s1[j][c]}});
        end
      end
      bank_entry_s1[j] = slot_entry[read_slot_s1];
      log_h_s1[j] = '0;
      if (read_lane_addr_s1[j] < addr_t'(Z)) begin
        log_h_s1[j] = GF_LOG[code_mult[read_code_slot_s1][j][read_lane_addr_s1[j]]];
      end
      llr_x_s1[j] = form_channel_llr(bank_entry_s1[j]);
    end
  end

  for (genvar j = 0; j < NB_MAX; j++) begin : g_lane
    fk_ingest_gf_scale #(
        .WIDTH(LLR_W)
    ) u_scale (
        .vec_in (llr_x_s1[j]),
        .log_h  (log_h_s1[j]),
        .vec_out(llr_y_s1[j])
    );
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < NB_MAX; j++) begin
      if (read_valid_s1 && read_lane_en_s1[j]) begin
        ingest_vn_llr_s2[j] <= llr_y_s1[j];
      end
    end
  end

endmodule
