module cuwb_fe_align
  import cuwb_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_clear,
    input  logic                      i_confirm,
    input  logic                      i_drift_valid,
    input  logic signed [DRIFT_W-1:0] i_drift,
    input  logic        [       15:0] i_drift_ratio,
    input  logic                      i_valid,
    input  logic                      i_blank,
    input  smp_cplx_t                 i_s0,
    input  smp_cplx_t                 i_s1,
    output smp_t                      o_smp,
    output logic signed [ SLIP_W-1:0] o_slip
);

  localparam int RATIO_W = 16;
  localparam int RATE_W = 24;
  localparam int HIGH_W = DRIFT_W + 1;
  localparam int DRIFT_ACC_W = 24;
  localparam int STEP_COUNT_W = $clog2(RATIO_W + 1);
  localparam logic [DRIFT_ACC_W-1:0] ACC_START = DRIFT_ACC_W'(1) << (DRIFT_ACC_W - 1);
  // A receive window of 2^32 chips slips under 2^19 samples at 40 ppm. The
  // count saturates at its own range only to survive an endless search.
  localparam int NET_W = 24;
  localparam logic signed [NET_W-1:0] NET_MAX = {1'b0, {(NET_W - 1) {1'b1}}};
  localparam logic signed [NET_W-1:0] NET_MIN = {1'b1, {(NET_W - 1) {1'b0}}};
  localparam logic signed [SLIP_W-1:0] SLIP_MAX = {1'b0, {(SLIP_W - 1) {1'b1}}};
  localparam logic signed [SLIP_W-1:0] SLIP_MIN = {1'b1, {(SLIP_W - 1) {1'b0}}};

  // drift rate, serial multiply of drift by ratio
  logic mul_busy_r;
  logic [STEP_COUNT_W-1:0] mul_count_r;
  logic signed [DRIFT_W-1:0] mul_drift_r;
  logic [RATIO_W-1:0] mul_ratio_r;
  logic signed [HIGH_W-1:0] mul_high_r;
  logic [RATIO_W-1:0] mul_low_r;
  logic signed [HIGH_W:0] mul_sum;
  logic signed [HIGH_W+1:0] product_top;
  logic signed [RATE_W-1:0] rate_r;
  logic signed [RATE_W-1:0] rate_sat;

  assign mul_sum = (HIGH_W + 1)'(mul_high_r) + (mul_ratio_r[0] ? (HIGH_W + 1)'(mul_drift_r) : '0);
  assign product_top = (HIGH_W + 2)'($signed({mul_high_r, mul_low_r[RATIO_W-1]}));

  always_comb begin
    if (product_top > (HIGH_W + 2)'(2 ** (RATE_W - 1) - 1)) begin
      rate_sat = {1'b0, {(RATE_W - 1) {1'b1}}};
    end else if (product_top < -(HIGH_W + 2)'(2 ** (RATE_W - 1))) begin
      rate_sat = {1'b1, {(RATE_W - 1) {1'b0}}};
    end else begin
      rate_sat = RATE_W'(product_top);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_busy_r  <= 1'b0;
      mul_count_r <= '0;
      rate_r      <= '0;
    end else if (i_clear) begin
      mul_busy_r  <= 1'b0;
      mul_count_r <= '0;
      rate_r      <= '0;
    end else if (i_drift_valid) begin
      mul_busy_r  <= 1'b1;
      mul_count_r <= STEP_COUNT_W'(RATIO_W);
    end else if (mul_busy_r) begin
      if (mul_count_r != '0) begin
        mul_count_r <= mul_count_r - 1'b1;
      end else begin
        mul_busy_r <= 1'b0;
        rate_r     <= rate_sat;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_drift_valid) begin
      mul_drift_r <= i_drift;
      mul_ratio_r <= i_drift_ratio;
      mul_high_r  <= '0;
      mul_low_r   <= '0;
    end else if (mul_count_r != '0) begin
      mul_ratio_r <= mul_ratio_r >> 1;
      mul_high_r  <= HIGH_W'(mul_sum >>> 1);
      mul_low_r   <= {mul_sum[0], mul_low_r[RATIO_W-1:1]};
    end
  end

  // accumulator and tap
  logic enable_r;
  logic [DRIFT_ACC_W-1:0] acc_r;
  logic signed [1:0] tap_r;
  logic [CHIP_W-1:0] chip_r;
  logic signed [NET_W-1:0] net_r;
  logic slip_fits;
  logic signed [DRIFT_ACC_W+1:0] acc_step;
  logic step;
  logic insert;
  logic drop;
  logic whole;
  logic [DRIFT_ACC_W-1:0] acc_nxt;
  logic signed [1:0] tap_nxt;
  logic [CHIP_W-1:0] chip_nxt;
  logic [CHIP_W-1:0] chip_next;
  logic [CHIP_W-1:0] chip_skip;
  logic signed [NET_W-1:0] net_nxt;

  // both chip increments are formed ahead so that the step only selects
  assign chip_next = chip_r + CHIP_W'(1);
  assign chip_skip = chip_r + CHIP_W'(2);
  assign acc_step = (DRIFT_ACC_W + 2)'({1'b0, acc_r}) - (DRIFT_ACC_W + 2)'(rate_r);
  assign step = i_valid && enable_r;
  assign insert = step && acc_step[DRIFT_ACC_W+1];
  assign drop = step && !acc_step[DRIFT_ACC_W+1] && acc_step[DRIFT_ACC_W];

  always_comb begin
    acc_nxt  = acc_r;
    tap_nxt  = tap_r;
    chip_nxt = chip_r;
    net_nxt  = net_r;
    whole    = 1'b0;
    if (step) begin
      acc_nxt = acc_step[DRIFT_ACC_W-1:0];
    end
    if (insert) begin
      whole   = (tap_r == -2'sd1);
      tap_nxt = whole ? 2'sd0 : tap_r - 2'sd1;
      if (net_r != NET_MIN) begin
        net_nxt = net_r - 1'b1;
      end
    end else if (drop) begin
      whole   = (tap_r == 2'sd1);
      tap_nxt = whole ? 2'sd0 : tap_r + 2'sd1;
      if (net_r != NET_MAX) begin
        net_nxt = net_r + 1'b1;
      end
    end
    if (i_valid) begin
      if (insert && whole) begin
        chip_nxt = chip_skip;
      end else if (!(drop && whole)) begin
        chip_nxt = chip_next;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      acc_r    <= ACC_START;
      tap_r    <= '0;
      chip_r   <= '1;
      net_r    <= '0;
    end else if (i_clear) begin
      enable_r <= 1'b0;
      acc_r    <= ACC_START;
      tap_r    <= '0;
      chip_r   <= '1;
      net_r    <= '0;
    end else begin
      enable_r <= enable_r || i_confirm;
      acc_r    <= acc_nxt;
      tap_r    <= tap_nxt;
      chip_r   <= chip_nxt;
      net_r    <= net_nxt;
    end
  end

  // delay line, one pair and the second sample of the pair before
  logic pair_valid_r;
  logic pair_drop_r;
  smp_cplx_t line_s0_r;
  smp_cplx_t line_s1_r;
  logic line_blank_r;
  smp_cplx_t prev_s1_r;
  logic prev_blank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_valid_r <= 1'b0;
      pair_drop_r  <= 1'b0;
    end else if (i_clear) begin
      pair_valid_r <= 1'b0;
      pair_drop_r  <= 1'b0;
    end else begin
      pair_valid_r <= i_valid;
      pair_drop_r  <= drop && whole;
    end
  end

  always_ff @(posedge i_clk) begin
    prev_s1_r    <= line_s1_r;
    prev_blank_r <= line_blank_r;
    line_s0_r    <= i_s0;
    line_s1_r    <= i_s1;
    line_blank_r <= i_valid && i_blank;
  end

  // tap select
  smp_t out_nxt;
  smp_t out_r;
  logic next_blank;

  assign next_blank = i_valid && i_blank;

  always_comb begin
    out_nxt.valid = pair_valid_r && !pair_drop_r;
    out_nxt.chip  = chip_r;
    out_nxt.frac  = acc_r[DRIFT_ACC_W-1-:FRAC_W];
    unique case (tap_r)
      -2'sd1: begin
        out_nxt.s0    = prev_s1_r;
        out_nxt.s1    = line_s0_r;
        out_nxt.blank = prev_blank_r || line_blank_r;
      end
      2'sd1: begin
        out_nxt.s0    = line_s1_r;
        out_nxt.s1    = i_s0;
        out_nxt.blank = line_blank_r || next_blank;
      end
      default: begin
        out_nxt.s0    = line_s0_r;
        out_nxt.s1    = line_s1_r;
        out_nxt.blank = line_blank_r;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r.valid <= 1'b0;
    end else if (i_clear) begin
      out_r.valid <= 1'b0;
    end else begin
      out_r.valid <= out_nxt.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    out_r.blank <= out_nxt.blank;
    out_r.chip  <= out_nxt.chip;
    out_r.frac  <= out_nxt.frac;
    out_r.s0    <= out_nxt.s0;
    out_r.s1    <= out_nxt.s1;
  end

  assign o_smp  = out_r;
  // net slip saturated for the result, the count itself never saturates
  assign slip_fits = net_r[NET_W-1:SLIP_W-1] == '0 || net_r[NET_W-1:SLIP_W-1] == '1;
  assign o_slip = slip_fits ? net_r[SLIP_W-1:0] : net_r[NET_W-1] ? SLIP_MIN : SLIP_MAX;

`ifndef SYNTHESIS
  // checks
  a_tap_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tap_r != 2'sb10);
  a_hold_before_confirm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !enable_r |-> !insert && !drop);
  a_drop_is_valid_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pair_valid_r && pair_drop_r |=> !out_r.valid);
`endif

endmodule
