module cuwb_fe_nbi_det
  import cuwb_pkg::*;
#(
    parameter int Y_W = 11
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_clear,
    input  logic                        i_valid,
    input  logic                        i_blank,
    input  logic                        i_enable,
    input  logic        [NBI_THR_W-1:0] i_threshold,
    input  logic signed [      Y_W-1:0] i_s0_re,
    input  logic signed [      Y_W-1:0] i_s0_im,
    input  logic signed [      Y_W-1:0] i_s1_re,
    input  logic signed [      Y_W-1:0] i_s1_im,
    output logic                        o_start,
    output logic signed [    NCO_W-1:0] o_freq
);

  localparam int WINDOW_PAIRS = 2048;
  localparam int COUNT_W = $clog2(WINDOW_PAIRS);
  localparam int LAG_PAIRS = 16;
  localparam int LAG_SHIFT = 5;
  localparam int WAIT_PAIRS = 64;
  localparam int WAIT_W = $clog2(WAIT_PAIRS + 1);
  localparam int START_WAIT = 2;
  localparam int PROD_W = 2 * Y_W;
  localparam int CPLX_W = PROD_W + 1;
  localparam int TERM_W = CPLX_W + 1;
  localparam int SUM_W = 35;
  localparam int NORM_W = 12;
  localparam int POWER_N_W = NORM_W - 1;
  localparam int ANGLE_W = 16;
  localparam int FINE_W = ANGLE_W + LAG_SHIFT;
  localparam int RE = 0;
  localparam int IM = 1;

  typedef logic signed [Y_W-1:0] y_pair_t[2][2];

  y_pair_t y_in;

  assign y_in[0][RE] = i_s0_re;
  assign y_in[0][IM] = i_s0_im;
  assign y_in[1][RE] = i_s1_re;
  assign y_in[1][IM] = i_s1_im;

  // window position and lag line
  logic [COUNT_W-1:0] count_r;
  logic [LAG_PAIRS-1:0] line_valid_r;
  y_pair_t line_r[LAG_PAIRS];
  logic take;
  logic window_first;
  logic window_last;

  assign take = i_valid && !i_blank;
  assign window_first = (count_r == '0);
  assign window_last = (count_r == COUNT_W'(WINDOW_PAIRS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r      <= '0;
      line_valid_r <= '0;
    end else if (i_clear) begin
      count_r      <= '0;
      line_valid_r <= '0;
    end else begin
      if (take) begin
        count_r <= count_r + 1'b1;
      end
      if (i_valid) begin
        line_valid_r <= {line_valid_r[LAG_PAIRS-2:0], 1'b1};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      line_r[0] <= y_in;
      for (int i = 1; i < LAG_PAIRS; i++) begin
        line_r[i] <= line_r[i-1];
      end
    end
  end

  // sample partners, zero before the first pair
  y_pair_t near;
  y_pair_t far;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      near[0][c] = line_valid_r[0] ? line_r[0][1][c] : '0;
      near[1][c] = y_in[0][c];
      far[0][c]  = line_valid_r[LAG_PAIRS-1] ? line_r[LAG_PAIRS-1][0][c] : '0;
      far[1][c]  = line_valid_r[LAG_PAIRS-1] ? line_r[LAG_PAIRS-1][1][c] : '0;
    end
  end

  // products
  logic [2:0] term_valid_r;
  logic [2:0] term_first_r;
  logic [2:0] term_last_r;
  logic signed [PROD_W-1:0] square_r[2][2];
  logic signed [PROD_W-1:0] near_prod_r[2][2][2];
  logic signed [PROD_W-1:0] far_prod_r[2][2][2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      term_valid_r <= '0;
    end else if (i_clear) begin
      term_valid_r <= '0;
    end else begin
      term_valid_r <= {term_valid_r[1:0], take};
    end
  end

  always_ff @(posedge i_clk) begin
    term_first_r <= {term_first_r[1:0], window_first};
    term_last_r  <= {term_last_r[1:0], window_last};
    for (int k = 0; k < 2; k++) begin
      for (int a = 0; a < 2; a++) begin
        square_r[k][a] <= PROD_W'(y_in[k][a] * y_in[k][a]);
        for (int b = 0; b < 2; b++) begin
          near_prod_r[k][a][b] <= PROD_W'(y_in[k][a] * near[k][b]);
          far_prod_r[k][a][b]  <= PROD_W'(y_in[k][a] * far[k][b]);
        end
      end
    end
  end

  // sample terms: y * conj(partner)
  logic signed [CPLX_W-1:0] power_r[2];
  logic signed [CPLX_W-1:0] near_r [2] [2];
  logic signed [CPLX_W-1:0] far_r  [2] [2];

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      power_r[k]    <= CPLX_W'(square_r[k][RE]) + CPLX_W'(square_r[k][IM]);
      near_r[k][RE] <= CPLX_W'(near_prod_r[k][RE][RE]) + CPLX_W'(near_prod_r[k][IM][IM]);
      near_r[k][IM] <= CPLX_W'(near_prod_r[k][IM][RE]) - CPLX_W'(near_prod_r[k][RE][IM]);
      far_r[k][RE]  <= CPLX_W'(far_prod_r[k][RE][RE]) + CPLX_W'(far_prod_r[k][IM][IM]);
      far_r[k][IM]  <= CPLX_W'(far_prod_r[k][IM][RE]) - CPLX_W'(far_prod_r[k][RE][IM]);
    end
  end

  // pair terms
  localparam int POWER = 0;
  localparam int NEAR_RE = 1;
  localparam int NEAR_IM = 2;
  localparam int FAR_RE = 3;
  localparam int FAR_IM = 4;
  localparam int SUMS = 5;

  logic signed [TERM_W-1:0] term_r[SUMS];

  always_ff @(posedge i_clk) begin
    term_r[POWER]   <= TERM_W'(power_r[0]) + TERM_W'(power_r[1]);
    term_r[NEAR_RE] <= TERM_W'(near_r[0][RE]) + TERM_W'(near_r[1][RE]);
    term_r[NEAR_IM] <= TERM_W'(near_r[0][IM]) + TERM_W'(near_r[1][IM]);
    term_r[FAR_RE]  <= TERM_W'(far_r[0][RE]) + TERM_W'(far_r[1][RE]);
    term_r[FAR_IM]  <= TERM_W'(far_r[0][IM]) + TERM_W'(far_r[1][IM]);
  end

  // window sums
  logic [SUMS-1:0] sum_valid;
  logic signed [SUM_W-1:0] sum[SUMS];

  for (genvar n = 0; n < SUMS; n++) begin : g_sum
    cuwb_fe_nbi_acc #(
        .TERM_W(TERM_W),
        .SUM_W (SUM_W)
    ) u_acc (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear),
        .i_valid(term_valid_r[2]),
        .i_first(term_valid_r[2] && term_first_r[2]),
        .i_last (term_valid_r[2] && term_last_r[2]),
        .i_term (term_r[n]),
        .o_valid(sum_valid[n]),
        .o_sum  (sum[n])
    );
  end

  // evaluation
  typedef enum logic [2:0] {
    EVAL_IDLE,
    EVAL_SCALE,
    EVAL_LEVEL,
    EVAL_SQUARE,
    EVAL_SUM,
    EVAL_COMPARE,
    EVAL_ANGLE,
    EVAL_FREQ
  } eval_state_t;

  eval_state_t state_r;
  logic signed [SUM_W-1:0] value_r[SUMS];
  logic [SUM_W-1:0] magnitude_or;
  logic scaled;
  logic [POWER_N_W-1:0] power_n;
  logic signed [NORM_W-1:0] value_n[SUMS];
  logic [POWER_N_W-1:0] level_r;
  logic [2*POWER_N_W-1:0] level_square_r;
  logic [2*NORM_W-1:0] far_square_r[2];
  logic [2*NORM_W:0] far_power_r;
  logic hit_r;
  logic start_angle;
  logic near_done;
  logic far_done;
  logic signed [ANGLE_W-1:0] near_angle;
  logic signed [ANGLE_W-1:0] far_angle;
  logic signed [ANGLE_W-1:0] turn_r;
  logic decided_r;
  logic detected_r;
  logic signed [NCO_W-1:0] freq_r;

  always_comb begin
    magnitude_or = '0;
    for (int n = 0; n < SUMS; n++) begin
      magnitude_or = magnitude_or | (value_r[n] ^ {SUM_W{value_r[n][SUM_W-1]}});
    end
  end

  assign scaled = (magnitude_or[SUM_W-1:POWER_N_W] == '0);
  assign power_n = POWER_N_W'(value_r[POWER]);
  assign start_angle = (state_r == EVAL_LEVEL);

  always_comb begin
    for (int n = 0; n < SUMS; n++) begin
      value_n[n] = NORM_W'(value_r[n]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= EVAL_IDLE;
      decided_r  <= 1'b0;
      detected_r <= 1'b0;
    end else if (i_clear) begin
      state_r    <= EVAL_IDLE;
      decided_r  <= 1'b0;
      detected_r <= 1'b0;
    end else begin
      case (state_r)
        EVAL_IDLE: begin
          if (sum_valid[POWER]) begin
            state_r   <= EVAL_SCALE;
            decided_r <= 1'b0;
          end
        end
        EVAL_SCALE: begin
          if (scaled) begin
            state_r <= EVAL_LEVEL;
          end
        end
        EVAL_LEVEL: state_r <= EVAL_SQUARE;
        EVAL_SQUARE: state_r <= EVAL_SUM;
        EVAL_SUM: state_r <= EVAL_COMPARE;
        EVAL_COMPARE: state_r <= EVAL_ANGLE;
        EVAL_ANGLE: begin
          if (far_done) begin
            state_r <= EVAL_FREQ;
          end
        end
        EVAL_FREQ: begin
          state_r    <= EVAL_IDLE;
          decided_r  <= 1'b1;
          detected_r <= hit_r && i_enable;
        end
        default: state_r <= EVAL_IDLE;
      endcase
    end
  end

  // the sums are scaled by one bit per cycle, at most 24 cycles per window
  always_ff @(posedge i_clk) begin
    if (state_r == EVAL_IDLE && sum_valid[POWER]) begin
      value_r <= sum;
    end else if (state_r == EVAL_SCALE && !scaled) begin
      for (int n = 0; n < SUMS; n++) begin
        value_r[n] <= value_r[n] >>> 1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == EVAL_LEVEL) begin
      level_r <= POWER_N_W'(((POWER_N_W + NBI_THR_W)'(power_n) * (POWER_N_W + NBI_THR_W)'(i_threshold)) >>
          NBI_THR_W);
    end
    if (state_r == EVAL_SQUARE) begin
      level_square_r  <= level_r * level_r;
      far_square_r[0] <= (2 * NORM_W)'(value_n[FAR_RE] * value_n[FAR_RE]);
      far_square_r[1] <= (2 * NORM_W)'(value_n[FAR_IM] * value_n[FAR_IM]);
    end
    if (state_r == EVAL_SUM) begin
      far_power_r <= (2 * NORM_W + 1)'(far_square_r[0]) + (2 * NORM_W + 1)'(far_square_r[1]);
    end
    if (state_r == EVAL_COMPARE) begin
      hit_r <= far_power_r > (2 * NORM_W + 1)'(level_square_r);
    end
  end

  cuwb_fe_nbi_cordic #(
      .IN_W(NORM_W)
  ) u_near_angle (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_start(start_angle),
      .i_x    (value_n[NEAR_RE]),
      .i_y    (value_n[NEAR_IM]),
      .o_done (near_done),
      .o_angle(near_angle)
  );

  cuwb_fe_nbi_cordic #(
      .IN_W(NORM_W)
  ) u_far_angle (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_start(start_angle),
      .i_x    (value_n[FAR_RE]),
      .i_y    (value_n[FAR_IM]),
      .o_done (far_done),
      .o_angle(far_angle)
  );

  // the lag-1 angle picks the turn of the long-lag angle
  logic signed [FINE_W-1:0] coarse;
  logic signed [FINE_W-1:0] fine;

  assign coarse = FINE_W'(near_angle) <<< LAG_SHIFT;
  assign fine   = coarse + FINE_W'(turn_r);

  always_ff @(posedge i_clk) begin
    if (state_r == EVAL_ANGLE && far_done) begin
      turn_r <= far_angle - ANGLE_W'(coarse);
    end
    if (state_r == EVAL_FREQ) begin
      freq_r <= NCO_W'(fine) <<< (NCO_W - FINE_W);
    end
  end

  // enable countdown from the last pair of each window
  logic [WAIT_W-1:0] wait_r;
  logic fired_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r  <= '0;
      fired_r <= 1'b0;
    end else if (i_clear) begin
      wait_r  <= '0;
      fired_r <= 1'b0;
    end else if (i_valid) begin
      if (take && window_last) begin
        wait_r <= WAIT_W'(WAIT_PAIRS);
      end else if (wait_r != '0) begin
        wait_r <= wait_r - 1'b1;
      end
      if (o_start) begin
        fired_r <= 1'b1;
      end
    end
  end

  // start comes with the pair before the first cancelled one
  assign o_start = i_valid && (wait_r == WAIT_W'(START_WAIT)) && detected_r && decided_r &&
      !fired_r;
  assign o_freq = freq_r;

`ifndef SYNTHESIS
  // checks
  a_decided_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_valid && (wait_r == WAIT_W'(START_WAIT)) |-> decided_r && (state_r == EVAL_IDLE));
  a_sums_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sum_valid[POWER] |-> &sum_valid);
  a_idle_at_window_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      sum_valid[POWER] |-> state_r == EVAL_IDLE);
  a_angles_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) near_done == far_done);
`endif

endmodule
