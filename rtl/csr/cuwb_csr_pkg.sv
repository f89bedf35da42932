package cuwb_csr_pkg;

  import cuwb_pkg::*;

  typedef logic [APB_ADDR_W-1:0] addr_t;
  typedef logic [APB_DATA_W-1:0] word_t;

  // register offsets
  localparam addr_t ADDR_ID = 12'h000;
  localparam addr_t ADDR_VERSION = 12'h004;
  localparam addr_t ADDR_CTRL = 12'h008;
  localparam addr_t ADDR_STATUS = 12'h00C;
  localparam addr_t ADDR_EVENTS = 12'h010;
  localparam addr_t ADDR_IRQ_EN = 12'h014;
  localparam addr_t ADDR_SYSTIME_LO = 12'h018;
  localparam addr_t ADDR_SYSTIME_HI = 12'h01C;
  localparam addr_t ADDR_CNT_FALSE_DET = 12'h020;
  localparam addr_t ADDR_CNT_SFD_TO = 12'h024;
  localparam addr_t ADDR_CNT_PRE_LOSS = 12'h028;
  localparam addr_t ADDR_PRE_CFG = 12'h040;
  localparam addr_t ADDR_ACQ_CFG = 12'h044;
  localparam addr_t ADDR_NCO_START = 12'h048;
  localparam addr_t ADDR_BIN_STEP = 12'h04C;
  localparam addr_t ADDR_SFD_CFG = 12'h050;
  localparam addr_t ADDR_STS_CFG = 12'h054;
  localparam addr_t ADDR_STS_GAP = 12'h058;
  localparam addr_t ADDR_STS_OFFSET = 12'h05C;
  localparam addr_t ADDR_FE_CFG = 12'h060;
  localparam addr_t ADDR_FP_CFG = 12'h064;
  localparam addr_t ADDR_FP_CONS = 12'h068;
  localparam addr_t ADDR_RX_TIMEOUT = 12'h06C;
  localparam addr_t ADDR_NBI_CFG = 12'h070;
  localparam addr_t ADDR_SFD_LOSS = 12'h074;
  localparam addr_t ADDR_FP_EDGE = 12'h078;
  localparam addr_t ADDR_PRE_CODE0 = 12'h080;
  localparam addr_t ADDR_SFD_PAT0 = 12'h0A0;
  localparam addr_t ADDR_RES_FLAGS = 12'h100;
  localparam addr_t ADDR_RES_NBI = 12'h140;
  localparam addr_t ADDR_CIR_SEL = 12'h200;
  localparam addr_t ADDR_CIR_WIN = 12'h800;

  localparam int RES_WORDS = 17;
  localparam int RES_INDEX_W = $clog2(RES_WORDS);

  localparam word_t ID_VALUE = 32'h4355_5742;
  localparam word_t VERSION_VALUE = 32'h0001_0000;

  // ctrl bits
  localparam int CTRL_START = 0;
  localparam int CTRL_ABORT = 1;
  localparam int CTRL_FLUSH = 2;

  // event bits
  localparam int EVT_W = 12;
  localparam int EVT_DONE = 0;
  localparam int EVT_RX_TIMEOUT = 1;
  localparam int EVT_SFD_TIMEOUT = 2;
  localparam int EVT_UNDERRUN = 3;
  localparam int EVT_LENGTH = 4;
  localparam int EVT_START_ERR = 5;
  localparam int EVT_CFG_ERR = 6;
  localparam int EVT_ADC_GAP = 7;
  localparam int EVT_ABORTED = 8;
  localparam int EVT_PRE_CONFIRM = 9;
  localparam int EVT_SFD_MATCH = 10;
  localparam int EVT_PRE_LOSS = 11;

  localparam int CNT_W = 16;

  typedef enum logic [2:0] {
    PHASE_IDLE   = 3'd0,
    PHASE_ACQ    = 3'd1,
    PHASE_SFD    = 3'd2,
    PHASE_STS    = 3'd3,
    PHASE_RESULT = 3'd4
  } phase_t;

  // programmed set after reset
  localparam cfg_t CFG_RESET = '{
      code_len: 7'd127,
      spread: 5'd4,
      code: '0,
      det_factor: 8'h80,
      lag_tol: 4'd2,
      conf_factor: 8'h80,
      nco_start: '0,
      bin_step: '0,
      bin_count: '0,
      sfd_len: 7'd8,
      sfd_pat: '0,
      sfd_thr: 8'h80,
      sfd_timeout: 12'd256,
      loss_frac: 8'h60,
      loss_count: 8'd8,
      ref_shift: 2'd2,
      seg_count_m1: '0,
      seg_len: 9'd16,
      gap: '0,
      sts_offset: '0,
      win_pre: 8'd32,
      dc_shift: 4'd10,
      blank_hold: 8'd4,
      drift_ratio: 16'h2000,
      nbi_en: 1'b1,
      nbi_thr: 8'd96,
      nbi_mu: 3'd1,
      rel_frac: 8'h80,
      noise_factor: 8'hB0,
      peak_frac: 8'h04,
      quantile: 6'd32,
      run_len: 3'd1,
      cons_taps: 8'd8,
      cons_pow: 8'h40,
      cons_pre: 8'h80,
      edge_curv: 10'd223,
      rx_timeout: '0
  };

endpackage
