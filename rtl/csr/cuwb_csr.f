rtl/csr/cuwb_csr_pkg.sv
rtl/csr/cuwb_csr_cfg_check.sv
rtl/csr/cuwb_csr_regs.sv
rtl/csr/cuwb_csr_pkt.sv
rtl/csr/cuwb_csr_res.sv
rtl/csr/cuwb_csr.sv
