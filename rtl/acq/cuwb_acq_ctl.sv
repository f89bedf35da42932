module cuwb_acq_ctl
  import cuwb_pkg::*;
#(
    localparam int CHIP_POS_W = LAG_W,
    localparam int ENTRY_W = LAG_W + 1,
    localparam int SYM_WAIT = 64,
    localparam int PASS_SYMBOL = 1,
    localparam int PORTS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // flush, blanking, aligner fraction, rmarker and idle of the neighbours are not needed here
    input ctrl_t i_ctrl,
    input logic [CODE_LEN_W-1:0] i_code_len,
    input logic [SPREAD_W-1:0] i_spread,
    input smp_t i_smp,
    input sfd_evt_t i_sfd_evt,
    // verilator lint_on UNUSEDSIGNAL

    output logic o_kill,
    output logic [ENTRY_W-1:0] o_sym_smp,

    // fold writes
    output logic o_wr_buf,
    output logic [PORTS-1:0] o_wr_en,
    output logic [PORTS-1:0] o_wr_load,
    output logic [PORTS-1:0][LAG_W-1:0] o_wr_pos,
    output smp_cplx_t [PORTS-1:0] o_wr_data,

    // block and pass
    output logic o_fold_par,
    output logic [SIDX_W-1:0] o_fold_base,
    output logic o_blk_adv,
    output logic o_pass_start,
    output logic o_pass_buf,
    output logic o_pass_confirmed,
    output logic o_confirm,

    input logic i_res_valid,
    input logic i_res_det,
    input logic [LAG_W-1:0] i_res_lag,
    input logic i_res_conf,
    input logic [LAG_W-1:0] i_res_conf_lag,

    // sweep
    input logic i_close,
    output logic o_searching,
    output logic o_cand,
    output logic [LAG_W-1:0] o_cand_lag,

    output acq_evt_t o_evt
);

  typedef enum logic {
    ACQ_SEARCH,
    ACQ_CONFIRMED
  } acq_state_e;

  logic kill;
  logic [CHIP_POS_W-1:0] sym_chips_r;
  logic [ENTRY_W-1:0] sym_smp_r;

  logic running_r;
  logic fresh_r;
  logic match_seen_r;
  logic [CHIP_W-1:0] next_chip_r;

  logic in_valid_r;
  logic in_first_r;
  logic in_insert_r;
  smp_cplx_t in_s0_r;
  smp_cplx_t in_s1_r;

  logic [CHIP_POS_W-1:0] chip_r, chip_nxt;
  logic [BLOCK_SYM_W-1:0] sym_r, sym_nxt;
  logic par_r, par_nxt;
  logic [SIDX_W-1:0] base_r, base_nxt;
  logic [SIDX_W-1:0] prev_base_r, prev_base_nxt;
  logic have_prev_r, have_prev_nxt;
  logic trig_done_r, trig_done_nxt;
  logic blk_adv;
  logic pass_trig;
  logic skip_zero;
  logic [CHIP_POS_W-1:0] skip_chip;

  logic blk_start_r;
  logic blk_adv_r;
  logic pass_start_r;
  logic pass_busy_r;
  logic pass_search_r;
  logic [SIDX_W-1:0] pass_base_r;

  acq_state_e state_r;
  logic cand_valid_r;
  logic [LAG_W-1:0] cand_lag_r;

  logic [3:0] dec_stage_r;
  logic res_det_r;
  logic [LAG_W-1:0] res_lag_r;
  logic res_conf_r;
  logic [LAG_W-1:0] res_conf_lag_r;
  logic [SIDX_W-1:0] grid_r;
  logic confirm_r;
  logic false_det_r;
  logic [LAG_W-1:0] lag_r;
  logic [SIDX_W-1:0] grid_out_r;

  assign kill = i_ctrl.abort || i_ctrl.arm;
  assign o_kill = kill;
  assign o_sym_smp = sym_smp_r;

  // symbol length, stable from arm
  always_ff @(posedge i_clk) begin
    sym_chips_r <= CHIP_POS_W'(i_code_len * i_spread);
    sym_smp_r   <= sym_samples(i_code_len, i_spread);
  end

  // packet state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ctrl.abort) begin
      running_r <= 1'b0;
      fresh_r <= 1'b0;
      match_seen_r <= 1'b0;
    end else if (i_ctrl.arm) begin
      running_r <= 1'b1;
      fresh_r <= 1'b1;
      match_seen_r <= 1'b0;
    end else if (running_r) begin
      if (i_smp.valid) begin
        fresh_r <= 1'b0;
      end
      if (i_sfd_evt.match) begin
        match_seen_r <= 1'b1;
      end
      if (match_seen_r && !pass_busy_r && !pass_start_r) begin
        running_r <= 1'b0;
      end
    end
  end

  // input stage, inserts found from the chip index
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || kill) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= running_r && i_smp.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_smp.valid) begin
      next_chip_r <= i_smp.chip + 1'b1;
    end
    in_first_r <= fresh_r;
    in_insert_r <= !fresh_r && (i_smp.chip != next_chip_r);
    in_s0_r <= i_smp.s0;
    in_s1_r <= i_smp.s1;
  end

  // position of the chip in the block
  always_comb begin
    logic [CHIP_POS_W-1:0] chip_one;
    logic [BLOCK_SYM_W-1:0] sym_one;
    logic wrap_one;
    logic [CHIP_POS_W-1:0] chip_two;
    logic [BLOCK_SYM_W-1:0] sym_two;
    logic wrap_two;

    chip_one = chip_r + 1'b1;
    sym_one  = sym_r;
    wrap_one = 1'b0;
    if (chip_one == sym_chips_r) begin
      chip_one = '0;
      sym_one  = sym_r + 1'b1;
      wrap_one = (sym_r == BLOCK_SYM_W'(BLOCK_SYMBOLS - 1));
    end

    chip_two = chip_one + 1'b1;
    sym_two  = sym_one;
    wrap_two = 1'b0;
    if (chip_two == sym_chips_r) begin
      chip_two = '0;
      sym_two  = sym_one + 1'b1;
      wrap_two = (sym_one == BLOCK_SYM_W'(BLOCK_SYMBOLS - 1));
    end

    chip_nxt = chip_r;
    sym_nxt = sym_r;
    par_nxt = par_r;
    base_nxt = base_r;
    prev_base_nxt = prev_base_r;
    have_prev_nxt = have_prev_r;
    trig_done_nxt = trig_done_r;
    blk_adv = 1'b0;
    skip_zero = 1'b0;
    skip_chip = chip_one;
    pass_trig = 1'b0;

    if (in_valid_r) begin
      if (in_first_r) begin
        chip_nxt = '0;
        sym_nxt = '0;
        par_nxt = 1'b0;
        base_nxt = '0;
        have_prev_nxt = 1'b0;
        trig_done_nxt = 1'b0;
        blk_adv = 1'b1;
      end else begin
        if (in_insert_r) begin
          chip_nxt  = chip_two;
          sym_nxt   = sym_two;
          blk_adv   = wrap_one || wrap_two;
          // a chip skipped in the first symbol must still clear its entries, or they would
          // keep the fold of two blocks earlier
          skip_zero = (sym_one == '0);
        end else begin
          chip_nxt = chip_one;
          sym_nxt  = sym_one;
          blk_adv  = wrap_one;
        end
        if (blk_adv) begin
          par_nxt = !par_r;
          prev_base_nxt = base_r;
          base_nxt = base_r + SIDX_W'({sym_chips_r, 4'b0});
          have_prev_nxt = 1'b1;
          trig_done_nxt = 1'b0;
        end
      end

      // pass of the previous block once its last symbol is despread
      if (have_prev_nxt && !trig_done_nxt && !match_seen_r && !i_sfd_evt.match &&
          (sym_nxt > BLOCK_SYM_W'(PASS_SYMBOL) ||
           (sym_nxt == BLOCK_SYM_W'(PASS_SYMBOL) && chip_nxt >= CHIP_POS_W'(SYM_WAIT)))) begin
        pass_trig = 1'b1;
        trig_done_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    chip_r <= chip_nxt;
    sym_r <= sym_nxt;
    par_r <= par_nxt;
    base_r <= base_nxt;
    prev_base_r <= prev_base_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || kill) begin
      have_prev_r <= 1'b0;
      trig_done_r <= 1'b0;
    end else begin
      have_prev_r <= have_prev_nxt;
      trig_done_r <= trig_done_nxt;
    end
  end

  // fold requests, current chip on ports 0 and 1, skipped chip on 2 and 3
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || kill) begin
      o_wr_en <= '0;
    end else begin
      o_wr_en <= {{2{in_valid_r && skip_zero}}, {2{in_valid_r}}};
    end
  end

  always_ff @(posedge i_clk) begin
    o_wr_buf <= par_nxt;
    o_wr_load <= {2'b11, {2{sym_nxt == '0}}};
    o_wr_pos[0] <= LAG_W'({chip_nxt, 1'b0});
    o_wr_pos[1] <= LAG_W'({chip_nxt, 1'b1});
    o_wr_pos[2] <= LAG_W'({skip_chip, 1'b0});
    o_wr_pos[3] <= LAG_W'({skip_chip, 1'b1});
    o_wr_data[0] <= in_s0_r;
    o_wr_data[1] <= in_s1_r;
    o_wr_data[2] <= '0;
    o_wr_data[3] <= '0;
  end

  // block start and pass start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || kill) begin
      blk_start_r <= 1'b0;
      blk_adv_r <= 1'b0;
      pass_start_r <= 1'b0;
    end else begin
      blk_start_r <= blk_adv && !match_seen_r && !i_sfd_evt.match;
      blk_adv_r <= blk_adv;
      pass_start_r <= pass_trig;
    end
  end

  assign o_fold_par = par_r;
  assign o_fold_base = base_r;
  assign o_blk_adv = blk_adv_r;
  assign o_pass_start = pass_start_r;
  assign o_pass_buf = !par_r;
  assign o_pass_confirmed = (state_r == ACQ_CONFIRMED);

  always_ff @(posedge i_clk) begin
    if (pass_start_r) begin
      pass_search_r <= (state_r == ACQ_SEARCH);
      pass_base_r   <= prev_base_r;
    end
  end

  // block result, decided three cycles later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || kill) begin
      dec_stage_r <= '0;
    end else begin
      dec_stage_r <= {dec_stage_r[2:0], i_res_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_res_valid) begin
      res_det_r <= i_res_det;
      res_lag_r <= i_res_lag;
      res_conf_r <= i_res_conf;
      res_conf_lag_r <= i_res_conf_lag;
      grid_r <= pass_base_r + SIDX_W'(i_res_conf_lag);
    end
  end

  // search and confirmation
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || kill) begin
      state_r <= ACQ_SEARCH;
      cand_valid_r <= 1'b0;
      confirm_r <= 1'b0;
      false_det_r <= 1'b0;
      lag_r <= '0;
      grid_out_r <= '0;
    end else begin
      confirm_r   <= 1'b0;
      false_det_r <= 1'b0;
      if (state_r == ACQ_CONFIRMED && i_sfd_evt.timeout) begin
        state_r <= ACQ_SEARCH;
        cand_valid_r <= 1'b0;
      end else if (dec_stage_r[2] && pass_search_r) begin
        // the last block of a bin may still end a candidate, but never starts one
        if (!cand_valid_r) begin
          cand_valid_r <= res_det_r && !i_close;
        end else if (res_conf_r && !i_close) begin
          state_r <= ACQ_CONFIRMED;
          cand_valid_r <= 1'b0;
          confirm_r <= 1'b1;
          lag_r <= res_conf_lag_r;
          grid_out_r <= grid_r;
        end else begin
          cand_valid_r <= res_det_r && !i_close;
          false_det_r  <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || kill) begin
      cand_lag_r <= '0;
    end else if (dec_stage_r[2] && pass_search_r) begin
      cand_lag_r <= res_lag_r;
    end
  end

  assign o_confirm = confirm_r;
  assign o_searching = (state_r == ACQ_SEARCH);
  assign o_cand = cand_valid_r;
  assign o_cand_lag = cand_lag_r;

  // pass in flight, up to its result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || kill) begin
      pass_busy_r <= 1'b0;
    end else if (pass_start_r) begin
      pass_busy_r <= 1'b1;
    end else if (dec_stage_r[3]) begin
      pass_busy_r <= 1'b0;
    end
  end

  always_comb begin
    o_evt = '0;
    o_evt.blk_start = blk_start_r;
    o_evt.confirm = confirm_r;
    o_evt.false_det = false_det_r;
    o_evt.lag = lag_r;
    o_evt.grid = grid_out_r;
    o_evt.idle = !running_r;
  end

`ifndef SYNTHESIS
  property p_chip_step;
    @(posedge i_clk) disable iff (!i_rst_n)
        (running_r && !fresh_r && i_smp.valid && !kill) |->
        (i_smp.chip == next_chip_r || i_smp.chip == next_chip_r + 1'b1);
  endproperty
  property p_first_chip_zero;
    @(posedge i_clk) disable iff (!i_rst_n) (running_r && fresh_r && i_smp.valid && !kill) |-> (i_smp.chip == '0);
  endproperty
  property p_no_pass_overlap;
    @(posedge i_clk) disable iff (!i_rst_n) pass_start_r |-> !pass_busy_r;
  endproperty
  property p_result_in_pass;
    @(posedge i_clk) disable iff (!i_rst_n) i_res_valid |-> pass_busy_r;
  endproperty
  property p_pulses_exclusive;
    @(posedge i_clk) disable iff (!i_rst_n) !(confirm_r && false_det_r);
  endproperty
  property p_idle_after_abort;
    @(posedge i_clk) disable iff (!i_rst_n) i_ctrl.abort |=> o_evt.idle;
  endproperty
  property p_confirm_has_candidate;
    @(posedge i_clk) disable iff (!i_rst_n) confirm_r |-> $past(cand_valid_r && !kill);
  endproperty
  a_chip_step :
  assert property (p_chip_step);
  a_first_chip_zero :
  assert property (p_first_chip_zero);
  a_no_pass_overlap :
  assert property (p_no_pass_overlap);
  a_result_in_pass :
  assert property (p_result_in_pass);
  a_pulses_exclusive :
  assert property (p_pulses_exclusive);
  a_idle_after_abort :
  assert property (p_idle_after_abort);
  a_confirm_has_candidate :
  assert property (p_confirm_has_candidate);
`endif

endmodule
