[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS cuwb_pkg.sv cuwb_csr_pkg.sv cuwb_csr_regs.sv cuwb_fv_csr_regs.sv --top cuwb_fv_csr_regs
prep -flatten -top cuwb_fv_csr_regs
opt_clean

[files]
rtl/pkg/cuwb_pkg.sv
rtl/csr/cuwb_csr_pkg.sv
rtl/csr/cuwb_csr_regs.sv
dv/formal/cuwb_fv_csr_regs.sv
