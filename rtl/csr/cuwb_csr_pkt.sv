module cuwb_csr_pkt
  import cuwb_pkg::*;
  import cuwb_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // commands, valid in the setup cycle
    input logic i_cmd_start,
    input logic i_cmd_abort,
    input logic i_cmd_flush,

    input cfg_t i_prog,
    input logic i_prog_valid,

    // unit events
    // verilator lint_off UNUSEDSIGNAL
    // only the event and idle fields are used here
    input fe_evt_t   i_fe_evt,
    input acq_evt_t  i_acq_evt,
    input sfd_evt_t  i_sfd_evt,
    input feed_evt_t i_feed_evt,
    input logic      i_corr_idle,
    input comb_res_t i_comb_res,
    input fp_res_t   i_fp_res,
    // verilator lint_on UNUSEDSIGNAL

    output ctrl_t o_ctrl,
    output cfg_t  o_cfg,

    // status and events
    output logic               o_busy,
    output phase_t             o_phase,
    output logic   [EVT_W-1:0] o_evt_set,
    output logic               o_false_det,
    output logic               o_sfd_timeout,

    // result capture
    output logic o_start,
    output logic o_match,
    output logic o_comb_done,
    output logic o_fp_done,
    output logic o_commit
);

  localparam int RX_UNIT_W = 8;
  localparam int RX_COUNT_W = 24;

  phase_t                  phase_r;
  phase_t                  phase_nxt;
  logic                    commit_r;
  logic                    abort_wait_r;
  logic                    arm_r;
  logic                    abort_r;
  logic                    flush_r;
  cfg_t                    cfg_r;
  logic   [ RX_UNIT_W-1:0] rx_chip_r;
  logic   [RX_COUNT_W-1:0] rx_units_r;
  logic                    window_end_r;

  logic                    running;
  logic                    all_idle;
  logic                    start_cmd;
  logic                    feed_clear;
  logic                    start_refused;
  logic                    start_invalid;
  logic                    start_take;
  logic                    done_take;
  logic                    window_take;
  logic                    abort_take;
  logic                    abort_done;
  logic                    move;

  assign running = phase_r != PHASE_IDLE && !commit_r && !abort_wait_r;

  assign all_idle = i_fe_evt.idle && i_acq_evt.idle && i_sfd_evt.idle && i_feed_evt.idle
      && i_corr_idle && i_comb_res.idle && i_fp_res.idle;

  // start judgement, setup cycle of the ctrl write
  assign start_cmd = i_cmd_start && !i_cmd_abort;
  assign feed_clear = i_cmd_flush || (!i_feed_evt.flush_req && !i_feed_evt.draining);
  assign start_refused = start_cmd && (phase_r != PHASE_IDLE || !feed_clear);
  assign start_invalid = start_cmd && !start_refused && !i_prog_valid;
  assign start_take = start_cmd && !start_refused && i_prog_valid;

  // completion and abort
  assign done_take = running && phase_r == PHASE_RESULT && i_fp_res.done;

  assign window_take = running && window_end_r && !i_sfd_evt.match
      && (phase_r == PHASE_ACQ || phase_r == PHASE_SFD);

  assign abort_take = running && !done_take
      && (i_cmd_abort || i_feed_evt.underrun || i_fe_evt.adc_gap || window_take);

  // the idle inputs during the pulse still show the state before it
  assign abort_done = abort_wait_r && !abort_r && all_idle;

  assign move = running && !done_take && !abort_take;

  // phase
  always_comb begin
    phase_nxt = phase_r;
    if (start_take) begin
      phase_nxt = PHASE_ACQ;
    end else if (commit_r || abort_done) begin
      phase_nxt = PHASE_IDLE;
    end else if (move) begin
      case (phase_r)
        PHASE_ACQ: begin
          if (i_acq_evt.confirm) begin
            phase_nxt = PHASE_SFD;
          end
        end
        PHASE_SFD: begin
          if (i_sfd_evt.match) begin
            phase_nxt = PHASE_STS;
          end else if (i_sfd_evt.timeout) begin
            phase_nxt = PHASE_ACQ;
          end
        end
        PHASE_STS: begin
          if (i_comb_res.done) begin
            phase_nxt = PHASE_RESULT;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r      <= PHASE_IDLE;
      commit_r     <= 1'b0;
      abort_wait_r <= 1'b0;
      arm_r        <= 1'b0;
      abort_r      <= 1'b0;
      flush_r      <= 1'b0;
      cfg_r        <= CFG_RESET;
    end else begin
      phase_r      <= phase_nxt;
      commit_r     <= done_take;
      abort_wait_r <= abort_take || (abort_wait_r && !abort_done);
      arm_r        <= start_take;
      abort_r      <= abort_take;
      flush_r      <= i_cmd_flush;
      if (start_take) begin
        cfg_r <= i_prog;
      end
    end
  end

  assign o_ctrl.arm   = arm_r;
  assign o_ctrl.abort = abort_r;
  assign o_ctrl.flush = flush_r;
  assign o_cfg        = cfg_r;

  // receive window, counted from chip 0 in units of 256 chips
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_chip_r    <= '0;
      rx_units_r   <= '0;
      window_end_r <= 1'b0;
    end else begin
      if (arm_r) begin
        rx_chip_r  <= '0;
        rx_units_r <= '0;
      end else if (phase_r != PHASE_IDLE) begin
        rx_chip_r  <= rx_chip_r + 1'b1;
        rx_units_r <= rx_units_r + RX_COUNT_W'(&rx_chip_r);
      end
      window_end_r <= !arm_r && running && cfg_r.rx_timeout != '0
          && rx_units_r == cfg_r.rx_timeout && rx_chip_r == '0;
    end
  end

  // events
  always_comb begin
    o_evt_set                  = '0;
    o_evt_set[EVT_DONE]        = commit_r;
    o_evt_set[EVT_RX_TIMEOUT]  = window_take;
    o_evt_set[EVT_SFD_TIMEOUT] = running && i_sfd_evt.timeout;
    o_evt_set[EVT_UNDERRUN]    = running && i_feed_evt.underrun;
    o_evt_set[EVT_LENGTH]      = running && i_feed_evt.length_err;
    o_evt_set[EVT_START_ERR]   = start_refused;
    o_evt_set[EVT_CFG_ERR]     = start_invalid;
    o_evt_set[EVT_ADC_GAP]     = running && i_fe_evt.adc_gap;
    o_evt_set[EVT_ABORTED]     = abort_done;
    o_evt_set[EVT_PRE_CONFIRM] = running && i_acq_evt.confirm;
    o_evt_set[EVT_SFD_MATCH]   = running && i_sfd_evt.match;
  end

  assign o_false_det   = running && i_acq_evt.false_det;
  assign o_sfd_timeout = running && i_sfd_evt.timeout;

  assign o_busy        = phase_r != PHASE_IDLE;
  assign o_phase       = phase_r;

  assign o_start       = start_take;
  assign o_match       = move && phase_r == PHASE_SFD && i_sfd_evt.match;
  assign o_comb_done   = move && phase_r == PHASE_STS && i_comb_res.done;
  assign o_fp_done     = done_take;
  assign o_commit      = commit_r;

`ifndef SYNTHESIS
  logic [4:0] abort_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !abort_wait_r) begin
      abort_age_r <= '0;
    end else if (abort_age_r != '1) begin
      abort_age_r <= abort_age_r + 1'b1;
    end
  end

  // command pulses
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ctrl.arm |-> !o_ctrl.abort);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ctrl.arm |-> phase_r == PHASE_ACQ && $past(
      phase_r
  ) == PHASE_IDLE);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ctrl.abort |-> abort_wait_r && !$past(
      abort_wait_r
  ));

  // active set held through the packet
  // the first cycle after a reset compares with the reset values, because the
  // sample before it was taken inside the reset
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_ctrl.arm |-> ($past(
      i_rst_n
  ) ? $stable(
      o_cfg
  ) : o_cfg == CFG_RESET));

  // units idle within 16 cycles of the abort pulse
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    abort_wait_r && abort_age_r == 5'd16 |-> abort_done);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    phase_r inside {PHASE_IDLE, PHASE_ACQ, PHASE_SFD, PHASE_STS, PHASE_RESULT});

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    commit_r |-> phase_r == PHASE_RESULT && !abort_wait_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(commit_r && abort_wait_r));
`endif

endmodule
