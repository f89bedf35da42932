bind cuwb_csr_pkt cuwb_sva_pkt_idle u_sva_idle (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_arm       (o_ctrl.arm),
    .i_abort     (o_ctrl.abort),
    .i_units_idle(all_idle),
    .i_busy      (o_busy)
);
