module cuwb_fe_derot
  import cuwb_pkg::*;
#(
    parameter int Y_W = 11,
    parameter int TRIG_W = 12
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_clear,
    input  logic                     i_valid,
    input  logic                     i_blank,
    input  logic signed [   Y_W-1:0] i_s0_re,
    input  logic signed [   Y_W-1:0] i_s0_im,
    input  logic signed [   Y_W-1:0] i_s1_re,
    input  logic signed [   Y_W-1:0] i_s1_im,
    input  logic signed [TRIG_W-1:0] i_cos0,
    input  logic signed [TRIG_W-1:0] i_sin0,
    input  logic signed [TRIG_W-1:0] i_cos1,
    input  logic signed [TRIG_W-1:0] i_sin1,
    output logic                     o_valid,
    output logic                     o_blank,
    output smp_cplx_t                o_s0,
    output smp_cplx_t                o_s1
);

  localparam int PROD_W = Y_W + TRIG_W;
  localparam int SUM_W = PROD_W + 1;
  localparam int SHIFT = 11;
  localparam int ROUND_W = SUM_W - SHIFT;

  logic signed [Y_W-1:0] y_re[2];
  logic signed [Y_W-1:0] y_im[2];
  logic signed [TRIG_W-1:0] cosv[2];
  logic signed [TRIG_W-1:0] sinv[2];

  assign y_re[0] = i_s0_re;
  assign y_im[0] = i_s0_im;
  assign y_re[1] = i_s1_re;
  assign y_im[1] = i_s1_im;
  assign cosv[0] = i_cos0;
  assign sinv[0] = i_sin0;
  assign cosv[1] = i_cos1;
  assign sinv[1] = i_sin1;

  // valid and blank along the three stages
  logic [2:0] valid_r;
  logic [2:0] blank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_clear) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[1:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    blank_r <= {blank_r[1:0], i_blank};
  end

  // products
  logic signed [PROD_W-1:0] re_cos_r[2];
  logic signed [PROD_W-1:0] im_sin_r[2];
  logic signed [PROD_W-1:0] im_cos_r[2];
  logic signed [PROD_W-1:0] re_sin_r[2];

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      re_cos_r[k] <= PROD_W'(y_re[k] * cosv[k]);
      im_sin_r[k] <= PROD_W'(y_im[k] * sinv[k]);
      im_cos_r[k] <= PROD_W'(y_im[k] * cosv[k]);
      re_sin_r[k] <= PROD_W'(y_re[k] * sinv[k]);
    end
  end

  // sums
  logic signed [SUM_W-1:0] z_re_r[2];
  logic signed [SUM_W-1:0] z_im_r[2];

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      z_re_r[k] <= SUM_W'(re_cos_r[k]) + SUM_W'(im_sin_r[k]);
      z_im_r[k] <= SUM_W'(im_cos_r[k]) - SUM_W'(re_sin_r[k]);
    end
  end

  // round and clamp
  function automatic logic signed [SMP_W-1:0] round_clamp(input logic signed [SUM_W-1:0] z);
    logic signed [  SUM_W-1:0] biased;
    logic signed [ROUND_W-1:0] rounded;
    biased  = z + SUM_W'(1 << (SHIFT - 1));
    rounded = ROUND_W'(biased >>> SHIFT);
    if (rounded > ROUND_W'(SMP_LIMIT)) begin
      return SMP_W'(SMP_LIMIT);
    end else if (rounded < -ROUND_W'(SMP_LIMIT)) begin
      return -SMP_W'(SMP_LIMIT);
    end
    return SMP_W'(rounded);
  endfunction

  smp_cplx_t out_r[2];

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      out_r[k].re <= valid_r[1] ? round_clamp(z_re_r[k]) : '0;
      out_r[k].im <= valid_r[1] ? round_clamp(z_im_r[k]) : '0;
    end
  end

  assign o_valid = valid_r[2];
  assign o_blank = blank_r[2];
  assign o_s0 = out_r[0];
  assign o_s1 = out_r[1];

`ifndef SYNTHESIS
  // checks
  for (genvar k = 0; k < 2; k++) begin : g_check
    a_out_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[2] |-> (out_r[k].re >= -SMP_W'(SMP_LIMIT)) && (out_r[k].re <= SMP_W'(SMP_LIMIT))
        && (out_r[k].im >= -SMP_W'(SMP_LIMIT)) && (out_r[k].im <= SMP_W'(SMP_LIMIT)));
  end
`endif

endmodule
