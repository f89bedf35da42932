module cuwb_acq_alias
  import cuwb_pkg::*;
#(
    localparam int ANGLE_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_kill,
    input logic i_clear,

    // verilator lint_off UNUSEDSIGNAL
    // the symbol start is not needed
    input sym_t i_sym,
    // verilator lint_on UNUSEDSIGNAL
    input logic i_take,
    input logic i_stop,
    input logic signed [ANGLE_W-1:0] i_te,

    output logic o_busy,
    output logic o_done,
    output logic signed [2:0] o_turn
);

  localparam int SYM_SCALED_W = 12;
  localparam int SYM_SHIFT_W = 4;
  localparam int Y_W = 30;
  localparam int Y_COUNT_W = 2;
  localparam int DRAIN = 8;
  localparam int DRAIN_W = 4;
  localparam int ALIAS_W = ANGLE_W + 6;
  localparam int TURN_MAX = 3;
  localparam int TURN_MIN_SYMBOLS = 2;
  localparam int W_LAG = 2;
  localparam int W_LAG_W = $clog2(W_LAG + 1);

  logic [DRAIN_W-1:0] drain_r;
  logic [3:0] stage_r;
  logic y_angle_start;
  logic y_angle_done;
  logic y_angle_busy;
  logic w_angle_busy;
  logic w_angle_done;
  logic signed [ANGLE_W-1:0] ts;
  logic signed [ANGLE_W-1:0] ts_wide;
  logic signed [ALIAS_W-1:0] coarse;
  logic signed [ALIAS_W-1:0] fine;
  logic signed [ALIAS_W-1:0] unwrap_r;
  logic signed [ALIAS_W-1:0] fine_r;
  logic signed [ALIAS_W-1:0] fine_adj_r;
  logic signed [ALIAS_W-1:0] turn_diff_r;

  // symbols, scaled by the shift of the first
  logic sym_take_r;
  logic sym_first_r;
  symv_cplx_t sym_val_r;
  logic [SYMV_W-1:0] sym_or_r;
  logic [SYM_SHIFT_W-1:0] sym_shift;
  logic [SYM_SHIFT_W-1:0] sym_shift_r;
  logic signed [SYMV_W-1:0] sym_re_shifted;
  logic signed [SYMV_W-1:0] sym_im_shifted;
  logic signed [SYM_SCALED_W-1:0] ys_re_r;
  logic signed [SYM_SCALED_W-1:0] ys_im_r;
  logic signed [SYM_SCALED_W-1:0] yp_re_r;
  logic signed [SYM_SCALED_W-1:0] yp_im_r;
  logic [Y_COUNT_W-1:0] y_count_r;
  logic ys_valid_r;
  logic yp_valid_r;
  logic y_valid;
  logic signed [Y_W-1:0] y_re;
  logic signed [Y_W-1:0] y_im;

  logic signed [SYM_SCALED_W-1:0] z_re;
  logic signed [SYM_SCALED_W-1:0] z_im;
  logic signed [SYM_SCALED_W-1:0] z1_re_r;
  logic signed [SYM_SCALED_W-1:0] z1_im_r;
  logic signed [SYM_SCALED_W-1:0] z2_re_r;
  logic signed [SYM_SCALED_W-1:0] z2_im_r;
  logic [W_LAG_W-1:0] z_count_r;
  logic w_any_r;
  logic w_valid;
  logic signed [Y_W-1:0] w_re;
  logic signed [Y_W-1:0] w_im;

  function automatic logic signed [SYM_SCALED_W-1:0] clamp12(input logic signed [SYMV_W-1:0] v);
    if (v > SYMV_W'(2 ** (SYM_SCALED_W - 1) - 1)) begin
      clamp12 = SYM_SCALED_W'(2 ** (SYM_SCALED_W - 1) - 1);
    end else if (v < -SYMV_W'(2 ** (SYM_SCALED_W - 1))) begin
      clamp12 = SYM_SCALED_W'(-(2 ** (SYM_SCALED_W - 1)));
    end else begin
      clamp12 = SYM_SCALED_W'(v);
    end
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      sym_take_r <= 1'b0;
    end else begin
      sym_take_r <= i_take;
    end
  end

  always_ff @(posedge i_clk) begin
    sym_first_r <= (y_count_r == '0);
    sym_val_r <= i_sym.val;
    sym_or_r <= (i_sym.val.re[SYMV_W-1] ? ~i_sym.val.re : i_sym.val.re) |
        (i_sym.val.im[SYMV_W-1] ? ~i_sym.val.im : i_sym.val.im);
  end

  // the first symbol sets the shift that keeps it within 9 bits
  always_comb begin
    sym_shift = '0;
    for (int s = 1; s <= SYMV_W - 10; s++) begin
      if ((sym_or_r >> (8 + s)) != '0) begin
        sym_shift = SYM_SHIFT_W'(s);
      end
    end
    if (!sym_first_r) begin
      sym_shift = sym_shift_r;
    end
  end

  assign sym_re_shifted = sym_val_r.re >>> sym_shift;
  assign sym_im_shifted = sym_val_r.im >>> sym_shift;

  always_ff @(posedge i_clk) begin
    if (sym_take_r) begin
      sym_shift_r <= sym_shift;
      ys_re_r <= clamp12(sym_re_shifted);
      ys_im_r <= clamp12(sym_im_shifted);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill || i_clear) begin
      ys_valid_r <= 1'b0;
      yp_valid_r <= 1'b0;
      y_count_r  <= '0;
    end else begin
      ys_valid_r <= sym_take_r;
      if (sym_take_r && y_count_r != '1) begin
        y_count_r <= y_count_r + 1'b1;
      end
      if (ys_valid_r) begin
        yp_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ys_valid_r) begin
      yp_re_r <= ys_re_r;
      yp_im_r <= ys_im_r;
    end
  end

  // one-symbol products
  assign y_valid = ys_valid_r && yp_valid_r;

  cuwb_acq_conj_sum #(
      .IN_W (SYM_SCALED_W),
      .SUM_W(Y_W)
  ) u_y (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_kill  (i_kill),
      .i_clear (i_clear),
      .i_valid (y_valid),
      .i_a_re  (ys_re_r),
      .i_a_im  (ys_im_r),
      .i_b_re  (yp_re_r),
      .i_b_im  (yp_im_r),
      .o_sum_re(y_re),
      .o_sum_im(y_im)
  );

  // sums of adjacent symbols, stepped over two symbols
  assign z_re = SYM_SCALED_W'(((SYM_SCALED_W + 1)'(ys_re_r) + (SYM_SCALED_W + 1)'(yp_re_r)) >>> 1);
  assign z_im = SYM_SCALED_W'(((SYM_SCALED_W + 1)'(ys_im_r) + (SYM_SCALED_W + 1)'(yp_im_r)) >>> 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill || i_clear) begin
      z_count_r <= '0;
      w_any_r   <= 1'b0;
    end else if (ys_valid_r && yp_valid_r) begin
      if (z_count_r != W_LAG_W'(W_LAG)) begin
        z_count_r <= z_count_r + 1'b1;
      end else begin
        w_any_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ys_valid_r && yp_valid_r) begin
      z1_re_r <= z_re;
      z1_im_r <= z_im;
      z2_re_r <= z1_re_r;
      z2_im_r <= z1_im_r;
    end
  end

  // two-symbol products, from the third sum on
  assign w_valid = ys_valid_r && yp_valid_r && (z_count_r == W_LAG_W'(W_LAG));

  cuwb_acq_conj_sum #(
      .IN_W (SYM_SCALED_W),
      .SUM_W(Y_W)
  ) u_w (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_kill  (i_kill),
      .i_clear (i_clear),
      .i_valid (w_valid),
      .i_a_re  (z_re),
      .i_a_im  (z_im),
      .i_b_re  (z2_re_r),
      .i_b_im  (z2_im_r),
      .o_sum_re(w_re),
      .o_sum_im(w_im)
  );

  // angles once the last product is summed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      drain_r <= '0;
      stage_r <= '0;
    end else begin
      if (i_stop) begin
        drain_r <= DRAIN_W'(DRAIN);
      end else if (drain_r != '0) begin
        drain_r <= drain_r - 1'b1;
      end
      stage_r <= {stage_r[2:0], y_angle_done && w_angle_done};
    end
  end

  assign y_angle_start = (drain_r == DRAIN_W'(1));

  cuwb_acq_vangle #(
      .IN_W(Y_W)
  ) u_y_angle (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_kill (i_kill),
      .i_start(y_angle_start),
      .i_x    (y_re),
      .i_y    (y_im),
      .o_busy (y_angle_busy),
      .o_done (y_angle_done),
      .o_angle(ts)
  );

  cuwb_acq_vangle #(
      .IN_W(Y_W)
  ) u_w_angle (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_kill (i_kill),
      .i_start(y_angle_start),
      .i_x    (w_re),
      .i_y    (w_im),
      .o_busy (w_angle_busy),
      .o_done (w_angle_done),
      .o_angle(ts_wide)
  );

  // the one-symbol step unwraps the two-symbol step, which picks the turn
  assign coarse = ALIAS_W'(ts) <<< 3;
  assign fine = ALIAS_W'(ts_wide) <<< 2;

  always_ff @(posedge i_clk) begin
    if (stage_r[0]) begin
      unwrap_r <= coarse - fine + ALIAS_W'(2 ** (ANGLE_W + 1));
      fine_r   <= w_any_r ? fine : coarse;
    end
    if (stage_r[1]) begin
      fine_adj_r <= w_any_r ? fine_r + ((unwrap_r >>> (ANGLE_W + 2)) <<< (ANGLE_W + 2)) : fine_r;
    end
    if (stage_r[2]) begin
      turn_diff_r <= (fine_adj_r - ALIAS_W'(i_te) + ALIAS_W'(2 ** (ANGLE_W - 1))) >>> ANGLE_W;
    end
  end

  always_comb begin
    if (y_count_r < Y_COUNT_W'(TURN_MIN_SYMBOLS)) begin
      o_turn = '0;
    end else if (turn_diff_r > ALIAS_W'(TURN_MAX)) begin
      o_turn = 3'(TURN_MAX);
    end else if (turn_diff_r < -ALIAS_W'(TURN_MAX)) begin
      o_turn = -3'(TURN_MAX);
    end else begin
      o_turn = 3'(turn_diff_r);
    end
  end

  assign o_busy = (drain_r != '0) || y_angle_busy || w_angle_busy || (stage_r != '0);
  assign o_done = stage_r[3];

`ifndef SYNTHESIS
  a_angles_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_kill) y_angle_done == w_angle_done);
  a_stop_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_kill) i_stop |-> !o_busy);
`endif

endmodule
