package cuwb_seg_comb_pkg;
  import cuwb_pkg::*;

  localparam int STRONG = ACQ_STRONG;
  localparam int STRONG_W = $clog2(ACQ_STRONG);
  localparam int ROT_W = 18;
  localparam int ROT_SHIFT = 15;

  // token stages
  localparam int CSA_STAGES = 2;
  localparam int ADD_STAGES = 3;
  localparam int AT_OLD = BANK_RD_LAT - 1;
  localparam int AT_DATA = BANK_RD_LAT;
  localparam int AT_TERMS = AT_DATA + 1;
  localparam int AT_SUM = AT_TERMS + CSA_STAGES + ADD_STAGES;
  localparam int AT_POWER = AT_SUM + 1 + CSA_STAGES + ADD_STAGES;
  localparam int TOKEN_STAGES = AT_POWER + 1;
  localparam int POWER_DELAY = AT_POWER - AT_SUM;

  typedef struct packed {
    logic valid;
    logic list;
    logic last;
    logic [STRONG_W-1:0] index;
    logic [TAP_W-1:0] tap;
  } token_t;

  typedef struct packed {
    coh_cplx_t coh;
    logic [NC_W-1:0] nc;
  } word_t;

endpackage
