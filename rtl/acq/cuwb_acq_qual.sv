module cuwb_acq_qual
  import cuwb_pkg::*;
#(
    localparam int SUM_W = SYMV_W + 3,
    localparam int REF_W = 12,
    localparam int LOW_W = 12,
    localparam int HIGH_W = SUM_W - LOW_W,
    localparam int PROD_W = SUM_W + REF_W,
    localparam int PROJ_W = PROD_W + 1,
    localparam int MEAN_W = PROJ_W + 1,
    localparam int SCALE_MAX = SUM_W - REF_W,
    localparam int MEAN_SHIFT = 3
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_kill,

    input sym_t i_sym,
    input logic i_fold_par,
    input logic [SIDX_W-1:0] i_fold_base,
    input logic i_blk_start,
    input logic i_confirm,

    input logic i_pass_start,
    input logic i_pass_par,
    input logic i_pass_en,

    output logic o_qual_valid,
    output logic o_qual
);

  typedef struct packed {
    logic signed [SUM_W-1:0] re;
    logic signed [SUM_W-1:0] im;
  } sum_cplx_t;

  typedef struct packed {
    logic signed [REF_W-1:0] re;
    logic signed [REF_W-1:0] im;
  } ref_cplx_t;

  logic sym_valid_r;
  logic sym_par_r;
  symv_cplx_t sym_val_r;
  logic [1:0][3:0] count_r;
  sum_cplx_t [1:0] sum_r;

  logic [7:0] stage_r;
  logic take_r;
  logic is_ref_r;
  sum_cplx_t snap_r;
  sum_cplx_t snap_d_r;
  logic [3:0] scale_r;
  ref_cplx_t ref_r;
  logic ref_valid_r;
  ref_cplx_t cur_ref_r;
  sum_cplx_t snap_dd_r;
  logic signed [HIGH_W+REF_W-1:0] re_high_r;
  logic signed [LOW_W+REF_W:0] re_low_r;
  logic signed [HIGH_W+REF_W-1:0] im_high_r;
  logic signed [LOW_W+REF_W:0] im_low_r;
  logic signed [PROD_W-1:0] re_prod_r;
  logic signed [PROD_W-1:0] im_prod_r;
  logic [PROJ_W-1:0] proj;
  logic signed [MEAN_W-1:0] mean_r;
  logic [MEAN_W-1:0] diff;
  logic [MEAN_W-1:0] mean_sum;
  logic signed [MEAN_W-1:0] proj_r;
  logic signed [MEAN_W-1:0] step_r;
  logic [5:0] update_r;

  // symbol to block slot, by its grid start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      sym_valid_r <= 1'b0;
    end else begin
      sym_valid_r <= i_sym.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    sym_par_r <= (i_sym.start >= i_fold_base) ? i_fold_par : !i_fold_par;
    sym_val_r <= i_sym.val;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill || i_confirm) begin
      count_r <= '0;
    end else begin
      if (sym_valid_r && count_r[sym_par_r] != '1) begin
        count_r[sym_par_r] <= count_r[sym_par_r] + 1'b1;
      end
      if (i_blk_start) begin
        count_r[i_fold_par] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (sym_valid_r) begin
      sum_r[sym_par_r].re <= (count_r[sym_par_r] == '0 ? '0 : sum_r[sym_par_r].re) +
          SUM_W'(sym_val_r.re);
      sum_r[sym_par_r].im <= (count_r[sym_par_r] == '0 ? '0 : sum_r[sym_par_r].im) +
          SUM_W'(sym_val_r.im);
    end
  end

  // decision pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[6:0], i_pass_start};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pass_start) begin
      take_r   <= i_pass_en && (count_r[i_pass_par] == 4'(BLOCK_SYMBOLS));
      is_ref_r <= !ref_valid_r;
      snap_r   <= sum_r[i_pass_par];
    end
  end

  // smallest shift that fits the reference into 12 bits
  logic signed [FITS_W-1:0] snap_re;
  logic signed [FITS_W-1:0] snap_im;

  assign snap_re = FITS_W'($signed(snap_r.re));
  assign snap_im = FITS_W'($signed(snap_r.im));

  always_ff @(posedge i_clk) begin
    scale_r <= 4'(SCALE_MAX);
    for (int r = SCALE_MAX - 1; r >= 0; r--) begin
      if (fits_signed(snap_re, REF_W + r) && fits_signed(snap_im, REF_W + r)) begin
        scale_r <= 4'(r);
      end
    end
    snap_d_r <= snap_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill || i_confirm) begin
      ref_valid_r <= 1'b0;
    end else if (stage_r[2] && take_r && is_ref_r) begin
      ref_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_r[2]) begin
      if (is_ref_r) begin
        cur_ref_r.re <= REF_W'(snap_d_r.re >>> scale_r);
        cur_ref_r.im <= REF_W'(snap_d_r.im >>> scale_r);
      end else begin
        cur_ref_r <= ref_r;
      end
      snap_dd_r <= snap_d_r;
    end
    if (stage_r[2] && take_r && is_ref_r) begin
      ref_r.re <= REF_W'(snap_d_r.re >>> scale_r);
      ref_r.im <= REF_W'(snap_d_r.im >>> scale_r);
    end
  end

  // projection on the reference, split products
  always_ff @(posedge i_clk) begin
    re_high_r <= $signed(snap_dd_r.re[SUM_W-1:LOW_W]) * cur_ref_r.re;
    re_low_r  <= $signed({1'b0, snap_dd_r.re[LOW_W-1:0]}) * cur_ref_r.re;
    im_high_r <= $signed(snap_dd_r.im[SUM_W-1:LOW_W]) * cur_ref_r.im;
    im_low_r  <= $signed({1'b0, snap_dd_r.im[LOW_W-1:0]}) * cur_ref_r.im;
  end

  always_ff @(posedge i_clk) begin
    re_prod_r <= (PROD_W'(re_high_r) <<< LOW_W) + PROD_W'(re_low_r);
    im_prod_r <= (PROD_W'(im_high_r) <<< LOW_W) + PROD_W'(im_low_r);
  end

  cuwb_acq_add #(
      .WIDTH(PROJ_W)
  ) u_proj (
      .i_clk  (i_clk),
      .i_a    (PROJ_W'(re_prod_r)),
      .i_b    (PROJ_W'(im_prod_r)),
      .i_carry(1'b0),
      .o_sum  (proj)
  );

  // qualification against half the running mean
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      o_qual_valid <= 1'b0;
      o_qual <= 1'b0;
      update_r <= '0;
    end else begin
      o_qual_valid <= stage_r[7];
      update_r <= {update_r[4:0], 1'b0};
      if (stage_r[7]) begin
        o_qual <= take_r && (is_ref_r || ($signed({proj, 1'b0}) >= mean_r));
        update_r[0] <= take_r && !is_ref_r && ($signed({proj, 1'b0}) >= mean_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_r[7]) begin
      proj_r <= MEAN_W'($signed(proj));
    end
  end

  cuwb_acq_add #(
      .WIDTH(MEAN_W)
  ) u_diff (
      .i_clk  (i_clk),
      .i_a    (proj_r),
      .i_b    (~mean_r),
      .i_carry(1'b1),
      .o_sum  (diff)
  );

  always_ff @(posedge i_clk) begin
    step_r <= $signed(diff) >>> MEAN_SHIFT;
  end

  cuwb_acq_add #(
      .WIDTH(MEAN_W)
  ) u_mean (
      .i_clk  (i_clk),
      .i_a    (mean_r),
      .i_b    (step_r),
      .i_carry(1'b0),
      .o_sum  (mean_sum)
  );

  always_ff @(posedge i_clk) begin
    if (stage_r[7] && take_r && is_ref_r) begin
      mean_r <= MEAN_W'($signed(proj));
    end else if (update_r[5]) begin
      mean_r <= mean_sum;
    end
  end

`ifndef SYNTHESIS
  property p_one_pass_at_a_time;
    @(posedge i_clk) disable iff (!i_rst_n) i_pass_start |-> (stage_r == '0 && update_r == '0);
  endproperty
  a_one_pass_at_a_time :
  assert property (p_one_pass_at_a_time);

  a_ref_scale_smallest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_kill)
      stage_r[3] && is_ref_r && scale_r != '0 |->
      cur_ref_r.re < -1024 || cur_ref_r.re > 1023 || cur_ref_r.im < -1024 || cur_ref_r.im > 1023);
`endif

endmodule
