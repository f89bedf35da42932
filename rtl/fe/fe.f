rtl/fe/cuwb_fe_sine_rom.sv
rtl/fe/cuwb_fe_blank_dc.sv
rtl/fe/cuwb_fe_nco.sv
rtl/fe/cuwb_fe_nbi_acc.sv
rtl/fe/cuwb_fe_nbi_cordic.sv
rtl/fe/cuwb_fe_nbi_det.sv
rtl/fe/cuwb_fe_nbi_cancel.sv
rtl/fe/cuwb_fe_nbi.sv
rtl/fe/cuwb_fe_derot.sv
rtl/fe/cuwb_fe_align.sv
rtl/fe/cuwb_fe_delay.sv
rtl/fe/cuwb_fe.sv
