module cuwb_sfd
  import cuwb_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // flush, most of the configuration and the acquisition results are not needed
    input  ctrl_t                     i_ctrl,
    input  cfg_t                      i_cfg,
    input  acq_evt_t                  i_acq_evt,
    // verilator lint_on UNUSEDSIGNAL
    input  smp_t                      i_smp,
    input  blk_t                      i_blk,
    input  cir_rd_t                   i_cir_rd,
    output logic     [APB_DATA_W-1:0] o_cir_rd_data,
    output sym_t                      o_sym,
    output cir_t                      o_cir,
    output sfd_evt_t                  o_evt
);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_WAIT,
    ST_SEARCH,
    ST_FINISH
  } state_e;

  state_e state_r;
  state_e state_nxt;

  logic [LAG_W:0] sym_smp_r;
  logic match;
  logic timeout;
  logic loss;
  logic [SIDX_W-1:0] rmarker;
  logic confirm;
  logic kill;
  logic cir_busy;
  logic idle;

  assign kill    = i_ctrl.arm || i_ctrl.abort;
  assign confirm = (state_r == ST_WAIT) && i_acq_evt.confirm && !kill;
  assign idle    = (state_r == ST_IDLE) && !cir_busy;

  always_ff @(posedge i_clk) begin
    sym_smp_r <= sym_samples(i_cfg.code_len, i_cfg.spread);
  end

  // packet state
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_WAIT: begin
        if (i_acq_evt.confirm) begin
          state_nxt = ST_SEARCH;
        end
      end
      ST_SEARCH: begin
        if (match) begin
          state_nxt = ST_FINISH;
        end else if (timeout) begin
          state_nxt = ST_WAIT;
        end
      end
      ST_FINISH: begin
        if (!cir_busy) begin
          state_nxt = ST_IDLE;
        end
      end
      default: ;
    endcase
    if (i_ctrl.arm) begin
      state_nxt = ST_WAIT;
    end
    if (i_ctrl.abort) begin
      state_nxt = ST_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  cuwb_sfd_despread u_despread (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (confirm),
      .i_flush   (kill || match || timeout),
      .i_grid    (i_acq_evt.grid),
      .i_sym_smp (sym_smp_r),
      .i_code_len(i_cfg.code_len),
      .i_spread  (i_cfg.spread),
      .i_code    (i_cfg.code),
      .i_smp     (i_smp),
      .o_sym     (o_sym)
  );

  cuwb_sfd_match u_match (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (kill || match || timeout),
      .i_search     (state_r == ST_SEARCH),
      .i_freq       (i_acq_evt.freq),
      .i_sym        (o_sym),
      .i_sym_smp    (sym_smp_r),
      .i_sfd_len    (i_cfg.sfd_len),
      .i_sfd_pat    (i_cfg.sfd_pat),
      .i_sfd_thr    (i_cfg.sfd_thr),
      .i_sfd_timeout(i_cfg.sfd_timeout),
      .i_loss_frac  (i_cfg.loss_frac),
      .i_loss_count (i_cfg.loss_count),
      .i_ref_shift  (i_cfg.ref_shift),
      .o_match      (match),
      .o_timeout    (timeout),
      .o_loss       (loss),
      .o_rmarker    (rmarker)
  );

  cuwb_sfd_cir u_cir (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_kill       (kill),
      .i_restart    (i_ctrl.arm || timeout),
      .i_confirm    (confirm),
      .i_peak_lag   (i_acq_evt.lag),
      .i_open       ((state_r == ST_SEARCH) && !match && !timeout),
      .i_idle       (idle),
      .i_sym_smp    (sym_smp_r),
      .i_blk        (i_blk),
      .i_cir_rd     (i_cir_rd),
      .o_cir_rd_data(o_cir_rd_data),
      .o_cir        (o_cir),
      .o_busy       (cir_busy)
  );

  assign o_evt.match   = match;
  assign o_evt.timeout = timeout;
  assign o_evt.loss    = loss;
  assign o_evt.rmarker = rmarker;
  assign o_evt.idle    = idle;

`ifndef SYNTHESIS
  property p_match_in_search;
    @(posedge i_clk) disable iff (!i_rst_n) (match || timeout) |-> (state_r == ST_SEARCH);
  endproperty
  property p_idle_after_abort;
    @(posedge i_clk) disable iff (!i_rst_n) i_ctrl.abort |=> o_evt.idle;
  endproperty
  property p_sym_in_search;
    @(posedge i_clk) disable iff (!i_rst_n) o_sym.valid |-> (state_r == ST_SEARCH);
  endproperty
  a_match_in_search :
  assert property (p_match_in_search);
  a_idle_after_abort :
  assert property (p_idle_after_abort);
  a_sym_in_search :
  assert property (p_sym_in_search);
  a_confirm_when_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) confirm |=> state_r == ST_SEARCH);
  a_idle_until_arm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_IDLE && !i_ctrl.arm |=> state_r == ST_IDLE);
  a_loss_is_timeout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loss |-> timeout && !match);
`endif

endmodule
