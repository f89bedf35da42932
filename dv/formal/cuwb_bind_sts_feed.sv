bind cuwb_sts_feed cuwb_sva_idle u_sva_idle (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_arm     (i_ctrl.arm),
    .i_abort   (i_ctrl.abort),
    .i_idle    (o_evt.idle),
    .i_busy_out(o_pulse.valid),
    .i_busy_in (1'b0)
);

bind cuwb_sts_feed cuwb_sva_sts_feed_pol u_sva_pol (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_arm         (i_ctrl.arm),
    .i_abort       (i_ctrl.abort),
    .i_seg_count_m1(i_cfg.seg_count_m1),
    .i_seg_len     (i_cfg.seg_len),
    .i_push        (push),
    .i_data        (i_tdata),
    .i_consume     (consume),
    .i_pol         (o_pulse.pol),
    .i_done        (o_evt.done)
);
