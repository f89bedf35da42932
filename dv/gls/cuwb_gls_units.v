// Stands in for the whole-block netlist with the unit netlists that drive the
// control outputs. The outputs of the four units left out are held at zero,
// except the correlator's idle flag, which is high as after reset.
module cuwb_top (
  input         i_clk,
  input         i_rst_n,
  input         i_adc_valid,
  input  [7:0]  i_adc_i0,
  input  [7:0]  i_adc_q0,
  input  [7:0]  i_adc_i1,
  input  [7:0]  i_adc_q1,
  input         i_adc_sat,
  input  [5:0]  i_adc_gain,
  output        o_agc_hold,
  input         i_sts_tvalid,
  output        o_sts_tready,
  input  [31:0] i_sts_tdata,
  input         i_sts_tlast,
  input         i_psel,
  input         i_penable,
  input         i_pwrite,
  input  [11:0] i_paddr,
  input  [31:0] i_pwdata,
  input  [3:0]  i_pstrb,
  input  [2:0]  i_pprot,
  output [31:0] o_prdata,
  output        o_pready,
  output        o_pslverr,
  output        o_irq
);

  wire [2:0]   ctrl;
  wire [657:0] cfg;
  wire [73:0]  smp;
  wire [73:0]  smp_sts;
  wire [114:0] fe_evt;
  wire [27:0]  sfd_evt;
  wire [70:0]  feed_evt;
  wire [2:0]   seg_state;
  wire [13:0]  cir_rd;
  wire [31:0]  pre_cir_rd_data;
  wire [59:0]  sym;
  wire [66:0]  pre_cir;
  wire [6:0]   pulse;

  cuwb_fe u_fe (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_ctrl     (ctrl),
    .i_cfg      (cfg),
    .i_adc      ({i_adc_valid, i_adc_i0, i_adc_q0, i_adc_i1, i_adc_q1, i_adc_sat, i_adc_gain}),
    .i_nco      (73'd0),
    .i_acq_evt  (63'd0),
    .i_sfd_evt  (sfd_evt),
    .i_seg_state(seg_state),
    .i_feed_evt (feed_evt),
    .o_smp      (smp),
    .o_smp_sts  (smp_sts),
    .o_agc_hold (o_agc_hold),
    .o_evt      (fe_evt)
  );

  cuwb_sfd u_sfd (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_ctrl       (ctrl),
    .i_cfg        (cfg),
    .i_smp        (smp),
    .i_blk        (54'd0),
    .i_acq_evt    (63'd0),
    .i_cir_rd     (cir_rd),
    .o_cir_rd_data(pre_cir_rd_data),
    .o_sym        (sym),
    .o_cir        (pre_cir),
    .o_evt        (sfd_evt)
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
    .i_pre_fp   (11'd0),
    .o_pulse    (pulse),
    .o_seg_state(seg_state),
    .o_evt      (feed_evt)
  );

  cuwb_csr u_csr (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_psel        (i_psel),
    .i_penable     (i_penable),
    .i_pwrite      (i_pwrite),
    .i_paddr       (i_paddr),
    .i_pwdata      (i_pwdata),
    .i_pstrb       (i_pstrb),
    .i_pprot       (i_pprot),
    .o_prdata      (o_prdata),
    .o_pready      (o_pready),
    .o_pslverr     (o_pslverr),
    .o_irq         (o_irq),
    .o_ctrl        (ctrl),
    .o_cfg         (cfg),
    .i_fe_evt      (fe_evt),
    .i_acq_evt     (63'd0),
    .i_sfd_evt     (sfd_evt),
    .i_feed_evt    (feed_evt),
    .i_corr_idle   (1'b1),
    .i_comb_res    (71'd0),
    .i_fp_res      (132'd0),
    .o_cir_rd      (cir_rd),
    .i_pre_cir_data(pre_cir_rd_data),
    .i_sts_cir_data(32'd0)
  );

endmodule
