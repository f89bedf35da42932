module cuwb_acq_vangle #(
    parameter  int IN_W    = 28,
    localparam int ANGLE_W = 16
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_kill,
    input  logic                      i_start,
    input  logic signed [   IN_W-1:0] i_x,
    input  logic signed [   IN_W-1:0] i_y,
    output logic                      o_busy,
    output logic                      o_done,
    output logic signed [ANGLE_W-1:0] o_angle
);

  localparam int SCALED_W = 12;
  localparam int SHIFT_W = $clog2(IN_W + 1);
  localparam int X_W = SCALED_W + 3;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SCALE,
    ST_LOAD
  } state_e;

  state_e state_r;
  logic take;
  logic cordic_busy;

  logic signed [IN_W-1:0] x_in_r;
  logic signed [IN_W-1:0] y_in_r;
  logic [IN_W-1:0] mag_or_r;
  logic [SHIFT_W-1:0] shift;
  logic [SHIFT_W-1:0] shift_r;
  logic signed [X_W-1:0] x_load;
  logic signed [X_W-1:0] y_load;

  // control
  assign take = i_start && !o_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      state_r <= ST_IDLE;
    end else begin
      unique case (state_r)
        ST_IDLE: begin
          if (take) begin
            state_r <= ST_SCALE;
          end
        end
        ST_SCALE: begin
          state_r <= ST_LOAD;
        end
        default: begin
          state_r <= ST_IDLE;
        end
      endcase
    end
  end

  // scale to 12 bits
  always_ff @(posedge i_clk) begin
    if (take) begin
      x_in_r   <= i_x;
      y_in_r   <= i_y;
      mag_or_r <= (i_x[IN_W-1] ? ~i_x : i_x) | (i_y[IN_W-1] ? ~i_y : i_y);
    end
  end

  always_comb begin
    shift = '0;
    for (int s = 1; s <= IN_W - SCALED_W; s++) begin
      if ((mag_or_r >> (SCALED_W - 2 + s)) != '0) begin
        shift = SHIFT_W'(s);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_SCALE) begin
      shift_r <= shift;
    end
  end

  // vectoring iterations
  assign x_load = X_W'(x_in_r >>> shift_r);
  assign y_load = X_W'(y_in_r >>> shift_r);

  cuwb_angle_cordic #(
      .X_W(X_W)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_kill),
      .i_load (state_r == ST_LOAD),
      .i_x    (x_load),
      .i_y    (y_load),
      .o_busy (cordic_busy),
      .o_done (o_done),
      .o_angle(o_angle)
  );

  assign o_busy = (state_r != ST_IDLE) || cordic_busy;

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_kill) i_start |-> !o_busy);
`endif

endmodule
