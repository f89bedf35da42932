bind cuwb_sts_corr cuwb_sva_idle u_sva_idle (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_arm     (i_ctrl.arm),
    .i_abort   (i_ctrl.abort),
    .i_idle    (o_idle),
    .i_busy_out(o_bank.ready || handoff_r.valid || grid_r),
    .i_busy_in (1'b0)
);

bind cuwb_sts_corr_lane cuwb_sva_sts_corr_lane u_sva_lane (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_clear   (i_clear),
    .i_release (i_release),
    .i_en      (i_en),
    .i_bank    (i_bank),
    .i_entry   (i_entry),
    .i_smp     (i_smp),
    .i_acc     (acc_r),
    .i_written (written_r),
    .i_wr_en   (read_en_r),
    .i_wr_bank (read_bank_r),
    .i_wr_entry(read_entry_r)
);
