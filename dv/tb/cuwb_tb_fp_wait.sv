// The preamble first path must be fixed within the wait limit of the first
// SFD match, so that the STS window base is known before the first pulse.
module cuwb_tb_fp_wait
  import cuwb_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input ctrl_t    i_ctrl,
    input cfg_t     i_cfg,
    input sfd_evt_t i_sfd_evt,
    input pre_fp_t  o_pre_fp
);
  localparam int SPAN = 256;
  localparam int LIMIT_MAX = 4095;

  int  limit;
  int  waited;
  bit  matched;
  bit  waiting;

  // wait limit from the active configuration
  always_comb begin
    int samples = 2 * int'(i_cfg.code_len) * int'(i_cfg.spread);
    int peak = samples >= 4 * SPAN ? SPAN : samples / 4;
    int base = peak + peak / 4 > SPAN ? peak + peak / 4 - SPAN : 0;
    limit = 249 + int'(i_cfg.spread) + int'(i_cfg.sts_offset) + ((base - peak - int'(i_cfg.win_pre)) >>> 1);
    if (limit > LIMIT_MAX) limit = LIMIT_MAX;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ctrl.arm || i_ctrl.abort) begin
      matched <= 1'b0;
      waiting <= 1'b0;
      waited  <= 0;
    end else begin
      if (i_sfd_evt.match && !matched) begin
        matched <= 1'b1;
        waiting <= 1'b1;
        waited  <= 0;
      end else if (waiting) begin
        waited <= waited + 1;
        if (o_pre_fp.valid) waiting <= 1'b0;
      end
    end
  end

  // checks
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !i_ctrl.arm && !i_ctrl.abort) begin
      assert (!(o_pre_fp.valid && !matched))
      else $error("o_pre_fp.valid high before the first SFD match of the packet");
      assert (!(waiting && !o_pre_fp.valid && waited >= limit))
      else $error("o_pre_fp.valid still low %0d cycles after the match, wait limit %0d", waited + 1, limit);
    end
  end
endmodule

bind cuwb_fp cuwb_tb_fp_wait u_tb_fp_wait (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_ctrl   (i_ctrl),
    .i_cfg    (i_cfg),
    .i_sfd_evt(i_sfd_evt),
    .o_pre_fp (o_pre_fp)
);
