bind cuwb_csr_pkt cuwb_sva_pkt_idle u_sva_idle (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_arm       (o_ctrl.arm),
    .i_abort     (o_ctrl.abort),
    .i_units_idle(all_idle),
    .i_busy      (o_busy)
);

bind cuwb_csr_regs cuwb_sva_csr_regs u_sva_regs (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_psel       (i_psel),
    .i_penable    (i_penable),
    .i_pwrite     (i_pwrite),
    .i_paddr      (i_paddr),
    .i_prdata     (o_prdata),
    .i_pready     (o_pready),
    .i_pslverr    (o_pslverr),
    .i_false_det  (i_false_det),
    .i_sfd_timeout(i_sfd_timeout),
    .i_pre_loss   (i_pre_loss),
    .i_systime    (o_systime)
);
