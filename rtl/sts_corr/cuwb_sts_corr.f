rtl/sts_corr/cuwb_sts_corr_pkg.sv
rtl/sts_corr/cuwb_sts_corr_lane.sv
rtl/sts_corr/cuwb_sts_corr_energy.sv
rtl/sts_corr/cuwb_sts_corr_blank.sv
rtl/sts_corr/cuwb_sts_corr.sv
