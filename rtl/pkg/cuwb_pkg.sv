package cuwb_pkg;

  // adc port
  localparam int ADC_W = 8;
  localparam int GAIN_W = 6;

  // sample stream
  localparam int SMP_W = 10;
  localparam int SMP_LIMIT = 511;
  localparam int CHIP_W = 24;
  localparam int SIDX_W = CHIP_W + 1;
  localparam int FRAC_W = 8;

  // nco and drift
  localparam int NCO_W = 24;
  localparam int DRIFT_W = 24;
  localparam int PHASE_W = 16;

  // interferer notch
  localparam int NBI_THR_W = 8;
  localparam int NBI_MU_W = 3;

  // preamble code and symbol grid
  localparam int CODE_MAX = 128;
  localparam int CODE_LEN_W = 7;
  localparam int SPREAD_W = 5;
  localparam int LAG_W = 10;
  localparam int SYM_SMP_MAX = 1024;
  localparam int PRE_SPAN = 256;

  // acquisition
  localparam int FOLD_W = 13;
  localparam int BLK_W = 20;
  localparam int ACQ_LANES = 64;
  localparam int ACQ_STRONG = 8;
  localparam int BIN_COUNT_W = 4;
  localparam int BLOCK_SYMBOLS = 8;
  localparam int BLOCK_SYM_W = $clog2(BLOCK_SYMBOLS);

  // sfd and preamble cir
  localparam int SYMV_W = 17;
  localparam int SFD_MAX = 64;
  localparam int SFD_LEN_W = 7;
  localparam int SFD_TO_W = 12;
  localparam int LOSS_FRAC_W = 8;
  localparam int LOSS_COUNT_W = 8;
  localparam int REF_SHIFT_W = 2;
  localparam int SFD_REF_W = 20;
  localparam int PRE_W = 26;
  localparam int PRE_BLK_MAX = 64;

  // sts
  localparam int SEG_MAX = 4;
  localparam int SEG_W = 2;
  localparam int SEG_LEN_W = 9;
  localparam int SEG_UNIT = 512;
  localparam int GAP_W = 20;
  localparam int OFS_W = 20;
  localparam int NTAP = 256;
  localparam int TAP_W = 8;
  localparam int EDGE_CURV_W = 10;
  localparam int ACC_W = 24;
  localparam int PULSE_SPACING = 8;
  localparam int STS_LANES = 32;

  // combining
  localparam int COH_W = 27;
  localparam int SEG_PWR_W = 47;
  localparam int NC_W = 49;

  // first path and results
  localparam int POW_W = 54;
  localparam int TS_W = 40;
  localparam int SUBTAP_W = 6;
  localparam int BLANK_W = 18;
  localparam int FRAC_SUM_W = 32;
  localparam int SLIP_W = 8;

  // apb
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int AXIS_W = 32;

  // fixed latencies
  localparam int BANK_RD_LAT = 2;
  localparam int CIR_RD_LAT = 2;
  localparam int STS_DELAY = 320;

  // ternary element: 2'b00 zero, 2'b01 plus one, 2'b11 minus one
  typedef logic [1:0] tern_t;
  localparam tern_t TERN_ZERO = 2'b00;
  localparam tern_t TERN_PLUS = 2'b01;
  localparam tern_t TERN_MINUS = 2'b11;

  typedef struct packed {
    logic signed [ADC_W-1:0] re;
    logic signed [ADC_W-1:0] im;
  } adc_cplx_t;

  typedef struct packed {
    logic signed [SMP_W-1:0] re;
    logic signed [SMP_W-1:0] im;
  } smp_cplx_t;

  typedef struct packed {
    logic signed [SYMV_W-1:0] re;
    logic signed [SYMV_W-1:0] im;
  } symv_cplx_t;

  typedef struct packed {
    logic signed [BLK_W-1:0] re;
    logic signed [BLK_W-1:0] im;
  } blk_cplx_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] re;
    logic signed [ACC_W-1:0] im;
  } acc_cplx_t;

  typedef struct packed {
    logic signed [PRE_W-1:0] re;
    logic signed [PRE_W-1:0] im;
  } pre_cplx_t;

  typedef struct packed {
    logic signed [COH_W-1:0] re;
    logic signed [COH_W-1:0] im;
  } coh_cplx_t;

  // active configuration, copied from the programmed set at start
  typedef struct packed {
    logic [CODE_LEN_W-1:0] code_len;
    logic [SPREAD_W-1:0] spread;
    tern_t [CODE_MAX-1:0] code;

    logic [7:0] det_factor;
    logic [3:0] lag_tol;
    logic [7:0] conf_factor;
    logic signed [NCO_W-1:0] nco_start;
    logic [NCO_W-1:0] bin_step;
    logic [BIN_COUNT_W-1:0] bin_count;

    logic [SFD_LEN_W-1:0] sfd_len;
    tern_t [SFD_MAX-1:0] sfd_pat;
    logic [7:0] sfd_thr;
    logic [SFD_TO_W-1:0] sfd_timeout;
    logic [LOSS_FRAC_W-1:0] loss_frac;
    logic [LOSS_COUNT_W-1:0] loss_count;
    logic [REF_SHIFT_W-1:0] ref_shift;

    logic [SEG_W-1:0] seg_count_m1;
    logic [SEG_LEN_W-1:0] seg_len;
    logic [GAP_W-1:0] gap;
    logic [OFS_W-1:0] sts_offset;
    logic [7:0] win_pre;

    logic [3:0] dc_shift;
    logic [7:0] blank_hold;
    logic [15:0] drift_ratio;

    logic nbi_en;
    logic [NBI_THR_W-1:0] nbi_thr;
    logic [NBI_MU_W-1:0] nbi_mu;

    logic [7:0] rel_frac;

    logic [7:0] noise_factor;
    logic [7:0] peak_frac;
    logic [5:0] quantile;
    logic [2:0] run_len;
    logic [7:0] cons_taps;
    logic [7:0] cons_pow;
    logic [7:0] cons_pre;
    logic [EDGE_CURV_W-1:0] edge_curv;

    logic [23:0] rx_timeout;
  } cfg_t;

  // packet control from the register block, one-cycle pulses
  typedef struct packed {
    logic arm;
    logic abort;
    logic flush;
  } ctrl_t;

  typedef struct packed {
    logic valid;
    adc_cplx_t s0;
    adc_cplx_t s1;
    logic sat;
    logic [GAIN_W-1:0] gain;
  } adc_t;

  // sample stream: s0 is sample 2*chip, s1 is sample 2*chip+1
  typedef struct packed {
    logic valid;
    logic blank;
    logic [CHIP_W-1:0] chip;
    logic [FRAC_W-1:0] frac;
    smp_cplx_t s0;
    smp_cplx_t s1;
  } smp_t;

  typedef struct packed {
    logic valid;
    logic signed [NCO_W-1:0] inc;
    logic signed [NCO_W-1:0] phase;
    logic signed [DRIFT_W-1:0] drift;
  } nco_ctrl_t;

  typedef enum logic [1:0] {
    NBI_OFF       = 2'd0,
    NBI_SEARCHING = 2'd1,
    NBI_NOTCHING  = 2'd2,
    NBI_TRACKING  = 2'd3
  } nbi_state_t;

  typedef struct packed {
    logic adc_gap;
    logic gain_changed;
    logic [GAIN_W-1:0] gain;
    logic [SEG_MAX-1:0][BLANK_W-1:0] blanked;
    logic signed [SLIP_W-1:0] slip;
    nbi_state_t nbi_state;
    logic signed [NCO_W-1:0] nbi_freq;
    logic idle;
  } fe_evt_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic qualified;
    logic [LAG_W-1:0] lag;
    blk_cplx_t val;
  } blk_t;

  typedef struct packed {
    logic blk_start;
    logic confirm;
    logic false_det;
    logic [LAG_W-1:0] lag;
    logic [SIDX_W-1:0] grid;
    logic signed [NCO_W-1:0] freq;
    logic idle;
  } acq_evt_t;

  typedef struct packed {
    logic valid;
    logic [SIDX_W-1:0] start;
    symv_cplx_t val;
  } sym_t;

  typedef struct packed {
    logic match;
    logic timeout;
    logic loss;
    logic [SIDX_W-1:0] rmarker;
    logic idle;
  } sfd_evt_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic [LAG_W-1:0] addr;
    logic [POW_W-1:0] pow;
  } cir_t;

  typedef struct packed {
    logic valid;
    logic [LAG_W-1:0] tap;
  } pre_fp_t;

  typedef struct packed {
    logic valid;
    logic pol;
    logic [SEG_W-1:0] seg;
    logic first;
    logic last;
    logic odd;
  } pulse_t;

  typedef struct packed {
    logic active;
    logic [SEG_W-1:0] seg;
  } seg_state_t;

  typedef struct packed {
    logic underrun;
    logic length_err;
    logic draining;
    logic flush_req;
    logic done;
    logic [SIDX_W-1:0] win_base;
    logic [FRAC_SUM_W-1:0] frac_sum;
    logic [FRAC_W-1:0] frac_rmarker;
    logic idle;
  } feed_evt_t;

  typedef struct packed {
    logic ready;
    logic bank;
    logic [SEG_W-1:0] seg;
    logic last_seg;
  } bank_t;

  typedef struct packed {
    logic en;
    logic bank;
    logic [TAP_W-1:0] tap;
  } bank_rd_t;

  typedef struct packed {
    logic release_bank;
    logic bank;
  } bank_rel_t;

  typedef struct packed {
    logic done;
    logic noncoh;
    logic [SEG_MAX-1:0][PHASE_W-1:0] phase;
    logic [SEG_MAX-1:0] reliable;
    logic idle;
  } comb_res_t;

  typedef struct packed {
    logic done;
    logic no_fp;
    logic inconsistent;
    logic pre_none;
    logic signed [TS_W-1:0] ts_rel;
    logic [TAP_W-1:0] fp_tap;
    logic [SUBTAP_W-1:0] fp_frac;
    logic [15:0] fp_pow;
    logic [15:0] peak_pow;
    logic [15:0] noise;
    logic [15:0] quality;
    logic [LAG_W-1:0] pre_fp;
    logic idle;
  } fp_res_t;

  // cir readout window, one word per request, CIR_RD_LAT cycles
  typedef struct packed {
    logic en;
    logic mem;
    logic [1:0] field;
    logic [LAG_W-1:0] addr;
  } cir_rd_t;

  localparam logic CIR_MEM_PRE = 1'b0;
  localparam logic CIR_MEM_STS = 1'b1;

  function automatic logic [LAG_W:0] sym_samples(input logic [CODE_LEN_W-1:0] code_len,
                                                 input logic [SPREAD_W-1:0] spread);
    sym_samples = (LAG_W + 1)'(2 * code_len * spread);
  endfunction

  // peak position in the linear preamble cir, min(256, N/4)
  function automatic logic [LAG_W-1:0] pre_peak_tap(input logic [LAG_W:0] sym_smp);
    pre_peak_tap = (sym_smp >= (LAG_W + 1)'(4 * PRE_SPAN)) ? LAG_W'(PRE_SPAN) : LAG_W'(sym_smp >> 2);
  endfunction

  function automatic logic signed [1:0] tern_value(input tern_t t);
    tern_value = (t == TERN_PLUS) ? 2'sd1 : (t == TERN_MINUS) ? -2'sd1 : 2'sd0;
  endfunction

  // widest value checked for range, the rotated term of the combiner
  localparam int FITS_W = ACC_W + COH_W + 2;

  // the top bits are taken into a signed variable and compared with signed
  // constants, because an unsized '1 makes the compare unsigned and the shift
  // logical, and then no negative value fits
  function automatic logic fits_signed(input logic signed [FITS_W-1:0] value, input int width);
    logic signed [FITS_W-1:0] top;
    top = value >>> (width - 1);
    return top == 0 || top == -1;
  endfunction

endpackage
