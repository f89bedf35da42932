module cuwb_seg_comb_pp #(
    parameter  int A_W      = 24,
    parameter  int B_W      = 24,
    parameter  int P_W      = A_W + B_W,
    localparam int DIGIT_W  = 12,
    localparam int A_DIGITS = (A_W + DIGIT_W - 1) / DIGIT_W,
    localparam int B_DIGITS = (B_W + DIGIT_W - 1) / DIGIT_W,
    localparam int COUNT    = A_DIGITS * B_DIGITS
) (
    input  logic signed [A_W-1:0] i_a,
    input  logic signed [B_W-1:0] i_b,
    output logic        [P_W-1:0] o_pp[COUNT]
);

  // lower digits unsigned, top digit signed
  for (genvar i = 0; i < A_DIGITS; i++) begin : g_a
    for (genvar j = 0; j < B_DIGITS; j++) begin : g_b
      logic signed [DIGIT_W:0] a_digit;
      logic signed [DIGIT_W:0] b_digit;
      logic signed [2*DIGIT_W+1:0] product;

      if (i == A_DIGITS - 1) begin : g_a_top
        assign a_digit = (DIGIT_W + 1)'($signed(i_a[A_W-1:i*DIGIT_W]));
      end else begin : g_a_low
        assign a_digit = {1'b0, i_a[i*DIGIT_W+:DIGIT_W]};
      end

      if (j == B_DIGITS - 1) begin : g_b_top
        assign b_digit = (DIGIT_W + 1)'($signed(i_b[B_W-1:j*DIGIT_W]));
      end else begin : g_b_low
        assign b_digit = {1'b0, i_b[j*DIGIT_W+:DIGIT_W]};
      end

      assign product = a_digit * b_digit;
      assign o_pp[i*B_DIGITS+j] = P_W'(product) << ((i + j) * DIGIT_W);
    end
  end

endmodule
