module cuwb_seg_comb_mul #(
    parameter  int A_W = 24,
    parameter  int B_W = 24,
    localparam int P_W = A_W + B_W
) (
    input  logic                  i_clk,
    input  logic signed [A_W-1:0] i_a,
    input  logic signed [B_W-1:0] i_b,
    output logic signed [P_W-1:0] o_p
);

  localparam int AL_W = A_W / 2;
  localparam int AH_W = A_W - AL_W;
  localparam int BL_W = B_W / 2;
  localparam int BH_W = B_W - BL_W;

  logic signed [AL_W:0] a_low;
  logic signed [AH_W-1:0] a_high;
  logic signed [BL_W:0] b_low;
  logic signed [BH_W-1:0] b_high;

  logic signed [AL_W+BL_W+1:0] low_low_r;
  logic signed [AL_W+BH_W:0] low_high_r;
  logic signed [AH_W+BL_W:0] high_low_r;
  logic signed [AH_W+BH_W-1:0] high_high_r;
  logic signed [P_W-1:0] low_sum_r;
  logic signed [P_W-1:0] high_sum_r;
  logic signed [P_W-1:0] product_r;

  // split operands, low halves unsigned
  assign a_low  = {1'b0, i_a[AL_W-1:0]};
  assign a_high = i_a[A_W-1:AL_W];
  assign b_low  = {1'b0, i_b[BL_W-1:0]};
  assign b_high = i_b[B_W-1:BL_W];

  // partial products
  always_ff @(posedge i_clk) begin
    low_low_r   <= a_low * b_low;
    low_high_r  <= a_low * b_high;
    high_low_r  <= a_high * b_low;
    high_high_r <= a_high * b_high;
  end

  // partial sums
  always_ff @(posedge i_clk) begin
    low_sum_r  <= P_W'(low_low_r) + (P_W'(low_high_r) <<< BL_W);
    high_sum_r <= P_W'(high_low_r) + (P_W'(high_high_r) <<< BL_W);
  end

  always_ff @(posedge i_clk) begin
    product_r <= low_sum_r + (high_sum_r <<< AL_W);
  end

  assign o_p = product_r;

endmodule
