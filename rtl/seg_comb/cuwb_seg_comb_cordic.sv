module cuwb_seg_comb_cordic
  import cuwb_pkg::*;
#(
    parameter int IN_W = 55,
    parameter int ROT_W = 18,
    localparam int ITERATIONS = 15
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_clear,
    input  logic                      i_valid,
    input  logic signed [   IN_W-1:0] i_re,
    input  logic signed [   IN_W-1:0] i_im,
    output logic                      o_valid,
    output logic        [PHASE_W-1:0] o_phase,
    output logic signed [  ROT_W-1:0] o_rot_re,
    output logic signed [  ROT_W-1:0] o_rot_im
);

  localparam int CORDIC_W = 24;
  localparam int NORM_MSB = 19;
  localparam int SHIFT_W = $clog2(IN_W);
  localparam logic signed [ROT_W-1:0] ROT_START = ROT_W'(19898);
  localparam logic signed [ROT_W-1:0] ROT_UNIT = ROT_W'(32768);
  localparam logic [PHASE_W-1:0] HALF_TURN = PHASE_W'(32768);

  typedef struct packed {
    logic zero;
    logic signed [CORDIC_W-1:0] x;
    logic signed [CORDIC_W-1:0] y;
    logic [PHASE_W-1:0] z;
    logic signed [ROT_W-1:0] u;
    logic signed [ROT_W-1:0] v;
  } stage_t;

  function automatic logic [PHASE_W-1:0] atan_step(input int i);
    case (i)
      0: atan_step = PHASE_W'(8192);
      1: atan_step = PHASE_W'(4836);
      2: atan_step = PHASE_W'(2555);
      3: atan_step = PHASE_W'(1297);
      4: atan_step = PHASE_W'(651);
      5: atan_step = PHASE_W'(326);
      6: atan_step = PHASE_W'(163);
      7: atan_step = PHASE_W'(81);
      8: atan_step = PHASE_W'(41);
      9: atan_step = PHASE_W'(20);
      10: atan_step = PHASE_W'(10);
      11: atan_step = PHASE_W'(5);
      12: atan_step = PHASE_W'(3);
      default: atan_step = PHASE_W'(1);
    endcase
  endfunction

  logic [IN_W-1:0] ones;
  logic [SHIFT_W-1:0] msb;
  logic [SHIFT_W-1:0] shift;

  logic norm_valid_r;
  logic norm_zero_r;
  logic [SHIFT_W-1:0] norm_shift_r;
  logic signed [IN_W-1:0] norm_re_r;
  logic signed [IN_W-1:0] norm_im_r;

  logic quad_valid_r;
  logic quad_zero_r;
  logic signed [CORDIC_W-1:0] quad_x_r;
  logic signed [CORDIC_W-1:0] quad_y_r;

  logic stage_valid_r[ITERATIONS+1];
  stage_t stage_r[ITERATIONS+1];

  // normalise on the leading bit of either part
  always_comb begin
    ones = (i_re < 0 ? ~i_re : i_re) | (i_im < 0 ? ~i_im : i_im);
    msb  = '0;
    for (int bit_index = 0; bit_index < IN_W; bit_index++) begin
      if (ones[bit_index]) begin
        msb = SHIFT_W'(bit_index);
      end
    end
    shift = (msb > SHIFT_W'(NORM_MSB)) ? msb - SHIFT_W'(NORM_MSB) : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      norm_valid_r <= 1'b0;
      quad_valid_r <= 1'b0;
    end else begin
      norm_valid_r <= i_valid;
      quad_valid_r <= norm_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    norm_zero_r  <= (i_re == '0) && (i_im == '0);
    norm_shift_r <= shift;
    norm_re_r    <= i_re;
    norm_im_r    <= i_im;
  end

  always_ff @(posedge i_clk) begin
    quad_zero_r <= norm_zero_r;
    quad_x_r    <= CORDIC_W'(norm_re_r >>> norm_shift_r);
    quad_y_r    <= CORDIC_W'(norm_im_r >>> norm_shift_r);
  end

  // left half-plane turned by pi
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      stage_valid_r[0] <= 1'b0;
    end else begin
      stage_valid_r[0] <= quad_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    stage_r[0].zero <= quad_zero_r;
    stage_r[0].v    <= '0;
    if (quad_x_r < 0) begin
      stage_r[0].x <= -quad_x_r;
      stage_r[0].y <= -quad_y_r;
      stage_r[0].z <= HALF_TURN;
      stage_r[0].u <= -ROT_START;
    end else begin
      stage_r[0].x <= quad_x_r;
      stage_r[0].y <= quad_y_r;
      stage_r[0].z <= '0;
      stage_r[0].u <= ROT_START;
    end
  end

  // micro-rotations, applied alike to the product and the derotation factor
  for (genvar i = 0; i < ITERATIONS; i++) begin : g_iteration
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        stage_valid_r[i+1] <= 1'b0;
      end else begin
        stage_valid_r[i+1] <= stage_valid_r[i];
      end
    end

    always_ff @(posedge i_clk) begin
      stage_r[i+1].zero <= stage_r[i].zero;
      if (stage_r[i].y < 0) begin
        stage_r[i+1].x <= stage_r[i].x - (stage_r[i].y >>> i);
        stage_r[i+1].y <= stage_r[i].y + (stage_r[i].x >>> i);
        stage_r[i+1].z <= stage_r[i].z - atan_step(i);
        stage_r[i+1].u <= stage_r[i].u - (stage_r[i].v >>> i);
        stage_r[i+1].v <= stage_r[i].v + (stage_r[i].u >>> i);
      end else begin
        stage_r[i+1].x <= stage_r[i].x + (stage_r[i].y >>> i);
        stage_r[i+1].y <= stage_r[i].y - (stage_r[i].x >>> i);
        stage_r[i+1].z <= stage_r[i].z + atan_step(i);
        stage_r[i+1].u <= stage_r[i].u + (stage_r[i].v >>> i);
        stage_r[i+1].v <= stage_r[i].v - (stage_r[i].u >>> i);
      end
    end
  end

  assign o_valid  = stage_valid_r[ITERATIONS];
  assign o_phase  = stage_r[ITERATIONS].zero ? '0 : stage_r[ITERATIONS].z;
  assign o_rot_re = stage_r[ITERATIONS].zero ? ROT_UNIT : stage_r[ITERATIONS].u;
  assign o_rot_im = stage_r[ITERATIONS].zero ? '0 : stage_r[ITERATIONS].v;

endmodule
