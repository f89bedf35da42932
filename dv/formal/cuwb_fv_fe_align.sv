module cuwb_fv_fe_align
  import cuwb_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_clear,
    input logic                      i_confirm,
    input logic                      i_drift_valid,
    input logic signed [DRIFT_W-1:0] i_drift,
    input logic        [       15:0] i_drift_ratio,
    input logic                      i_valid
);

  localparam int NET_W = 32;
  localparam logic signed [NET_W-1:0] SLIP_HIGH = NET_W'(2 ** (SLIP_W - 1) - 1);
  localparam logic signed [NET_W-1:0] SLIP_LOW = -NET_W'(2 ** (SLIP_W - 1));

  smp_t smp;
  logic signed [SLIP_W-1:0] slip;

  cuwb_fe_align dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_confirm    (i_confirm),
      .i_drift_valid(i_drift_valid),
      .i_drift      (i_drift),
      .i_drift_ratio(i_drift_ratio),
      .i_valid      (i_valid),
      .i_blank      (1'b0),
      .i_s0         ('0),
      .i_s1         ('0),
      .o_smp        (smp),
      .o_slip       (slip)
  );

  // aligner moves, one sample each
  logic insert;
  logic drop;
  logic whole;

  assign insert = dut.insert;
  assign drop   = dut.drop;
  assign whole  = dut.whole;

  // reference: pair count m, whole chips w and net slip 2w + e
  logic first_r = 1'b1;
  logic second_r = 1'b1;
  logic [CHIP_W-1:0] pairs_r;
  logic [NET_W-1:0] wholes_r;
  logic [CHIP_W-1:0] chip_r;
  logic signed [NET_W-1:0] net_r;
  logic signed [NET_W-1:0] net_nxt;
  logic signed [SLIP_W-1:0] slip_expected;
  logic signed [SLIP_W-1:0] slip_last_r;
  logic stepped_r;
  logic signed [SLIP_W:0] slip_step;

  assign slip_step = (SLIP_W + 1)'(slip) - (SLIP_W + 1)'(slip_last_r);

  assign net_nxt = net_r + (drop ? NET_W'(1) : '0) - (insert ? NET_W'(1) : '0);

  always_comb begin
    if (net_r > SLIP_HIGH) begin
      slip_expected = SLIP_W'(SLIP_HIGH);
    end else if (net_r < SLIP_LOW) begin
      slip_expected = SLIP_W'(SLIP_LOW);
    end else begin
      slip_expected = SLIP_W'(net_r);
    end
  end

  always_ff @(posedge i_clk) begin
    first_r  <= 1'b0;
    second_r <= first_r;
    if (!i_rst_n || i_clear) begin
      pairs_r  <= '1;
      wholes_r <= '0;
      net_r    <= '0;
    end else begin
      pairs_r  <= pairs_r + CHIP_W'(i_valid);
      wholes_r <= wholes_r + (drop && whole ? NET_W'(1) : '0) - (insert && whole ? NET_W'(1) : '0);
      net_r    <= net_nxt;
    end
    chip_r      <= pairs_r - CHIP_W'(wholes_r);
    slip_last_r <= slip;
    stepped_r   <= i_rst_n && !i_clear;
  end

  // environment
  always_comb begin
    assume (!first_r || !i_rst_n);
    assume (net_r < NET_W'(2 ** 22) && net_r > -NET_W'(2 ** 22));
  end

  // properties
  always_comb begin
`ifdef FV_ALIGN_SLIP
    if (!first_r && i_rst_n) begin
      assert (slip == slip_expected);
    end
`else
    if (!second_r && i_rst_n) begin
      assert (!smp.valid || smp.chip == chip_r);
    end
    if (!first_r && i_rst_n) begin
      assert (!stepped_r || (slip_step >= -1 && slip_step <= 1));
    end
`endif
  end

  // induction strengthening
  always_comb begin
    if (!first_r) begin
      assert (dut.chip_r == pairs_r - CHIP_W'(wholes_r));
      assert (dut.tap_r != 2'sb10);
      assert (net_r == NET_W'(2 * wholes_r) + NET_W'(dut.tap_r));
      assert (NET_W'(dut.net_r) == net_r);
    end
    if (!second_r) begin
      assert (dut.out_r.chip == chip_r);
    end
  end

endmodule
