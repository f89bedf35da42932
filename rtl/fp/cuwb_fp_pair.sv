module cuwb_fp_pair
  import cuwb_pkg::*;
#(
    parameter  int SPAN    = NTAP,
    localparam int CODE_W  = 16,
    localparam int MANT_W  = 10,
    localparam int EXP_W   = CODE_W - MANT_W,
    localparam int SPAN_W  = $clog2(SPAN) + 1,
    localparam int SHIFT_W = 4,
    localparam int SUM_W   = MANT_W + 2
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_order,
    input  logic                          i_add,
    input  logic [  SPAN-1:0][CODE_W-1:0] i_span,
    input  logic [SPAN_W-1:0]             i_span_len,
    output logic [  SPAN-1:0][CODE_W-1:0] o_pair
);

  localparam logic [SHIFT_W-1:0] SHIFT_MAX = SHIFT_W'(MANT_W + 1);

  logic [SPAN-1:0][ CODE_W-1:0] next;
  logic [SPAN-1:0]              swap_r;
  logic [SPAN-1:0][SHIFT_W-1:0] shift_r;
  logic [SPAN-1:0][ CODE_W-1:0] pair_r;

  function automatic logic [EXP_W-1:0] code_shift(input logic [EXP_W-1:0] exponent);
    code_shift = (exponent == '0) ? '0 : exponent - EXP_W'(1);
  endfunction

  function automatic logic [MANT_W:0] code_mant(input logic [CODE_W-1:0] code);
    code_mant = {code[CODE_W-1:MANT_W] != '0, code[MANT_W-1:0]};
  endfunction

  // neighbour past the span end counts as zero
  always_comb begin
    for (int i = 0; i < SPAN; i++) begin
      if (i == SPAN - 1 || SPAN_W'(i + 1) >= i_span_len) begin
        next[i] = '0;
      end else begin
        next[i] = i_span[i+1];
      end
    end
  end

  // order and alignment
  always_ff @(posedge i_clk) begin
    if (i_order) begin
      for (int i = 0; i < SPAN; i++) begin
        logic [EXP_W-1:0] own;
        logic [EXP_W-1:0] other;
        logic [EXP_W-1:0] diff;
        own   = code_shift(i_span[i][CODE_W-1:MANT_W]);
        other = code_shift(next[i][CODE_W-1:MANT_W]);
        diff  = (own >= other) ? own - other : other - own;
        swap_r[i]  <= next[i] > i_span[i];
        shift_r[i] <= (diff >= EXP_W'(SHIFT_MAX)) ? SHIFT_MAX : diff[SHIFT_W-1:0];
      end
    end
  end

  // aligned add and repack
  always_ff @(posedge i_clk) begin
    if (i_add) begin
      for (int i = 0; i < SPAN; i++) begin
        logic [CODE_W-1:0] hi;
        logic [CODE_W-1:0] lo;
        logic [ SUM_W-1:0] sum;
        logic              carry;
        logic [ EXP_W-1:0] exponent;
        hi       = swap_r[i] ? next[i] : i_span[i];
        lo       = swap_r[i] ? i_span[i] : next[i];
        exponent = hi[CODE_W-1:MANT_W];
        sum      = SUM_W'(code_mant(hi)) + SUM_W'(code_mant(lo) >> shift_r[i]);
        carry    = (exponent == '0) ? sum[MANT_W] : sum[MANT_W+1];
        if (carry && exponent == '1) begin
          pair_r[i] <= '1;
        end else begin
          pair_r[i] <= {exponent + EXP_W'(carry), sum[MANT_W+1] ? sum[MANT_W:1] : sum[MANT_W-1:0]};
        end
      end
    end
  end

  assign o_pair = pair_r;

`ifndef SYNTHESIS
  function automatic logic covers(input logic [SPAN-1:0][CODE_W-1:0] pair,
                                  input logic [SPAN-1:0][CODE_W-1:0] own,
                                  input logic [SPAN-1:0][CODE_W-1:0] other);
    covers = 1'b1;
    for (int i = 0; i < SPAN; i++) begin
      covers &= pair[i] >= own[i] && pair[i] >= other[i];
    end
  endfunction
  property p_pair_covers_taps;
    @(posedge i_clk) disable iff (!i_rst_n) i_add |=> covers(
        pair_r, $past(i_span), $past(next)
    );
  endproperty
  a_pair_covers_taps :
  assert property (p_pair_covers_taps);
`endif

endmodule
