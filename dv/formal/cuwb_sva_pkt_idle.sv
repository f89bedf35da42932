module cuwb_sva_pkt_idle (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_arm,
    input logic i_abort,
    input logic i_units_idle,
    input logic i_busy
);

  logic quiet_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      quiet_r <= 1'b1;
    end else if (i_arm) begin
      quiet_r <= 1'b0;
    end
  end

  a_units_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) quiet_r |-> i_units_idle);
  a_busy_after_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |=> ##1 (!i_busy || i_arm));
  a_busy_after_reset :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> !i_busy);

endmodule
