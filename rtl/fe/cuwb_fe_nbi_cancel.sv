module cuwb_fe_nbi_cancel
  import cuwb_pkg::*;
#(
    parameter int Y_W = 11
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_clear,
    input  logic                       i_valid,
    input  logic                       i_blank,
    input  logic signed [     Y_W-1:0] i_s0_re,
    input  logic signed [     Y_W-1:0] i_s0_im,
    input  logic signed [     Y_W-1:0] i_s1_re,
    input  logic signed [     Y_W-1:0] i_s1_im,
    input  logic                       i_start,
    input  logic signed [   NCO_W-1:0] i_freq,
    input  logic        [NBI_MU_W-1:0] i_weight_shift,
    output logic                       o_valid,
    output logic                       o_blank,
    output logic signed [     Y_W-1:0] o_s0_re,
    output logic signed [     Y_W-1:0] o_s0_im,
    output logic signed [     Y_W-1:0] o_s1_re,
    output logic signed [     Y_W-1:0] o_s1_im,
    output logic                       o_active,
    output logic                       o_tracking,
    output logic signed [   NCO_W-1:0] o_found
);

  localparam int RE = 0;
  localparam int IM = 1;
  localparam int TRIG_W = 12;
  localparam int INDEX_W = 10;
  localparam int ADDR_W = 8;
  localparam int MAG_W = 11;
  localparam int WEIGHT_W = 24;
  localparam int WEIGHT_Q_W = 12;
  localparam int PROD_W = WEIGHT_Q_W + TRIG_W;
  localparam int TONE_W = PROD_W - 11;
  localparam int HALF_TONE_W = TONE_W + 1;
  localparam int ERR_W = TONE_W + 1;
  localparam int OUT_LIMIT = 1023;
  localparam int GRAD_PROD_W = Y_W + TRIG_W;
  localparam int GRAD_W = GRAD_PROD_W;
  localparam int PAIR_GRAD_W = GRAD_W + 1 - 8;
  localparam int BLOCK_GRAD_W = 22;
  localparam int BLOCK_W = 6;
  localparam int HOLD_BLOCKS = 16;
  localparam int COUNT_W = 4;
  localparam int HELD_W = $clog2(HOLD_BLOCKS + 1);
  localparam int ANGLE_W = 16;
  localparam int ANGLE_IN_W = WEIGHT_W - 8;
  localparam int FREQ_STEP_W = ANGLE_W - 4;
  localparam logic signed [WEIGHT_W-1:0] WEIGHT_MAX = {1'b0, {(WEIGHT_W - 1) {1'b1}}};
  localparam logic signed [WEIGHT_W-1:0] WEIGHT_MIN = {1'b1, {(WEIGHT_W - 1) {1'b0}}};

  typedef logic signed [Y_W-1:0] y_pair_t[2][2];

  y_pair_t y_in;

  assign y_in[0][RE] = i_s0_re;
  assign y_in[0][IM] = i_s0_im;
  assign y_in[1][RE] = i_s1_re;
  assign y_in[1][IM] = i_s1_im;

  // block position
  logic enabled_r;
  logic [BLOCK_W-1:0] position_r;
  logic pair_on;
  logic block_first;
  logic block_last;

  assign pair_on = i_valid && enabled_r;
  assign block_first = (position_r == '0);
  assign block_last = (position_r == '1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enabled_r  <= 1'b0;
      position_r <= '0;
    end else if (i_clear) begin
      enabled_r  <= 1'b0;
      position_r <= '0;
    end else if (i_start) begin
      enabled_r  <= 1'b1;
      position_r <= '0;
    end else if (pair_on) begin
      position_r <= position_r + 1'b1;
    end
  end

  // phase, weight and frequency in use
  logic [NCO_W-1:0] phase_r[2];
  logic [NCO_W-1:0] freq_r;
  logic [NCO_W-1:0] freq_twice_r;
  logic [NCO_W-1:0] freq_cross_r;
  logic signed [WEIGHT_W-1:0] weight_r[2];
  logic signed [WEIGHT_W-1:0] weight_next_r[2];
  logic [NCO_W-1:0] freq_next_r;

  // across a block edge the second sample steps by the old and the new frequency, so that
  // sum is kept ready in freq_cross_r and the phase update stays a single add
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      phase_r[0]   <= '0;
      phase_r[1]   <= i_freq;
      freq_r       <= i_freq;
      freq_twice_r <= NCO_W'(i_freq <<< 1);
      weight_r     <= '{default: '0};
    end else if (pair_on) begin
      phase_r[0] <= phase_r[0] + freq_twice_r;
      phase_r[1] <= phase_r[1] + (block_last ? freq_cross_r : freq_twice_r);
      if (block_last) begin
        freq_r       <= freq_next_r;
        freq_twice_r <= freq_next_r << 1;
        weight_r     <= weight_next_r;
      end
    end
  end

  // tone table
  logic signed [TRIG_W-1:0] cos_r[1:4][2];
  logic signed [TRIG_W-1:0] sin_r[1:4][2];

  for (genvar k = 0; k < 2; k++) begin : g_sample
    logic [INDEX_W-1:0] index;
    logic [1:0] quadrant;
    logic [ADDR_W-1:0] addr;
    logic [MAG_W-1:0] direct;
    logic [MAG_W-1:0] mirror;
    logic [MAG_W-1:0] sin_mag;
    logic [MAG_W-1:0] cos_mag;

    assign index = phase_r[k][NCO_W-1-:INDEX_W];
    assign quadrant = index[INDEX_W-1-:2];
    assign addr = index[ADDR_W-1:0];

    cuwb_fe_sine_rom u_rom_direct (
        .i_addr (addr),
        .o_value(direct)
    );

    cuwb_fe_sine_rom u_rom_mirror (
        .i_addr (~addr),
        .o_value(mirror)
    );

    assign sin_mag = quadrant[0] ? mirror : direct;
    assign cos_mag = quadrant[0] ? direct : mirror;

    always_ff @(posedge i_clk) begin
      sin_r[1][k] <= quadrant[1] ? -TRIG_W'(sin_mag) : TRIG_W'(sin_mag);
      cos_r[1][k] <= (quadrant[1] ^ quadrant[0]) ? -TRIG_W'(cos_mag) : TRIG_W'(cos_mag);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 2; s <= 4; s++) begin
      cos_r[s] <= cos_r[s-1];
      sin_r[s] <= sin_r[s-1];
    end
  end

  // stage flags
  logic [4:1] valid_r;
  logic [4:1] blank_r;
  logic [7:1] on_r;
  logic [7:1] cancel_r;
  logic [7:1] first_r;
  logic [7:1] last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      on_r    <= '0;
    end else if (i_clear) begin
      valid_r <= '0;
      on_r    <= '0;
    end else begin
      valid_r <= {valid_r[3:1], i_valid};
      on_r    <= {on_r[6:1], pair_on};
    end
  end

  always_ff @(posedge i_clk) begin
    blank_r  <= {blank_r[3:1], i_blank};
    cancel_r <= {cancel_r[6:1], !i_blank};
    first_r  <= {first_r[6:1], block_first};
    last_r   <= {last_r[6:1], block_last};
  end

  // weighted tone
  y_pair_t y_r[1:3];
  logic signed [WEIGHT_Q_W-1:0] weight_q_r[2];
  logic signed [PROD_W-1:0] tone_prod_r[2][2][2];
  logic signed [HALF_TONE_W-1:0] tone_r[2][2];

  always_ff @(posedge i_clk) begin
    y_r[1] <= y_in;
    y_r[2] <= y_r[1];
    y_r[3] <= y_r[2];
    for (int c = 0; c < 2; c++) begin
      weight_q_r[c] <= weight_r[c][WEIGHT_W-1-:WEIGHT_Q_W];
    end
    for (int k = 0; k < 2; k++) begin
      for (int c = 0; c < 2; c++) begin
        tone_prod_r[k][c][RE] <= PROD_W'(weight_q_r[c] * cos_r[1][k]);
        tone_prod_r[k][c][IM] <= PROD_W'(weight_q_r[c] * sin_r[1][k]);
      end
      tone_r[k][RE] <= HALF_TONE_W'((tone_prod_r[k][RE][RE] - tone_prod_r[k][IM][IM]) >>> 10);
      tone_r[k][IM] <= HALF_TONE_W'((tone_prod_r[k][RE][IM] + tone_prod_r[k][IM][RE]) >>> 10);
    end
  end

  // subtract, rounding the tone half up through the carry in
  function automatic logic signed [Y_W-1:0] cancel_sample(
      input logic signed [Y_W-1:0] y, input logic signed [HALF_TONE_W-1:0] half_tone);
    logic signed [TONE_W-1:0] tone_high;
    logic signed [ ERR_W-1:0] error;
    tone_high = half_tone[HALF_TONE_W-1:1];
    error = ERR_W'(y) + ERR_W'(~tone_high) + ERR_W'(!half_tone[0]);
    if (error > ERR_W'(OUT_LIMIT)) begin
      return Y_W'(OUT_LIMIT);
    end else if (error < -ERR_W'(OUT_LIMIT)) begin
      return -Y_W'(OUT_LIMIT);
    end
    return Y_W'(error);
  endfunction

  y_pair_t out_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      for (int c = 0; c < 2; c++) begin
        out_r[k][c] <= (on_r[3] && cancel_r[3]) ? cancel_sample(y_r[3][k][c], tone_r[k][c]) :
            y_r[3][k][c];
      end
    end
  end

  assign o_valid = valid_r[4];
  assign o_blank = blank_r[4];
  assign o_s0_re = out_r[0][RE];
  assign o_s0_im = out_r[0][IM];
  assign o_s1_re = out_r[1][RE];
  assign o_s1_im = out_r[1][IM];

  // gradient, error times conj(tone)
  logic signed [GRAD_PROD_W-1:0] grad_prod_r[2][2][2];
  logic signed [GRAD_W-1:0] grad_r[2][2];
  logic signed [PAIR_GRAD_W-1:0] pair_grad_r[2];
  logic signed [GRAD_W:0] pair_sum[2];

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      for (int c = 0; c < 2; c++) begin
        grad_prod_r[k][c][RE] <= GRAD_PROD_W'(out_r[k][c] * cos_r[4][k]);
        grad_prod_r[k][c][IM] <= GRAD_PROD_W'(out_r[k][c] * sin_r[4][k]);
      end
      grad_r[k][RE] <= GRAD_W'(grad_prod_r[k][RE][RE]) + GRAD_W'(grad_prod_r[k][IM][IM]);
      grad_r[k][IM] <= GRAD_W'(grad_prod_r[k][IM][RE]) - GRAD_W'(grad_prod_r[k][RE][IM]);
    end
    for (int c = 0; c < 2; c++) begin
      pair_grad_r[c] <= PAIR_GRAD_W'(pair_sum[c] >>> 8);
    end
  end

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      pair_sum[c] = (GRAD_W + 1)'(grad_r[0][c]) + (GRAD_W + 1)'(grad_r[1][c]);
    end
  end

  // block gradient
  logic signed [BLOCK_GRAD_W-1:0] block_grad_r[2];
  logic signed [BLOCK_GRAD_W-1:0] block_grad_nxt[2];
  logic take_grad;
  logic block_done;

  assign take_grad  = on_r[7] && cancel_r[7];
  assign block_done = on_r[7] && last_r[7];

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      block_grad_nxt[c] = (first_r[7] ? BLOCK_GRAD_W'(0) : block_grad_r[c]) +
          (take_grad ? BLOCK_GRAD_W'(pair_grad_r[c]) : BLOCK_GRAD_W'(0));
    end
  end

  always_ff @(posedge i_clk) begin
    if (on_r[7]) begin
      block_grad_r <= block_grad_nxt;
    end
  end

  // weight and frequency for the block after next
  typedef enum logic [2:0] {
    UPDATE_IDLE,
    UPDATE_SUM,
    UPDATE_CLAMP,
    UPDATE_TURN,
    UPDATE_ANGLE,
    UPDATE_STEP,
    UPDATE_FREQ,
    UPDATE_CROSS
  } update_state_t;

  update_state_t update_r;
  logic [COUNT_W-1:0] blocks_r;
  logic follow_r;
  logic signed [BLOCK_GRAD_W-1:0] block_total_r[2];
  logic signed [WEIGHT_W-1:0] weight_step[2];
  logic signed [WEIGHT_W-1:0] weight_sum[2];
  logic signed [WEIGHT_W-1:0] weight_sum_r[2];
  logic [1:0] weight_over_r;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      weight_step[c] = WEIGHT_W'(block_total_r[c] >>> i_weight_shift);
      weight_sum[c]  = weight_next_r[c] + weight_step[c];
    end
  end
  logic angle_done;
  logic signed [ANGLE_W-1:0] angle;
  logic signed [ANGLE_W-1:0] angle_last_r;
  logic signed [ANGLE_W-1:0] turn_r;
  logic signed [FREQ_STEP_W:0] freq_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_r <= UPDATE_IDLE;
      blocks_r <= '0;
      follow_r <= 1'b0;
    end else if (i_clear || i_start) begin
      update_r <= UPDATE_IDLE;
      blocks_r <= '0;
      follow_r <= 1'b0;
    end else begin
      case (update_r)
        UPDATE_IDLE: begin
          if (block_done) begin
            update_r <= UPDATE_SUM;
            follow_r <= (blocks_r >= COUNT_W'(HOLD_BLOCKS - 2));
            if (blocks_r != '1) begin
              blocks_r <= blocks_r + 1'b1;
            end
          end
        end
        UPDATE_SUM: update_r <= UPDATE_CLAMP;
        UPDATE_CLAMP: update_r <= UPDATE_TURN;
        UPDATE_TURN: update_r <= UPDATE_ANGLE;
        UPDATE_ANGLE: begin
          if (angle_done) begin
            update_r <= UPDATE_STEP;
          end
        end
        UPDATE_STEP: update_r <= UPDATE_FREQ;
        UPDATE_FREQ: update_r <= UPDATE_CROSS;
        UPDATE_CROSS: update_r <= UPDATE_IDLE;
        default: update_r <= UPDATE_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      weight_next_r <= '{default: '0};
      freq_next_r   <= i_freq;
      freq_cross_r  <= NCO_W'(i_freq <<< 1);
    end else begin
      if (update_r == UPDATE_IDLE && block_done) begin
        block_total_r <= block_grad_nxt;
      end
      if (update_r == UPDATE_SUM) begin
        for (int c = 0; c < 2; c++) begin
          weight_sum_r[c] <= weight_sum[c];
          weight_over_r[c] <= (weight_next_r[c][WEIGHT_W-1] == weight_step[c][WEIGHT_W-1]) &&
              (weight_sum[c][WEIGHT_W-1] != weight_next_r[c][WEIGHT_W-1]);
        end
      end
      if (update_r == UPDATE_CLAMP) begin
        for (int c = 0; c < 2; c++) begin
          if (weight_over_r[c]) begin
            weight_next_r[c] <= weight_next_r[c][WEIGHT_W-1] ? WEIGHT_MIN : WEIGHT_MAX;
          end else begin
            weight_next_r[c] <= weight_sum_r[c];
          end
        end
      end
      if (update_r == UPDATE_ANGLE && angle_done) begin
        turn_r       <= angle - angle_last_r;
        angle_last_r <= angle;
      end
      if (update_r == UPDATE_STEP) begin
        freq_step_r <= (FREQ_STEP_W + 1)'(((ANGLE_W + 1)'(turn_r) + (ANGLE_W + 1)'(8)) >>> 4);
      end
      if (update_r == UPDATE_FREQ && follow_r) begin
        freq_next_r <= freq_next_r + NCO_W'(freq_step_r);
      end
      if (update_r == UPDATE_CROSS) begin
        freq_cross_r <= freq_r + freq_next_r;
      end
    end
  end

  cuwb_fe_nbi_cordic #(
      .IN_W(ANGLE_IN_W)
  ) u_weight_angle (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_start(update_r == UPDATE_TURN),
      .i_x    (weight_next_r[RE][WEIGHT_W-1-:ANGLE_IN_W]),
      .i_y    (weight_next_r[IM][WEIGHT_W-1-:ANGLE_IN_W]),
      .o_done (angle_done),
      .o_angle(angle)
  );

  // status, with the frequency of the first cancelled pair
  logic active_r;
  logic tracking_r;
  logic [HELD_W-1:0] held_r;
  logic [NCO_W-1:0] found_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r   <= 1'b0;
      tracking_r <= 1'b0;
      held_r     <= '0;
      found_r    <= '0;
    end else if (i_clear) begin
      active_r   <= 1'b0;
      tracking_r <= 1'b0;
      held_r     <= '0;
      found_r    <= '0;
    end else if (pair_on) begin
      active_r <= 1'b1;
      if (!active_r) begin
        found_r <= freq_r;
      end
      if (block_last && held_r != HELD_W'(HOLD_BLOCKS)) begin
        held_r <= held_r + 1'b1;
      end
      if (held_r == HELD_W'(HOLD_BLOCKS)) begin
        tracking_r <= 1'b1;
      end
    end
  end

  assign o_active   = active_r;
  assign o_tracking = tracking_r;
  assign o_found    = found_r;

`ifndef SYNTHESIS
  // checks
  a_update_before_block_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      pair_on && block_last |-> update_r == UPDATE_IDLE);
  a_block_done_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear || i_start)
      block_done |-> update_r == UPDATE_IDLE);
  a_start_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_start |-> !enabled_r);
  a_start_with_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_valid);
  a_tracking_after_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracking_r |-> active_r);
`endif

endmodule
