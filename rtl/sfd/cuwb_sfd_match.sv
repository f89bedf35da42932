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
  localparam int SCALE_W = 2 * NORM_W - 1;
  localparam int RHS_W = 31;
  localparam int CMP_W = LHS_W + 9;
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
      p1_depth_r[k] <= depth[SLOT_W-1:0];
      p1_slot_r[k]  <= slot[SLOT_W-1:0];
    end
  end

  // history and pattern fetch
  logic p2_v_r;
  logic p2_last_r;
  symv_cplx_t [1:0] p2_val_r;
  tern_t [1:0] p2_pat_r;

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
    end
  end

  // pattern sign and magnitudes
  logic p3_v_r;
  logic p3_last_r;
  symv_cplx_t [1:0] p3_corr_r;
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
      case (p2_pat_r[k])
        TERN_PLUS: p3_corr_r[k] <= p2_val_r[k];
        TERN_MINUS: begin
          p3_corr_r[k].re <= -p2_val_r[k].re;
          p3_corr_r[k].im <= -p2_val_r[k].im;
        end
        default:   p3_corr_r[k] <= '0;
      endcase
      p3_val_r[k]    <= p2_val_r[k];
      p3_abs_re_r[k] <= abs_value(p2_val_r[k].re);
      p3_abs_im_r[k] <= abs_value(p2_val_r[k].im);
    end
  end

  // pair sums and max, min
  logic p4_v_r;
  logic p4_last_r;
  sum_cplx_t p4_corr_r;
  sum_cplx_t p4_val_r;
  logic [1:0][SYMV_W-1:0] p4_max_r;
  logic [1:0][SYMV_W-1:0] p4_min_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      p4_v_r <= 1'b0;
    end else begin
      p4_v_r <= p3_v_r;
    end
    p4_last_r    <= p3_last_r;
    p4_corr_r.re <= SUM_W'(p3_corr_r[0].re) + SUM_W'(p3_corr_r[1].re);
    p4_corr_r.im <= SUM_W'(p3_corr_r[0].im) + SUM_W'(p3_corr_r[1].im);
    p4_val_r.re  <= SUM_W'(p3_val_r[0].re) + SUM_W'(p3_val_r[1].re);
    p4_val_r.im  <= SUM_W'(p3_val_r[0].im) + SUM_W'(p3_val_r[1].im);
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

  // correlation and window sums
  sum_cplx_t corr_r;
  sum_cplx_t wsum_r;
  logic [SUM_W-1:0] mag_sum_r;

  always_ff @(posedge i_clk) begin
    if (i_sym.valid) begin
      corr_r <= '0;
      wsum_r <= '0;
    end else if (p4_v_r) begin
      corr_r.re <= corr_r.re + p4_corr_r.re;
      corr_r.im <= corr_r.im + p4_corr_r.im;
      wsum_r.re <= wsum_r.re + p4_val_r.re;
      wsum_r.im <= wsum_r.im + p4_val_r.im;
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

  // reference, low half
  logic [TOT_LO_W:0] e2_ref_lo_re_r;
  logic [TOT_LO_W:0] e2_ref_lo_im_r;
  logic [TOT_HI_W-1:0] e2_tot_hi_re_r;
  logic [TOT_HI_W-1:0] e2_tot_hi_im_r;
  logic [SUM_W-TOT_LO_W-1:0] e2_wsum_hi_re_r;
  logic [SUM_W-TOT_LO_W-1:0] e2_wsum_hi_im_r;
  logic [SHIFT_W-1:0] e2_shift_r;
  sum_cplx_t e2_corr_r;
  logic [SUM_W-1:0] e2_mag_r;

  always_ff @(posedge i_clk) begin
    e2_ref_lo_re_r  <= {1'b0, tot_lo_re_r} - {1'b0, wsum_r.re[TOT_LO_W-1:0]};
    e2_ref_lo_im_r  <= {1'b0, tot_lo_im_r} - {1'b0, wsum_r.im[TOT_LO_W-1:0]};
    e2_tot_hi_re_r  <= tot_hi_re_r;
    e2_tot_hi_im_r  <= tot_hi_im_r;
    e2_wsum_hi_re_r <= wsum_r.re[SUM_W-1:TOT_LO_W];
    e2_wsum_hi_im_r <= wsum_r.im[SUM_W-1:TOT_LO_W];
    e2_shift_r      <= norm_shift(TOT_W'(mag_sum_r));
    e2_corr_r       <= corr_r;
    e2_mag_r        <= mag_sum_r;
  end

  // reference, high half, and window scaling
  tot_cplx_t e3_ref_r;
  norm_cplx_t e3_corr_r;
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
    e3_corr_r.re <= NORM_W'(e2_corr_r.re >>> e2_shift_r);
    e3_corr_r.im <= NORM_W'(e2_corr_r.im >>> e2_shift_r);
    e3_mag_r <= (NORM_W - 1)'(e2_mag_r >> e2_shift_r);
  end

  // reference scaling
  tot_cplx_t e4_ref_r;
  logic [SHIFT_W-1:0] e4_shift_r;
  norm_cplx_t e4_corr_r;
  logic [NORM_W-2:0] e4_mag_r;

  always_ff @(posedge i_clk) begin
    logic [TOT_W-1:0] ones_re;
    logic [TOT_W-1:0] ones_im;
    ones_re = e3_ref_r.re ^ {TOT_W{e3_ref_r.re[TOT_W-1]}};
    ones_im = e3_ref_r.im ^ {TOT_W{e3_ref_r.im[TOT_W-1]}};
    e4_shift_r <= norm_shift(ones_re | ones_im);
    e4_ref_r   <= e3_ref_r;
    e4_corr_r  <= e3_corr_r;
    e4_mag_r   <= e3_mag_r;
  end

  norm_cplx_t e5_ref_r;
  norm_cplx_t e5_corr_r;
  logic [NORM_W-2:0] e5_mag_r;

  always_ff @(posedge i_clk) begin
    e5_ref_r.re <= NORM_W'(e4_ref_r.re >>> e4_shift_r);
    e5_ref_r.im <= NORM_W'(e4_ref_r.im >>> e4_shift_r);
    e5_corr_r   <= e4_corr_r;
    e5_mag_r    <= e4_mag_r;
  end

  // projection on the reference
  logic signed [PROD_W-1:0] e6_prod_re_r;
  logic signed [PROD_W-1:0] e6_prod_im_r;
  logic [NORM_W-1:0] e6_abs_re_r;
  logic [NORM_W-1:0] e6_abs_im_r;
  logic [NORM_W-2:0] e6_mag_r;

  always_ff @(posedge i_clk) begin
    e6_prod_re_r <= e5_corr_r.re * e5_ref_r.re;
    e6_prod_im_r <= e5_corr_r.im * e5_ref_r.im;
    e6_abs_re_r  <= e5_ref_r.re[NORM_W-1] ? NORM_W'(-e5_ref_r.re) : NORM_W'(e5_ref_r.re);
    e6_abs_im_r  <= e5_ref_r.im[NORM_W-1] ? NORM_W'(-e5_ref_r.im) : NORM_W'(e5_ref_r.im);
    e6_mag_r     <= e5_mag_r;
  end

  logic signed [LHS_W-1:0] e7_lhs_r;
  logic [NORM_W-1:0] e7_max_r;
  logic [NORM_W-1:0] e7_min_r;
  logic [NORM_W-2:0] e7_mag_r;

  always_ff @(posedge i_clk) begin
    e7_lhs_r <= LHS_W'(e6_prod_re_r) + LHS_W'(e6_prod_im_r);
    if (e6_abs_re_r >= e6_abs_im_r) begin
      e7_max_r <= e6_abs_re_r;
      e7_min_r <= e6_abs_im_r;
    end else begin
      e7_max_r <= e6_abs_im_r;
      e7_min_r <= e6_abs_re_r;
    end
    e7_mag_r <= e6_mag_r;
  end

  logic signed [LHS_W-1:0] e8_lhs_r;
  logic [NORM_W-1:0] e8_max_r;
  logic [NORM_W-1:0] e8_scaled_r;
  logic [NORM_W-1:0] e8_half_r;
  logic [NORM_W-2:0] e8_mag_r;

  always_ff @(posedge i_clk) begin
    e8_lhs_r    <= e7_lhs_r;
    e8_max_r    <= e7_max_r;
    e8_scaled_r <= e7_max_r - (e7_max_r >> 3);
    e8_half_r   <= e7_min_r >> 1;
    e8_mag_r    <= e7_mag_r;
  end

  logic signed [LHS_W-1:0] e9_lhs_r;
  logic [NORM_W-1:0] e9_max_r;
  logic [NORM_W-1:0] e9_blend_r;
  logic [NORM_W-2:0] e9_mag_r;

  always_ff @(posedge i_clk) begin
    e9_lhs_r   <= e8_lhs_r;
    e9_max_r   <= e8_max_r;
    e9_blend_r <= e8_scaled_r + e8_half_r;
    e9_mag_r   <= e8_mag_r;
  end

  logic signed [LHS_W-1:0] e10_lhs_r;
  logic [NORM_W-1:0] e10_ref_mag_r;
  logic [NORM_W-2:0] e10_mag_r;

  always_ff @(posedge i_clk) begin
    e10_lhs_r     <= e9_lhs_r;
    e10_ref_mag_r <= (e9_blend_r > e9_max_r) ? e9_blend_r : e9_max_r;
    e10_mag_r     <= e9_mag_r;
  end

  // threshold product
  logic signed [LHS_W-1:0] e11_lhs_r;
  logic [SCALE_W-1:0] e11_norm_r;

  always_ff @(posedge i_clk) begin
    e11_lhs_r  <= e10_lhs_r;
    e11_norm_r <= e10_mag_r * e10_ref_mag_r;
  end

  logic signed [LHS_W-1:0] e12_lhs_r;
  logic [SCALE_W-NORM_W+7:0] e12_thr_hi_r;
  logic [NORM_W+7:0] e12_thr_lo_r;

  always_ff @(posedge i_clk) begin
    e12_lhs_r    <= e11_lhs_r;
    e12_thr_hi_r <= i_sfd_thr * e11_norm_r[SCALE_W-1:NORM_W];
    e12_thr_lo_r <= i_sfd_thr * e11_norm_r[NORM_W-1:0];
  end

  logic signed [LHS_W-1:0] e13_lhs_r;
  logic [RHS_W-1:0] e13_rhs_r;

  always_ff @(posedge i_clk) begin
    e13_lhs_r <= e12_lhs_r;
    e13_rhs_r <= {
      e12_thr_hi_r + (SCALE_W - NORM_W + 8)'(e12_thr_lo_r[NORM_W+7:NORM_W]),
      e12_thr_lo_r[NORM_W-1:0]
    };
  end

  // comparison
  logic signed [CMP_W-1:0] lhs_scaled;
  logic signed [CMP_W-1:0] rhs_wide;
  logic match;

  assign lhs_scaled = CMP_W'(e13_lhs_r) <<< 8;
  assign rhs_wide   = CMP_W'(e13_rhs_r);
  assign match      = lhs_scaled > rhs_wide;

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
  a_scaled_in_range :
  assert property (p_scaled_in_range);
`endif

endmodule
