bind cuwb_fp cuwb_sva_idle u_sva_idle (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_arm     (i_ctrl.arm),
    .i_abort   (i_ctrl.abort),
    .i_idle    (o_res.idle),
    .i_busy_out(o_res.done || open_r),
    .i_busy_in ((i_pre_cir.valid && i_pre_cir.first) || (i_sts_cir.valid && i_sts_cir.first))
);
