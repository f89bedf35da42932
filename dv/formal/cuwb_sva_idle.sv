module cuwb_sva_idle (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_arm,
    input logic i_abort,
    input logic i_idle,
    input logic i_busy_out,
    input logic i_busy_in
);

  logic quiet_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      quiet_r <= 1'b1;
    end else if (i_arm) begin
      quiet_r <= 1'b0;
    end
  end

  a_quiet_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) quiet_r |-> i_idle && !i_busy_out);
  a_quiet_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) quiet_r |-> !i_busy_in);

endmodule
