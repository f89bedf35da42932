rtl/seg_comb/cuwb_seg_comb_mul.sv
rtl/seg_comb/cuwb_seg_comb_cordic.sv
rtl/seg_comb/cuwb_seg_comb_strong.sv
rtl/seg_comb/cuwb_seg_comb.sv
