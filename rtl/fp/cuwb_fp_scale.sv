module cuwb_fp_scale #(
    parameter int TAG_W = 2,
    localparam int CODE_W = 16,
    localparam int MANT_W = 10,
    localparam int EXP_W = CODE_W - MANT_W,
    localparam int FACTOR_W = 8,
    localparam int PROD_W = MANT_W + 1 + FACTOR_W,
    localparam int EXP_MAX = 44,
    localparam int WIDE_W = PROD_W + EXP_MAX - 1
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_flush,
    input  logic                i_valid,
    input  logic [  CODE_W-1:0] i_code,
    input  logic [FACTOR_W-1:0] i_factor,
    input  logic                i_fine,
    input  logic [   TAG_W-1:0] i_tag,
    output logic                o_valid,
    output logic [  CODE_W-1:0] o_code,
    output logic [   TAG_W-1:0] o_tag
);

  logic [ EXP_W-1:0] exponent;
  logic [  MANT_W:0] mant;
  logic              valid_r;
  logic [PROD_W-1:0] prod_r;
  logic [ EXP_W-1:0] shift_r;
  logic              fine_r;
  logic [ TAG_W-1:0] tag_r;
  logic              wide_valid_r;
  logic [WIDE_W-1:0] wide_r;
  logic [WIDE_W-1:0] wide_nxt;
  logic [ TAG_W-1:0] wide_tag_r;

  // mantissa times factor
  assign exponent = i_code[CODE_W-1:MANT_W];
  assign mant     = (exponent == '0) ? {1'b0, i_code[MANT_W-1:0]} : {1'b1, i_code[MANT_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      prod_r  <= mant * i_factor;
      shift_r <= (exponent == '0) ? '0 : exponent - EXP_W'(1);
      fine_r  <= i_fine;
      tag_r   <= i_tag;
    end
  end

  // back to a linear power, floor of the scaled value
  always_comb begin
    wide_nxt = WIDE_W'(prod_r) << shift_r;
    wide_nxt = fine_r ? (wide_nxt >> 8) : (wide_nxt >> 3);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wide_valid_r <= 1'b0;
    end else begin
      wide_valid_r <= valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r) begin
      wide_r     <= wide_nxt;
      wide_tag_r <= tag_r;
    end
  end

  cuwb_fp_pack #(
      .IN_W  (WIDE_W),
      .SIDE_W(TAG_W)
  ) u_pack (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(wide_valid_r),
      .i_value(wide_r),
      .i_side (wide_tag_r),
      .o_valid(o_valid),
      .o_code (o_code),
      .o_side (o_tag)
  );

`ifndef SYNTHESIS
  property p_code_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid |-> 32'(exponent) <= EXP_MAX;
  endproperty
  a_code_in_range :
  assert property (p_code_in_range);
`endif

endmodule
