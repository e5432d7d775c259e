package fk_cfg_pkg;

  // field of the gf64 build, which selects the metric input
  localparam int unsigned GF_M = 6;
  localparam int unsigned Q = 64;
  localparam int unsigned GF_POLY = 'h5b;

  // code geometry
  localparam int unsigned Z = 3;
  localparam int unsigned NB_MIN = 2;
  localparam int unsigned NB_MAX = 3;
  localparam int unsigned MB_MIN = 2;
  localparam int unsigned MB_MAX = 2;
  localparam int unsigned L = 2;

  // streams
  localparam int unsigned IN_W = 384;
  localparam int unsigned IN_SYMS_PER_BEAT = 1;
  localparam int unsigned OUT_DECS_PER_BEAT = 2;

  // pipeline timing of gf64
  localparam int unsigned START_DELAY = 4;
  localparam int unsigned OUT_DELAY = 14;

  localparam logic [7:0] VARIANT_CODE = 8'h40;

endpackage
