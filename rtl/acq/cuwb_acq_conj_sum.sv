module cuwb_acq_conj_sum #(
    parameter  int IN_W   = 12,
    parameter  int SUM_W  = 30,
    localparam int PROD_W = 2 * IN_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_kill,
    input logic i_clear,

    input logic i_valid,
    input logic signed [IN_W-1:0] i_a_re,
    input logic signed [IN_W-1:0] i_a_im,
    input logic signed [IN_W-1:0] i_b_re,
    input logic signed [IN_W-1:0] i_b_im,

    output logic signed [SUM_W-1:0] o_sum_re,
    output logic signed [SUM_W-1:0] o_sum_im
);

  logic signed [PROD_W-1:0] rr_r;
  logic signed [PROD_W-1:0] ii_r;
  logic signed [PROD_W-1:0] ir_r;
  logic signed [PROD_W-1:0] ri_r;
  logic prod_r;
  logic term_r;
  logic [1:0] add_r;
  logic signed [PROD_W:0] term_re_r;
  logic signed [PROD_W:0] term_im_r;
  logic [SUM_W-1:0] sum_re;
  logic [SUM_W-1:0] sum_im;
  logic signed [SUM_W-1:0] sum_re_r;
  logic signed [SUM_W-1:0] sum_im_r;

  // a * conj(b)
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      rr_r <= i_a_re * i_b_re;
      ii_r <= i_a_im * i_b_im;
      ir_r <= i_a_im * i_b_re;
      ri_r <= i_a_re * i_b_im;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      prod_r <= 1'b0;
      term_r <= 1'b0;
      add_r  <= '0;
    end else begin
      prod_r <= i_valid;
      term_r <= prod_r;
      add_r  <= {add_r[0], term_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (prod_r) begin
      term_re_r <= (PROD_W + 1)'(rr_r) + (PROD_W + 1)'(ii_r);
      term_im_r <= (PROD_W + 1)'(ir_r) - (PROD_W + 1)'(ri_r);
    end
  end

  // running sum
  cuwb_acq_add #(
      .WIDTH(SUM_W)
  ) u_re (
      .i_clk  (i_clk),
      .i_a    (sum_re_r),
      .i_b    (SUM_W'(term_re_r)),
      .i_carry(1'b0),
      .o_sum  (sum_re)
  );

  cuwb_acq_add #(
      .WIDTH(SUM_W)
  ) u_im (
      .i_clk  (i_clk),
      .i_a    (sum_im_r),
      .i_b    (SUM_W'(term_im_r)),
      .i_carry(1'b0),
      .o_sum  (sum_im)
  );

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      sum_re_r <= '0;
      sum_im_r <= '0;
    end else if (add_r[1]) begin
      sum_re_r <= sum_re;
      sum_im_r <= sum_im;
    end
  end

  assign o_sum_re = sum_re_r;
  assign o_sum_im = sum_im_r;

endmodule
