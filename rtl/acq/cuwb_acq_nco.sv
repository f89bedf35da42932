module cuwb_acq_nco
  import cuwb_pkg::*;
#(
    localparam int ANGLE_W = 16,
    localparam int LD_W = CODE_LEN_W + SPREAD_W,
    localparam int BLK_LEN_W = LD_W + 3,
    localparam int RCP_W = 19,
    localparam int TURN_W = ANGLE_W + 3,
    localparam int PROD_W = TURN_W + RCP_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // flush, the sample values, symbol starts and the rest of the sfd events are not needed
    input ctrl_t i_ctrl,
    input logic [CODE_LEN_W-1:0] i_code_len,
    input logic [SPREAD_W-1:0] i_spread,
    input logic signed [NCO_W-1:0] i_nco_start,
    input logic [NCO_W-1:0] i_bin_step,
    input logic [BIN_COUNT_W-1:0] i_bin_count,

    input smp_t i_smp,
    input sym_t i_sym,
    input sfd_evt_t i_sfd_evt,
    // verilator lint_on UNUSEDSIGNAL

    // search state of the control
    input logic i_searching,
    input logic i_cand,
    input logic i_confirm,
    output logic o_close,
    output logic o_qual_restart,

    // strongest lags and inner product
    input logic i_pass_done,
    input logic i_pass_qual,
    output logic o_use_ref,
    output logic o_ref_load,
    output logic o_q_add,
    output logic o_dot_start,
    input logic i_dot_busy,
    input logic i_dot_done,
    input logic signed [ANGLE_W-1:0] i_dot_angle,

    output nco_ctrl_t o_nco,
    output logic signed [NCO_W-1:0] o_freq
);

  localparam int K_LEAD = 15;
  localparam int D_LEAD = 96;
  localparam int DIV_STEPS = 25;
  localparam int DIV_W = $clog2(DIV_STEPS + 1);
  localparam int REM_W = LD_W + 1;
  localparam int Q_UPDATES = 63;
  localparam int Q_COUNT_W = 6;
  localparam int Q_FREEZE = 12;

  // loop gears, as right shifts of the frequency step, and the update counts
  // at which the first two end
  localparam int GEAR_W = 3;
  localparam int GEAR_FIRST_SHIFT = 3;
  localparam int GEAR_SECOND_SHIFT = 4;
  localparam int GEAR_LAST_SHIFT = 5;
  localparam int GEAR_FIRST_UPDATES = 4;
  localparam int GEAR_SECOND_UPDATES = 12;
  localparam int UPDATES_W = 4;

  // blocks folded in a bin, counted from one
  localparam int DWELL_W = 2;
  localparam int DWELL_FIRST = 1;
  localparam int DWELL_SWITCH = 2;
  localparam int DWELL_MAX = 3;

  // boundaries after the confirmation, counted from zero: the alias symbols
  // stop at the second D boundary and the estimate goes out at the second K
  // boundary
  localparam int EST_W = 2;
  localparam int EST_D_STOP = 1;
  localparam int EST_D_MAX = 2;
  localparam int EST_K_SEND = 1;

  localparam int PHASE_SHIFT = 7;

  logic kill;
  logic first_r;
  logic running_r;
  logic match_seen_r;
  logic stop;

  assign kill = i_ctrl.arm || i_ctrl.abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ctrl.abort) begin
      first_r      <= 1'b0;
      running_r    <= 1'b0;
      match_seen_r <= 1'b0;
    end else if (i_ctrl.arm) begin
      first_r      <= 1'b1;
      running_r    <= 1'b1;
      match_seen_r <= 1'b0;
    end else begin
      first_r <= 1'b0;
      if (i_sfd_evt.match) begin
        match_seen_r <= 1'b1;
      end
    end
  end

  assign stop = match_seen_r || i_sfd_evt.match;

  // block length and reciprocal
  logic [LD_W-1:0] ld_r;
  logic [BLK_LEN_W-1:0] blk_len;
  logic [DIV_W-1:0] div_count_r;
  logic [LD_W-1:0] rem_r;
  logic [REM_W-1:0] rem_shift;
  logic [RCP_W-1:0] rcp_r;

  always_ff @(posedge i_clk) begin
    ld_r <= LD_W'(i_code_len * i_spread);
  end

  assign blk_len = {ld_r, 3'b0};
  assign rem_shift = {rem_r, (div_count_r == DIV_W'(DIV_STEPS))};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || kill) begin
      div_count_r <= '0;
    end else if (first_r) begin
      div_count_r <= DIV_W'(DIV_STEPS);
    end else if (div_count_r != '0) begin
      div_count_r <= div_count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (first_r) begin
      rem_r <= '0;
      rcp_r <= '0;
    end else if (div_count_r != '0) begin
      if (rem_shift >= REM_W'(ld_r)) begin
        rem_r <= LD_W'(rem_shift - REM_W'(ld_r));
        rcp_r <= {rcp_r[RCP_W-2:0], 1'b1};
      end else begin
        rem_r <= LD_W'(rem_shift);
        rcp_r <= {rcp_r[RCP_W-2:0], 1'b0};
      end
    end
  end

  // command and decision boundaries
  logic [CHIP_W-1:0] k_target_r;
  logic [CHIP_W-1:0] d_target_r;
  logic k_hit;
  logic d_hit;

  assign k_hit = running_r && i_smp.valid && (i_smp.chip >= k_target_r);
  assign d_hit = running_r && i_smp.valid && (i_smp.chip >= d_target_r);

  always_ff @(posedge i_clk) begin
    if (first_r) begin
      k_target_r <= CHIP_W'(blk_len) - CHIP_W'(K_LEAD);
      d_target_r <= CHIP_W'(blk_len) - CHIP_W'(D_LEAD);
    end else begin
      if (k_hit) begin
        k_target_r <= k_target_r + CHIP_W'(blk_len);
      end
      if (d_hit) begin
        d_target_r <= d_target_r + CHIP_W'(blk_len);
      end
    end
  end

  // estimate after confirmation
  logic est_armed_r;
  logic [EST_W-1:0] est_k_r;
  logic [EST_W-1:0] est_d_r;
  logic est_ready_r;
  logic signed [NCO_W-1:0] est_inc_r;
  logic signed [NCO_W-1:0] conf_inc_r;
  logic te_pass_r;
  logic te_wait_r;
  logic signed [ANGLE_W-1:0] te_r;
  logic y_on_r;
  logic y_stop;
  logic sym_take;
  logic alias_busy;
  logic alias_done;
  logic signed [2:0] turn;
  logic signed [TURN_W-1:0] tf_r;
  logic mul_start_est_r;

  // sweep, loop and command state
  logic [BIN_COUNT_W-1:0] bin_r;
  logic [DWELL_W-1:0] dwell_r;
  logic signed [NCO_W-1:0] up_inc_r;
  logic signed [NCO_W-1:0] down_inc_r;
  logic signed [NCO_W-1:0] up_next_r;
  logic signed [NCO_W-1:0] down_next_r;
  logic signed [NCO_W-1:0] cur_inc_r;
  logic restart_r;
  logic close_r;

  logic loop_armed_r;
  logic ref_valid_r;
  logic loop_wait_r;
  logic loop_pend_r;
  logic [Q_COUNT_W-1:0] q_count_r;
  logic [UPDATES_W-1:0] updates_r;
  logic signed [NCO_W-1:0] loop_inc_r;
  logic signed [NCO_W-1:0] loop_phase_r;
  logic signed [ANGLE_W-1:0] err_r;
  logic [GEAR_W-1:0] gear;

  logic mul_start;
  logic signed [TURN_W-1:0] mul_a;
  logic mul_busy;
  logic mul_done;
  logic signed [PROD_W-1:0] prod;
  logic mul_for_loop_r;
  logic signed [NCO_W-1:0] conv;

  logic cmd_valid_r;
  logic cmd_est_r;
  logic signed [NCO_W-1:0] cmd_inc_r;
  logic signed [NCO_W-1:0] cmd_phase_r;
  logic signed [NCO_W-1:0] freq_r;

  logic timeout;
  logic pass_loop;
  logic dot_loop_r;

  assign timeout = i_sfd_evt.timeout && !i_searching;
  assign y_stop = d_hit && est_armed_r && (est_d_r == EST_W'(EST_D_STOP));
  assign pass_loop = i_pass_done && i_pass_qual && ref_valid_r;

  // turn of the estimate from the despread symbols
  assign sym_take = i_sym.valid && y_on_r && !y_stop;

  cuwb_acq_alias u_alias (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_kill (kill),
      .i_clear(i_confirm),
      .i_sym  (i_sym),
      .i_take (sym_take),
      .i_stop (y_stop),
      .i_te   (te_r),
      .o_busy (alias_busy),
      .o_done (alias_done),
      .o_turn (turn)
  );

  // reciprocal product, one user at a time
  assign mul_start = mul_start_est_r || (i_dot_done && dot_loop_r && loop_wait_r);
  assign mul_a = mul_start_est_r ? tf_r : TURN_W'(i_dot_angle);

  cuwb_acq_mul #(
      .A_W(TURN_W),
      .B_W(RCP_W)
  ) u_mul (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_kill (kill),
      .i_start(mul_start),
      .i_a    (mul_a),
      .i_b    (rcp_r),
      .o_busy (mul_busy),
      .o_done (mul_done),
      .o_prod (prod)
  );

  assign conv = NCO_W'(((prod >>> (6'(RCP_W) + 6'(gear))) + PROD_W'(1)) >>> 1);

  // estimate sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || kill || timeout) begin
      est_armed_r <= 1'b0;
      est_k_r <= '0;
      est_d_r <= '0;
      est_ready_r <= 1'b0;
      te_pass_r <= 1'b0;
      te_wait_r <= 1'b0;
      y_on_r <= 1'b0;
      mul_start_est_r <= 1'b0;
    end else begin
      mul_start_est_r <= 1'b0;
      if (i_confirm) begin
        est_armed_r <= 1'b1;
        est_k_r <= '0;
        est_d_r <= '0;
        est_ready_r <= 1'b0;
        te_pass_r <= 1'b1;
        te_wait_r <= 1'b0;
        y_on_r <= 1'b1;
      end
      if (te_pass_r && i_pass_done) begin
        te_pass_r <= 1'b0;
        te_wait_r <= 1'b1;
      end
      if (te_wait_r && i_dot_done) begin
        te_wait_r <= 1'b0;
      end
      if (d_hit && est_armed_r && est_d_r != EST_W'(EST_D_MAX)) begin
        est_d_r <= est_d_r + 1'b1;
      end
      if (y_stop) begin
        y_on_r <= 1'b0;
      end
      if (alias_done && est_armed_r) begin
        mul_start_est_r <= 1'b1;
      end
      if (mul_done && !mul_for_loop_r && est_armed_r) begin
        est_ready_r <= 1'b1;
      end
      if (k_hit && est_armed_r && !i_searching) begin
        est_k_r <= est_k_r + 1'b1;
        if (est_k_r == EST_W'(EST_K_SEND)) begin
          est_armed_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_confirm) begin
      conf_inc_r <= cur_inc_r;
    end
    if (te_wait_r && i_dot_done) begin
      te_r <= i_dot_angle;
    end
    if (alias_done) begin
      tf_r <= TURN_W'(te_r) + (TURN_W'(turn) <<< ANGLE_W);
    end
    if (mul_done && !mul_for_loop_r) begin
      est_inc_r <= conf_inc_r + conv;
    end
  end

  // carrier loop
  assign o_ref_load = i_pass_done && i_pass_qual && loop_armed_r && !ref_valid_r;
  assign o_q_add = pass_loop && (updates_r == UPDATES_W'(Q_FREEZE)) &&
      (q_count_r != Q_COUNT_W'(Q_UPDATES));
  assign o_dot_start = i_pass_done && !i_dot_busy;
  assign o_use_ref = ref_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || kill || timeout || i_confirm) begin
      loop_armed_r <= 1'b0;
      ref_valid_r <= 1'b0;
      loop_wait_r <= 1'b0;
      loop_pend_r <= 1'b0;
      dot_loop_r <= 1'b0;
      mul_for_loop_r <= 1'b0;
      q_count_r <= '0;
      updates_r <= '0;
    end else begin
      if (cmd_est_r && cmd_valid_r) begin
        loop_armed_r <= 1'b1;
      end
      if (o_ref_load) begin
        ref_valid_r <= 1'b1;
      end
      if (o_dot_start) begin
        dot_loop_r <= pass_loop;
      end
      if (pass_loop) begin
        loop_wait_r <= 1'b1;
      end
      if (o_q_add) begin
        q_count_r <= q_count_r + 1'b1;
      end
      if (mul_start) begin
        mul_for_loop_r <= !mul_start_est_r;
      end
      if (i_dot_done && dot_loop_r && loop_wait_r) begin
        loop_wait_r <= 1'b0;
      end
      if (mul_done && mul_for_loop_r) begin
        loop_pend_r <= 1'b1;
        if (updates_r != UPDATES_W'(GEAR_SECOND_UPDATES)) begin
          updates_r <= updates_r + 1'b1;
        end
      end
      if (k_hit && !i_searching && !(est_armed_r && est_k_r == EST_W'(EST_K_SEND)) &&
          loop_pend_r) begin
        loop_pend_r <= 1'b0;
      end
    end
  end

  always_comb begin
    if (!mul_for_loop_r) begin
      gear = '0;
    end else if (updates_r < UPDATES_W'(GEAR_FIRST_UPDATES)) begin
      gear = GEAR_W'(GEAR_FIRST_SHIFT);
    end else if (updates_r < UPDATES_W'(GEAR_SECOND_UPDATES)) begin
      gear = GEAR_W'(GEAR_SECOND_SHIFT);
    end else begin
      gear = GEAR_W'(GEAR_LAST_SHIFT);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_dot_done && dot_loop_r && loop_wait_r) begin
      err_r <= i_dot_angle;
    end
    if (cmd_est_r && cmd_valid_r) begin
      loop_inc_r <= cmd_inc_r;
    end else if (mul_done && mul_for_loop_r) begin
      loop_inc_r <= loop_inc_r + conv;
      loop_phase_r <= NCO_W'(err_r) <<< PHASE_SHIFT;
    end
  end

  // sweep and commands
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || kill) begin
      bin_r <= '0;
      dwell_r <= DWELL_W'(DWELL_FIRST);
      restart_r <= 1'b0;
      close_r <= 1'b0;
      cmd_valid_r <= 1'b0;
      cmd_est_r <= 1'b0;
      cmd_inc_r <= '0;
      cmd_phase_r <= '0;
    end else begin
      cmd_valid_r <= 1'b0;
      cmd_est_r <= 1'b0;
      cmd_inc_r <= '0;
      cmd_phase_r <= '0;
      if (timeout) begin
        restart_r <= 1'b1;
      end
      if (first_r) begin
        cmd_valid_r <= !stop;
        cmd_inc_r <= i_nco_start;
      end else if (k_hit && (i_searching || timeout)) begin
        close_r <= 1'b0;
        if (restart_r || timeout ||
            (i_bin_count != '0 && dwell_r >= DWELL_W'(DWELL_SWITCH) && !i_cand)) begin
          restart_r <= 1'b0;
          close_r <= 1'b1;
          dwell_r <= DWELL_W'(DWELL_FIRST);
          cmd_valid_r <= !stop;
          if (restart_r || timeout || bin_r == i_bin_count) begin
            bin_r <= '0;
            cmd_inc_r <= i_nco_start;
          end else begin
            bin_r <= bin_r + 1'b1;
            cmd_inc_r <= bin_r[0] ? down_next_r : up_next_r;
          end
        end else if (dwell_r != DWELL_W'(DWELL_MAX)) begin
          dwell_r <= dwell_r + 1'b1;
        end
      end else if (k_hit && !i_searching) begin
        close_r <= 1'b0;
        if (est_armed_r && est_k_r == EST_W'(EST_K_SEND)) begin
          cmd_valid_r <= est_ready_r && !stop;
          cmd_est_r <= est_ready_r;
          cmd_inc_r <= est_inc_r;
        end else if (loop_pend_r) begin
          cmd_valid_r <= !stop;
          cmd_inc_r <= loop_inc_r;
          cmd_phase_r <= loop_phase_r;
        end
      end
    end
  end

  // next bins either side, ready long before the next command cycle
  always_ff @(posedge i_clk) begin
    up_next_r   <= up_inc_r + i_bin_step;
    down_next_r <= down_inc_r - i_bin_step;
  end

  // running increments of the bins either side of the centre
  always_ff @(posedge i_clk) begin
    if (first_r) begin
      up_inc_r <= i_nco_start;
      down_inc_r <= i_nco_start;
      cur_inc_r <= i_nco_start;
    end else if (cmd_valid_r) begin
      cur_inc_r <= cmd_inc_r;
      if (i_searching) begin
        if (bin_r == '0) begin
          up_inc_r <= i_nco_start;
          down_inc_r <= i_nco_start;
        end else if (bin_r[0]) begin
          up_inc_r <= cmd_inc_r;
        end else begin
          down_inc_r <= cmd_inc_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || kill) begin
      freq_r <= '0;
    end else if (i_confirm) begin
      freq_r <= cur_inc_r;
    end else if (cmd_valid_r && !i_searching) begin
      freq_r <= cmd_inc_r;
    end
  end

  // a command withheld by the match still leaves its fields zero
  assign o_nco.valid = cmd_valid_r;
  assign o_nco.inc = cmd_valid_r ? cmd_inc_r : '0;
  assign o_nco.phase = cmd_valid_r ? cmd_phase_r : '0;
  assign o_nco.drift = cmd_valid_r ? cmd_inc_r : '0;
  assign o_freq = i_confirm ? cur_inc_r : (cmd_valid_r && !i_searching) ? cmd_inc_r : freq_r;
  assign o_close = close_r;
  assign o_qual_restart = cmd_valid_r && cmd_est_r;

`ifndef SYNTHESIS
  a_command_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_nco.valid |=> !o_nco.valid ##1 !o_nco.valid);
  a_no_command_after_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || kill) match_seen_r |-> !o_nco.valid);
  a_estimate_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || kill)
      k_hit && !i_searching && est_armed_r && est_k_r == EST_W'(EST_K_SEND) |-> est_ready_r);
  a_loop_mul_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || kill) mul_start |-> !mul_busy);
  a_alias_idle_at_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || kill) y_stop |-> !alias_busy);
  a_next_bin_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || kill)
      k_hit && i_searching && !first_r |->
      up_next_r == NCO_W'(up_inc_r + i_bin_step) && down_next_r == NCO_W'(down_inc_r - i_bin_step));
`endif

endmodule
