rtl/fp/cuwb_fp_pack.sv
rtl/fp/cuwb_fp_scale.sv
rtl/fp/cuwb_fp_div.sv
rtl/fp/cuwb_fp_prienc.sv
rtl/fp/cuwb_fp_log2.sv
rtl/fp/cuwb_fp_level.sv
rtl/fp/cuwb_fp_coh.sv
rtl/fp/cuwb_fp_blank.sv
rtl/fp/cuwb_fp_pair.sv
rtl/fp/cuwb_fp_eval.sv
rtl/fp/cuwb_fp.sv
