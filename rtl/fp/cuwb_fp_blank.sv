module cuwb_fp_blank
  import cuwb_pkg::*;
  import cuwb_sts_corr_pkg::*;
#(
    localparam int BLANK_SHARE = 16,
    localparam int SHARE_SHIFT = $clog2(BLANK_SHARE),
    localparam int SEL_W       = $clog2(STS_E_TAPS),
    localparam int PULSE_W     = SEG_W + SEG_LEN_W + 6,
    localparam int LIMIT_W     = STS_B_W + 1,
    localparam int HALF        = STS_E_TAPS / 2
) (
    input  logic                 i_clk,
    input  sts_blank_t           i_blank,
    input  logic [    SEG_W-1:0] i_seg_count_m1,
    input  logic [SEG_LEN_W-1:0] i_seg_len,
    input  logic                 i_valid,
    input  logic [    SEL_W-1:0] i_tap,
    output logic                 o_blanked
);

  logic [      HALF-1:0][STS_B_W-1:0] pair_min_r;
  logic [           1:0][STS_B_W-1:0] group_min_r;
  logic [   PULSE_W-1:0]              pulses_r;
  logic [   LIMIT_W-1:0]              limit_r;
  logic [STS_E_TAPS-1:0]              over_r;
  logic                               blanked_r;

  function automatic logic [STS_B_W-1:0] min2(input logic [STS_B_W-1:0] left, input logic [STS_B_W-1:0] right);
    return (right < left) ? right : left;
  endfunction

  // The counts hold from before the first STS tap until the next arm or abort,
  // so these stages run free. Their skew has settled long before the first
  // path is known. Only one compare follows the input port, because it
  // arrives late in the cycle.
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < HALF; p++) begin
      pair_min_r[p] <= min2(i_blank[2*p], i_blank[2*p+1]);
    end
    for (int g = 0; g < 2; g++) begin
      group_min_r[g] <= min2(min2(pair_min_r[4*g], pair_min_r[4*g+1]), min2(pair_min_r[4*g+2], pair_min_r[4*g+3]));
    end
    pulses_r <= PULSE_W'((SEG_W + 1)'(i_seg_count_m1) + (SEG_W + 1)'(1)) * PULSE_W'({i_seg_len, 6'd0});
  end

  // on integers, BLANK_SHARE * (B - Bmin) > S * Np is B > Bmin + floor(S * Np / BLANK_SHARE)
  always_ff @(posedge i_clk) begin
    limit_r <= LIMIT_W'(min2(group_min_r[0], group_min_r[1])) + LIMIT_W'(pulses_r >> SHARE_SHIFT);
    for (int r = 0; r < STS_E_TAPS; r++) begin
      over_r[r] <= LIMIT_W'(i_blank[r]) > limit_r;
    end
  end

  // first-path tap and its neighbours, modulo the pulse period
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      blanked_r <= over_r[i_tap-SEL_W'(1)] || over_r[i_tap] || over_r[i_tap+SEL_W'(1)];
    end
  end

  assign o_blanked = blanked_r;

  if (STS_E_TAPS != 16) begin : g_size_check
    $error("cuwb_fp_blank takes exactly 16 taps");
  end

endmodule
