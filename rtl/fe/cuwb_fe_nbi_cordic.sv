module cuwb_fe_nbi_cordic #(
    parameter  int IN_W    = 12,
    localparam int ANGLE_W = 16
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_clear,
    input  logic                      i_start,
    input  logic signed [   IN_W-1:0] i_x,
    input  logic signed [   IN_W-1:0] i_y,
    output logic                      o_done,
    output logic signed [ANGLE_W-1:0] o_angle
);

  localparam int X_W = IN_W + 2;

  logic busy;

  // inputs taken unscaled, with two bits of growth
  cuwb_angle_cordic #(
      .X_W(X_W)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_load (i_start),
      .i_x    (X_W'(i_x)),
      .i_y    (X_W'(i_y)),
      .o_busy (busy),
      .o_done (o_done),
      .o_angle(o_angle)
  );

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_start |-> !busy);
`endif

endmodule
