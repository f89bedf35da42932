module cuwb_sfd_ref
  import cuwb_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_flush,
    input  logic                          i_restart,
    input  logic                          i_enter,
    input  symv_cplx_t                    i_value,
    input  logic       [ LOSS_FRAC_W-1:0] i_loss_frac,
    input  logic       [LOSS_COUNT_W-1:0] i_loss_count,
    input  logic       [ REF_SHIFT_W-1:0] i_ref_shift,
    output logic       [   SFD_REF_W-1:0] o_ref_re,
    output logic       [   SFD_REF_W-1:0] o_ref_im,
    output logic                          o_lost,
    output logic                          o_settled,
    output logic                          o_above_floor
);

  localparam int NORM_W = 12;
  localparam int PROD_W = 2 * NORM_W;
  localparam int DOT_W = PROD_W + 1;
  localparam int SHIFT_W = 4;
  localparam int HALF_W = NORM_W;
  localparam int PART_W = LOSS_FRAC_W + HALF_W;
  localparam int LIMIT_W = LOSS_FRAC_W + DOT_W - 1;
  localparam int LIMIT_HALF_W = LIMIT_W / 2;
  localparam int SCALE_BASE = 8;
  localparam int SCALED_W = DOT_W + SCALE_BASE + (2 ** REF_SHIFT_W) - 1;
  localparam int STAGES = 8;
  localparam int SYM_ABS_MAX = 127 * 511;
  localparam int REF_MAX = (2 ** (2 ** REF_SHIFT_W - 1)) * (SYM_ABS_MAX + 1);
  localparam logic signed [NORM_W-1:0] NORM_MAX = NORM_W'(2 ** (NORM_W - 1) - 1);
  localparam logic signed [NORM_W-1:0] NORM_MIN = NORM_W'(-(2 ** (NORM_W - 1)));
  localparam int STEP_W = SYMV_W + 1;
  localparam int STEP_MAG_W = STEP_W + 1;
  localparam int FLOOR_W = 21;
  localparam int REF_MAG_W = SFD_REF_W + 1;
  localparam int KEPT_W = 5;
  localparam int KEPT_MAX = 16;

  function automatic logic [SHIFT_W-1:0] norm_shift(input logic [SFD_REF_W-1:0] value);
    logic [SHIFT_W+1:0] length;
    length = '0;
    for (int b = 0; b < SFD_REF_W; b++) begin
      if (value[b]) begin
        length = (SHIFT_W + 2)'(b + 1);
      end
    end
    norm_shift = (length > (SHIFT_W + 2)'(NORM_W - 1)) ? SHIFT_W'(length - (SHIFT_W + 2)'(NORM_W - 1)) : '0;
  endfunction

  function automatic logic signed [NORM_W-1:0] clamp(input logic signed [SYMV_W-1:0] value);
    if (value > SYMV_W'(NORM_MAX)) begin
      clamp = NORM_MAX;
    end else if (value < SYMV_W'(NORM_MIN)) begin
      clamp = NORM_MIN;
    end else begin
      clamp = NORM_W'(value);
    end
  endfunction

  logic signed [SFD_REF_W-1:0] ref_re_r;
  logic signed [SFD_REF_W-1:0] ref_im_r;
  logic [FLOOR_W-1:0] floor_r;
  logic [LOSS_COUNT_W-1:0] count_r;
  logic [KEPT_W-1:0] kept_r;
  symv_cplx_t prev_r;
  logic entered_r;
  logic [STAGES-1:0] v_r;
  logic [1:0] shift;
  logic settled;

  assign shift   = (i_ref_shift == '0) ? 2'd1 : i_ref_shift;
  assign settled = kept_r >= (KEPT_W'(1) << (3'(shift) + 3'd1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_restart) begin
      v_r <= '0;
    end else begin
      v_r <= {v_r[STAGES-2:0], i_enter};
    end
  end

  // entering symbol and the scale of the reference
  symv_cplx_t s1_value_r;
  logic [SHIFT_W-1:0] s1_shift_r;

  always_ff @(posedge i_clk) begin
    logic [SFD_REF_W-1:0] ones_re;
    logic [SFD_REF_W-1:0] ones_im;
    ones_re = ref_re_r ^ {SFD_REF_W{ref_re_r[SFD_REF_W-1]}};
    ones_im = ref_im_r ^ {SFD_REF_W{ref_im_r[SFD_REF_W-1]}};
    if (i_enter) begin
      s1_value_r <= i_value;
    end
    s1_shift_r <= norm_shift(ones_re | ones_im);
  end

  logic signed [NORM_W-1:0] s2_ref_re_r;
  logic signed [NORM_W-1:0] s2_ref_im_r;
  logic signed [NORM_W-1:0] s2_val_re_r;
  logic signed [NORM_W-1:0] s2_val_im_r;

  // step from the symbol that entered before
  logic signed [STEP_W-1:0] s2_step_re_r;
  logic signed [STEP_W-1:0] s2_step_im_r;

  always_ff @(posedge i_clk) begin
    if (entered_r) begin
      s2_step_re_r <= STEP_W'(s1_value_r.re) - STEP_W'(prev_r.re);
      s2_step_im_r <= STEP_W'(s1_value_r.im) - STEP_W'(prev_r.im);
    end else begin
      s2_step_re_r <= '0;
      s2_step_im_r <= '0;
    end
  end

  logic [STEP_MAG_W-1:0] s7_step_mag_r;

  cuwb_sfd_mag #(
      .IN_W(STEP_W)
  ) u_step_mag (
      .i_clk(i_clk),
      .i_re (s2_step_re_r),
      .i_im (s2_step_im_r),
      .o_mag(s7_step_mag_r)
  );

  always_ff @(posedge i_clk) begin
    s2_ref_re_r <= NORM_W'(ref_re_r >>> s1_shift_r);
    s2_ref_im_r <= NORM_W'(ref_im_r >>> s1_shift_r);
    s2_val_re_r <= clamp(s1_value_r.re >>> s1_shift_r);
    s2_val_im_r <= clamp(s1_value_r.im >>> s1_shift_r);
  end

  // projection and energy
  logic signed [PROD_W-1:0] s3_dot_re_r;
  logic signed [PROD_W-1:0] s3_dot_im_r;
  logic [PROD_W-2:0] s3_sq_re_r;
  logic [PROD_W-2:0] s3_sq_im_r;

  always_ff @(posedge i_clk) begin
    s3_dot_re_r <= s2_val_re_r * s2_ref_re_r;
    s3_dot_im_r <= s2_val_im_r * s2_ref_im_r;
    s3_sq_re_r  <= (PROD_W - 1)'(s2_ref_re_r * s2_ref_re_r);
    s3_sq_im_r  <= (PROD_W - 1)'(s2_ref_im_r * s2_ref_im_r);
  end

  logic signed [DOT_W-1:0] s4_dot_r;
  logic [PROD_W-1:0] s4_energy_r;

  always_ff @(posedge i_clk) begin
    s4_dot_r    <= DOT_W'(s3_dot_re_r) + DOT_W'(s3_dot_im_r);
    s4_energy_r <= PROD_W'(s3_sq_re_r) + PROD_W'(s3_sq_im_r);
  end

  // loss level, in halves
  logic signed [SCALED_W-1:0] s5_scaled_r;
  logic [PART_W-1:0] s5_limit_lo_r;
  logic [PART_W-1:0] s5_limit_hi_r;

  always_ff @(posedge i_clk) begin
    s5_scaled_r   <= SCALED_W'(s4_dot_r) <<< (SCALE_BASE + int'(shift));
    s5_limit_lo_r <= i_loss_frac * s4_energy_r[HALF_W-1:0];
    s5_limit_hi_r <= i_loss_frac * s4_energy_r[PROD_W-1:HALF_W];
  end

  logic signed [SCALED_W-1:0] s6_scaled_r;
  logic [LIMIT_W-1:0] s6_limit_r;

  always_ff @(posedge i_clk) begin
    s6_scaled_r <= s5_scaled_r;
    s6_limit_r <= {
      s5_limit_hi_r[PART_W-1:0] + PART_W'(s5_limit_lo_r[PART_W-1:HALF_W]), s5_limit_lo_r[HALF_W-1:0]
    };
  end

  // projection against the loss level, in halves
  logic s7_neg_r;
  logic s7_over_r;
  logic s7_hi_lt_r;
  logic s7_hi_eq_r;
  logic s7_lo_lt_r;

  always_ff @(posedge i_clk) begin
    logic [LIMIT_W-1:0] scaled_low;
    scaled_low = s6_scaled_r[LIMIT_W-1:0];
    s7_neg_r   <= s6_scaled_r[SCALED_W-1];
    s7_over_r  <= |s6_scaled_r[SCALED_W-1:LIMIT_W];
    s7_hi_lt_r <= scaled_low[LIMIT_W-1:LIMIT_HALF_W] < s6_limit_r[LIMIT_W-1:LIMIT_HALF_W];
    s7_hi_eq_r <= scaled_low[LIMIT_W-1:LIMIT_HALF_W] == s6_limit_r[LIMIT_W-1:LIMIT_HALF_W];
    s7_lo_lt_r <= scaled_low[LIMIT_HALF_W-1:0] < s6_limit_r[LIMIT_HALF_W-1:0];
  end

  // a symbol is never lost before the reference has settled
  logic s8_lost_r;
  symv_cplx_t s8_value_r;
  logic signed [SFD_REF_W-1:0] s8_keep_re_r;
  logic signed [SFD_REF_W-1:0] s8_keep_im_r;
  logic [FLOOR_W-1:0] s8_floor_keep_r;
  logic [STEP_MAG_W-1:0] s8_step_mag_r;

  always_ff @(posedge i_clk) begin
    s8_lost_r       <= settled && (s7_neg_r || (!s7_over_r && (s7_hi_lt_r || (s7_hi_eq_r && s7_lo_lt_r))));
    s8_value_r <= s1_value_r;
    s8_keep_re_r <= ref_re_r - (ref_re_r >>> shift);
    s8_keep_im_r <= ref_im_r - (ref_im_r >>> shift);
    s8_floor_keep_r <= floor_r - (floor_r >> shift);
    s8_step_mag_r <= s7_step_mag_r;
  end

  // reference, step floor, loss count and kept count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_restart) begin
      ref_re_r  <= '0;
      ref_im_r  <= '0;
      floor_r   <= '0;
      count_r   <= '0;
      kept_r    <= '0;
      entered_r <= 1'b0;
    end else if (v_r[STAGES-1]) begin
      floor_r   <= s8_floor_keep_r + FLOOR_W'(s8_step_mag_r);
      entered_r <= 1'b1;
      if (s8_lost_r) begin
        if (count_r != '1) begin
          count_r <= count_r + 1'b1;
        end
      end else begin
        ref_re_r <= s8_keep_re_r + SFD_REF_W'(s8_value_r.re);
        ref_im_r <= s8_keep_im_r + SFD_REF_W'(s8_value_r.im);
        if (count_r != '0) begin
          count_r <= count_r - 1'b1;
        end
        if (kept_r != KEPT_W'(KEPT_MAX)) begin
          kept_r <= kept_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (v_r[STAGES-1]) begin
      prev_r <= s8_value_r;
    end
  end

  // reference magnitude against the step floor
  logic [REF_MAG_W-1:0] m5_mag_r;
  logic above_floor_r;

  cuwb_sfd_mag #(
      .IN_W(SFD_REF_W)
  ) u_ref_mag (
      .i_clk(i_clk),
      .i_re (ref_re_r),
      .i_im (ref_im_r),
      .o_mag(m5_mag_r)
  );

  always_ff @(posedge i_clk) begin
    above_floor_r <= m5_mag_r >= REF_MAG_W'(floor_r);
  end

  assign o_ref_re      = ref_re_r;
  assign o_ref_im      = ref_im_r;
  assign o_lost        = (i_loss_count != '0) && (count_r >= i_loss_count);
  assign o_settled     = settled;
  assign o_above_floor = above_floor_r;

`ifndef SYNTHESIS
  property p_enter_spacing;
    @(posedge i_clk) disable iff (!i_rst_n) i_enter |-> (v_r == '0);
  endproperty
  property p_ref_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      (ref_re_r <= SFD_REF_W'(REF_MAX)) && (ref_re_r >= -SFD_REF_W'(REF_MAX))
      && (ref_im_r <= SFD_REF_W'(REF_MAX)) && (ref_im_r >= -SFD_REF_W'(REF_MAX));
  endproperty
  property p_scaled_ref;
    @(posedge i_clk) disable iff (!i_rst_n)
      v_r[1] |-> ((ref_re_r >>> s1_shift_r) == SFD_REF_W'(s2_ref_re_r));
  endproperty
  a_enter_spacing :
  assert property (p_enter_spacing);
  a_ref_in_range :
  assert property (p_ref_in_range);
  a_scaled_ref :
  assert property (p_scaled_ref);
`endif

endmodule
