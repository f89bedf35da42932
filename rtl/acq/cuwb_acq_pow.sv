module cuwb_acq_pow
  import cuwb_pkg::*;
#(
    localparam int MAG_W = BLK_W - 1,
    localparam int SQ_W = 2 * MAG_W,
    localparam int ACQ_POW_W = SQ_W + 1,
    localparam int LOW_W = 10,
    localparam int HIGH_W = MAG_W - LOW_W,
    localparam int LAT = 6
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_kill,

    // verilator lint_off UNUSEDSIGNAL
    // the qualified flag plays no part in the power
    input blk_t i_blk,
    // verilator lint_on UNUSEDSIGNAL

    output logic o_valid,
    output logic o_first,
    output logic o_last,
    output logic [LAG_W-1:0] o_lag,
    output blk_cplx_t o_val,
    output logic [ACQ_POW_W-1:0] o_pow
);

  typedef struct packed {
    logic first;
    logic last;
    logic [LAG_W-1:0] lag;
    blk_cplx_t val;
  } side_t;

  side_t [LAT-1:0] side_r;
  logic [LAT-1:0] valid_r;
  logic [1:0][MAG_W-1:0] mag_r;
  logic [1:0][2*HIGH_W-1:0] high_sq_r;
  logic [1:0][HIGH_W+LOW_W-1:0] cross_r;
  logic [1:0][2*LOW_W-1:0] low_sq_r;
  logic [1:0][2*HIGH_W-1:0] high_sq_d_r;
  logic [1:0][SQ_W-1:0] part_r;
  logic [1:0][SQ_W-1:0] sq_r;

  // side band
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LAT-2:0], i_blk.valid};
    end
  end

  always_ff @(posedge i_clk) begin
    side_r[0].first <= i_blk.first;
    side_r[0].last  <= i_blk.last;
    side_r[0].lag   <= i_blk.lag;
    side_r[0].val   <= i_blk.val;
    for (int s = 1; s < LAT; s++) begin
      side_r[s].first <= side_r[s-1].first;
      side_r[s].last  <= side_r[s-1].last;
      side_r[s].lag   <= side_r[s-1].lag;
      side_r[s].val   <= side_r[s-1].val;
    end
  end

  // magnitude
  always_ff @(posedge i_clk) begin
    mag_r[0] <= MAG_W'(i_blk.val.re[BLK_W-1] ? -i_blk.val.re : i_blk.val.re);
    mag_r[1] <= MAG_W'(i_blk.val.im[BLK_W-1] ? -i_blk.val.im : i_blk.val.im);
  end

  // partial squares, then two adds
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < 2; c++) begin
      high_sq_r[c] <= mag_r[c][MAG_W-1:LOW_W] * mag_r[c][MAG_W-1:LOW_W];
      cross_r[c]   <= mag_r[c][MAG_W-1:LOW_W] * mag_r[c][LOW_W-1:0];
      low_sq_r[c]  <= mag_r[c][LOW_W-1:0] * mag_r[c][LOW_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < 2; c++) begin
      part_r[c] <= SQ_W'(low_sq_r[c]) + (SQ_W'(cross_r[c]) << (LOW_W + 1));
      high_sq_d_r[c] <= high_sq_r[c];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < 2; c++) begin
      sq_r[c] <= part_r[c] + (SQ_W'(high_sq_d_r[c]) << (2 * LOW_W));
    end
  end

  cuwb_acq_add #(
      .WIDTH(ACQ_POW_W)
  ) u_sum (
      .i_clk  (i_clk),
      .i_a    (ACQ_POW_W'(sq_r[0])),
      .i_b    (ACQ_POW_W'(sq_r[1])),
      .i_carry(1'b0),
      .o_sum  (o_pow)
  );

  assign o_valid = valid_r[LAT-1];
  assign o_first = side_r[LAT-1].first;
  assign o_last  = side_r[LAT-1].last;
  assign o_lag   = side_r[LAT-1].lag;
  assign o_val   = side_r[LAT-1].val;

`ifndef SYNTHESIS
  property p_value_range;
    @(posedge i_clk) disable iff (!i_rst_n)
        i_blk.valid |-> (i_blk.val.re != {1'b1, {(BLK_W - 1) {1'b0}}} && i_blk.val.im != {1'b1, {(BLK_W - 1) {1'b0}}});
  endproperty
  a_value_range :
  assert property (p_value_range);
`endif

endmodule
