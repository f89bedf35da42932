rtl/seg_comb/cuwb_seg_comb_pkg.sv
rtl/seg_comb/cuwb_seg_comb_pp.sv
rtl/seg_comb/cuwb_seg_comb_csa.sv
rtl/seg_comb/cuwb_seg_comb_add.sv
rtl/seg_comb/cuwb_seg_comb_acc.sv
rtl/seg_comb/cuwb_seg_comb_rel.sv
rtl/seg_comb/cuwb_seg_comb_cordic.sv
rtl/seg_comb/cuwb_seg_comb_strong.sv
rtl/seg_comb/cuwb_seg_comb_dp.sv
rtl/seg_comb/cuwb_seg_comb.sv
