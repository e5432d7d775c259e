package fk_cfg_pkg;

  // field
  localparam int unsigned GF_M = 5;
  localparam int unsigned Q = 32;
  localparam int unsigned GF_POLY = 'h25;

  // code geometry
  localparam int unsigned Z = 31;
  localparam int unsigned NB_MIN = 4;
  localparam int unsigned NB_MAX = 30;
  localparam int unsigned MB_MIN = 3;
  localparam int unsigned MB_MAX = 4;
  localparam int unsigned L = 4;

  // streams
  localparam int unsigned IN_W = 128;
  localparam int unsigned IN_SYMS_PER_BEAT = 4;
  localparam int unsigned OUT_DECS_PER_BEAT = 25;

  // pipeline timing seen at the ports
  localparam int unsigned START_DELAY = 2;
  localparam int unsigned OUT_DELAY = 14;

  localparam logic [7:0] VARIANT_CODE = 8'h20;

endpackage
