// The preamble first path is fixed in the cycle after the first SFD match
// since arm or abort, so o_pre_fp.valid rises exactly two cycles after it.
module cuwb_tb_fp_freeze
  import cuwb_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input ctrl_t    i_ctrl,
    input sfd_evt_t i_sfd_evt,
    input pre_fp_t  o_pre_fp
);
  bit matched;
  int since;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ctrl.arm || i_ctrl.abort) begin
      matched <= 1'b0;
      since   <= 0;
    end else if (i_sfd_evt.match && !matched) begin
      matched <= 1'b1;
      since   <= 1;
    end else if (matched && since < 2) begin
      since <= since + 1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !i_ctrl.arm && !i_ctrl.abort)
      assert (o_pre_fp.valid == (matched && since >= 2))
      else $error("o_pre_fp.valid %0d, expected %0d (%0d cycles after the first SFD match)", o_pre_fp.valid,
                  matched && since >= 2, matched ? since : -1);
  end
endmodule

bind cuwb_fp cuwb_tb_fp_freeze u_tb_fp_freeze (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_ctrl   (i_ctrl),
    .i_sfd_evt(i_sfd_evt),
    .o_pre_fp (o_pre_fp)
);
