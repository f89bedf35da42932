module cuwb_sfd_pow
  import cuwb_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_flush,
    input  logic                  i_valid,
    input  logic                  i_first,
    input  logic                  i_last,
    input  logic      [LAG_W-1:0] i_addr,
    input  pre_cplx_t             i_val,
    output cir_t                  o_cir,
    output logic                  o_busy
);

  localparam int LIMB_W = 12;
  localparam int MAG_W = PRE_W - 1;
  localparam int SQ_W = 2 * LIMB_W;
  localparam int LO_W = 24;
  localparam int MID_W = 24;
  localparam int HI_W = POW_W - LO_W - MID_W;
  localparam int TERMS = 8;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic [LAG_W-1:0] addr;
  } tag_t;

  // one's complement magnitude y, with x^2 = y^2 + neg * (2y + 1)
  typedef struct packed {
    logic neg;
    logic high;
    logic [LIMB_W-1:0] mid;
    logic [LIMB_W-1:0] low;
    logic [SQ_W-1:0] low_sq;
    logic [SQ_W-1:0] low_mid;
    logic [SQ_W-1:0] mid_sq;
  } part_t;

  function automatic part_t split_square(input logic signed [PRE_W-1:0] x);
    logic [MAG_W-1:0] y;
    y                    = MAG_W'(x ^ {PRE_W{x[PRE_W-1]}});
    split_square.neg     = x[PRE_W-1];
    split_square.high    = y[MAG_W-1];
    split_square.mid     = y[2*LIMB_W-1:LIMB_W];
    split_square.low     = y[LIMB_W-1:0];
    split_square.low_sq  = y[LIMB_W-1:0] * y[LIMB_W-1:0];
    split_square.low_mid = y[LIMB_W-1:0] * y[2*LIMB_W-1:LIMB_W];
    split_square.mid_sq  = y[2*LIMB_W-1:LIMB_W] * y[2*LIMB_W-1:LIMB_W];
  endfunction

  // y^2 = low^2 + low*mid*2^13 + mid^2*2^24 + high*(low*2^25 + mid*2^37 + 2^48)
  function automatic logic [3:0][POW_W-1:0] part_terms(input part_t part);
    logic [MAG_W-1:0] y;
    y = {part.high, part.mid, part.low};
    part_terms[0] = POW_W'(part.low_sq) | (POW_W'(part.mid_sq) << 24) | (POW_W'(part.high) << 48);
    part_terms[1] = POW_W'(part.low_mid) << 13;
    part_terms[2] = part.high ? ((POW_W'(part.low) << 25) | (POW_W'(part.mid) << 37)) : '0;
    part_terms[3] = part.neg ? ((POW_W'(y) << 1) | POW_W'(1)) : '0;
  endfunction

  function automatic logic [1:0][POW_W-1:0] csa(
      input logic [POW_W-1:0] a, input logic [POW_W-1:0] b, input logic [POW_W-1:0] c);
    csa[0] = a ^ b ^ c;
    csa[1] = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  tag_t tag_r[6];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int s = 0; s < 6; s++) begin
        tag_r[s].valid <= 1'b0;
      end
    end else begin
      tag_r[0].valid <= i_valid;
      for (int s = 1; s < 6; s++) begin
        tag_r[s].valid <= tag_r[s-1].valid;
      end
    end
    tag_r[0].first <= i_first;
    tag_r[0].last  <= i_last;
    tag_r[0].addr  <= i_addr;
    for (int s = 1; s < 6; s++) begin
      tag_r[s].first <= tag_r[s-1].first;
      tag_r[s].last  <= tag_r[s-1].last;
      tag_r[s].addr  <= tag_r[s-1].addr;
    end
  end

  // limb products
  part_t re_r;
  part_t im_r;

  always_ff @(posedge i_clk) begin
    re_r <= split_square(i_val.re);
    im_r <= split_square(i_val.im);
  end

  // eight terms to four
  logic [3:0][POW_W-1:0] red4_r;

  always_ff @(posedge i_clk) begin
    logic [TERMS-1:0][POW_W-1:0] terms;
    logic [1:0][POW_W-1:0] sum_a;
    logic [1:0][POW_W-1:0] sum_b;
    logic [1:0][POW_W-1:0] sum_c;
    logic [1:0][POW_W-1:0] sum_d;
    terms = {part_terms(im_r), part_terms(re_r)};
    sum_a = csa(terms[0], terms[1], terms[2]);
    sum_b = csa(terms[3], terms[4], terms[5]);
    sum_c = csa(sum_a[0], sum_a[1], sum_b[0]);
    sum_d = csa(sum_b[1], terms[6], terms[7]);
    red4_r <= {sum_d, sum_c};
  end

  // four terms to two
  logic [1:0][POW_W-1:0] red2_r;

  always_ff @(posedge i_clk) begin
    logic [1:0][POW_W-1:0] sum_a;
    sum_a = csa(red4_r[0], red4_r[1], red4_r[2]);
    red2_r <= csa(sum_a[0], sum_a[1], red4_r[3]);
  end

  // final add in three slices
  logic [LO_W-1:0] lo_r;
  logic lo_carry_r;
  logic [1:0][POW_W-LO_W-1:0] upper_r;

  always_ff @(posedge i_clk) begin
    {lo_carry_r, lo_r} <= {1'b0, red2_r[0][LO_W-1:0]} + {1'b0, red2_r[1][LO_W-1:0]};
    upper_r[0] <= red2_r[0][POW_W-1:LO_W];
    upper_r[1] <= red2_r[1][POW_W-1:LO_W];
  end

  logic [LO_W-1:0] lo_d_r;
  logic [MID_W-1:0] mid_r;
  logic mid_carry_r;
  logic [1:0][HI_W-1:0] top_r;

  always_ff @(posedge i_clk) begin
    lo_d_r <= lo_r;
    {mid_carry_r, mid_r} <= {1'b0, upper_r[0][MID_W-1:0]} + {1'b0, upper_r[1][MID_W-1:0]} +
        (MID_W + 1)'(lo_carry_r);
    top_r[0] <= upper_r[0][POW_W-LO_W-1:MID_W];
    top_r[1] <= upper_r[1][POW_W-LO_W-1:MID_W];
  end

  logic [POW_W-1:0] pow_r;

  always_ff @(posedge i_clk) begin
    pow_r <= {top_r[0] + top_r[1] + HI_W'(mid_carry_r), mid_r, lo_d_r};
  end

  assign o_cir.valid = tag_r[5].valid;
  assign o_cir.first = tag_r[5].first;
  assign o_cir.last  = tag_r[5].last;
  assign o_cir.addr  = tag_r[5].addr;
  assign o_cir.pow   = pow_r;

  always_comb begin
    o_busy = 1'b0;
    for (int s = 0; s < 6; s++) begin
      o_busy |= tag_r[s].valid;
    end
  end

`ifndef SYNTHESIS
  property p_pow_range;
    @(posedge i_clk) disable iff (!i_rst_n) o_cir.valid |-> (o_cir.pow[POW_W-1:POW_W-2] == '0);
  endproperty
  a_pow_range :
  assert property (p_pow_range);
`endif

endmodule
