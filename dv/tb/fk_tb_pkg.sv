package fk_tb_pkg;

  // model and channel glue
  import "DPI-C" function void dv_init(
    int q,
    int seed
  );
  import "DPI-C" function int dv_rand(int range);
  import "DPI-C" function int dv_code_load(string path);
  import "DPI-C" function int dv_code_param(
    int code,
    int which
  );
  import "DPI-C" function int dv_code_shift(
    int code,
    int b,
    int j
  );
  import "DPI-C" function int dv_code_mult(
    int code,
    int n
  );
  import "DPI-C" function int dv_frame_new(
    int code,
    int kind,
    int ebn0_mdb,
    int seed
  );
  import "DPI-C" function int dv_frame_fer(
    int code,
    int ebn0_mdb,
    int run_seed,
    int point,
    int index
  );
  import "DPI-C" function int dv_frame_saturated(
    int code,
    int pattern,
    int seed
  );
  import "DPI-C" function int dv_frame_corner(
    int code,
    int pattern,
    int seed
  );
  import "DPI-C" function int dv_model_corner(
    int handle,
    int k,
    int nb,
    int recover
  );
  import "DPI-C" function int dv_model_scan(
    int handle,
    int nb,
    int z,
    int mb
  );
  import "DPI-C" function int dv_model_run(
    int handle,
    int k,
    int which
  );
  import "DPI-C" function void dv_frame_beat(
    int id,
    int beat,
    output bit [383:0] data
  );
  import "DPI-C" function int dv_frame_decode(
    int id,
    int slot,
    int imax,
    int tau,
    int recover
  );
  import "DPI-C" function int dv_frame_symbol_errors(
    int id,
    input int dec[1008]
  );
  import "DPI-C" function int dv_frame_syndrome(
    int id,
    input int dec[1008]
  );
  import "DPI-C" function int dv_frame_channel_errors(int id);
  import "DPI-C" function int dv_frame_offset_split(
    int id,
    int imax,
    int tau,
    int recover_a,
    int recover_b
  );
  import "DPI-C" function void dv_frame_free(int id);
  import "DPI-C" function int dv_model_layers(int handle);
  import "DPI-C" function int dv_model_offset(
    int handle,
    int k
  );
  import "DPI-C" function void dv_model_cn(
    int handle,
    int k,
    output int theta,
    output int sym[8],
    output int intr[8],
    output int extr[8],
    output int pos_a[8],
    output int pos_b[8],
    output int zstar[32]
  );
  import "DPI-C" function void dv_model_llr(
    int handle,
    int k,
    int lane,
    output int addr,
    output int zref,
    output int llr[64]
  );
  import "DPI-C" function void dv_model_result(
    int handle,
    output int dec[1008],
    output int term_layer,
    output int iters,
    output int converged
  );

  localparam int N_CAP = 1008;

  // decoder registers
  localparam int ADDR_ID = 'h0;
  localparam int ADDR_PARAM = 'h4;
  localparam int ADDR_IMAX = 'h8;
  localparam int ADDR_TAU = 'hc;
  localparam int ADDR_ERROR = 'h10;
  localparam int ADDR_FRAMES_IN = 'h14;
  localparam int ADDR_FRAMES_OUT = 'h18;
  localparam int ADDR_FRAMES_CONV = 'h1c;
  localparam int ADDR_FRAMES_ERR = 'h20;

  // code slots, each at SLOT_BASE + slot * SLOT_SPAN
  localparam int SLOTS = 2;
  localparam int SLOT_BASE = 'h2000;
  localparam int SLOT_SPAN = 'h2000;
  localparam int SLOT_CTRL = 'h0;
  localparam int SLOT_GEOM = 'h4;
  localparam int SLOT_RECOVER = 'h8;
  localparam int SLOT_SHIFT = 'h400;
  localparam int SLOT_MULT = 'h1000;

  // check-node corner cases, bits of dv_model_corner
  localparam int CORNER_TIE = 0;
  localparam int CORNER_EDGE = 1;
  localparam int CORNER_COLUMN = 2;
  localparam int CORNER_LANES = 3;

  // code parameters
  typedef enum int {
    CODE_Q = 0,
    CODE_Z = 1,
    CODE_NB = 2,
    CODE_MB = 3,
    CODE_N = 4,
    CODE_K = 5,
    CODE_BEATS = 6,
    CODE_DEC_BEATS = 7,
    CODE_RECOVER = 8
  } code_param_e;

  // channel of a generated frame
  typedef enum int {
    KIND_ZERO = 0,
    KIND_CLEAN = 1,
    KIND_AWGN = 2,
    KIND_AWGN_ZERO = 3,
    KIND_JUNK = 4
  } frame_kind_e;

  // one input frame, from the test through the source, scoreboard and sink
  class tb_frame;
    int id;
    int code;
    int slot;
    int send_beats;
    int pre_gap;
    int hold_beat;
    longint hold_until;
    bit built;

    // sampled by the input monitor
    int index;
    int seq;
    int tag;
    bit slot_valid;
    bit err_len;
    bit err_slot;
    bit decoded;
    int code_beats;
    int nb;
    int mb;
    int n;
    int dec_beats;
    int imax;
    int tau;
    int recover;
    longint t_first;
    longint t_last;
    longint slot_free;

    // model results
    int handle;
    int layers;
    int term_layer;
    int iters;
    int converged;
    int dec[N_CAP];
    int term_offset;
    int model_gap;
    int theta_layers;

    // observation progress
    int cn_next;
    int llr_next;
    longint cn_cycle_last;
    int seen_gap;

    // output
    longint t_out;
    longint t_status;
    bit done;
    bit dropped;
    int rx_dec[N_CAP];
    int rx_errors;

    // frame from a slot with table entries never written
    bit undefined;
    int shift[4][32];
    int offsets[$];

    function new(int frame_id, int frame_code, int frame_slot);
      id = frame_id;
      code = frame_code;
      slot = frame_slot;
      send_beats = dv_code_param(code, CODE_BEATS);
      pre_gap = 0;
      hold_beat = -1;
      hold_until = 0;
      built = 1'b0;
      handle = -1;
      layers = 0;
      cn_next = 0;
      llr_next = 0;
      decoded = 1'b0;
      done = 1'b0;
      dropped = 1'b0;
      model_gap = -1;
      seen_gap = -1;
      rx_errors = 0;
      theta_layers = 0;
      undefined = 1'b0;
    endfunction
  endclass

endpackage
