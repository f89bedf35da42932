module cuwb_fp_blank
  import cuwb_pkg::*;
  import cuwb_sts_corr_pkg::*;
#(
    localparam int BLANK_SHARE = 64,
    localparam int SHARE_SHIFT = $clog2(BLANK_SHARE),
    localparam int PULSE_W     = SEG_W + SEG_LEN_W + 6,
    localparam int LIMIT_W     = PULSE_W - SHARE_SHIFT
) (
    input  logic                 i_clk,
    input  sts_blank_t           i_blank,
    input  logic [    SEG_W-1:0] i_seg_count_m1,
    input  logic [SEG_LEN_W-1:0] i_seg_len,
    output logic                 o_blanked
);

  localparam int CMP_W = (LIMIT_W > STS_B_W) ? LIMIT_W : STS_B_W;

  logic [   LIMIT_W-1:0] limit_r;
  logic [STS_E_TAPS-1:0] over_r;
  logic                  blanked_r;

  // The counts and the configuration hold from before the first STS tap
  // until the next arm or abort, so these stages run free and have settled
  // long before the evaluation reads the result.
  // on integers, BLANK_SHARE * B > S * Np is B > floor(S * Np / BLANK_SHARE)
  always_ff @(posedge i_clk) begin
    limit_r <= LIMIT_W'((PULSE_W'((SEG_W + 1)'(i_seg_count_m1) + (SEG_W + 1)'(1)) * PULSE_W'({i_seg_len, 6'd0})) >> SHARE_SHIFT);
    for (int r = 0; r < STS_E_TAPS; r++) begin
      over_r[r] <= CMP_W'(i_blank[r]) > CMP_W'(limit_r);
    end
  end

  // Every phase is tested, because the peak and the noise region that set
  // the threshold can lie at any phase, not only at the first-path taps.
  always_ff @(posedge i_clk) begin
    blanked_r <= |over_r;
  end

  assign o_blanked = blanked_r;

  if (STS_E_TAPS != 16) begin : g_size_check
    $error("cuwb_fp_blank takes exactly 16 taps");
  end

endmodule
