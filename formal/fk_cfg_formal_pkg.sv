package fk_cfg_pkg;

  // field
  localparam int unsigned GF_M = 3;
  localparam int unsigned Q = 8;
  localparam int unsigned GF_POLY = 'hb;

  // code geometry
  localparam int unsigned Z = 5;
  localparam int unsigned NB_MIN = 2;
  localparam int unsigned NB_MAX = 4;
  localparam int unsigned MB_MIN = 2;
  localparam int unsigned MB_MAX = 2;
  localparam int unsigned L = 2;

  // streams
  localparam int unsigned IN_W = 36;
  localparam int unsigned IN_SYMS_PER_BEAT = 2;
  localparam int unsigned OUT_DECS_PER_BEAT = 2;

  // pipeline timing of gf32
  localparam int unsigned START_DELAY = 2;
  localparam int unsigned OUT_DELAY = 14;

  localparam logic [7:0] VARIANT_CODE = 8'h08;

endpackage
