module cuwb_fv_idle (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_arm,
    input logic i_abort,
    input logic i_idle,
    input logic i_busy_out,
    input logic i_busy_in
);

  logic first_r = 1'b1;
  logic quiet_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!i_rst_n || i_abort) begin
      quiet_r <= 1'b1;
    end else if (i_arm) begin
      quiet_r <= 1'b0;
    end
  end

  always_comb begin
    assume (!first_r || !i_rst_n);
    assume (!(i_arm && i_abort));

    // units ahead start no pass while quiet
    assume (!quiet_r || !i_busy_in);
    if (!first_r && i_rst_n) begin
      assert (!quiet_r || i_idle);
      assert (!quiet_r || !i_busy_out);
    end
  end

endmodule
