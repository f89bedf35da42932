package cuwb_tb_pkg;

  import cuwb_dv_pkg::*;

  // register values widen into the 64-bit scoreboard compares
  /* verilator lint_off WIDTHEXPAND */

  // register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_EVENTS = 12'h010;
  localparam logic [11:0] REG_IRQ_EN = 12'h014;
  localparam logic [11:0] REG_SYSTIME_LO = 12'h018;
  localparam logic [11:0] REG_SYSTIME_HI = 12'h01C;
  localparam logic [11:0] REG_PRE_CFG = 12'h040;
  localparam logic [11:0] REG_SFD_CFG = 12'h050;
  localparam logic [11:0] REG_STS_CFG = 12'h054;
  localparam logic [11:0] REG_STS_GAP = 12'h058;
  localparam logic [11:0] REG_FP_CFG = 12'h064;
  localparam logic [11:0] REG_RX_TIMEOUT = 12'h06C;
  localparam logic [11:0] REG_PRE_CODE0 = 12'h080;
  localparam logic [11:0] REG_SFD_PAT0 = 12'h0A0;
  localparam logic [11:0] REG_CNT_FALSE_DET = 12'h020;
  localparam logic [11:0] REG_CNT_SFD_TO = 12'h024;
  localparam logic [11:0] REG_CNT_PRE_LOSS = 12'h028;
  localparam logic [11:0] REG_RES_FLAGS = 12'h100;
  localparam logic [11:0] REG_RES_TS_LO = 12'h104;
  localparam logic [11:0] REG_RES_TS_HI = 12'h108;
  localparam logic [11:0] REG_RES_FREQ = 12'h118;
  localparam logic [11:0] REG_RES_LAST = 12'h140;
  localparam logic [11:0] REG_CIR_SEL = 12'h200;
  localparam logic [11:0] REG_CIR_WIN = 12'h800;
  localparam logic [11:0] REG_UNMAPPED = 12'h030;

  localparam int unsigned ID_VALUE = 32'h4355_5742;
  localparam int unsigned VERSION_VALUE = 32'h0001_0000;

  localparam int unsigned CTRL_START = 32'h1;
  localparam int unsigned CTRL_ABORT = 32'h2;
  localparam int unsigned CTRL_FLUSH = 32'h4;

  localparam int STATUS_BUSY = 0;
  localparam int STATUS_DRAIN = 4;
  localparam int STATUS_FLUSH_REQ = 5;
  localparam int STATUS_RESULT_VALID = 6;

  localparam int PHASE_ACQ = 1;
  localparam int PHASE_SFD = 2;
  localparam int PHASE_STS = 3;
  localparam int PHASE_RESULT = 4;

  localparam int unsigned EV_DONE = 32'h001;
  localparam int unsigned EV_RX_TIMEOUT = 32'h002;
  localparam int unsigned EV_SFD_TIMEOUT = 32'h004;
  localparam int unsigned EV_UNDERRUN = 32'h008;
  localparam int unsigned EV_LENGTH = 32'h010;
  localparam int unsigned EV_START_ERR = 32'h020;
  localparam int unsigned EV_CFG_ERR = 32'h040;
  localparam int unsigned EV_ADC_GAP = 32'h080;
  localparam int unsigned EV_ABORTED = 32'h100;
  localparam int unsigned EV_PRE_CONFIRM = 32'h200;
  localparam int unsigned EV_SFD_MATCH = 32'h400;
  localparam int unsigned EV_PRE_LOSS = 32'h800;
  localparam int unsigned EV_ALL = 32'hFFF;
  localparam int unsigned EV_PACKET_ERRORS = 32'h1FA;

  localparam int RES_VALID = 0;
  localparam int RES_NO_FP = 1;
  localparam int RES_INCONSISTENT = 2;
  localparam int RES_PRE_NONE = 5;

  localparam int CIR_PRE_TAPS = 1024;
  localparam int CIR_STS_TAPS = 256;
  localparam int CIR_PAGE_TAPS = 256;

  // accuracy and latency targets
  localparam real TAP_NS = 1.0016;
  localparam real FP_TOL_NS = 0.3;
  localparam int RESULT_LATENCY_MAX = 1024;

  // every unit idle within 16 cycles of the abort pulse, BUSY clear one cycle later
  localparam int ABORT_BUSY_MAX = 18;

  // cycles from the last reset cycle to PREADY of a transfer held across reset
  // (PREADY in R+1, with R the first cycle after reset)
  localparam int APB_RESET_READY = 2;

  `include "cuwb_tb_regs.svh"

  function automatic void split(string text, string separator, ref string parts[$]);
    int from = 0;
    parts.delete();
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text.substr(i, i) == separator) begin
        if (i > from) parts.push_back(text.substr(from, i - 1));
        from = i + 1;
      end
    end
  endfunction

  class tb_random extends dv_random;
    function new(int unsigned seed);
      super.new(seed ^ 32'h9E37_79B9);
    endfunction
  endclass

  `include "cuwb_tb_case.svh"
  `include "cuwb_tb_scoreboard.svh"
  `include "cuwb_tb_model.svh"
  `include "cuwb_tb_packet.svh"
  `include "cuwb_tb_cov.svh"
  `include "cuwb_tb_drivers.svh"
  `include "cuwb_tb_monitors.svh"
  `include "cuwb_tb_env.svh"

endpackage
