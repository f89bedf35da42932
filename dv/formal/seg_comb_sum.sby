[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS cuwb_pkg.sv cuwb_seg_comb_pkg.sv cuwb_seg_comb_pp.sv cuwb_seg_comb_csa.sv cuwb_seg_comb_add.sv cuwb_seg_comb_acc.sv cuwb_seg_comb_rel.sv cuwb_seg_comb_cordic.sv cuwb_seg_comb_strong.sv cuwb_seg_comb_dp.sv cuwb_fv_seg_comb_sum.sv --top cuwb_fv_seg_comb_sum
prep -top cuwb_fv_seg_comb_sum
memory_map
opt -fast

[files]
rtl/pkg/cuwb_pkg.sv
rtl/seg_comb/cuwb_seg_comb_pkg.sv
rtl/seg_comb/cuwb_seg_comb_pp.sv
rtl/seg_comb/cuwb_seg_comb_csa.sv
rtl/seg_comb/cuwb_seg_comb_add.sv
rtl/seg_comb/cuwb_seg_comb_acc.sv
rtl/seg_comb/cuwb_seg_comb_rel.sv
rtl/seg_comb/cuwb_seg_comb_cordic.sv
rtl/seg_comb/cuwb_seg_comb_strong.sv
rtl/seg_comb/cuwb_seg_comb_dp.sv
dv/formal/cuwb_fv_seg_comb_sum.sv
