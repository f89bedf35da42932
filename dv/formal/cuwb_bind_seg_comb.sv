bind cuwb_seg_comb cuwb_sva_idle u_sva_idle (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_arm     (i_ctrl.arm),
    .i_abort   (i_ctrl.abort),
    .i_idle    (o_res.idle),
    .i_busy_out(o_cir.valid),
    .i_busy_in (1'b0)
);

bind cuwb_seg_comb cuwb_sva_seg_comb_sum u_sva_sum (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_token       (token_r),
    .i_copy        (copy_r),
    .i_rot_re      (rot_re_r),
    .i_rot_im      (rot_im_r),
    .i_bank_rd_data(i_bank_rd_data),
    .i_wr_en       (ram_wr_en),
    .i_wr_addr     (ram_wr_addr),
    .i_wr_data     (ram_wr_data)
);
