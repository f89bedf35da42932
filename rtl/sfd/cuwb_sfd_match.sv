module cuwb_sfd_match
  import cuwb_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_flush,
    input  logic                           i_search,
    input  logic signed [       NCO_W-1:0] i_freq,
    input  sym_t                           i_sym,
    input  logic        [         LAG_W:0] i_sym_smp,
    input  logic        [   SFD_LEN_W-1:0] i_sfd_len,
    input  tern_t       [     SFD_MAX-1:0] i_sfd_pat,
    input  logic        [             7:0] i_sfd_thr,
    input  logic        [    SFD_TO_W-1:0] i_sfd_timeout,
    input  logic        [ LOSS_FRAC_W-1:0] i_loss_frac,
    input  logic        [LOSS_COUNT_W-1:0] i_loss_count,
    input  logic        [ REF_SHIFT_W-1:0] i_ref_shift,
    output logic                           o_match,
    output logic                           o_timeout,
    output logic                           o_loss,
    output logic        [      SIDX_W-1:0] o_rmarker
);

  localparam int SUM_W = 23;
  localparam int NORM_W = 12;
  localparam int PROD_W = 2 * NORM_W;
  localparam int LHS_W = PROD_W + 1;
  localparam int CNT_W = SFD_LEN_W;
  localparam int COUNT_W = SFD_TO_W + 1;
  localparam int SLOT_W = $clog2(SFD_MAX);
  localparam int STEP_W = SLOT_W - 1;
  localparam int SHIFT_W = 5;
  localparam int THR_W = 8;
  localparam int HALF_W = NORM_W;
  localparam int PART_W = THR_W + HALF_W;
  localparam int TE_W = 32;
  localparam int TE_HALF_W = TE_W / 2;
  localparam int TN_PART_W = TE_HALF_W + CNT_W;
  localparam int TN_W = TE_W + CNT_W;
  localparam int LIMIT_W = 30;
  localparam int LIMIT_HALF_W = LIMIT_W / 2;
  localparam int SUM_SHIFT = 8;
  localparam int CLASS_SHIFT = 9;
  localparam int SMALL_CLASS = 3;
  localparam int FILL_W = SFD_LEN_W;
  localparam int DELTA_W = NCO_W + 1;
  localparam int DELTA_HALF_W = NCO_W / 2;
  localparam int STEP_PROD_W = DELTA_HALF_W + LAG_W + 1;
  // a frequency step of 2^19 / 2^24 cycle per sample over a symbol of N samples is 1/32 turn
  localparam int STEP_TURN_SHIFT = 19;

  typedef struct packed {
    logic signed [SUM_W-1:0] re;
    logic signed [SUM_W-1:0] im;
  } sum_cplx_t;

  typedef struct packed {
    logic signed [NORM_W-1:0] re;
    logic signed [NORM_W-1:0] im;
  } norm_cplx_t;

  function automatic logic [SHIFT_W-1:0] norm_shift(input logic [SUM_W-1:0] value);
    logic [SHIFT_W-1:0] length;
    length = '0;
    for (int b = 0; b < SUM_W; b++) begin
      if (value[b]) begin
        length = SHIFT_W'(b + 1);
      end
    end
    norm_shift = (length > SHIFT_W'(NORM_W - 1)) ? length - SHIFT_W'(NORM_W - 1) : '0;
  endfunction

  function automatic logic [SUM_W-1:0] ones(input logic signed [SUM_W-1:0] value);
    ones = value ^ {SUM_W{value[SUM_W-1]}};
  endfunction

  logic [1:0] shift;

  assign shift = (i_ref_shift == '0) ? 2'd1 : i_ref_shift;

  // symbol history, newest first, of clipped values
  symv_cplx_t hist_r[SFD_MAX];
  symv_cplx_t sym_clipped;
  logic [COUNT_W-1:0] count_r;
  logic [SIDX_W-1:0] last_start_r;

  always_ff @(posedge i_clk) begin
    if (i_sym.valid) begin
      hist_r[0] <= sym_clipped;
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

  // Frequency step, pipelined, so a step in cycle t restarts the run from
  // cycle t + 4. The increment is registered before the subtract, because the
  // port arrives late in the cycle and hold repair lengthens it further; the
  // difference and its magnitude then share the second stage.
  logic signed [NCO_W-1:0] freq_r;
  logic signed [NCO_W-1:0] freq_prev_r;
  logic signed [DELTA_W-1:0] f1_up;
  logic [NCO_W-1:0] f1_down;
  logic f1_search_r;
  logic f2_search_r;
  logic [NCO_W-1:0] f2_delta_r;
  logic f3_search_r;
  logic [STEP_PROD_W-1:0] f3_lo_r;
  logic [STEP_PROD_W-1:0] f3_hi_r;
  logic restart_pending_r;
  logic restart;

  assign f1_up   = DELTA_W'(freq_r) - DELTA_W'(freq_prev_r);
  assign f1_down = NCO_W'(DELTA_W'(freq_prev_r) - DELTA_W'(freq_r));

  always_ff @(posedge i_clk) begin
    freq_r      <= i_freq;
    freq_prev_r <= freq_r;
    f2_delta_r  <= f1_up[DELTA_W-1] ? f1_down : NCO_W'(f1_up);
    f3_lo_r     <= f2_delta_r[DELTA_HALF_W-1:0] * i_sym_smp;
    f3_hi_r     <= f2_delta_r[NCO_W-1:DELTA_HALF_W] * i_sym_smp;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      f1_search_r       <= 1'b0;
      f2_search_r       <= 1'b0;
      f3_search_r       <= 1'b0;
      restart_pending_r <= 1'b0;
    end else begin
      f1_search_r <= i_search;
      f2_search_r <= f1_search_r;
      f3_search_r <= f2_search_r;
      if (f3_search_r && ((f3_hi_r + STEP_PROD_W'(f3_lo_r >> DELTA_HALF_W))
                          >= STEP_PROD_W'(2 ** (STEP_TURN_SHIFT - DELTA_HALF_W)))) begin
        restart_pending_r <= 1'b1;
      end else if (i_sym.valid) begin
        restart_pending_r <= 1'b0;
      end
    end
  end

  assign restart = i_sym.valid && restart_pending_r;

  // symbols of the current run, saturating
  logic [FILL_W-1:0] fill_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fill_r <= '0;
    end else if (restart) begin
      fill_r <= FILL_W'(1);
    end else if (i_sym.valid && (fill_r != '1)) begin
      fill_r <= fill_r + 1'b1;
    end
  end

  // preamble reference, fed with the symbol that leaves the window
  logic ref_enter;
  logic [SLOT_W-1:0] leave_slot;
  logic signed [SFD_REF_W-1:0] ref_re;
  logic signed [SFD_REF_W-1:0] ref_im;
  logic lost;
  logic settled;
  logic above_floor;

  assign leave_slot = SLOT_W'(i_sfd_len - 1'b1);
  assign ref_enter  = i_sym.valid && !restart_pending_r && (fill_r >= i_sfd_len);

  cuwb_sfd_ref u_ref (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_restart    (restart),
      .i_enter      (ref_enter),
      .i_value      (hist_r[leave_slot]),
      .i_loss_frac  (i_loss_frac),
      .i_loss_count (i_loss_count),
      .i_ref_shift  (i_ref_shift),
      .o_ref_re     (ref_re),
      .o_ref_im     (ref_im),
      .o_lost       (lost),
      .o_settled    (settled),
      .o_above_floor(above_floor)
  );

  // clip bound from the settled reference, two to four times the preamble amplitude
  localparam int CLIP_EXP_W = 5;
  localparam int CLIP_W = SFD_REF_W + 2;

  logic clip_on_r;
  logic [CLIP_EXP_W-1:0] clip_exp_r;

  always_ff @(posedge i_clk) begin
    logic [ SFD_REF_W-1:0] ones_re;
    logic [ SFD_REF_W-1:0] ones_im;
    logic [CLIP_EXP_W-1:0] length;
    logic [CLIP_EXP_W-1:0] shift_down;
    ones_re = ref_re ^ {SFD_REF_W{ref_re[SFD_REF_W-1]}};
    ones_im = ref_im ^ {SFD_REF_W{ref_im[SFD_REF_W-1]}};
    length  = '0;
    for (int b = 0; b < SFD_REF_W; b++) begin
      if (ones_re[b] || ones_im[b]) begin
        length = CLIP_EXP_W'(b + 1);
      end
    end
    shift_down = CLIP_EXP_W'(shift) - CLIP_EXP_W'(1);
    clip_on_r  <= settled;
    clip_exp_r <= (length > shift_down) ? length - shift_down : '0;
  end

  function automatic logic signed [SYMV_W-1:0] clip(input logic signed [SYMV_W-1:0] value,
                                                    input logic [CLIP_EXP_W-1:0] exponent);
    logic signed [CLIP_W-1:0] bound;
    bound = CLIP_W'(1) <<< exponent;
    if (CLIP_W'(value) > bound) begin
      clip = SYMV_W'(bound);
    end else if (CLIP_W'(value) < -bound) begin
      clip = SYMV_W'(-bound);
    end else begin
      clip = value;
    end
  endfunction

  always_comb begin
    sym_clipped = i_sym.val;
    if (clip_on_r && !restart_pending_r) begin
      sym_clipped.re = clip(i_sym.val.re, clip_exp_r);
      sym_clipped.im = clip(i_sym.val.im, clip_exp_r);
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
      p1_incl_r[k]   <= (slot < i_sfd_len) && (FILL_W'(depth) < fill_r);
      p1_in_len_r[k] <= (slot < i_sfd_len);
      p1_depth_r[k]  <= depth[SLOT_W-1:0];
      p1_slot_r[k]   <= slot[SLOT_W-1:0];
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
      p2_val_r[k]   <= p1_incl_r[k] ? hist_r[p1_depth_r[k]] : '0;
      p2_pat_r[k]   <= p1_incl_r[k] ? i_sfd_pat[p1_slot_r[k]] : TERN_ZERO;
      p2_class_r[k] <= p1_in_len_r[k] ? i_sfd_pat[p1_slot_r[k]] : TERN_ZERO;
    end
  end

  // class split
  logic p3_v_r;
  logic p3_last_r;
  symv_cplx_t [1:0] p3_plus_r;
  symv_cplx_t [1:0] p3_minus_r;
  logic [1:0] p3_is_plus_r;
  logic [1:0] p3_is_minus_r;
  symv_cplx_t [1:0] p3_val_r;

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
    end
  end

  // pair sums
  logic p4_v_r;
  logic p4_last_r;
  sum_cplx_t p4_plus_r;
  sum_cplx_t p4_minus_r;
  sum_cplx_t p4_val_r;
  logic [1:0] p4_plus_cnt_r;
  logic [1:0] p4_minus_cnt_r;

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
  end

  // class sums, class sizes and window sum
  sum_cplx_t plus_r;
  sum_cplx_t minus_r;
  sum_cplx_t wsum_r;
  logic [CNT_W-1:0] plus_cnt_r;
  logic [CNT_W-1:0] minus_cnt_r;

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

  // decision pipeline
  localparam int DEC_STAGES = 17;

  logic [DEC_STAGES-1:0] dec_v_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      dec_v_r <= '0;
    end else begin
      dec_v_r <= {dec_v_r[DEC_STAGES-2:0], p4_v_r && p4_last_r};
    end
  end

  // correlation sum and class sizes
  sum_cplx_t d1_corr_r;
  sum_cplx_t d1_plus_r;
  sum_cplx_t d1_minus_r;
  sum_cplx_t d1_ref_r;
  logic [CNT_W-1:0] d1_cnt_r;
  logic [CNT_W-1:0] d1_plus_cnt_r;
  logic [CNT_W-1:0] d1_minus_cnt_r;
  logic d1_plus_small_r;
  logic d1_minus_small_r;

  always_ff @(posedge i_clk) begin
    d1_corr_r.re     <= SUM_W'(((SUM_W + 1)'(plus_r.re) <<< 1) - (SUM_W + 1)'(wsum_r.re));
    d1_corr_r.im     <= SUM_W'(((SUM_W + 1)'(plus_r.im) <<< 1) - (SUM_W + 1)'(wsum_r.im));
    d1_plus_r        <= plus_r;
    d1_minus_r       <= minus_r;
    d1_ref_r.re      <= SUM_W'(ref_re);
    d1_ref_r.im      <= SUM_W'(ref_im);
    d1_cnt_r         <= plus_cnt_r + minus_cnt_r;
    d1_plus_cnt_r    <= plus_cnt_r;
    d1_minus_cnt_r   <= minus_cnt_r;
    d1_plus_small_r  <= (plus_cnt_r < CNT_W'(SMALL_CLASS));
    d1_minus_small_r <= (minus_cnt_r < CNT_W'(SMALL_CLASS));
  end

  // common scale
  logic [SHIFT_W-1:0] d2_shift_r;
  sum_cplx_t d2_corr_r;
  sum_cplx_t d2_plus_r;
  sum_cplx_t d2_minus_r;
  sum_cplx_t d2_ref_r;

  always_ff @(posedge i_clk) begin
    d2_shift_r <= norm_shift(
        ones(
            d1_corr_r.re
        ) | ones(
            d1_corr_r.im
        ) | ones(
            d1_plus_r.re
        ) | ones(
            d1_plus_r.im
        ) | ones(
            d1_minus_r.re
        ) | ones(
            d1_minus_r.im
        ) | ones(
            d1_ref_r.re
        ) | ones(
            d1_ref_r.im)
    );
    d2_corr_r <= d1_corr_r;
    d2_plus_r <= d1_plus_r;
    d2_minus_r <= d1_minus_r;
    d2_ref_r <= d1_ref_r;
  end

  norm_cplx_t d3_corr_r;
  norm_cplx_t d3_plus_r;
  norm_cplx_t d3_minus_r;
  norm_cplx_t d3_ref_r;

  always_ff @(posedge i_clk) begin
    d3_corr_r.re  <= NORM_W'(d2_corr_r.re >>> d2_shift_r);
    d3_corr_r.im  <= NORM_W'(d2_corr_r.im >>> d2_shift_r);
    d3_plus_r.re  <= NORM_W'(d2_plus_r.re >>> d2_shift_r);
    d3_plus_r.im  <= NORM_W'(d2_plus_r.im >>> d2_shift_r);
    d3_minus_r.re <= NORM_W'(d2_minus_r.re >>> d2_shift_r);
    d3_minus_r.im <= NORM_W'(d2_minus_r.im >>> d2_shift_r);
    d3_ref_r.re   <= NORM_W'(d2_ref_r.re >>> d2_shift_r);
    d3_ref_r.im   <= NORM_W'(d2_ref_r.im >>> d2_shift_r);
  end

  // projections on the reference and its energy
  logic signed [PROD_W-1:0] d4_corr_re_r;
  logic signed [PROD_W-1:0] d4_corr_im_r;
  logic signed [PROD_W-1:0] d4_plus_re_r;
  logic signed [PROD_W-1:0] d4_plus_im_r;
  logic signed [PROD_W-1:0] d4_minus_re_r;
  logic signed [PROD_W-1:0] d4_minus_im_r;
  logic [PROD_W-2:0] d4_sq_re_r;
  logic [PROD_W-2:0] d4_sq_im_r;

  always_ff @(posedge i_clk) begin
    d4_corr_re_r  <= d3_corr_r.re * d3_ref_r.re;
    d4_corr_im_r  <= d3_corr_r.im * d3_ref_r.im;
    d4_plus_re_r  <= d3_plus_r.re * d3_ref_r.re;
    d4_plus_im_r  <= d3_plus_r.im * d3_ref_r.im;
    d4_minus_re_r <= d3_minus_r.re * d3_ref_r.re;
    d4_minus_im_r <= d3_minus_r.im * d3_ref_r.im;
    d4_sq_re_r    <= (PROD_W - 1)'(d3_ref_r.re * d3_ref_r.re);
    d4_sq_im_r    <= (PROD_W - 1)'(d3_ref_r.im * d3_ref_r.im);
  end

  logic signed [LHS_W-1:0] d5_lhs_r;
  logic signed [LHS_W-1:0] d5_lhs_plus_r;
  logic signed [LHS_W-1:0] d5_lhs_minus_r;
  logic [PROD_W-1:0] d5_energy_r;

  always_ff @(posedge i_clk) begin
    d5_lhs_r       <= LHS_W'(d4_corr_re_r) + LHS_W'(d4_corr_im_r);
    d5_lhs_plus_r  <= LHS_W'(d4_plus_re_r) + LHS_W'(d4_plus_im_r);
    d5_lhs_minus_r <= LHS_W'(d4_minus_re_r) + LHS_W'(d4_minus_im_r);
    d5_energy_r    <= PROD_W'(d4_sq_re_r) + PROD_W'(d4_sq_im_r);
  end

  // threshold times energy, in halves
  logic [PART_W-1:0] d6_te_lo_r;
  logic [PART_W-1:0] d6_te_hi_r;

  always_ff @(posedge i_clk) begin
    d6_te_lo_r <= i_sfd_thr * d5_energy_r[HALF_W-1:0];
    d6_te_hi_r <= i_sfd_thr * d5_energy_r[PROD_W-1:HALF_W];
  end

  logic [TE_W-1:0] d7_te_r;

  always_ff @(posedge i_clk) begin
    d7_te_r <= {d6_te_hi_r + PART_W'(d6_te_lo_r[PART_W-1:HALF_W]), d6_te_lo_r[HALF_W-1:0]};
  end

  // times the number of elements, in halves
  logic [TN_PART_W-1:0] d8_all_lo_r;
  logic [TN_PART_W-1:0] d8_all_hi_r;
  logic [TN_PART_W-1:0] d8_plus_lo_r;
  logic [TN_PART_W-1:0] d8_plus_hi_r;
  logic [TN_PART_W-1:0] d8_minus_lo_r;
  logic [TN_PART_W-1:0] d8_minus_hi_r;

  always_ff @(posedge i_clk) begin
    d8_all_lo_r   <= d7_te_r[TE_HALF_W-1:0] * d1_cnt_r;
    d8_all_hi_r   <= d7_te_r[TE_W-1:TE_HALF_W] * d1_cnt_r;
    d8_plus_lo_r  <= d7_te_r[TE_HALF_W-1:0] * d1_plus_cnt_r;
    d8_plus_hi_r  <= d7_te_r[TE_W-1:TE_HALF_W] * d1_plus_cnt_r;
    d8_minus_lo_r <= d7_te_r[TE_HALF_W-1:0] * d1_minus_cnt_r;
    d8_minus_hi_r <= d7_te_r[TE_W-1:TE_HALF_W] * d1_minus_cnt_r;
  end

  logic [TN_W-1:0] d9_all_r;
  logic [TN_W-1:0] d9_plus_r;
  logic [TN_W-1:0] d9_minus_r;

  always_ff @(posedge i_clk) begin
    d9_all_r <= {
      d8_all_hi_r + TN_PART_W'(d8_all_lo_r[TN_PART_W-1:TE_HALF_W]), d8_all_lo_r[TE_HALF_W-1:0]
    };
    d9_plus_r <= {
      d8_plus_hi_r + TN_PART_W'(d8_plus_lo_r[TN_PART_W-1:TE_HALF_W]), d8_plus_lo_r[TE_HALF_W-1:0]
    };
    d9_minus_r <= {
      d8_minus_hi_r + TN_PART_W'(d8_minus_lo_r[TN_PART_W-1:TE_HALF_W]), d8_minus_lo_r[TE_HALF_W-1:0]
    };
  end

  // an integer times 2^k exceeds a limit exactly when it exceeds the limit shifted down by k bits,
  // so the limits are shifted instead of the projections
  logic [LIMIT_W-1:0] d10_all_r;
  logic [LIMIT_W-1:0] d10_plus_r;
  logic [LIMIT_W-1:0] d10_minus_r;

  always_ff @(posedge i_clk) begin
    d10_all_r   <= LIMIT_W'(d9_all_r >> (SUM_SHIFT + int'(shift)));
    d10_plus_r  <= d1_plus_small_r ? '0 : LIMIT_W'(d9_plus_r >> (CLASS_SHIFT + int'(shift)));
    d10_minus_r <= d1_minus_small_r ? '0 : LIMIT_W'(d9_minus_r >> (CLASS_SHIFT + int'(shift)));
  end

  // comparisons, in halves
  typedef struct packed {
    logic neg;
    logic hi_gt;
    logic hi_eq;
    logic lo_gt;
  } cmp_t;

  function automatic cmp_t compare(input logic signed [LHS_W-1:0] lhs,
                                   input logic [LIMIT_W-1:0] limit);
    logic [LIMIT_W-1:0] value;
    value = LIMIT_W'(lhs[LHS_W-2:0]);
    compare.neg = lhs[LHS_W-1];
    compare.hi_gt = value[LIMIT_W-1:LIMIT_HALF_W] > limit[LIMIT_W-1:LIMIT_HALF_W];
    compare.hi_eq = value[LIMIT_W-1:LIMIT_HALF_W] == limit[LIMIT_W-1:LIMIT_HALF_W];
    compare.lo_gt = value[LIMIT_HALF_W-1:0] > limit[LIMIT_HALF_W-1:0];
  endfunction

  function automatic logic above(input cmp_t c);
    above = !c.neg && (c.hi_gt || (c.hi_eq && c.lo_gt));
  endfunction

  cmp_t d11_all_r;
  cmp_t d11_plus_r;
  cmp_t d11_minus_r;

  always_ff @(posedge i_clk) begin
    d11_all_r   <= compare(d5_lhs_r, d10_all_r);
    d11_plus_r  <= compare(d5_lhs_plus_r, d10_plus_r);
    d11_minus_r <= compare(d5_lhs_minus_r, d10_minus_r);
  end

  // a class without elements passes, and one of one or two elements meets a zero limit
  logic d12_match_r;

  always_ff @(posedge i_clk) begin
    d12_match_r <= (d1_cnt_r != '0) && settled && above_floor && above(d11_all_r) &&
        ((d1_plus_cnt_r == '0) || above(d11_plus_r)) &&
        ((d1_minus_cnt_r == '0) || above(d11_minus_r));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_match   <= 1'b0;
      o_timeout <= 1'b0;
      o_loss    <= 1'b0;
    end else begin
      o_match <= dec_v_r[DEC_STAGES-1] && d12_match_r;
      o_loss <= dec_v_r[DEC_STAGES-1] && !d12_match_r && lost;
      o_timeout <= dec_v_r[DEC_STAGES-1] && !d12_match_r && (lost || (count_r >= COUNT_W'(i_sfd_timeout)));
    end
    if (dec_v_r[DEC_STAGES-1] && d12_match_r) begin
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
  property p_loss_is_timeout;
    @(posedge i_clk) disable iff (!i_rst_n) o_loss |-> o_timeout;
  endproperty
  property p_scaled_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      dec_v_r[3] |-> ((d2_corr_r.re >>> d2_shift_r) == SUM_W'(d3_corr_r.re))
          && ((d2_plus_r.im >>> d2_shift_r) == SUM_W'(d3_plus_r.im))
          && ((d2_ref_r.re >>> d2_shift_r) == SUM_W'(d3_ref_r.re));
  endproperty
  property p_sizes_steady;
    @(posedge i_clk) disable iff (!i_rst_n) (dec_v_r[DEC_STAGES-1:1] != '0) |-> $stable(
        {plus_cnt_r, minus_cnt_r}
    );
  endproperty
  property p_sizes_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      dec_v_r[1] |-> ((d1_cnt_r <= CNT_W'(i_sfd_len)) && (d1_plus_cnt_r <= d1_cnt_r));
  endproperty
  property p_limit_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      dec_v_r[10] |-> ((d9_all_r >> (SUM_SHIFT + int'(shift))) == TN_W'(d10_all_r));
  endproperty
  a_symbol_spacing :
  assert property (p_symbol_spacing);
  a_single_outcome :
  assert property (p_single_outcome);
  a_loss_is_timeout :
  assert property (p_loss_is_timeout);
  a_scaled_in_range :
  assert property (p_scaled_in_range);
  a_sizes_steady :
  assert property (p_sizes_steady);
  a_sizes_in_range :
  assert property (p_sizes_in_range);
  a_limit_in_range :
  assert property (p_limit_in_range);
`endif

endmodule
