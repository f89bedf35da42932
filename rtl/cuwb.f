rtl/pkg/cuwb_pkg.sv
rtl/common/cuwb_ram_1r1w.sv
rtl/common/cuwb_ram_sp.sv
rtl/common/cuwb_regfile_1r1w.sv
rtl/common/cuwb_angle_cordic.sv
-f rtl/fe/fe.f
-f rtl/acq/acq.f
-f rtl/sfd/sfd.f
-f rtl/sts_feed/sts_feed.f
-f rtl/sts_corr/cuwb_sts_corr.f
-f rtl/seg_comb/cuwb_seg_comb.f
-f rtl/fp/fp.f
-f rtl/csr/cuwb_csr.f
rtl/top/cuwb_top.sv
