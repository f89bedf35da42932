bind cuwb_fe cuwb_sva_idle u_sva_idle (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_arm     (i_ctrl.arm),
    .i_abort   (i_ctrl.abort),
    .i_idle    (o_evt.idle),
    .i_busy_out(o_smp.valid || o_smp_sts.valid || o_agc_hold || window_r),
    .i_busy_in (1'b0)
);

bind cuwb_fe_align cuwb_sva_fe_align u_sva_align (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_clear (i_clear),
    .i_valid (i_valid),
    .i_insert(insert),
    .i_drop  (drop),
    .i_whole (whole),
    .i_smp   (o_smp),
    .i_slip  (o_slip)
);
