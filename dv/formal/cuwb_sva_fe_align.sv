module cuwb_sva_fe_align
  import cuwb_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_clear,
    input logic                     i_valid,
    input logic                     i_insert,
    input logic                     i_drop,
    input logic                     i_whole,
    input smp_t                     i_smp,
    input logic signed [SLIP_W-1:0] i_slip
);

  localparam int SLIP_HIGH = 2 ** (SLIP_W - 1) - 1;
  localparam int SLIP_LOW = -(2 ** (SLIP_W - 1));

  // reference: pair count m, whole chips w and net slip 2w + e
  logic [CHIP_W-1:0] pairs_r;
  logic [CHIP_W-1:0] wholes_r;
  logic [CHIP_W-1:0] chip_r;
  logic chip_known_r;
  int signed net_r;
  int signed slip_expected;

  assign slip_expected = net_r > SLIP_HIGH ? SLIP_HIGH : net_r < SLIP_LOW ? SLIP_LOW : net_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pairs_r  <= '1;
      wholes_r <= '0;
      net_r    <= 0;
    end else begin
      pairs_r  <= pairs_r + CHIP_W'(i_valid);
      wholes_r <= wholes_r + CHIP_W'(i_drop && i_whole) - CHIP_W'(i_insert && i_whole);
      net_r    <= net_r + int'(i_drop) - int'(i_insert);
    end
    chip_r       <= pairs_r - wholes_r;
    chip_known_r <= i_rst_n;
  end

  a_chip_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chip_known_r && i_smp.valid |-> i_smp.chip == chip_r);
  a_slip_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_clear |=> i_clear || (i_slip - $past(i_slip) >= -1 && i_slip - $past(i_slip) <= 1));
  a_slip_clamp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(i_slip) == slip_expected);

endmodule
