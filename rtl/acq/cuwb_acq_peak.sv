module cuwb_acq_peak
  import cuwb_pkg::*;
#(
    localparam int ACQ_POW_W = 2 * (BLK_W - 1) + 1,
    localparam int SUM_W = ACQ_POW_W + LAG_W,
    localparam int LOW_W = 24,
    localparam int HIGH_W = SUM_W - LOW_W,
    localparam int WIN_HALF = 3,
    localparam int WIN_LEN = 2 * WIN_HALF + 1,
    localparam int REPLAY = 2 * WIN_HALF,
    localparam int STEP_W = 5
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_kill,

    input logic [LAG_W:0] i_sym_smp,
    input logic [7:0] i_det_factor,
    input logic [7:0] i_conf_factor,
    input logic [3:0] i_lag_tol,
    input logic [LAG_W-1:0] i_cand_lag,

    input logic i_valid,
    input logic i_first,
    input logic i_last,
    input logic [LAG_W-1:0] i_lag,
    input logic [ACQ_POW_W-1:0] i_pow,

    output logic o_res_valid,
    output logic o_det,
    output logic [LAG_W-1:0] o_lag,
    output logic o_conf,
    output logic [LAG_W-1:0] o_conf_lag
);

  typedef logic [ACQ_POW_W-1:0] pow_t;

  // finishing steps after the last lag
  localparam logic [STEP_W-1:0] STEP_REPLAY_END = STEP_W'(REPLAY);
  localparam logic [STEP_W-1:0] STEP_SUB = STEP_W'(REPLAY + 2);
  localparam logic [STEP_W-1:0] STEP_FLUSH = STEP_SUB + STEP_W'(WIN_LEN);
  localparam logic [STEP_W-1:0] STEP_SCALE = STEP_FLUSH + 1'b1;
  localparam logic [STEP_W-1:0] STEP_SHIFT = STEP_SCALE + 1'b1;
  localparam logic [STEP_W-1:0] STEP_CLAMP = STEP_SHIFT + 1'b1;
  localparam logic [STEP_W-1:0] STEP_LEFT = STEP_CLAMP + 1'b1;
  localparam logic [STEP_W-1:0] STEP_RIGHT = STEP_LEFT + 1'b1;
  localparam logic [STEP_W-1:0] STEP_CMP = STEP_RIGHT + 1'b1;

  logic [STEP_W-1:0] step_r;
  logic fin_r;

  pow_t peak_pow_r;
  logic [LAG_W-1:0] peak_lag_r;

  logic [LOW_W-1:0] acc_low_r;
  logic acc_carry_r;
  logic [HIGH_W-1:0] acc_high_r;

  pow_t [WIN_LEN-1:0] window_r;
  pow_t [REPLAY-1:0] head_r;
  pow_t [WIN_LEN-1:0] capture_r;
  logic [2:0] fill_r;
  logic shifted_r;
  logic [LAG_W-1:0] centre_r;

  logic [LAG_W-1:0] off_count;
  logic [SUM_W-1:0] off_sum;
  logic [5:0] scale_r;
  logic [LOW_W-1:0] off_scaled_r;
  logic step_shift;
  logic step_clamp;
  logic step_left;
  logic step_right;
  logic step_compare;

  logic replay;
  logic shift_en;
  pow_t shift_in;

  logic [3:0] grid_tol;
  logic signed [LAG_W+1:0] cand_low_r;
  logic [LAG_W:0] cand_high_r;
  logic [LAG_W-1:0] win_low_r;
  logic [LAG_W-1:0] win_high_r;
  logic win_wrap_r;
  logic in_win;
  logic win_take_r;
  logic win_first_r;
  pow_t win_in_pow_r;
  logic [LAG_W-1:0] win_in_lag_r;
  logic win_used_r;
  pow_t win_pow_r;
  logic [LAG_W-1:0] win_lag_r;
  logic at_cand_r;
  pow_t cand_pow_r;
  pow_t conf_pow;

  assign off_count = LAG_W'(i_sym_smp - (LAG_W + 1)'(WIN_LEN));
  assign off_sum   = {acc_high_r, acc_low_r};

  assign step_shift = fin_r && step_r == STEP_SHIFT;
  assign step_clamp = fin_r && step_r == STEP_CLAMP;
  assign step_left = fin_r && step_r == STEP_LEFT;
  assign step_right = fin_r && step_r == STEP_RIGHT;
  assign step_compare = fin_r && step_r == STEP_CMP;

  // step counter
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      fin_r <= 1'b0;
      step_r <= '0;
      o_res_valid <= 1'b0;
    end else begin
      o_res_valid <= 1'b0;
      if (i_valid && i_last) begin
        fin_r  <= 1'b1;
        step_r <= STEP_W'(1);
      end else if (fin_r) begin
        step_r <= step_r + 1'b1;
        if (step_r == STEP_CMP) begin
          fin_r <= 1'b0;
          o_res_valid <= 1'b1;
        end
      end
    end
  end

  // peak, lowest lag wins a tie
  always_ff @(posedge i_clk) begin
    if (i_valid && (i_first || i_pow > peak_pow_r)) begin
      peak_pow_r <= i_pow;
      peak_lag_r <= i_lag;
    end
  end

  // sum of all powers, then the peak window taken off
  always_ff @(posedge i_clk) begin
    logic [LOW_W:0] low;
    if (i_valid && i_first) begin
      acc_low_r   <= i_pow[LOW_W-1:0];
      acc_carry_r <= 1'b0;
      acc_high_r  <= HIGH_W'(i_pow[ACQ_POW_W-1:LOW_W]);
    end else if (i_valid) begin
      low = (LOW_W + 1)'(acc_low_r) + (LOW_W + 1)'(i_pow[LOW_W-1:0]);
      acc_low_r   <= low[LOW_W-1:0];
      acc_carry_r <= low[LOW_W];
      acc_high_r  <= acc_high_r + HIGH_W'(i_pow[ACQ_POW_W-1:LOW_W]) + HIGH_W'(acc_carry_r);
    end else if (fin_r && step_r >= STEP_SUB && step_r < STEP_FLUSH) begin
      low = (LOW_W + 1)'(acc_low_r) + {1'b0, ~capture_r[step_r-STEP_SUB][LOW_W-1:0]} + 1'b1;
      acc_low_r <= low[LOW_W-1:0];
      acc_carry_r <= low[LOW_W];
      acc_high_r <= acc_high_r + ~HIGH_W'(capture_r[step_r-STEP_SUB][ACQ_POW_W-1:LOW_W]) +
          HIGH_W'(acc_carry_r);
    end else if (fin_r && step_r == STEP_FLUSH) begin
      acc_carry_r <= 1'b0;
      acc_high_r  <= acc_high_r + HIGH_W'(acc_carry_r);
    end
  end

  // sliding window of seven powers, lags 0 to 5 replayed after the last lag
  assign replay   = fin_r && (step_r <= STEP_REPLAY_END);
  assign shift_en = i_valid || replay;
  assign shift_in = replay ? head_r[step_r-1'b1] : i_pow;

  always_ff @(posedge i_clk) begin
    if (i_valid && i_lag < LAG_W'(REPLAY)) begin
      head_r[i_lag[2:0]] <= i_pow;
    end
    if (shift_en) begin
      window_r <= {window_r[WIN_LEN-2:0], shift_in};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      fill_r <= '0;
      shifted_r <= 1'b0;
    end else begin
      shifted_r <= shift_en;
      if (i_valid && i_first) begin
        fill_r <= 3'd1;
      end else if (shift_en && fill_r != 3'(WIN_LEN)) begin
        fill_r <= fill_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && i_first) begin
      centre_r <= LAG_W'(i_sym_smp - (LAG_W + 1)'(WIN_HALF));
    end else if (shift_en) begin
      centre_r <= ((LAG_W + 1)'(centre_r) == i_sym_smp - 1'b1) ? '0 : centre_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (shifted_r && fill_r == 3'(WIN_LEN) && centre_r == peak_lag_r) begin
      capture_r <= window_r;
    end
  end

  // The window reaches one lag either side even at LAG_TOL 0, because the
  // confirmed lag must follow the path as it drifts between blocks.
  assign grid_tol = (i_lag_tol == '0) ? 4'd1 : i_lag_tol;

  // candidate window, bounds taken modulo the symbol length
  always_ff @(posedge i_clk) begin
    cand_low_r  <= $signed({2'b0, i_cand_lag}) - $signed((LAG_W + 2)'(grid_tol));
    cand_high_r <= (LAG_W + 1)'(i_cand_lag) + (LAG_W + 1)'(grid_tol);
  end

  always_ff @(posedge i_clk) begin
    win_low_r  <= cand_low_r[LAG_W+1] ? LAG_W'(cand_low_r + $signed({1'b0, i_sym_smp})) : LAG_W'(cand_low_r);
    win_high_r <= (cand_high_r >= i_sym_smp) ? LAG_W'(cand_high_r - i_sym_smp) : LAG_W'(cand_high_r);
    win_wrap_r <= cand_low_r[LAG_W+1] || (cand_high_r >= i_sym_smp);
  end

  assign in_win = win_wrap_r ? (i_lag >= win_low_r || i_lag <= win_high_r) :
      (i_lag >= win_low_r && i_lag <= win_high_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      win_take_r  <= 1'b0;
      win_first_r <= 1'b0;
    end else begin
      win_take_r  <= i_valid && in_win;
      win_first_r <= i_valid && i_first;
    end
  end

  always_ff @(posedge i_clk) begin
    win_in_pow_r <= i_pow;
    win_in_lag_r <= i_lag;
    at_cand_r <= (i_lag == i_cand_lag);
  end

  // power at the candidate lag itself, for LAG_TOL 0
  always_ff @(posedge i_clk) begin
    if (win_first_r) begin
      cand_pow_r <= '0;
    end
    if (win_take_r && at_cand_r) begin
      cand_pow_r <= win_in_pow_r;
    end
  end

  // strongest lag of the window, lowest lag wins a tie
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      win_used_r <= 1'b0;
    end else if (win_first_r) begin
      win_used_r <= win_take_r;
    end else if (win_take_r) begin
      win_used_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (win_take_r && (win_first_r || !win_used_r || win_in_pow_r > win_pow_r)) begin
      win_pow_r <= win_in_pow_r;
      win_lag_r <= win_in_lag_r;
    end
  end

  // common scale so that both sides fit 24 bits
  always_ff @(posedge i_clk) begin
    if (fin_r && step_r == STEP_SCALE) begin
      scale_r <= '0;
      for (int b = LOW_W; b < SUM_W; b++) begin
        if (off_sum[b]) begin
          scale_r <= 6'(b - LOW_W + 1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_shift) begin
      off_scaled_r <= LOW_W'(off_sum >> scale_r);
    end
  end

  // detection and candidate tests
  assign conf_pow = (i_lag_tol == '0) ? cand_pow_r : win_pow_r;

  cuwb_acq_ratio u_det_ratio (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_shift     (step_shift),
      .i_clamp     (step_clamp),
      .i_left      (step_left),
      .i_right     (step_right),
      .i_compare   (step_compare),
      .i_pow       (peak_pow_r),
      .i_scale     (scale_r),
      .i_off_scaled(off_scaled_r),
      .i_off_count (off_count),
      .i_factor    (i_det_factor),
      .o_pass      (o_det)
  );

  cuwb_acq_ratio u_conf_ratio (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_shift     (step_shift),
      .i_clamp     (step_clamp),
      .i_left      (step_left),
      .i_right     (step_right),
      .i_compare   (step_compare),
      .i_pow       (conf_pow),
      .i_scale     (scale_r),
      .i_off_scaled(off_scaled_r),
      .i_off_count (off_count),
      .i_factor    (i_conf_factor),
      .o_pass      (o_conf)
  );

  always_ff @(posedge i_clk) begin
    if (step_compare) begin
      o_lag <= peak_lag_r;
      o_conf_lag <= win_lag_r;
    end
  end

`ifndef SYNTHESIS
  property p_no_lag_while_finishing;
    @(posedge i_clk) disable iff (!i_rst_n) fin_r |-> !i_valid;
  endproperty
  property p_first_lag_zero;
    @(posedge i_clk) disable iff (!i_rst_n) (i_valid && i_first) |-> (i_lag == '0);
  endproperty
  a_no_lag_while_finishing :
  assert property (p_no_lag_while_finishing);
  a_first_lag_zero :
  assert property (p_first_lag_zero);

  // the window always holds the candidate lag itself
  property p_window_found;
    @(posedge i_clk) disable iff (!i_rst_n) (step_shift && (LAG_W + 1)'(i_cand_lag) < i_sym_smp) |-> win_used_r;
  endproperty
  property p_window_lag;
    @(posedge i_clk) disable iff (!i_rst_n)
        (step_shift && win_used_r) |->
        (win_wrap_r ? (win_lag_r >= win_low_r || win_lag_r <= win_high_r) :
                      (win_lag_r >= win_low_r && win_lag_r <= win_high_r));
  endproperty
  a_window_found :
  assert property (p_window_found);
  a_window_lag :
  assert property (p_window_lag);
`endif

endmodule
