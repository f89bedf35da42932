module cuwb_sfd_mag #(
    parameter int IN_W = 18
) (
    input  logic                   i_clk,
    input  logic signed [IN_W-1:0] i_re,
    input  logic signed [IN_W-1:0] i_im,
    output logic        [  IN_W:0] o_mag
);

  localparam int MAG_W = IN_W + 1;

  logic [MAG_W-1:0] abs_re_r;
  logic [MAG_W-1:0] abs_im_r;
  logic [MAG_W-1:0] large_r;
  logic [MAG_W-1:0] small_r;
  logic [MAG_W-1:0] scaled_r;
  logic [MAG_W-1:0] half_r;
  logic [MAG_W-1:0] large_d_r;
  logic [MAG_W-1:0] mixed_r;
  logic [MAG_W-1:0] large_dd_r;
  logic [MAG_W-1:0] mag_r;

  // magnitude max(x, x - x/8 + y/2), with x and y the larger and smaller part
  always_ff @(posedge i_clk) begin
    abs_re_r <= i_re[IN_W-1] ? MAG_W'(-i_re) : MAG_W'(i_re);
    abs_im_r <= i_im[IN_W-1] ? MAG_W'(-i_im) : MAG_W'(i_im);
    if (abs_re_r >= abs_im_r) begin
      large_r <= abs_re_r;
      small_r <= abs_im_r;
    end else begin
      large_r <= abs_im_r;
      small_r <= abs_re_r;
    end

    scaled_r   <= large_r - (large_r >> 3);
    half_r     <= small_r >> 1;
    large_d_r  <= large_r;
    mixed_r    <= scaled_r + half_r;
    large_dd_r <= large_d_r;
    mag_r      <= (mixed_r > large_dd_r) ? mixed_r : large_dd_r;
  end

  assign o_mag = mag_r;

endmodule
