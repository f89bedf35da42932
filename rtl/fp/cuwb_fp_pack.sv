module cuwb_fp_pack #(
    parameter  int IN_W   = 54,
    parameter  int SIDE_W = 1,
    localparam int CODE_W = 16,
    localparam int MANT_W = 10,
    localparam int EXP_W  = CODE_W - MANT_W,
    localparam int POS_W  = $clog2(IN_W)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_flush,
    input  logic              i_valid,
    input  logic [  IN_W-1:0] i_value,
    input  logic [SIDE_W-1:0] i_side,
    output logic              o_valid,
    output logic [CODE_W-1:0] o_code,
    output logic [SIDE_W-1:0] o_side
);

  logic              valid_r;
  logic [  IN_W-1:0] value_r;
  logic [SIDE_W-1:0] side_r;
  logic [ POS_W-1:0] msb_nxt;
  logic [ POS_W-1:0] msb_r;
  logic              small_r;
  logic              out_valid_r;
  logic [CODE_W-1:0] code_nxt;
  logic [CODE_W-1:0] code_r;
  logic [SIDE_W-1:0] out_side_r;
  logic [MANT_W-1:0] aligned;

  // leading one
  always_comb begin
    msb_nxt = '0;
    for (int b = 0; b < IN_W; b++) begin
      if (i_value[b]) begin
        msb_nxt = POS_W'(b);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      value_r <= i_value;
      side_r  <= i_side;
      msb_r   <= msb_nxt;
      small_r <= (i_value >> MANT_W) == '0;
    end
  end

  // mantissa below the leading one, truncated
  assign aligned = MANT_W'(value_r >> (msb_r - POS_W'(MANT_W)));

  always_comb begin
    if (small_r) begin
      code_nxt = CODE_W'(value_r);
    end else begin
      code_nxt = {EXP_W'(msb_r - POS_W'(MANT_W - 1)), aligned};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r) begin
      code_r     <= code_nxt;
      out_side_r <= side_r;
    end
  end

  assign o_valid = out_valid_r;
  assign o_code  = code_r;
  assign o_side  = out_side_r;

`ifndef SYNTHESIS
  initial begin
    assert (IN_W > MANT_W && IN_W - MANT_W < (1 << EXP_W))
    else $error("pack input width out of range");
  end
  property p_code_exact_small;
    @(posedge i_clk) disable iff (!i_rst_n)
      valid_r && small_r && !i_flush |=> o_code[CODE_W-1:MANT_W] == '0;
  endproperty
  a_code_exact_small :
  assert property (p_code_exact_small);
`endif

endmodule
