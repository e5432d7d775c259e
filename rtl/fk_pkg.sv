package fk_pkg;

  import fk_cfg_pkg::*;

  // widths
  localparam int unsigned SYM_W = GF_M;
  localparam int unsigned MSG_W = 6;
  localparam int unsigned LLR_W = 7;
  localparam int unsigned BIT_LLR_W = 6;
  localparam int unsigned METRIC_W = 6;
  localparam int unsigned LANE_W = $clog2(NB_MAX);
  localparam int unsigned ADDR_W = $clog2(Z);
  localparam int unsigned N_MAX = NB_MAX * Z;
  localparam int unsigned M_MAX = MB_MAX * Z;
  localparam int unsigned CN_ROW_W = $clog2(M_MAX);
  localparam int unsigned NB_W = $clog2(NB_MAX + 1);
  localparam int unsigned MB_W = 3;
  localparam int unsigned LAYER_W = 12;
  localparam int unsigned ITER_W = 4;
  localparam int unsigned BROW_W = 2;
  localparam int unsigned TAU_W = $clog2(M_MAX + 1);
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned RECOVER_W = 3;
  localparam int unsigned OUT_W = 128;
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  // limits and defaults
  localparam int unsigned MSG_MAX = (1 << MSG_W) - 1;
  localparam int unsigned LLR_MAX = (1 << LLR_W) - 1;
  localparam int unsigned IMAX_DEFAULT = 8;
  localparam int unsigned TAU_DEFAULT = M_MAX;

  // layer pipeline stages
  localparam int unsigned STAGE_CN_WRITE = 7;
  localparam int unsigned STAGE_LLR_WRITE = 8;
  localparam int unsigned STAGE_DEC_WRITE = STAGE_LLR_WRITE + 2;
  localparam int unsigned HAZARD_SPAN = 6;

  // scalar types
  typedef logic [SYM_W-1:0] sym_t;
  typedef logic [MSG_W-1:0] msg_t;
  typedef logic [LLR_W-1:0] llr_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [LAYER_W-1:0] layer_t;
  typedef logic [CN_ROW_W-1:0] cn_row_t;
  typedef logic [BIT_LLR_W-1:0] bit_llr_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [RECOVER_W-1:0] recover_t;

  // vectors over the field
  typedef llr_t [Q-1:0] llr_vec_t;
  typedef msg_t [Q-1:0] msg_vec_t;
  typedef bit_llr_t [GF_M-1:0] bit_llr_vec_t;

  // compressed check-node message, one CN store word
  typedef struct packed {
    sym_t [NB_MAX-1:0] zstar;
    lane_t [L-1:0] pos_b;
    lane_t [L-1:0] pos_a;
    msg_t [L-1:0] extr;
    msg_t [L-1:0] intr;
    sym_t [L-1:0] sym;
  } cn_msg_t;

  localparam int unsigned CN_MSG_W = $bits(cn_msg_t);

  // code slot tables
  typedef struct packed {
    logic valid;
    logic [NB_W-1:0] nb;
    logic [MB_W-1:0] mb;
    recover_t recover;
    addr_t [MB_MAX-1:0][NB_MAX-1:0] shift;
    sym_t [NB_MAX-1:0][Z-1:0] mult;
  } code_slot_t;

  // layer descriptor, issued in S0 and carried down the pipeline
  typedef struct packed {
    logic valid;
    logic tag;
    logic code_slot;
    logic in_slot;
    layer_t layer;
    logic [ITER_W-1:0] iter;
    logic [BROW_W-1:0] brow;
    addr_t row;
    cn_row_t cn_row;
    logic first;
    logic last;
    logic [NB_MAX-1:0] lane_en;
    addr_t [NB_MAX-1:0] lane_addr;
  } layer_desc_t;

  // sequencer to CN store, one cycle ahead of the layer's S0
  typedef struct packed {
    logic valid;
    cn_row_t cn_row;
  } store_read_t;

  // ingest to sequencer, in the cycle a frame's tlast beat is accepted
  typedef struct packed {
    logic valid;
    logic code_slot;
    logic in_slot;
    logic err_len;
    logic err_slot;
    seq_t seq_num;
  } frame_start_t;

  // sequencer to termination and output, in the cycle a frame starts
  typedef struct packed {
    logic valid;
    logic tag;
    logic code_slot;
    logic err_len;
    logic err_slot;
    seq_t seq_num;
    logic [ITER_W-1:0] imax;
    logic [TAU_W-1:0] tau;
    logic [NB_W-1:0] nb;
    logic [MB_W-1:0] mb;
  } frame_info_t;

  // termination and output to sequencer, in the cycle a status beat is accepted
  typedef struct packed {
    logic valid;
    logic code_slot;
    logic slot_used;
    logic converged;
    logic error;
  } frame_done_t;

  // stop state of one frame tag
  typedef struct packed {
    logic stopped;
    layer_t layer;
  } stop_state_t;

  typedef stop_state_t [1:0] stop_table_t;

  // observation point: CN store write in S7
  typedef struct packed {
    logic valid;
    logic tag;
    layer_t layer;
    cn_row_t cn_row;
    sym_t theta;
    cn_msg_t msg;
  } cn_write_t;

  // observation point: a posteriori write-back in S8
  typedef struct packed {
    logic valid;
    logic tag;
    layer_t layer;
    logic [NB_MAX-1:0] lane_en;
    addr_t [NB_MAX-1:0] lane_addr;
    sym_t [NB_MAX-1:0] zref;
    llr_vec_t [NB_MAX-1:0] llr;
  } llr_write_t;

  // status beat
  typedef struct packed {
    logic [OUT_W-37:0] reserved;
    layer_t term_layer;
    logic [ITER_W-1:0] iters;
    logic err_slot;
    logic err_len;
    logic converged;
    logic code_slot;
    seq_t seq_num;
  } status_word_t;

  // a layer of a stopped frame past its terminating layer writes nothing
  function automatic logic layer_live(layer_desc_t desc, stop_table_t stops);
    return desc.valid && !(stops[desc.tag].stopped && desc.layer > stops[desc.tag].layer);
  endfunction

  // field arithmetic
  typedef sym_t [Q-1:0] gf_table_t;

  function automatic sym_t gf_times_alpha(sym_t a);
    logic [SYM_W:0] wide;
    wide = {a, 1'b0};
    if (wide[SYM_W]) begin
      wide = wide ^ (SYM_W + 1)'(GF_POLY);
    end
    return wide[SYM_W-1:0];
  endfunction

  function automatic gf_table_t gf_exp_table();
    gf_table_t table_exp;
    sym_t power;
    power = sym_t'(1);
    for (int k = 0; k < Q - 1; k++) begin
      table_exp[k] = power;
      power = gf_times_alpha(power);
    end
    table_exp[Q-1] = sym_t'(1);
    return table_exp;
  endfunction

  function automatic gf_table_t gf_log_table();
    gf_table_t table_log;
    gf_table_t table_exp;
    table_exp = gf_exp_table();
    table_log = '0;
    for (int k = 0; k < Q - 1; k++) begin
      table_log[table_exp[k]] = sym_t'(k);
    end
    return table_log;
  endfunction

  localparam gf_table_t GF_EXP = gf_exp_table();
  localparam gf_table_t GF_LOG = gf_log_table();

  // log-domain index sum modulo q-1
  function automatic sym_t gf_log_add(sym_t log_a, sym_t log_b);
    logic [SYM_W:0] sum;
    sum = {1'b0, log_a} + {1'b0, log_b};
    if (sum >= (SYM_W + 1)'(Q - 1)) begin
      sum = sum - (SYM_W + 1)'(Q - 1);
    end
    return sum[SYM_W-1:0];
  endfunction

  function automatic sym_t gf_mul(sym_t a, sym_t b);
    if (a == '0 || b == '0) begin
      return '0;
    end
    return GF_EXP[gf_log_add(GF_LOG[a], GF_LOG[b])];
  endfunction

  function automatic sym_t gf_inv(sym_t a);
    if (a == '0) begin
      return '0;
    end
    if (GF_LOG[a] == '0) begin
      return sym_t'(1);
    end
    return GF_EXP[sym_t'(Q - 1) - GF_LOG[a]];
  endfunction

endpackage
