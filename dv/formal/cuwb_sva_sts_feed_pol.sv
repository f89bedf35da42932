module cuwb_sva_sts_feed_pol
  import cuwb_pkg::*;
#(
    localparam int WORDS_MAX = 2 * SEG_MAX * (1 << SEG_LEN_W)
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_arm,
    input logic                 i_abort,
    input logic [    SEG_W-1:0] i_seg_count_m1,
    input logic [SEG_LEN_W-1:0] i_seg_len,
    input logic                 i_push,
    input logic [   AXIS_W-1:0] i_data,
    input logic                 i_consume,
    input logic                 i_pol,
    input logic                 i_done
);

  // every pushed word of the packet, in order
  logic [AXIS_W-1:0] words_r[WORDS_MAX];
  int unsigned pushed_r;
  int unsigned used_r;
  int unsigned pulses;
  int unsigned limit_r;
  logic abort_r;
  logic expected;

  assign pulses = (32'(i_seg_count_m1) + 1) * 32'(i_seg_len) * 64;

  always_ff @(posedge i_clk) begin
    abort_r <= i_abort && i_rst_n;
    limit_r <= pulses / 32;
    if (!i_rst_n || i_arm || i_abort) begin
      pushed_r <= 0;
      used_r   <= 0;
    end else begin
      if (i_push && pushed_r < WORDS_MAX) begin
        words_r[pushed_r] <= i_data;
        pushed_r <= pushed_r + 1;
      end
      if (i_consume) begin
        used_r <= used_r + 1;
      end
    end
  end

  assign expected = (used_r / 32 < pushed_r) ? words_r[used_r/32][used_r%32] : 1'b0;

  a_pol_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_consume |-> used_r / 32 < pushed_r && i_pol == expected);
  a_pol_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_consume |-> used_r < pulses);
  a_pol_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done |-> used_r == pulses || abort_r);
  // the arm cycle still holds the count of the packet before, so it is held to that packet's limit
  a_pol_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pushed_r <= (i_arm ? limit_r : pulses / 32));

endmodule
