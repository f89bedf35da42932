package cuwb_sts_corr_pkg;

  // taps 0 to 15, one pulse period
  localparam int STS_E_TAPS = 16;
  // four segments of 16,384 pulses, each at most 2 * 511^2
  localparam int STS_E_W = 35;
  localparam int STS_B_W = 17;

  typedef logic [STS_E_TAPS-1:0][STS_E_W-1:0] sts_energy_t;
  typedef logic [STS_E_TAPS-1:0][STS_B_W-1:0] sts_blank_t;

endpackage
