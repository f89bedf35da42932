module cuwb_top
  import cuwb_pkg::*;
  import cuwb_sts_corr_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,

  // adc
  input  logic                    i_adc_valid,
  input  logic signed [ADC_W-1:0] i_adc_i0,
  input  logic signed [ADC_W-1:0] i_adc_q0,
  input  logic signed [ADC_W-1:0] i_adc_i1,
  input  logic signed [ADC_W-1:0] i_adc_q1,
  input  logic                    i_adc_sat,
  input  logic [GAIN_W-1:0]       i_adc_gain,
  output logic                    o_agc_hold,

  // sts polarity stream
  input  logic                    i_sts_tvalid,
  output logic                    o_sts_tready,
  input  logic [AXIS_W-1:0]       i_sts_tdata,
  input  logic                    i_sts_tlast,

  // apb4
  input  logic                    i_psel,
  input  logic                    i_penable,
  input  logic                    i_pwrite,
  input  logic [APB_ADDR_W-1:0]   i_paddr,
  input  logic [APB_DATA_W-1:0]   i_pwdata,
  input  logic [3:0]              i_pstrb,
  input  logic [2:0]              i_pprot,
  output logic [APB_DATA_W-1:0]   o_prdata,
  output logic                    o_pready,
  output logic                    o_pslverr,

  output logic                    o_irq
);

  adc_t       adc;
  ctrl_t      ctrl;
  cfg_t       cfg;
  smp_t       smp;
  smp_t       smp_sts;
  nco_ctrl_t  nco;
  fe_evt_t    fe_evt;
  blk_t       blk;
  acq_evt_t   acq_evt;
  sym_t       sym;
  sfd_evt_t   sfd_evt;
  cir_t       pre_cir;
  cir_t       sts_cir;
  pre_fp_t    pre_fp;
  pulse_t     pulse;
  seg_state_t seg_state;
  feed_evt_t  feed_evt;
  bank_t      bank;
  bank_rd_t   bank_rd;
  acc_cplx_t  bank_rd_data;
  bank_rel_t  bank_rel;
  logic       corr_idle;
  sts_energy_t sts_energy;
  sts_blank_t  sts_blank;
  comb_res_t  comb_res;
  fp_res_t    fp_res;
  cir_rd_t    cir_rd;
  logic [APB_DATA_W-1:0] pre_cir_rd_data;
  logic [APB_DATA_W-1:0] sts_cir_rd_data;

  assign adc.valid = i_adc_valid;
  assign adc.s0.re = i_adc_i0;
  assign adc.s0.im = i_adc_q0;
  assign adc.s1.re = i_adc_i1;
  assign adc.s1.im = i_adc_q1;
  assign adc.sat   = i_adc_sat;
  assign adc.gain  = i_adc_gain;

  cuwb_fe u_fe (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_ctrl     (ctrl),
    .i_cfg      (cfg),
    .i_adc      (adc),
    .i_nco      (nco),
    .i_acq_evt  (acq_evt),
    .i_sfd_evt  (sfd_evt),
    .i_seg_state(seg_state),
    .i_feed_evt (feed_evt),
    .o_smp      (smp),
    .o_smp_sts  (smp_sts),
    .o_agc_hold (o_agc_hold),
    .o_evt      (fe_evt)
  );

  cuwb_acq u_acq (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_ctrl   (ctrl),
    .i_cfg    (cfg),
    .i_smp    (smp),
    .i_sym    (sym),
    .i_sfd_evt(sfd_evt),
    .o_nco    (nco),
    .o_blk    (blk),
    .o_evt    (acq_evt)
  );

  cuwb_sfd u_sfd (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_ctrl      (ctrl),
    .i_cfg       (cfg),
    .i_smp       (smp),
    .i_blk       (blk),
    .i_acq_evt   (acq_evt),
    .i_cir_rd    (cir_rd),
    .o_cir_rd_data(pre_cir_rd_data),
    .o_sym       (sym),
    .o_cir       (pre_cir),
    .o_evt       (sfd_evt)
  );

  cuwb_sts_feed u_sts_feed (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_ctrl     (ctrl),
    .i_cfg      (cfg),
    .i_tvalid   (i_sts_tvalid),
    .o_tready   (o_sts_tready),
    .i_tdata    (i_sts_tdata),
    .i_tlast    (i_sts_tlast),
    .i_smp      (smp_sts),
    .i_sfd_evt  (sfd_evt),
    .i_pre_fp   (pre_fp),
    .o_pulse    (pulse),
    .o_seg_state(seg_state),
    .o_evt      (feed_evt)
  );

  cuwb_sts_corr u_sts_corr (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_ctrl       (ctrl),
    .i_cfg        (cfg),
    .i_smp        (smp_sts),
    .i_pulse      (pulse),
    .o_bank       (bank),
    .i_bank_rd    (bank_rd),
    .o_bank_rd_data(bank_rd_data),
    .i_bank_rel   (bank_rel),
    .o_energy     (sts_energy),
    .o_blank      (sts_blank),
    .o_idle       (corr_idle)
  );

  cuwb_seg_comb u_seg_comb (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_ctrl       (ctrl),
    .i_cfg        (cfg),
    .i_bank       (bank),
    .o_bank_rd    (bank_rd),
    .i_bank_rd_data(bank_rd_data),
    .o_bank_rel   (bank_rel),
    .i_cir_rd     (cir_rd),
    .o_cir_rd_data(sts_cir_rd_data),
    .o_cir        (sts_cir),
    .o_res        (comb_res)
  );

  cuwb_fp u_fp (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_ctrl    (ctrl),
    .i_cfg     (cfg),
    .i_pre_cir (pre_cir),
    .i_sts_cir (sts_cir),
    .i_acq_evt (acq_evt),
    .i_sfd_evt (sfd_evt),
    .i_feed_evt(feed_evt),
    .i_fe_evt  (fe_evt),
    .i_noncoh  (comb_res.noncoh),
    .i_sts_energy(sts_energy),
    .i_sts_blank (sts_blank),
    .o_pre_fp  (pre_fp),
    .o_res     (fp_res)
  );

  cuwb_csr u_csr (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_psel         (i_psel),
    .i_penable      (i_penable),
    .i_pwrite       (i_pwrite),
    .i_paddr        (i_paddr),
    .i_pwdata       (i_pwdata),
    .i_pstrb        (i_pstrb),
    .i_pprot        (i_pprot),
    .o_prdata       (o_prdata),
    .o_pready       (o_pready),
    .o_pslverr      (o_pslverr),
    .o_irq          (o_irq),
    .o_ctrl         (ctrl),
    .o_cfg          (cfg),
    .i_fe_evt       (fe_evt),
    .i_acq_evt      (acq_evt),
    .i_sfd_evt      (sfd_evt),
    .i_feed_evt     (feed_evt),
    .i_corr_idle    (corr_idle),
    .i_comb_res     (comb_res),
    .i_fp_res       (fp_res),
    .o_cir_rd       (cir_rd),
    .i_pre_cir_data (pre_cir_rd_data),
    .i_sts_cir_data (sts_cir_rd_data)
  );

`ifndef SYNTHESIS
  // apb4 requester
  a_apb_enable_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $rose(i_penable) |-> i_psel && $past(i_psel && !i_penable));
  a_apb_enable_with_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_penable |-> i_psel);
  a_apb_setup_to_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && !i_penable |=> i_psel && i_penable && $stable(i_paddr) && $stable(i_pwrite)
      && $stable(i_pwdata) && $stable(i_pstrb));
  a_apb_hold_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && i_penable && !o_pready |=> i_psel && i_penable && $stable(i_paddr)
      && $stable(i_pwrite) && $stable(i_pwdata) && $stable(i_pstrb));
  a_apb_end_of_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && i_penable && o_pready |=> !i_penable);

  // axi4-stream source, checked only while the feed runs a packet because the
  // key unit may be reset between packets and then drops its beat
  a_axis_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !feed_evt.idle && i_sts_tvalid && !o_sts_tready |=> i_sts_tvalid && $stable(i_sts_tdata)
      && $stable(i_sts_tlast));

  // outputs in reset and before the first flush
  logic flushed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flushed_r <= 1'b0;
    end else if (ctrl.flush) begin
      flushed_r <= 1'b1;
    end
  end

  a_reset_outputs :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_sts_tready && !o_pready && !o_irq && !o_agc_hold);
  a_tready_after_flush :
  assert property (@(posedge i_clk) !flushed_r |-> !o_sts_tready);
`endif

endmodule
