module cuwb_fv_pkt_idle (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_arm,
    input logic i_abort,
    input logic i_units_idle,
    input logic i_busy
);

  logic first_r = 1'b1;
  logic quiet_r;
  logic [1:0] age_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!i_rst_n) begin
      quiet_r <= 1'b1;
      age_r   <= '1;
    end else if (i_abort) begin
      quiet_r <= 1'b1;
      age_r   <= '0;
    end else begin
      if (i_arm) begin
        quiet_r <= 1'b0;
      end
      if (age_r != '1) begin
        age_r <= age_r + 1'b1;
      end
    end
  end

  // every unit is idle from the cycle after the abort pulse until the next arm
  always_comb begin
    assume (!first_r || !i_rst_n);
    assume (!quiet_r || i_units_idle);
    if (!first_r && i_rst_n) begin
      assert (!(quiet_r && age_r != '0 && !i_arm) || !i_busy);
    end
  end

endmodule
