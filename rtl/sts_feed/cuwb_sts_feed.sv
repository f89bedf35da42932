module cuwb_sts_feed
  import cuwb_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // shared structs, only some of their fields are read here
    input  ctrl_t                   i_ctrl,
    input  cfg_t                    i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                    i_tvalid,
    output logic                    o_tready,
    input  logic       [AXIS_W-1:0] i_tdata,
    input  logic                    i_tlast,
    // verilator lint_off UNUSEDSIGNAL
    // shared structs, only some of their fields are read here
    input  smp_t                    i_smp,
    input  sfd_evt_t                i_sfd_evt,
    // verilator lint_on UNUSEDSIGNAL
    input  pre_fp_t                 i_pre_fp,
    output pulse_t                  o_pulse,
    output seg_state_t              o_seg_state,
    output feed_evt_t               o_evt
);

  localparam int FIFO_DEPTH = 16;
  localparam int FIFO_W = AXIS_W + 1;
  localparam int COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int BIT_W = $clog2(AXIS_W);
  localparam int WORDS_W = SEG_W + SEG_LEN_W + 2;
  localparam int LEFT_W = SEG_LEN_W + 6;
  localparam int OFS_SUM_W = LAG_W + 2;
  localparam int WINDOW_CHIPS = NTAP / 2;
  localparam int SUM_W = 24;
  localparam int BASE_STEPS = 3;
  localparam int BASE_STEP_W = $clog2(BASE_STEPS);

  typedef enum logic [2:0] {
    IDLE,
    WAIT_MATCH,
    WAIT_FP,
    BASE,
    RUN,
    TAIL,
    HALT
  } state_t;

  state_t state_r;
  logic [BASE_STEP_W-1:0] base_step_r;

  // fifo
  logic push;
  logic pop;
  logic fifo_clear;
  logic [FIFO_W-1:0] head;
  logic [COUNT_W-1:0] fifo_count;
  logic fifo_empty;
  logic [AXIS_W-1:0] head_data;

  assign fifo_clear = i_ctrl.arm || i_ctrl.abort;
  assign fifo_empty = (fifo_count == '0);
  assign head_data  = head[AXIS_W-1:0];

  cuwb_sts_feed_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(fifo_clear),
      .i_push (push),
      .i_data ({i_tlast, i_tdata}),
      .i_pop  (pop),
      .o_head (head),
      .o_count(fifo_count)
  );

  // stream side
  logic flush_req_r;
  logic draining_r;
  logic open_r;
  logic [WORDS_W-1:0] words_left_r;
  logic accept;
  logic accept_last;
  logic early_last;
  logic short_last;
  logic underrun_due;
  logic drain_start;
  logic underrun_r;
  logic length_err_r;

  assign o_tready = i_rst_n && !flush_req_r
      && (draining_r || (open_r && (words_left_r != '0) && (fifo_count != COUNT_W'(FIFO_DEPTH))));
  assign accept = i_tvalid && o_tready;
  assign accept_last = accept && i_tlast;
  assign push = accept && open_r && !draining_r;
  assign early_last = push && i_tlast && (words_left_r != WORDS_W'(1));
  assign short_last = push && !i_tlast && (words_left_r == WORDS_W'(1));
  assign drain_start = short_last || (open_r && !accept_last && (i_ctrl.abort || underrun_due));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_req_r  <= 1'b1;
      draining_r   <= 1'b0;
      open_r       <= 1'b0;
      words_left_r <= '0;
      underrun_r   <= 1'b0;
      length_err_r <= 1'b0;
    end else begin
      underrun_r   <= early_last || underrun_due;
      length_err_r <= short_last;

      if (push) begin
        words_left_r <= words_left_r - 1'b1;
      end
      if (i_ctrl.arm) begin
        open_r <= 1'b1;
        words_left_r <= (WORDS_W'(i_cfg.seg_count_m1) + WORDS_W'(1)) * WORDS_W'(i_cfg.seg_len) * WORDS_W'(2);
      end else if (accept_last || short_last || drain_start) begin
        open_r <= 1'b0;
      end

      if (i_ctrl.flush) begin
        flush_req_r <= 1'b0;
        draining_r  <= 1'b0;
      end else if (drain_start) begin
        draining_r <= 1'b1;
      end else if (draining_r && accept_last) begin
        draining_r <= 1'b0;
      end
    end
  end

  // window base
  logic [SIDX_W-1:0] rmarker_r;
  logic [LAG_W-1:0] fp_tap_r;
  logic [LAG_W-1:0] peak_tap_r;
  logic [SIDX_W-1:0] base_sum_r;
  logic signed [OFS_SUM_W-1:0] base_ofs_r;
  logic [SIDX_W-1:0] base_r;
  logic [SIDX_W-1:0] win_base_r;

  always_ff @(posedge i_clk) begin
    if (i_ctrl.arm) begin
      peak_tap_r <= pre_peak_tap(sym_samples(i_cfg.code_len, i_cfg.spread));
    end
    if (state_r == WAIT_MATCH) begin
      rmarker_r <= i_sfd_evt.rmarker;
    end
    if (i_pre_fp.valid) begin
      fp_tap_r <= i_pre_fp.tap;
    end
    base_sum_r <= rmarker_r + SIDX_W'({i_cfg.sts_offset, 1'b0});
    base_ofs_r <= OFS_SUM_W'(fp_tap_r) - OFS_SUM_W'(peak_tap_r) - OFS_SUM_W'(i_cfg.win_pre);
    base_r     <= base_sum_r + SIDX_W'(base_ofs_r);
  end

  // pulse schedule
  logic [CHIP_W-1:0] due_r;
  logic [CHIP_W-1:0] due_next_r;
  logic [CHIP_W-1:0] gap_step_r;
  logic gap_next_r;
  logic [LEFT_W-1:0] left_r;
  logic [SEG_W-1:0] seg_r;
  logic [BIT_W-1:0] bit_r;
  logic odd_r;
  logic seg_first_r;
  logic delivered_r;
  logic [CHIP_W-1:0] prev_chip_r;
  logic [CHIP_W-1:0] late_diff;
  logic [CHIP_W-1:0] due_diff;
  logic late;
  logic reach;
  logic consume;
  logic deliver;
  logic seg_last;
  logic final_pulse;
  logic done_r;

  assign late_diff = prev_chip_r - due_r;
  assign due_diff = i_smp.chip - due_r;
  assign late = !late_diff[CHIP_W-1];
  assign reach = i_smp.valid && !due_diff[CHIP_W-1];
  assign consume = (state_r == RUN) && !fifo_empty && (late || reach);
  assign deliver = consume && !late && (delivered_r || (i_smp.chip == due_r));
  assign underrun_due = (state_r == RUN) && fifo_empty && (late || reach);
  assign seg_last = (left_r == '0);
  assign final_pulse = seg_last && (seg_r == i_cfg.seg_count_m1);
  assign pop = consume && (bit_r == BIT_W'(AXIS_W - 1));

  always_ff @(posedge i_clk) begin
    if (i_smp.valid) begin
      prev_chip_r <= i_smp.chip;
    end
    if (state_r == BASE && base_step_r == BASE_STEP_W'(BASE_STEPS - 1)) begin
      due_r      <= base_r[SIDX_W-1:1];
      due_next_r <= base_r[SIDX_W-1:1] + CHIP_W'(PULSE_SPACING);
      gap_step_r <= CHIP_W'(i_cfg.gap) + CHIP_W'(PULSE_SPACING);
      odd_r      <= base_r[0];
    end else if (consume) begin
      due_r      <= due_next_r;
      due_next_r <= due_next_r + (gap_next_r ? gap_step_r : CHIP_W'(PULSE_SPACING));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_next_r  <= 1'b0;
      left_r      <= '0;
      seg_r       <= '0;
      bit_r       <= '0;
      seg_first_r <= 1'b0;
      delivered_r <= 1'b0;
    end else if (state_r == BASE && base_step_r == BASE_STEP_W'(BASE_STEPS - 1)) begin
      gap_next_r  <= 1'b0;
      left_r      <= LEFT_W'(i_cfg.seg_len * (SEG_UNIT / PULSE_SPACING) - 1);
      seg_r       <= '0;
      bit_r       <= '0;
      seg_first_r <= 1'b1;
      delivered_r <= 1'b0;
    end else if (consume) begin
      gap_next_r <= !seg_last && (left_r == LEFT_W'(2));
      bit_r      <= bit_r + 1'b1;
      if (seg_last) begin
        left_r      <= LEFT_W'(i_cfg.seg_len * (SEG_UNIT / PULSE_SPACING) - 1);
        seg_r       <= seg_r + 1'b1;
        seg_first_r <= 1'b1;
      end else begin
        left_r <= left_r - 1'b1;
        if (deliver) begin
          seg_first_r <= 1'b0;
        end
      end
      if (deliver) begin
        delivered_r <= 1'b1;
      end
    end
  end

  assign o_pulse.valid = deliver;
  assign o_pulse.pol   = head_data[bit_r];
  assign o_pulse.seg   = seg_r;
  assign o_pulse.first = seg_first_r;
  assign o_pulse.last  = seg_last;
  assign o_pulse.odd   = odd_r;

  // segment state
  logic active_r;
  logic [SEG_W-1:0] active_seg_r;
  logic end_pending_r;
  logic [CHIP_W-1:0] end_chip_r;
  logic [CHIP_W-1:0] end_diff;
  logic window_over;

  assign end_diff = i_smp.chip - end_chip_r;
  assign window_over = end_pending_r && i_smp.valid && !end_diff[CHIP_W-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r      <= 1'b0;
      active_seg_r  <= '0;
      end_pending_r <= 1'b0;
    end else if (i_ctrl.arm || i_ctrl.abort) begin
      active_r      <= 1'b0;
      active_seg_r  <= '0;
      end_pending_r <= 1'b0;
    end else begin
      if (window_over) begin
        active_r      <= 1'b0;
        end_pending_r <= 1'b0;
      end
      if (consume && seg_last) begin
        end_pending_r <= 1'b1;
      end
      if (deliver && seg_first_r) begin
        active_r     <= 1'b1;
        active_seg_r <= seg_r;
        if (!seg_last) begin
          end_pending_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (consume && seg_last) begin
      end_chip_r <= due_r + CHIP_W'(WINDOW_CHIPS);
    end
  end

  assign o_seg_state.active = active_r;
  assign o_seg_state.seg = active_seg_r;

  // control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= IDLE;
      base_step_r <= '0;
      done_r      <= 1'b0;
    end else begin
      done_r <= consume && final_pulse;
      if (i_ctrl.abort) begin
        state_r <= IDLE;
      end else if (i_ctrl.arm) begin
        state_r <= WAIT_MATCH;
      end else if ((state_r != IDLE) && (early_last || underrun_due)) begin
        state_r <= HALT;
      end else begin
        unique case (state_r)
          WAIT_MATCH: begin
            if (i_sfd_evt.match) begin
              state_r     <= i_pre_fp.valid ? BASE : WAIT_FP;
              base_step_r <= '0;
            end
          end
          WAIT_FP: begin
            if (i_pre_fp.valid) begin
              state_r     <= BASE;
              base_step_r <= '0;
            end
          end
          BASE: begin
            base_step_r <= base_step_r + 1'b1;
            if (base_step_r == BASE_STEP_W'(BASE_STEPS - 1)) begin
              state_r <= RUN;
            end
          end
          RUN: begin
            if (consume && final_pulse) begin
              state_r <= TAIL;
            end
          end
          TAIL: begin
            if (window_over) begin
              state_r <= IDLE;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // results
  logic [SUM_W-1:0] frac_sum_r;
  logic [FRAC_W-1:0] frac_rmarker_r;
  logic rmarker_pending_r;
  logic [CHIP_W-1:0] rmarker_diff;
  logic rmarker_reached;

  assign rmarker_diff = i_smp.chip - rmarker_r[SIDX_W-1:1];
  assign rmarker_reached = rmarker_pending_r && i_smp.valid && !rmarker_diff[CHIP_W-1]
      && ((state_r == RUN) || (state_r == TAIL));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frac_sum_r        <= '0;
      frac_rmarker_r    <= '0;
      rmarker_pending_r <= 1'b0;
      win_base_r        <= '0;
    end else if (i_ctrl.arm) begin
      frac_sum_r        <= '0;
      frac_rmarker_r    <= '0;
      rmarker_pending_r <= 1'b1;
      win_base_r        <= '0;
    end else begin
      if (consume) begin
        frac_sum_r <= frac_sum_r + SUM_W'(i_smp.frac);
      end
      if (rmarker_reached) begin
        frac_rmarker_r    <= i_smp.frac;
        rmarker_pending_r <= 1'b0;
      end
      if (state_r == BASE && base_step_r == BASE_STEP_W'(BASE_STEPS - 1)) begin
        win_base_r <= base_r;
      end
    end
  end

  assign o_evt.underrun = underrun_r;
  assign o_evt.length_err = length_err_r;
  assign o_evt.draining = draining_r;
  assign o_evt.flush_req = flush_req_r;
  assign o_evt.done = done_r;
  assign o_evt.win_base = win_base_r;
  assign o_evt.frac_sum = FRAC_SUM_W'(frac_sum_r);
  assign o_evt.frac_rmarker = frac_rmarker_r;
  assign o_evt.idle = (state_r == IDLE);

`ifndef SYNTHESIS
  // checks
  int unsigned consumed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ctrl.arm) begin
      consumed <= 0;
    end else if (consume) begin
      consumed <= consumed + 1;
    end
  end

  a_tready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_tready);
  a_arm_when_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ctrl.arm && !i_ctrl.flush |-> !draining_r && !flush_req_r);
  a_pulse_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pulse.valid |-> (state_r == RUN));
  a_pulse_on_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pulse.valid |-> i_smp.valid);
  a_count_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_r |-> (consumed == (32'(i_cfg.seg_count_m1) + 1) * 32'(i_cfg.seg_len) * 64));
  a_no_extra_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      consume |-> (consumed < (32'(i_cfg.seg_count_m1) + 1) * 32'(i_cfg.seg_len) * 64));
  a_last_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop && head[AXIS_W] |-> final_pulse);
  a_idle_after_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctrl.abort |=> o_evt.idle);
  a_no_push_while_draining :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) draining_r |-> !push);

  // state and counters
  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r <= HALT);
  a_base_step_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == BASE |-> base_step_r <= BASE_STEP_W'(BASE_STEPS - 1));
  a_run_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == RUN |-> seg_r <= i_cfg.seg_count_m1
      && left_r < LEFT_W'(i_cfg.seg_len * (SEG_UNIT / PULSE_SPACING)));
  a_bit_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == RUN |-> bit_r == BIT_W'(consumed));
  a_words_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_r |-> words_left_r <= (WORDS_W'(i_cfg.seg_count_m1) + WORDS_W'(1))
      * WORDS_W'(i_cfg.seg_len) * WORDS_W'(2));

  // stream handshake
  a_no_tready_while_flush_req :
  assert property (@(posedge i_clk) flush_req_r |-> !o_tready);
  a_no_tready_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tready && !draining_r |-> fifo_count < COUNT_W'(FIFO_DEPTH));
  a_open_or_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(open_r && draining_r));
`endif

endmodule
