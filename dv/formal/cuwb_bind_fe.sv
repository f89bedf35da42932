bind cuwb_fe cuwb_sva_idle u_sva_idle (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_arm     (i_ctrl.arm),
    .i_abort   (i_ctrl.abort),
    .i_idle    (o_evt.idle),
    .i_busy_out(o_smp.valid || o_smp_sts.valid || o_agc_hold || window_r),
    .i_busy_in (1'b0)
);
