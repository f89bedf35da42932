`ifdef FV_FE
bind cuwb_fe cuwb_fv_idle u_fv_idle (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_arm     (i_ctrl.arm),
    .i_abort   (i_ctrl.abort),
    .i_idle    (o_evt.idle),
    .i_busy_out(o_agc_hold || window_r),
    .i_busy_in (1'b0)
);
`endif

`ifdef FV_ACQ
bind cuwb_acq cuwb_fv_idle u_fv_idle (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_arm     (i_ctrl.arm),
    .i_abort   (i_ctrl.abort),
    .i_idle    (o_evt.idle),
    .i_busy_out(1'b0),
    .i_busy_in (1'b0)
);
`endif

`ifdef FV_SFD
bind cuwb_sfd cuwb_fv_idle u_fv_idle (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_arm     (i_ctrl.arm),
    .i_abort   (i_ctrl.abort),
    .i_idle    (o_evt.idle),
    .i_busy_out(o_cir.valid),
    .i_busy_in (1'b0)
);
`endif

`ifdef FV_STS_FEED
bind cuwb_sts_feed cuwb_fv_idle u_fv_idle (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_arm     (i_ctrl.arm),
    .i_abort   (i_ctrl.abort),
    .i_idle    (o_evt.idle),
    .i_busy_out(o_pulse.valid),
    .i_busy_in (1'b0)
);
`endif

`ifdef FV_STS_CORR
bind cuwb_sts_corr cuwb_fv_idle u_fv_idle (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_arm     (i_ctrl.arm),
    .i_abort   (i_ctrl.abort),
    .i_idle    (o_idle),
    .i_busy_out(o_bank.ready || handoff_r.valid || grid_r),
    .i_busy_in (1'b0)
);
`endif

`ifdef FV_SEG_COMB
bind cuwb_seg_comb cuwb_fv_idle u_fv_idle (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_arm     (i_ctrl.arm),
    .i_abort   (i_ctrl.abort),
    .i_idle    (o_res.idle),
    .i_busy_out(1'b0),
    .i_busy_in (1'b0)
);
`endif

`ifdef FV_FP
bind cuwb_fp cuwb_fv_idle u_fv_idle (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_arm     (i_ctrl.arm),
    .i_abort   (i_ctrl.abort),
    .i_idle    (o_res.idle),
    .i_busy_out(o_res.done || open_r),
    .i_busy_in ((i_pre_cir.valid && i_pre_cir.first) || (i_sts_cir.valid && i_sts_cir.first))
);
`endif

`ifdef FV_PKT
bind cuwb_csr_pkt cuwb_fv_pkt_idle u_fv_idle (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_arm       (o_ctrl.arm),
    .i_abort     (o_ctrl.abort),
    .i_units_idle(all_idle),
    .i_busy      (o_busy)
);
`endif
