module cuwb_seg_comb_rel #(
    parameter int IP_W  = 56,
    parameter int SEG_W = 50,
    parameter int SUM_W = 57
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_clear,
    input  logic                    i_valid,
    input  logic signed [ IP_W-1:0] i_ip_re,
    input  logic signed [ IP_W-1:0] i_ip_im,
    input  logic        [SEG_W-1:0] i_seg_energy,
    input  logic        [SUM_W-1:0] i_sum_energy,
    input  logic        [      7:0] i_rel_frac,
    output logic                    o_valid,
    output logic                    o_reliable
);

  localparam int MANT_W = 11;
  localparam int PART_W = MANT_W + 1;
  localparam int EXP_W = $clog2(SUM_W + 1);
  localparam int FRAC_W = 8;
  localparam int SCALED_W = FRAC_W + MANT_W;
  localparam int HALF_W = 10;
  localparam int SQ_W = 2 * PART_W;
  localparam int STAGES = 8;

  function automatic logic [EXP_W-1:0] even_exponent(input logic [SUM_W-1:0] value);
    int msb;
    msb = -1;
    for (int bit_index = 0; bit_index < SUM_W; bit_index++) begin
      if (value[bit_index]) begin
        msb = bit_index;
      end
    end
    even_exponent = (msb <= MANT_W - 1) ? '0 : EXP_W'((msb - MANT_W + 2) & ~1);
  endfunction

  logic valid_r[STAGES];

  logic signed [IP_W-1:0] ip_re_r[2];
  logic signed [IP_W-1:0] ip_im_r[2];
  logic [SEG_W-1:0] seg_energy_r;
  logic [SUM_W-1:0] sum_energy_r;
  logic [EXP_W-1:0] seg_exp_r;
  logic [EXP_W-1:0] sum_exp_r;

  logic [MANT_W-1:0] seg_mant_r;
  logic [MANT_W-1:0] sum_mant_r;
  logic [EXP_W-1:0] shift_r;

  logic signed [IP_W-1:0] part_re;
  logic signed [IP_W-1:0] part_im;
  logic signed [PART_W-1:0] part_re_r;
  logic signed [PART_W-1:0] part_im_r;
  logic [SCALED_W-1:0] seg_scaled_r;
  logic [SCALED_W-1:0] sum_scaled_r;

  // verilator lint_off UNUSEDSIGNAL
  // squares are never negative, so their sign bits are not needed
  logic signed [SQ_W-1:0] square_re_r;
  logic signed [SQ_W-1:0] square_im_r;
  // verilator lint_on UNUSEDSIGNAL
  logic [2*(SCALED_W-HALF_W)-1:0] high_high_r;
  logic [SCALED_W-1:0] high_low_r;
  logic [SCALED_W-1:0] low_high_r;
  logic [2*HALF_W-1:0] low_low_r;

  logic [SQ_W-1:0] power_r[3];
  logic [2*HALF_W-1:0] middle_r;
  logic [2*(SCALED_W-HALF_W)-1:0] high_high_d_r;
  logic [2*HALF_W-1:0] low_low_d_r;

  logic [2*HALF_W:0] low_r;
  logic [2*(SCALED_W-HALF_W):0] high_r;

  logic [2*HALF_W-1:0] bound_low_r;
  logic [2*(SCALED_W-HALF_W):0] bound_high_r;
  logic [2*SCALED_W:0] bound;

  logic reliable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= '{default: '0};
    end else begin
      valid_r[0] <= i_valid;
      for (int stage = 1; stage < STAGES; stage++) begin
        valid_r[stage] <= valid_r[stage-1];
      end
    end
  end

  // even exponents of both energies
  always_ff @(posedge i_clk) begin
    ip_re_r[0]   <= i_ip_re;
    ip_im_r[0]   <= i_ip_im;
    seg_energy_r <= i_seg_energy;
    sum_energy_r <= i_sum_energy;
    seg_exp_r    <= even_exponent(SUM_W'(i_seg_energy));
    sum_exp_r    <= even_exponent(i_sum_energy);
  end

  // mantissas and the common shift
  always_ff @(posedge i_clk) begin
    ip_re_r[1] <= ip_re_r[0];
    ip_im_r[1] <= ip_im_r[0];
    seg_mant_r <= MANT_W'(seg_energy_r >> seg_exp_r);
    sum_mant_r <= MANT_W'(sum_energy_r >> sum_exp_r);
    shift_r    <= EXP_W'(((EXP_W + 1)'(seg_exp_r) + (EXP_W + 1)'(sum_exp_r)) >> 1);
  end

  // truncated product, scaled mantissas
  always_comb begin
    part_re = ip_re_r[1] >>> shift_r;
    part_im = ip_im_r[1] >>> shift_r;
  end

  always_ff @(posedge i_clk) begin
    part_re_r    <= PART_W'(part_re);
    part_im_r    <= PART_W'(part_im);
    seg_scaled_r <= i_rel_frac * seg_mant_r;
    sum_scaled_r <= i_rel_frac * sum_mant_r;
  end

  // squares and partial products of the bound
  always_ff @(posedge i_clk) begin
    square_re_r <= part_re_r * part_re_r;
    square_im_r <= part_im_r * part_im_r;
    high_high_r <= seg_scaled_r[SCALED_W-1:HALF_W] * sum_scaled_r[SCALED_W-1:HALF_W];
    high_low_r  <= SCALED_W'(seg_scaled_r[SCALED_W-1:HALF_W]) * SCALED_W'(sum_scaled_r[HALF_W-1:0]);
    low_high_r  <= SCALED_W'(seg_scaled_r[HALF_W-1:0]) * SCALED_W'(sum_scaled_r[SCALED_W-1:HALF_W]);
    low_low_r   <= seg_scaled_r[HALF_W-1:0] * sum_scaled_r[HALF_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    power_r[0]    <= SQ_W'(square_re_r) + SQ_W'(square_im_r);
    middle_r      <= (2 * HALF_W)'(high_low_r) + (2 * HALF_W)'(low_high_r);
    high_high_d_r <= high_high_r;
    low_low_d_r   <= low_low_r;
  end

  always_ff @(posedge i_clk) begin
    power_r[1] <= power_r[0];
    low_r <= (2 * HALF_W + 1)'(low_low_d_r) + (2 * HALF_W + 1)'({middle_r[HALF_W-1:0], HALF_W'(0)});
    high_r     <= (2 * (SCALED_W - HALF_W) + 1)'(high_high_d_r) + (2 * (SCALED_W - HALF_W) + 1)'(middle_r[2*HALF_W-1:HALF_W]);
  end

  always_ff @(posedge i_clk) begin
    power_r[2]   <= power_r[1];
    bound_low_r  <= low_r[2*HALF_W-1:0];
    bound_high_r <= high_r + (2 * (SCALED_W - HALF_W) + 1)'(low_r[2*HALF_W]);
  end

  // power times 2^16 against the bound
  assign bound = {bound_high_r, bound_low_r};

  always_ff @(posedge i_clk) begin
    reliable_r <= (power_r[2] > SQ_W'(bound[2*SCALED_W:16]))
      || ((power_r[2] == SQ_W'(bound[2*SCALED_W:16])) && (bound[15:0] == '0));
  end

  assign o_valid    = valid_r[STAGES-1];
  assign o_reliable = reliable_r;

`ifndef SYNTHESIS
  property p_part_range;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    valid_r[1] |-> (part_re == IP_W'(PART_W'(part_re))) && (part_im == IP_W'(PART_W'(part_im)));
  endproperty
  a_part_range :
  assert property (p_part_range);

  property p_bound_range;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) valid_r[6] |-> !bound[2*SCALED_W];
  endproperty
  a_bound_range :
  assert property (p_bound_range);
`endif

endmodule
