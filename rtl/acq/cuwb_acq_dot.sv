module cuwb_acq_dot
  import cuwb_pkg::*;
#(
    parameter  int COUNT = ACQ_STRONG,
    localparam int ANGLE_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_kill,

    input logic i_start,
    input blk_cplx_t [COUNT-1:0] i_a,
    input pre_cplx_t [COUNT-1:0] i_b,

    output logic o_busy,
    output logic o_done,
    output logic signed [ANGLE_W-1:0] o_angle
);

  localparam int SCALED_W = 12;
  localparam int PROD_W = 2 * SCALED_W;
  localparam int TERM_W = PROD_W + 1;
  localparam int DOT_W = 28;
  localparam int LOW_W = 14;
  localparam int HIGH_W = DOT_W - LOW_W;
  localparam int SHIFT_W = 5;
  localparam int INDEX_W = $clog2(COUNT);
  localparam int STAGES = 4;

  typedef struct packed {
    logic signed [SCALED_W-1:0] re;
    logic signed [SCALED_W-1:0] im;
  } scaled_cplx_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_MAG,
    ST_SHIFT,
    ST_MAC,
    ST_DRAIN,
    ST_ANGLE
  } state_e;

  state_e state_r;
  logic [INDEX_W:0] index_r;
  logic [STAGES-1:0] pipe_r;

  blk_cplx_t [COUNT-1:0] a_r;
  pre_cplx_t [COUNT-1:0] b_r;
  logic [BLK_W-1:0] a_or_r;
  logic [PRE_W-1:0] b_or_r;
  logic [SHIFT_W-1:0] a_shift_r;
  logic [SHIFT_W-1:0] b_shift_r;
  logic angle_busy;
  logic angle_done;

  // sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      state_r <= ST_IDLE;
      index_r <= '0;
      pipe_r  <= '0;
    end else begin
      pipe_r <= {pipe_r[STAGES-2:0], 1'b0};
      unique case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r <= ST_MAG;
          end
        end
        ST_MAG: begin
          state_r <= ST_SHIFT;
        end
        ST_SHIFT: begin
          state_r <= ST_MAC;
          index_r <= '0;
        end
        ST_MAC: begin
          pipe_r[0] <= 1'b1;
          index_r   <= index_r + 1'b1;
          if (index_r == (INDEX_W + 1)'(COUNT - 1)) begin
            state_r <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (pipe_r == '0) begin
            state_r <= ST_ANGLE;
          end
        end
        default: begin
          if (angle_done) begin
            state_r <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // magnitudes of both sets
  always_ff @(posedge i_clk) begin
    if (i_start && state_r == ST_IDLE) begin
      a_r <= i_a;
      b_r <= i_b;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [BLK_W-1:0] a_or;
    logic [PRE_W-1:0] b_or;
    a_or = '0;
    b_or = '0;
    for (int i = 0; i < COUNT; i++) begin
      a_or = a_or | (a_r[i].re[BLK_W-1] ? ~a_r[i].re : a_r[i].re);
      a_or = a_or | (a_r[i].im[BLK_W-1] ? ~a_r[i].im : a_r[i].im);
      b_or = b_or | (b_r[i].re[PRE_W-1] ? ~b_r[i].re : b_r[i].re);
      b_or = b_or | (b_r[i].im[PRE_W-1] ? ~b_r[i].im : b_r[i].im);
    end
    if (state_r == ST_MAG) begin
      a_or_r <= a_or;
      b_or_r <= b_or;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_SHIFT) begin
      a_shift_r <= '0;
      b_shift_r <= '0;
      for (int s = 1; s <= BLK_W - SCALED_W; s++) begin
        if ((a_or_r >> (SCALED_W - 2 + s)) != '0) begin
          a_shift_r <= SHIFT_W'(s);
        end
      end
      for (int s = 1; s <= PRE_W - SCALED_W; s++) begin
        if ((b_or_r >> (SCALED_W - 2 + s)) != '0) begin
          b_shift_r <= SHIFT_W'(s);
        end
      end
    end
  end

  // scale, multiply, combine, accumulate
  scaled_cplx_t a_s_r;
  scaled_cplx_t b_s_r;
  logic signed [PROD_W-1:0] rr_r;
  logic signed [PROD_W-1:0] ii_r;
  logic signed [PROD_W-1:0] ir_r;
  logic signed [PROD_W-1:0] ri_r;
  logic signed [TERM_W-1:0] term_re_r;
  logic signed [TERM_W-1:0] term_im_r;
  logic [LOW_W:0] low_re;
  logic [LOW_W:0] low_im;
  logic [LOW_W-1:0] acc_re_low_r;
  logic [LOW_W-1:0] acc_im_low_r;
  logic signed [HIGH_W-1:0] acc_re_high_r;
  logic signed [HIGH_W-1:0] acc_im_high_r;
  logic carry_re_r;
  logic carry_im_r;
  logic signed [DOT_W-1:0] dot_re;
  logic signed [DOT_W-1:0] dot_im;

  always_ff @(posedge i_clk) begin
    a_s_r.re <= SCALED_W'(a_r[index_r[INDEX_W-1:0]].re >>> a_shift_r);
    a_s_r.im <= SCALED_W'(a_r[index_r[INDEX_W-1:0]].im >>> a_shift_r);
    b_s_r.re <= SCALED_W'(b_r[index_r[INDEX_W-1:0]].re >>> b_shift_r);
    b_s_r.im <= SCALED_W'(b_r[index_r[INDEX_W-1:0]].im >>> b_shift_r);
  end

  always_ff @(posedge i_clk) begin
    rr_r <= a_s_r.re * b_s_r.re;
    ii_r <= a_s_r.im * b_s_r.im;
    ir_r <= a_s_r.im * b_s_r.re;
    ri_r <= a_s_r.re * b_s_r.im;
  end

  always_ff @(posedge i_clk) begin
    term_re_r <= TERM_W'(rr_r) + TERM_W'(ii_r);
    term_im_r <= TERM_W'(ir_r) - TERM_W'(ri_r);
  end

  // the low half carries into the high half one cycle later
  assign low_re = (LOW_W + 1)'(acc_re_low_r) + (LOW_W + 1)'(term_re_r[LOW_W-1:0]);
  assign low_im = (LOW_W + 1)'(acc_im_low_r) + (LOW_W + 1)'(term_im_r[LOW_W-1:0]);

  always_ff @(posedge i_clk) begin
    if (state_r == ST_SHIFT) begin
      acc_re_low_r  <= '0;
      acc_im_low_r  <= '0;
      acc_re_high_r <= '0;
      acc_im_high_r <= '0;
      carry_re_r    <= 1'b0;
      carry_im_r    <= 1'b0;
    end else if (pipe_r[STAGES-2]) begin
      acc_re_low_r <= low_re[LOW_W-1:0];
      acc_im_low_r <= low_im[LOW_W-1:0];
      carry_re_r <= low_re[LOW_W];
      carry_im_r <= low_im[LOW_W];
      acc_re_high_r <= acc_re_high_r + HIGH_W'(term_re_r >>> LOW_W) + HIGH_W'(carry_re_r);
      acc_im_high_r <= acc_im_high_r + HIGH_W'(term_im_r >>> LOW_W) + HIGH_W'(carry_im_r);
    end else if (pipe_r[STAGES-1]) begin
      carry_re_r <= 1'b0;
      carry_im_r <= 1'b0;
      acc_re_high_r <= acc_re_high_r + HIGH_W'(carry_re_r);
      acc_im_high_r <= acc_im_high_r + HIGH_W'(carry_im_r);
    end
  end

  assign dot_re = {acc_re_high_r, acc_re_low_r};
  assign dot_im = {acc_im_high_r, acc_im_low_r};

  cuwb_acq_vangle #(
      .IN_W(DOT_W)
  ) u_angle (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_kill (i_kill),
      .i_start(state_r == ST_DRAIN && pipe_r == '0),
      .i_x    (dot_re),
      .i_y    (dot_im),
      .o_busy (angle_busy),
      .o_done (angle_done),
      .o_angle(o_angle)
  );

  assign o_busy = (state_r != ST_IDLE);
  assign o_done = angle_done;

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_kill) i_start |-> state_r == ST_IDLE);
  a_angle_in_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_kill) angle_busy |-> state_r == ST_ANGLE);
`endif

endmodule
