module cuwb_acq_add #(
    parameter  int WIDTH  = 48,
    localparam int LOW_W  = 24,
    localparam int HIGH_W = WIDTH - LOW_W
) (
    input  logic             i_clk,
    input  logic [WIDTH-1:0] i_a,
    input  logic [WIDTH-1:0] i_b,
    input  logic             i_carry,
    output logic [WIDTH-1:0] o_sum
);

  logic [LOW_W:0] low_r;
  logic [HIGH_W-1:0] a_high_r;
  logic [HIGH_W-1:0] b_high_r;

  // low half first, carry into the high half one cycle later
  always_ff @(posedge i_clk) begin
    low_r <= (LOW_W + 1)'(i_a[LOW_W-1:0]) + (LOW_W + 1)'(i_b[LOW_W-1:0]) + (LOW_W + 1)'(i_carry);
    a_high_r <= i_a[WIDTH-1:LOW_W];
    b_high_r <= i_b[WIDTH-1:LOW_W];
  end

  always_ff @(posedge i_clk) begin
    o_sum <= {a_high_r + b_high_r + HIGH_W'(low_r[LOW_W]), low_r[LOW_W-1:0]};
  end

`ifndef SYNTHESIS
  initial begin
    assert (WIDTH > LOW_W && HIGH_W <= LOW_W + 2)
    else $error("adder width out of range");
  end
`endif

endmodule
