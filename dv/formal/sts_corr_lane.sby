[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS cuwb_pkg.sv cuwb_sts_corr_lane.sv cuwb_fv_sts_corr_lane.sv --top cuwb_fv_sts_corr_lane
prep -top cuwb_fv_sts_corr_lane
memory_map
opt -fast

[files]
rtl/pkg/cuwb_pkg.sv
rtl/sts_corr/cuwb_sts_corr_lane.sv
dv/formal/cuwb_fv_sts_corr_lane.sv
