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
  localparam int STEPS = 14;
  localparam int STEP_W = 4;
  localparam int X_W = SCALED_W + 3;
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

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SCALE,
    ST_LOAD,
    ST_ITER
  } state_e;

  state_e state_r;
  logic done_r;
  logic [STEP_W-1:0] step_r;

  logic signed [IN_W-1:0] x_in_r;
  logic signed [IN_W-1:0] y_in_r;
  logic [IN_W-1:0] mag_or_r;
  logic [SHIFT_W-1:0] shift;
  logic [SHIFT_W-1:0] shift_r;

  // control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      state_r <= ST_IDLE;
      done_r  <= 1'b0;
      step_r  <= '0;
    end else begin
      done_r <= 1'b0;
      unique case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r <= ST_SCALE;
          end
        end
        ST_SCALE: begin
          state_r <= ST_LOAD;
        end
        ST_LOAD: begin
          state_r <= ST_ITER;
          step_r  <= '0;
        end
        default: begin
          step_r <= step_r + 1'b1;
          if (step_r == STEP_W'(STEPS - 1)) begin
            state_r <= ST_IDLE;
            done_r  <= 1'b1;
          end
        end
      endcase
    end
  end

  // scale to 12 bits
  always_ff @(posedge i_clk) begin
    if (i_start && state_r == ST_IDLE) begin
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
  logic signed [X_W-1:0] x_r;
  logic signed [X_W-1:0] y_r;
  logic [ANGLE_W-1:0] z_r;
  logic signed [X_W-1:0] x_load;
  logic signed [X_W-1:0] y_load;
  logic signed [X_W-1:0] x_shifted;
  logic signed [X_W-1:0] y_shifted;

  assign x_load = X_W'(x_in_r >>> shift_r);
  assign y_load = X_W'(y_in_r >>> shift_r);
  assign x_shifted = x_r >>> step_r;
  assign y_shifted = y_r >>> step_r;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_LOAD) begin
      if (x_load[X_W-1]) begin
        x_r <= -x_load;
        y_r <= -y_load;
        z_r <= HALF_TURN;
      end else begin
        x_r <= x_load;
        y_r <= y_load;
        z_r <= '0;
      end
    end else if (state_r == ST_ITER) begin
      if (!y_r[X_W-1]) begin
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

  assign o_busy  = (state_r != ST_IDLE);
  assign o_done  = done_r;
  assign o_angle = z_r;

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_kill) i_start |-> state_r == ST_IDLE);
  a_step_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_ITER |-> step_r < STEP_W'(STEPS));
`endif

endmodule
