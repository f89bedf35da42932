rtl/acq/cuwb_acq_add.sv
rtl/acq/cuwb_acq_rot.sv
rtl/acq/cuwb_acq_fold.sv
rtl/acq/cuwb_acq_corr.sv
rtl/acq/cuwb_acq_pow.sv
rtl/acq/cuwb_acq_ratio.sv
rtl/acq/cuwb_acq_peak.sv
rtl/acq/cuwb_acq_qual.sv
rtl/acq/cuwb_acq_ctl.sv
rtl/acq/cuwb_acq_vangle.sv
rtl/acq/cuwb_acq_mul.sv
rtl/acq/cuwb_acq_dot.sv
rtl/acq/cuwb_acq_strong.sv
rtl/acq/cuwb_acq_conj_sum.sv
rtl/acq/cuwb_acq_alias.sv
rtl/acq/cuwb_acq_nco.sv
rtl/acq/cuwb_acq.sv
