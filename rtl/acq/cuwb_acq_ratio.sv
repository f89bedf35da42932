module cuwb_acq_ratio
  import cuwb_pkg::*;
#(
    localparam int ACQ_POW_W = 2 * (BLK_W - 1) + 1,
    localparam int LOW_W = 24,
    localparam int HALF_W = 12,
    localparam int FACTOR_W = 8,
    localparam int SCALE_W = 6,
    localparam int RIGHT_W = LOW_W + FACTOR_W,
    localparam int LEFT_W = LOW_W + LAG_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_shift,
    input logic i_clamp,
    input logic i_left,
    input logic i_right,
    input logic i_compare,

    input logic [ACQ_POW_W-1:0] i_pow,
    input logic [SCALE_W-1:0] i_scale,
    input logic [LOW_W-1:0] i_off_scaled,
    input logic [LAG_W-1:0] i_off_count,
    input logic [FACTOR_W-1:0] i_factor,

    output logic o_pass
);

  logic [ACQ_POW_W-1:0] shift_r;
  logic [LOW_W-1:0] scaled_r;
  logic [HALF_W+FACTOR_W-1:0] right_low_r;
  logic [HALF_W+FACTOR_W-1:0] right_high_r;
  logic [HALF_W+LAG_W-1:0] left_low_r;
  logic [HALF_W+LAG_W-1:0] left_high_r;
  logic [RIGHT_W-1:0] right_r;
  logic [LEFT_W-1:0] left_r;

  always_ff @(posedge i_clk) begin
    if (i_shift) begin
      shift_r <= i_pow >> i_scale;
    end
  end

  // clamp to 24 bits, factor side split in halves
  always_ff @(posedge i_clk) begin
    if (i_clamp) begin
      scaled_r <= (shift_r[ACQ_POW_W-1:LOW_W] != '0) ? '1 : shift_r[LOW_W-1:0];
      right_low_r <= i_off_scaled[HALF_W-1:0] * i_factor;
      right_high_r <= i_off_scaled[LOW_W-1:HALF_W] * i_factor;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_left) begin
      left_low_r <= scaled_r[HALF_W-1:0] * i_off_count;
      left_high_r <= scaled_r[LOW_W-1:HALF_W] * i_off_count;
      right_r <= RIGHT_W'(right_low_r) + (RIGHT_W'(right_high_r) << HALF_W);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_right) begin
      left_r <= LEFT_W'(left_low_r) + (LEFT_W'(left_high_r) << HALF_W);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_compare) begin
      o_pass <= ({left_r, 4'b0} > (LEFT_W + 4)'(right_r));
    end
  end

`ifndef SYNTHESIS
  property p_one_step;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0({i_shift, i_clamp, i_left, i_right, i_compare});
  endproperty
  a_one_step :
  assert property (p_one_step);

  // split products against the whole ones
  property p_right_product;
    @(posedge i_clk) disable iff (!i_rst_n) ($past(i_clamp) && i_left) |=>
        (right_r == RIGHT_W'($past(i_off_scaled, 2) * $past(i_factor, 2)));
  endproperty
  property p_left_product;
    @(posedge i_clk) disable iff (!i_rst_n) ($past(i_left) && i_right) |=>
        (left_r == LEFT_W'($past(scaled_r, 2) * $past(i_off_count, 2)));
  endproperty
  a_right_product :
  assert property (p_right_product);
  a_left_product :
  assert property (p_left_product);
`endif

endmodule
