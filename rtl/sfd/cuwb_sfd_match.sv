module cuwb_sfd_match
  import cuwb_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_flush,
    input  sym_t                  i_sym,
    input  logic  [      LAG_W:0] i_sym_smp,
    input  logic  [SFD_LEN_W-1:0] i_sfd_len,
    input  tern_t [  SFD_MAX-1:0] i_sfd_pat,
    input  logic  [          7:0] i_sfd_thr,
    input  logic  [ SFD_TO_W-1:0] i_sfd_timeout,
    output logic                  o_match,
    output logic                  o_timeout,
    output logic  [   SIDX_W-1:0] o_rmarker
);

  localparam int SUM_W = 23;
  localparam int TOT_W = 29;
  localparam int TOT_LO_W = 16;
  localparam int TOT_HI_W = TOT_W - TOT_LO_W;
  localparam int NORM_W = 12;
  localparam int PROD_W = 2 * NORM_W;
  localparam int LHS_W = PROD_W + 1;
  localparam int CNT_W = SFD_LEN_W;
  localparam int RHS_W = 31;
  localparam int CMP_W = LHS_W + CNT_W + 2;
  localparam int COUNT_W = SFD_TO_W + 1;
  localparam int SLOT_W = $clog2(SFD_MAX);
  localparam int STEP_W = SLOT_W - 1;
  localparam int SHIFT_W = 5;

  typedef struct packed {
    logic signed [SUM_W-1:0] re;
    logic signed [SUM_W-1:0] im;
  } sum_cplx_t;

  typedef struct packed {
    logic signed [TOT_W-1:0] re;
    logic signed [TOT_W-1:0] im;
  } tot_cplx_t;

  typedef struct packed {
    logic signed [NORM_W-1:0] re;
    logic signed [NORM_W-1:0] im;
  } norm_cplx_t;

  function automatic logic [SHIFT_W-1:0] bit_length(input logic [TOT_W-1:0] value);
    bit_length = '0;
    for (int b = 0; b < TOT_W; b++) begin
      if (value[b]) begin
        bit_length = SHIFT_W'(b + 1);
      end
    end
  endfunction

  function automatic logic [SHIFT_W-1:0] norm_shift(input logic [TOT_W-1:0] value);
    logic [SHIFT_W-1:0] length;
    length = bit_length(value);
    norm_shift = (length > SHIFT_W'(NORM_W - 1)) ? length - SHIFT_W'(NORM_W - 1) : '0;
  endfunction

  function automatic logic [SYMV_W-1:0] abs_value(input logic signed [SYMV_W-1:0] value);
    abs_value = value[SYMV_W-1] ? SYMV_W'(-value) : SYMV_W'(value);
  endfunction

  // symbol history, newest first
  symv_cplx_t hist_r[SFD_MAX];
  logic [COUNT_W-1:0] count_r;
  logic [SIDX_W-1:0] last_start_r;

  always_ff @(posedge i_clk) begin
    if (i_sym.valid) begin
      hist_r[0] <= i_sym.val;
      for (int m = 1; m < SFD_MAX; m++) begin
        hist_r[m] <= hist_r[m-1];
      end
      last_start_r <= i_sym.start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      count_r <= '0;
    end else if (i_sym.valid && (count_r != '1)) begin
      count_r <= count_r + 1'b1;
    end
  end

  // running total, split in two halves
  logic [TOT_LO_W-1:0] tot_lo_re_r;
  logic [TOT_LO_W-1:0] tot_lo_im_r;
  logic [TOT_HI_W-1:0] tot_hi_re_r;
  logic [TOT_HI_W-1:0] tot_hi_im_r;
  logic tot_hi_v_r;
  logic carry_re_r;
  logic carry_im_r;
  logic sign_re_r;
  logic sign_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      tot_lo_re_r <= '0;
      tot_lo_im_r <= '0;
      tot_hi_re_r <= '0;
      tot_hi_im_r <= '0;
      tot_hi_v_r  <= 1'b0;
    end else begin
      tot_hi_v_r <= i_sym.valid;
      if (i_sym.valid) begin
        {carry_re_r, tot_lo_re_r} <= {1'b0, tot_lo_re_r} + {1'b0, i_sym.val.re[TOT_LO_W-1:0]};
        {carry_im_r, tot_lo_im_r} <= {1'b0, tot_lo_im_r} + {1'b0, i_sym.val.im[TOT_LO_W-1:0]};
        sign_re_r <= i_sym.val.re[SYMV_W-1];
        sign_im_r <= i_sym.val.im[SYMV_W-1];
      end
      if (tot_hi_v_r) begin
        tot_hi_re_r <= tot_hi_re_r + {TOT_HI_W{sign_re_r}} + TOT_HI_W'(carry_re_r);
        tot_hi_im_r <= tot_hi_im_r + {TOT_HI_W{sign_im_r}} + TOT_HI_W'(carry_im_r);
      end
    end
  end

  // window pass, two slots per cycle
  // a pass and its decision take 54 cycles, so they end before the next symbol, which is at least
  // 63 cycles away (64 chips less one insert)
  logic pass_busy_r;
  logic [STEP_W-1:0] step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pass_busy_r <= 1'b0;
    end else if (i_sym.valid) begin
      pass_busy_r <= 1'b1;
    end else if (step_r == '1) begin
      pass_busy_r <= 1'b0;
    end
    if (i_sym.valid) begin
      step_r <= '0;
    end else if (pass_busy_r) begin
      step_r <= step_r + 1'b1;
    end
  end

  // slot selection
  logic p1_v_r;
  logic p1_last_r;
  logic [1:0] p1_incl_r;
  logic [1:0] p1_in_len_r;
  logic [1:0][SLOT_W-1:0] p1_depth_r;
  logic [1:0][SLOT_W-1:0] p1_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      p1_v_r <= 1'b0;
    end else begin
      p1_v_r <= pass_busy_r;
    end
    p1_last_r <= (step_r == '1);
    for (int k = 0; k < 2; k++) begin
      logic [SFD_LEN_W-1:0] slot;
      logic [SFD_LEN_W-1:0] depth;
      slot  = {1'b0, step_r, k[0]};
      depth = i_sfd_len - 1'b1 - slot;
      p1_incl_r[k]  <= (slot < i_sfd_len) && (COUNT_W'(depth) < count_r);
      p1_in_len_r[k] <= (slot < i_sfd_len);
      p1_depth_r[k] <= depth[SLOT_W-1:0];
      p1_slot_r[k]  <= slot[SLOT_W-1:0];
    end
  end

  // history and pattern fetch
  logic p2_v_r;
  logic p2_last_r;
  symv_cplx_t [1:0] p2_val_r;
  tern_t [1:0] p2_pat_r;
  tern_t [1:0] p2_class_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      p2_v_r <= 1'b0;
    end else begin
      p2_v_r <= p1_v_r;
    end
    p2_last_r <= p1_last_r;
    for (int k = 0; k < 2; k++) begin
      p2_val_r[k] <= p1_incl_r[k] ? hist_r[p1_depth_r[k]] : '0;
      p2_pat_r[k] <= p1_incl_r[k] ? i_sfd_pat[p1_slot_r[k]] : TERN_ZERO;
      p2_class_r[k] <= p1_in_len_r[k] ? i_sfd_pat[p1_slot_r[k]] : TERN_ZERO;
    end
  end

  // class split and magnitudes
  logic p3_v_r;
  logic p3_last_r;
  symv_cplx_t [1:0] p3_plus_r;
  symv_cplx_t [1:0] p3_minus_r;
  logic [1:0] p3_is_plus_r;
  logic [1:0] p3_is_minus_r;
  symv_cplx_t [1:0] p3_val_r;
  logic [1:0][SYMV_W-1:0] p3_abs_re_r;
  logic [1:0][SYMV_W-1:0] p3_abs_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      p3_v_r <= 1'b0;
    end else begin
      p3_v_r <= p2_v_r;
    end
    p3_last_r <= p2_last_r;
    for (int k = 0; k < 2; k++) begin
      p3_plus_r[k] <= (p2_pat_r[k] == TERN_PLUS) ? p2_val_r[k] : '0;
      if (p2_pat_r[k] == TERN_MINUS) begin
        p3_minus_r[k].re <= -p2_val_r[k].re;
        p3_minus_r[k].im <= -p2_val_r[k].im;
      end else begin
        p3_minus_r[k] <= '0;
      end
      p3_is_plus_r[k]  <= (p2_class_r[k] == TERN_PLUS);
      p3_is_minus_r[k] <= (p2_class_r[k] == TERN_MINUS);
      p3_val_r[k]    <= p2_val_r[k];
      p3_abs_re_r[k] <= abs_value(p2_val_r[k].re);
      p3_abs_im_r[k] <= abs_value(p2_val_r[k].im);
    end
  end

  // pair sums and max, min
  logic p4_v_r;
  logic p4_last_r;
  sum_cplx_t p4_plus_r;
  sum_cplx_t p4_minus_r;
  sum_cplx_t p4_val_r;
  logic [1:0] p4_plus_cnt_r;
  logic [1:0] p4_minus_cnt_r;
  logic [1:0][SYMV_W-1:0] p4_max_r;
  logic [1:0][SYMV_W-1:0] p4_min_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      p4_v_r <= 1'b0;
    end else begin
      p4_v_r <= p3_v_r;
    end
    p4_last_r    <= p3_last_r;
    p4_plus_r.re   <= SUM_W'(p3_plus_r[0].re) + SUM_W'(p3_plus_r[1].re);
    p4_plus_r.im   <= SUM_W'(p3_plus_r[0].im) + SUM_W'(p3_plus_r[1].im);
    p4_minus_r.re  <= SUM_W'(p3_minus_r[0].re) + SUM_W'(p3_minus_r[1].re);
    p4_minus_r.im  <= SUM_W'(p3_minus_r[0].im) + SUM_W'(p3_minus_r[1].im);
    p4_plus_cnt_r  <= 2'(p3_is_plus_r[0]) + 2'(p3_is_plus_r[1]);
    p4_minus_cnt_r <= 2'(p3_is_minus_r[0]) + 2'(p3_is_minus_r[1]);
    p4_val_r.re    <= SUM_W'(p3_val_r[0].re) + SUM_W'(p3_val_r[1].re);
    p4_val_r.im    <= SUM_W'(p3_val_r[0].im) + SUM_W'(p3_val_r[1].im);
    for (int k = 0; k < 2; k++) begin
      if (p3_abs_re_r[k] >= p3_abs_im_r[k]) begin
        p4_max_r[k] <= p3_abs_re_r[k];
        p4_min_r[k] <= p3_abs_im_r[k];
      end else begin
        p4_max_r[k] <= p3_abs_im_r[k];
        p4_min_r[k] <= p3_abs_re_r[k];
      end
    end
  end

  // class sums, class sizes and window sum
  sum_cplx_t plus_r;
  sum_cplx_t minus_r;
  sum_cplx_t wsum_r;
  logic [CNT_W-1:0] plus_cnt_r;
  logic [CNT_W-1:0] minus_cnt_r;
  logic [SUM_W-1:0] mag_sum_r;

  always_ff @(posedge i_clk) begin
    if (i_sym.valid) begin
      plus_r      <= '0;
      minus_r     <= '0;
      wsum_r      <= '0;
      plus_cnt_r  <= '0;
      minus_cnt_r <= '0;
    end else if (p4_v_r) begin
      plus_r.re   <= plus_r.re + p4_plus_r.re;
      plus_r.im   <= plus_r.im + p4_plus_r.im;
      minus_r.re  <= minus_r.re + p4_minus_r.re;
      minus_r.im  <= minus_r.im + p4_minus_r.im;
      wsum_r.re   <= wsum_r.re + p4_val_r.re;
      wsum_r.im   <= wsum_r.im + p4_val_r.im;
      plus_cnt_r  <= plus_cnt_r + CNT_W'(p4_plus_cnt_r);
      minus_cnt_r <= minus_cnt_r + CNT_W'(p4_minus_cnt_r);
    end
  end

  // magnitude max(x, x - x/8 + y/2), with x and y the larger and smaller part
  localparam int MAG_STAGES = 4;

  logic [MAG_STAGES-1:0] mag_v_r;
  logic [MAG_STAGES-1:0] mag_last_r;
  logic [1:0][SYMV_W-1:0] p5_max_r;
  logic [1:0][SYMV_W-1:0] p5_scaled_r;
  logic [1:0][SYMV_W-1:0] p5_half_r;
  logic [1:0][SYMV_W-1:0] p6_max_r;
  logic [1:0][SYMV_W-1:0] p6_blend_r;
  logic [1:0][SYMV_W-1:0] p7_mag_r;
  logic [SYMV_W:0] p8_mag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      mag_v_r <= '0;
    end else begin
      mag_v_r <= {mag_v_r[MAG_STAGES-2:0], p4_v_r};
    end
    mag_last_r <= {mag_last_r[MAG_STAGES-2:0], p4_last_r};

    for (int k = 0; k < 2; k++) begin
      p5_max_r[k]    <= p4_max_r[k];
      p5_scaled_r[k] <= p4_max_r[k] - (p4_max_r[k] >> 3);
      p5_half_r[k]   <= p4_min_r[k] >> 1;

      p6_max_r[k]   <= p5_max_r[k];
      p6_blend_r[k] <= p5_scaled_r[k] + p5_half_r[k];

      p7_mag_r[k] <= (p6_blend_r[k] > p6_max_r[k]) ? p6_blend_r[k] : p6_max_r[k];
    end

    p8_mag_r <= {1'b0, p7_mag_r[0]} + {1'b0, p7_mag_r[1]};
  end

  always_ff @(posedge i_clk) begin
    if (i_sym.valid) begin
      mag_sum_r <= '0;
    end else if (mag_v_r[MAG_STAGES-1]) begin
      mag_sum_r <= mag_sum_r + SUM_W'(p8_mag_r);
    end
  end

  // decision pipeline
  localparam int DEC_STAGES = 13;

  logic [DEC_STAGES-1:0] dec_v_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      dec_v_r <= '0;
    end else begin
      dec_v_r <= {dec_v_r[DEC_STAGES-2:0], mag_v_r[MAG_STAGES-1] && mag_last_r[MAG_STAGES-1]};
    end
  end

  localparam int LHSN_W = LHS_W + CNT_W + 1;
  localparam int TM_W = 8 + NORM_W - 1;
  localparam int TM_LO_W = NORM_W;
  localparam int RHS_LO_W = 15;
  localparam int RHSN_W = RHS_W + CNT_W;
  localparam int SUM_SHIFT = 8;
  localparam int CLASS_SHIFT = 9;
  localparam int SMALL_CLASS = 3;

  // reference, low half
  logic [TOT_LO_W:0] e2_ref_lo_re_r;
  logic [TOT_LO_W:0] e2_ref_lo_im_r;
  logic [TOT_HI_W-1:0] e2_tot_hi_re_r;
  logic [TOT_HI_W-1:0] e2_tot_hi_im_r;
  logic [SUM_W-TOT_LO_W-1:0] e2_wsum_hi_re_r;
  logic [SUM_W-TOT_LO_W-1:0] e2_wsum_hi_im_r;
  logic [SHIFT_W-1:0] e2_shift_r;
  sum_cplx_t e2_plus_r;
  sum_cplx_t e2_minus_r;
  logic [SUM_W-1:0] e2_mag_r;
  logic [CNT_W-1:0] e2_plus_cnt_r;
  logic [CNT_W-1:0] e2_minus_cnt_r;
  logic [CNT_W-1:0] e2_cnt_r;
  logic e2_plus_small_r;
  logic e2_minus_small_r;

  always_ff @(posedge i_clk) begin
    e2_ref_lo_re_r   <= {1'b0, tot_lo_re_r} - {1'b0, wsum_r.re[TOT_LO_W-1:0]};
    e2_ref_lo_im_r   <= {1'b0, tot_lo_im_r} - {1'b0, wsum_r.im[TOT_LO_W-1:0]};
    e2_tot_hi_re_r   <= tot_hi_re_r;
    e2_tot_hi_im_r   <= tot_hi_im_r;
    e2_wsum_hi_re_r  <= wsum_r.re[SUM_W-1:TOT_LO_W];
    e2_wsum_hi_im_r  <= wsum_r.im[SUM_W-1:TOT_LO_W];
    e2_shift_r       <= norm_shift(TOT_W'(mag_sum_r));
    e2_plus_r        <= plus_r;
    e2_minus_r       <= minus_r;
    e2_mag_r         <= mag_sum_r;
    e2_plus_cnt_r    <= plus_cnt_r;
    e2_minus_cnt_r   <= minus_cnt_r;
    e2_cnt_r         <= plus_cnt_r + minus_cnt_r;
    e2_plus_small_r  <= (plus_cnt_r < CNT_W'(SMALL_CLASS));
    e2_minus_small_r <= (minus_cnt_r < CNT_W'(SMALL_CLASS));
  end

  // reference, high half, and window scaling
  tot_cplx_t e3_ref_r;
  norm_cplx_t e3_plus_r;
  norm_cplx_t e3_minus_r;
  logic [NORM_W-2:0] e3_mag_r;

  always_ff @(posedge i_clk) begin
    e3_ref_r.re <= {
      e2_tot_hi_re_r - TOT_HI_W'(signed'(e2_wsum_hi_re_r)) - TOT_HI_W'(e2_ref_lo_re_r[TOT_LO_W]),
      e2_ref_lo_re_r[TOT_LO_W-1:0]
    };
    e3_ref_r.im <= {
      e2_tot_hi_im_r - TOT_HI_W'(signed'(e2_wsum_hi_im_r)) - TOT_HI_W'(e2_ref_lo_im_r[TOT_LO_W]),
      e2_ref_lo_im_r[TOT_LO_W-1:0]
    };
    e3_plus_r.re  <= NORM_W'(e2_plus_r.re >>> e2_shift_r);
    e3_plus_r.im  <= NORM_W'(e2_plus_r.im >>> e2_shift_r);
    e3_minus_r.re <= NORM_W'(e2_minus_r.re >>> e2_shift_r);
    e3_minus_r.im <= NORM_W'(e2_minus_r.im >>> e2_shift_r);
    e3_mag_r      <= (NORM_W - 1)'(e2_mag_r >> e2_shift_r);
  end

  // reference scaling, threshold times magnitude sum
  tot_cplx_t e4_ref_r;
  logic [SHIFT_W-1:0] e4_shift_r;
  norm_cplx_t e4_plus_r;
  norm_cplx_t e4_minus_r;
  logic [TM_W-1:0] e4_tm_r;

  always_ff @(posedge i_clk) begin
    logic [TOT_W-1:0] ones_re;
    logic [TOT_W-1:0] ones_im;
    ones_re = e3_ref_r.re ^ {TOT_W{e3_ref_r.re[TOT_W-1]}};
    ones_im = e3_ref_r.im ^ {TOT_W{e3_ref_r.im[TOT_W-1]}};
    e4_shift_r <= norm_shift(ones_re | ones_im);
    e4_ref_r   <= e3_ref_r;
    e4_plus_r  <= e3_plus_r;
    e4_minus_r <= e3_minus_r;
    e4_tm_r    <= i_sfd_thr * e3_mag_r;
  end

  norm_cplx_t e5_ref_r;
  norm_cplx_t e5_plus_r;
  norm_cplx_t e5_minus_r;
  logic [TM_W-1:0] e5_tm_r;

  always_ff @(posedge i_clk) begin
    e5_ref_r.re <= NORM_W'(e4_ref_r.re >>> e4_shift_r);
    e5_ref_r.im <= NORM_W'(e4_ref_r.im >>> e4_shift_r);
    e5_plus_r   <= e4_plus_r;
    e5_minus_r  <= e4_minus_r;
    e5_tm_r     <= e4_tm_r;
  end

  // projections on the reference
  logic signed [PROD_W-1:0] e6_plus_re_r;
  logic signed [PROD_W-1:0] e6_plus_im_r;
  logic signed [PROD_W-1:0] e6_minus_re_r;
  logic signed [PROD_W-1:0] e6_minus_im_r;
  logic [NORM_W-1:0] e6_abs_re_r;
  logic [NORM_W-1:0] e6_abs_im_r;
  logic [TM_W-1:0] e6_tm_r;

  always_ff @(posedge i_clk) begin
    e6_plus_re_r  <= e5_plus_r.re * e5_ref_r.re;
    e6_plus_im_r  <= e5_plus_r.im * e5_ref_r.im;
    e6_minus_re_r <= e5_minus_r.re * e5_ref_r.re;
    e6_minus_im_r <= e5_minus_r.im * e5_ref_r.im;
    e6_abs_re_r   <= e5_ref_r.re[NORM_W-1] ? NORM_W'(-e5_ref_r.re) : NORM_W'(e5_ref_r.re);
    e6_abs_im_r   <= e5_ref_r.im[NORM_W-1] ? NORM_W'(-e5_ref_r.im) : NORM_W'(e5_ref_r.im);
    e6_tm_r       <= e5_tm_r;
  end

  logic signed [LHS_W-1:0] e7_lhs_plus_r;
  logic signed [LHS_W-1:0] e7_lhs_minus_r;
  logic [NORM_W-1:0] e7_max_r;
  logic [NORM_W-1:0] e7_min_r;
  logic [TM_W-1:0] e7_tm_r;

  always_ff @(posedge i_clk) begin
    e7_lhs_plus_r  <= LHS_W'(e6_plus_re_r) + LHS_W'(e6_plus_im_r);
    e7_lhs_minus_r <= LHS_W'(e6_minus_re_r) + LHS_W'(e6_minus_im_r);
    if (e6_abs_re_r >= e6_abs_im_r) begin
      e7_max_r <= e6_abs_re_r;
      e7_min_r <= e6_abs_im_r;
    end else begin
      e7_max_r <= e6_abs_im_r;
      e7_min_r <= e6_abs_re_r;
    end
    e7_tm_r <= e6_tm_r;
  end

  // projections times the number of nonzero elements, in halves
  // the class sizes are read from stage 2 here and below, because they only change in the next
  // pass, which starts after the decision
  localparam int HI_W = LHS_W - NORM_W;

  logic signed [HI_W+CNT_W:0] e8_plus_hi_r;
  logic [NORM_W+CNT_W-1:0] e8_plus_lo_r;
  logic signed [HI_W+CNT_W:0] e8_minus_hi_r;
  logic [NORM_W+CNT_W-1:0] e8_minus_lo_r;
  logic [NORM_W:0] e8_lhs_lo_r;
  logic signed [HI_W-1:0] e8_plus_top_r;
  logic signed [HI_W-1:0] e8_minus_top_r;
  logic [NORM_W-1:0] e8_max_r;
  logic [NORM_W:0] e8_blend_r;
  logic [TM_W-1:0] e8_tm_r;

  always_ff @(posedge i_clk) begin
    logic signed [CNT_W:0] count;
    count = signed'({1'b0, e2_cnt_r});
    e8_plus_hi_r  <= signed'(e7_lhs_plus_r[LHS_W-1:NORM_W]) * count;
    e8_plus_lo_r  <= e7_lhs_plus_r[NORM_W-1:0] * e2_cnt_r;
    e8_minus_hi_r <= signed'(e7_lhs_minus_r[LHS_W-1:NORM_W]) * count;
    e8_minus_lo_r <= e7_lhs_minus_r[NORM_W-1:0] * e2_cnt_r;
    e8_lhs_lo_r    <= {1'b0, e7_lhs_plus_r[NORM_W-1:0]} + {1'b0, e7_lhs_minus_r[NORM_W-1:0]};
    e8_plus_top_r  <= e7_lhs_plus_r[LHS_W-1:NORM_W];
    e8_minus_top_r <= e7_lhs_minus_r[LHS_W-1:NORM_W];
    e8_max_r       <= e7_max_r;
    e8_blend_r     <= (NORM_W + 1)'(e7_max_r) - (NORM_W + 1)'(e7_max_r >> 3) + (NORM_W + 1)'(e7_min_r >> 1);
    e8_tm_r        <= e7_tm_r;
  end

  logic signed [LHSN_W-1:0] e9_lhs_plus_r;
  logic signed [LHSN_W-1:0] e9_lhs_minus_r;
  logic signed [LHS_W:0] e9_lhs_r;
  logic [NORM_W-1:0] e9_ref_mag_r;
  logic [TM_W-1:0] e9_tm_r;

  always_ff @(posedge i_clk) begin
    e9_lhs_plus_r <= {
      e8_plus_hi_r + (HI_W + CNT_W + 1)'(e8_plus_lo_r[NORM_W+CNT_W-1:NORM_W]),
      e8_plus_lo_r[NORM_W-1:0]
    };
    e9_lhs_minus_r <= {
      e8_minus_hi_r + (HI_W + CNT_W + 1)'(e8_minus_lo_r[NORM_W+CNT_W-1:NORM_W]),
      e8_minus_lo_r[NORM_W-1:0]
    };
    e9_lhs_r <= {
      (HI_W + 1)'(e8_plus_top_r) + (HI_W + 1)'(e8_minus_top_r) + (HI_W + 1)'(e8_lhs_lo_r[NORM_W]),
      e8_lhs_lo_r[NORM_W-1:0]
    };
    e9_ref_mag_r <= (e8_blend_r > (NORM_W + 1)'(e8_max_r)) ? NORM_W'(e8_blend_r) : e8_max_r;
    e9_tm_r      <= e8_tm_r;
  end

  // threshold product, in halves
  logic signed [LHSN_W-1:0] e10_lhs_plus_r;
  logic signed [LHSN_W-1:0] e10_lhs_minus_r;
  logic signed [LHS_W:0] e10_lhs_r;
  logic [TM_W-TM_LO_W+NORM_W-1:0] e10_rhs_hi_r;
  logic [TM_LO_W+NORM_W-1:0] e10_rhs_lo_r;

  always_ff @(posedge i_clk) begin
    e10_lhs_plus_r  <= e9_lhs_plus_r;
    e10_lhs_minus_r <= e9_lhs_minus_r;
    e10_lhs_r       <= e9_lhs_r;
    e10_rhs_hi_r    <= e9_tm_r[TM_W-1:TM_LO_W] * e9_ref_mag_r;
    e10_rhs_lo_r    <= e9_tm_r[TM_LO_W-1:0] * e9_ref_mag_r;
  end

  logic signed [LHSN_W-1:0] e11_lhs_plus_r;
  logic signed [LHSN_W-1:0] e11_lhs_minus_r;
  logic signed [LHS_W:0] e11_lhs_r;
  logic [RHS_W-1:0] e11_rhs_r;
  logic [RHS_W:0] rhs_full;

  assign rhs_full = {
    (RHS_W - TM_LO_W + 1)'(e10_rhs_hi_r) + (RHS_W - TM_LO_W + 1)'(e10_rhs_lo_r[TM_LO_W+NORM_W-1:TM_LO_W]),
    e10_rhs_lo_r[TM_LO_W-1:0]
  };

  always_ff @(posedge i_clk) begin
    e11_lhs_plus_r  <= e10_lhs_plus_r;
    e11_lhs_minus_r <= e10_lhs_minus_r;
    e11_lhs_r       <= e10_lhs_r;
    e11_rhs_r       <= rhs_full[RHS_W-1:0];
  end

  // threshold times the class sizes, in halves
  logic signed [LHSN_W-1:0] e12_lhs_plus_r;
  logic signed [LHSN_W-1:0] e12_lhs_minus_r;
  logic signed [LHS_W:0] e12_lhs_r;
  logic [RHS_W-SUM_SHIFT-1:0] e12_rhs_r;
  logic [RHS_W-RHS_LO_W+CNT_W-1:0] e12_plus_hi_r;
  logic [RHS_LO_W+CNT_W-CLASS_SHIFT-1:0] e12_plus_lo_r;
  logic [RHS_W-RHS_LO_W+CNT_W-1:0] e12_minus_hi_r;
  logic [RHS_LO_W+CNT_W-CLASS_SHIFT-1:0] e12_minus_lo_r;

  always_ff @(posedge i_clk) begin
    // verilator lint_off UNUSEDSIGNAL
    // the low bits lie below the compared part of the limit
    logic [RHS_LO_W+CNT_W-1:0] plus_lo;
    logic [RHS_LO_W+CNT_W-1:0] minus_lo;
    // verilator lint_on UNUSEDSIGNAL
    plus_lo  = e11_rhs_r[RHS_LO_W-1:0] * e2_plus_cnt_r;
    minus_lo = e11_rhs_r[RHS_LO_W-1:0] * e2_minus_cnt_r;
    e12_lhs_plus_r  <= e11_lhs_plus_r;
    e12_lhs_minus_r <= e11_lhs_minus_r;
    e12_lhs_r       <= e11_lhs_r;
    e12_rhs_r       <= e11_rhs_r[RHS_W-1:SUM_SHIFT];
    e12_plus_hi_r   <= e11_rhs_r[RHS_W-1:RHS_LO_W] * e2_plus_cnt_r;
    e12_plus_lo_r   <= plus_lo[RHS_LO_W+CNT_W-1:CLASS_SHIFT];
    e12_minus_hi_r  <= e11_rhs_r[RHS_W-1:RHS_LO_W] * e2_minus_cnt_r;
    e12_minus_lo_r  <= minus_lo[RHS_LO_W+CNT_W-1:CLASS_SHIFT];
  end

  logic signed [LHSN_W-1:0] e13_lhs_plus_r;
  logic signed [LHSN_W-1:0] e13_lhs_minus_r;
  logic signed [LHS_W:0] e13_lhs_r;
  logic [RHS_W-SUM_SHIFT-1:0] e13_rhs_r;
  logic [RHSN_W-CLASS_SHIFT-1:0] e13_rhs_plus_r;
  logic [RHSN_W-CLASS_SHIFT-1:0] e13_rhs_minus_r;

  always_ff @(posedge i_clk) begin
    e13_lhs_plus_r  <= e12_lhs_plus_r;
    e13_lhs_minus_r <= e12_lhs_minus_r;
    e13_lhs_r       <= e12_lhs_r;
    e13_rhs_r       <= e12_rhs_r;
    e13_rhs_plus_r  <= {
      e12_plus_hi_r
          + (RHS_W - RHS_LO_W + CNT_W)'(e12_plus_lo_r[RHS_LO_W+CNT_W-CLASS_SHIFT-1:RHS_LO_W-CLASS_SHIFT]),
      e12_plus_lo_r[RHS_LO_W-CLASS_SHIFT-1:0]
    };
    e13_rhs_minus_r <= {
      e12_minus_hi_r
          + (RHS_W - RHS_LO_W + CNT_W)'(e12_minus_lo_r[RHS_LO_W+CNT_W-CLASS_SHIFT-1:RHS_LO_W-CLASS_SHIFT]),
      e12_minus_lo_r[RHS_LO_W-CLASS_SHIFT-1:0]
    };
  end

  // comparisons, a class without elements passes and one of one or two elements needs the sign only
  logic signed [CMP_W-1:0] lhs_scaled;
  logic signed [CMP_W-1:0] rhs_wide;
  logic signed [CMP_W-1:0] plus_scaled;
  logic signed [CMP_W-1:0] minus_scaled;
  logic signed [CMP_W-1:0] plus_limit;
  logic signed [CMP_W-1:0] minus_limit;
  logic plus_pass;
  logic minus_pass;
  logic match;

  // an integer times 2^k exceeds a limit exactly when it exceeds the limit shifted down by k bits,
  // so the low bits of the limits are dropped instead of scaling the products
  assign lhs_scaled   = CMP_W'(e13_lhs_r);
  assign rhs_wide     = CMP_W'(e13_rhs_r);
  assign plus_scaled  = CMP_W'(e13_lhs_plus_r);
  assign minus_scaled = CMP_W'(e13_lhs_minus_r);
  assign plus_limit   = e2_plus_small_r ? '0 : CMP_W'(e13_rhs_plus_r);
  assign minus_limit  = e2_minus_small_r ? '0 : CMP_W'(e13_rhs_minus_r);
  assign plus_pass    = (e2_plus_cnt_r == '0) || (plus_scaled > plus_limit);
  assign minus_pass   = (e2_minus_cnt_r == '0) || (minus_scaled > minus_limit);
  assign match        = (lhs_scaled > rhs_wide) && plus_pass && minus_pass;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_match   <= 1'b0;
      o_timeout <= 1'b0;
    end else begin
      o_match   <= dec_v_r[DEC_STAGES-1] && match;
      o_timeout <= dec_v_r[DEC_STAGES-1] && !match && (count_r >= COUNT_W'(i_sfd_timeout));
    end
    if (dec_v_r[DEC_STAGES-1] && match) begin
      o_rmarker <= last_start_r + SIDX_W'(i_sym_smp);
    end
  end

`ifndef SYNTHESIS
  property p_symbol_spacing;
    @(posedge i_clk) disable iff (!i_rst_n) i_sym.valid |-> !(pass_busy_r || (dec_v_r != '0));
  endproperty
  property p_single_outcome;
    @(posedge i_clk) disable iff (!i_rst_n) !(o_match && o_timeout);
  endproperty
  property p_scaled_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      dec_v_r[1] |-> ((e2_mag_r >> e2_shift_r) < SUM_W'(2 ** (NORM_W - 1)));
  endproperty
  a_symbol_spacing :
  assert property (p_symbol_spacing);
  a_single_outcome :
  assert property (p_single_outcome);
  property p_sizes_steady;
    @(posedge i_clk) disable iff (!i_rst_n) (dec_v_r != '0) |-> $stable({plus_cnt_r, minus_cnt_r});
  endproperty
  property p_sizes_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      dec_v_r[1] |-> ((e2_cnt_r <= CNT_W'(i_sfd_len)) && (e2_plus_cnt_r <= e2_cnt_r));
  endproperty
  property p_rhs_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) dec_v_r[9] |-> !rhs_full[RHS_W];
  endproperty
  a_scaled_in_range :
  assert property (p_scaled_in_range);
  a_sizes_steady :
  assert property (p_sizes_steady);
  a_sizes_in_range :
  assert property (p_sizes_in_range);
  a_rhs_in_range :
  assert property (p_rhs_in_range);
`endif

endmodule
