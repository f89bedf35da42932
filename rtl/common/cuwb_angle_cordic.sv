module cuwb_angle_cordic #(
    parameter  int X_W     = 14,
    localparam int ANGLE_W = 16
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_clear,
    input  logic                      i_load,
    input  logic signed [    X_W-1:0] i_x,
    input  logic signed [    X_W-1:0] i_y,
    output logic                      o_busy,
    output logic                      o_done,
    output logic signed [ANGLE_W-1:0] o_angle
);

  localparam int STEPS = 14;
  localparam int STEP_W = 4;
  localparam logic [ANGLE_W-1:0] HALF_TURN = ANGLE_W'(1) << (ANGLE_W - 1);

  // round(2^16 * atan(2^-i) / (2*pi))
  localparam logic [ANGLE_W-1:0] ATAN_TABLE[STEPS] = '{
      16'd8192,
      16'd4836,
      16'd2555,
      16'd1297,
      16'd651,
      16'd326,
      16'd163,
      16'd81,
      16'd41,
      16'd20,
      16'd10,
      16'd5,
      16'd3,
      16'd1
  };

  // control
  logic busy_r;
  logic done_r;
  logic [STEP_W-1:0] step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      busy_r <= 1'b0;
      done_r <= 1'b0;
      step_r <= '0;
    end else begin
      done_r <= 1'b0;
      if (i_load) begin
        busy_r <= 1'b1;
        step_r <= '0;
      end else if (busy_r) begin
        step_r <= step_r + 1'b1;
        if (step_r == STEP_W'(STEPS - 1)) begin
          busy_r <= 1'b0;
          done_r <= 1'b1;
        end
      end
    end
  end

  // vectoring iterations
  logic signed [X_W-1:0] x_r;
  logic signed [X_W-1:0] y_r;
  logic [ANGLE_W-1:0] z_r;
  logic signed [X_W-1:0] x_shifted;
  logic signed [X_W-1:0] y_shifted;
  logic rotate_down;

  assign x_shifted   = x_r >>> step_r;
  assign y_shifted   = y_r >>> step_r;
  assign rotate_down = !y_r[X_W-1];

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      if (i_x[X_W-1]) begin
        x_r <= -i_x;
        y_r <= -i_y;
        z_r <= HALF_TURN;
      end else begin
        x_r <= i_x;
        y_r <= i_y;
        z_r <= '0;
      end
    end else if (busy_r) begin
      if (rotate_down) begin
        x_r <= x_r + y_shifted;
        y_r <= y_r - x_shifted;
        z_r <= z_r + ATAN_TABLE[step_r];
      end else begin
        x_r <= x_r - y_shifted;
        y_r <= y_r + x_shifted;
        z_r <= z_r - ATAN_TABLE[step_r];
      end
    end
  end

  assign o_busy  = busy_r;
  assign o_done  = done_r;
  assign o_angle = z_r;

`ifndef SYNTHESIS
  a_done_after_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) o_done |-> $past(busy_r));
  a_step_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> step_r < STEP_W'(STEPS));
`endif

endmodule
