module cuwb_csr
  import cuwb_pkg::*;
  import cuwb_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // apb4
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    // verilator lint_off UNUSEDSIGNAL
    // protection attributes are accepted and ignored
    input  logic [           2:0] i_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,
    output logic                  o_irq,

    // packet control
    output ctrl_t o_ctrl,
    output cfg_t  o_cfg,

    // verilator lint_off UNUSEDSIGNAL
    // only the event, idle and result fields of the unit streams are used here
    input fe_evt_t   i_fe_evt,
    input acq_evt_t  i_acq_evt,
    input sfd_evt_t  i_sfd_evt,
    input feed_evt_t i_feed_evt,
    input logic      i_corr_idle,
    input comb_res_t i_comb_res,
    input fp_res_t   i_fp_res,
    // verilator lint_on UNUSEDSIGNAL

    // cir window
    output cir_rd_t                  o_cir_rd,
    input  logic    [APB_DATA_W-1:0] i_pre_cir_data,
    input  logic    [APB_DATA_W-1:0] i_sts_cir_data
);

  logic                   cmd_start;
  logic                   cmd_abort;
  logic                   cmd_flush;
  cfg_t                   prog;
  logic                   prog_valid;
  logic   [     TS_W-1:0] systime;
  logic                   busy;
  phase_t                 phase;
  logic   [    EVT_W-1:0] evt_set;
  logic                   false_det;
  logic                   sfd_timeout;
  logic                   start;
  logic                   match;
  logic                   comb_done;
  logic                   fp_done;
  logic                   commit;
  logic                   result_valid;
  word_t  [RES_WORDS-1:0] res;

  cuwb_csr_regs u_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_pwrite      (i_pwrite),
      .i_paddr       (i_paddr),
      .i_pwdata      (i_pwdata),
      .i_pstrb       (i_pstrb),
      .o_prdata      (o_prdata),
      .o_pready      (o_pready),
      .o_pslverr     (o_pslverr),
      .o_irq         (o_irq),
      .o_cmd_start   (cmd_start),
      .o_cmd_abort   (cmd_abort),
      .o_cmd_flush   (cmd_flush),
      .o_prog        (prog),
      .o_systime     (systime),
      .i_busy        (busy),
      .i_phase       (phase),
      .i_draining    (i_feed_evt.draining),
      .i_flush_req   (i_feed_evt.flush_req),
      .i_result_valid(result_valid),
      .i_evt_set     (evt_set),
      .i_false_det   (false_det),
      .i_sfd_timeout (sfd_timeout),
      .i_pre_loss    (i_sfd_evt.loss),
      .i_res         (res),
      .o_cir_rd      (o_cir_rd),
      .i_pre_cir_data(i_pre_cir_data),
      .i_sts_cir_data(i_sts_cir_data)
  );

  cuwb_csr_cfg_check u_cfg_check (
      .i_cfg  (prog),
      .o_valid(prog_valid)
  );

  cuwb_csr_pkt u_pkt (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cmd_start  (cmd_start),
      .i_cmd_abort  (cmd_abort),
      .i_cmd_flush  (cmd_flush),
      .i_prog       (prog),
      .i_prog_valid (prog_valid),
      .i_fe_evt     (i_fe_evt),
      .i_acq_evt    (i_acq_evt),
      .i_sfd_evt    (i_sfd_evt),
      .i_feed_evt   (i_feed_evt),
      .i_corr_idle  (i_corr_idle),
      .i_comb_res   (i_comb_res),
      .i_fp_res     (i_fp_res),
      .o_ctrl       (o_ctrl),
      .o_cfg        (o_cfg),
      .o_busy       (busy),
      .o_phase      (phase),
      .o_evt_set    (evt_set),
      .o_false_det  (false_det),
      .o_sfd_timeout(sfd_timeout),
      .o_start      (start),
      .o_match      (match),
      .o_comb_done  (comb_done),
      .o_fp_done    (fp_done),
      .o_commit     (commit)
  );

  cuwb_csr_res u_res (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_arm      (o_ctrl.arm),
      .i_systime  (systime),
      .i_start    (start),
      .i_match    (match),
      .i_comb_done(comb_done),
      .i_fp_done  (fp_done),
      .i_commit   (commit),
      .i_fe_evt   (i_fe_evt),
      .i_acq_evt  (i_acq_evt),
      .i_comb_res (i_comb_res),
      .i_fp_res   (i_fp_res),
      .o_valid    (result_valid),
      .o_res      (res)
  );

endmodule
