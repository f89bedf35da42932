[tasks]
wrap
slip

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
wrap: read_slang -DSYNTHESIS cuwb_pkg.sv cuwb_fe_align.sv cuwb_fv_fe_align.sv --top cuwb_fv_fe_align
slip: read_slang -DSYNTHESIS -DFV_ALIGN_SLIP cuwb_pkg.sv cuwb_fe_align.sv cuwb_fv_fe_align.sv --top cuwb_fv_fe_align
prep -flatten -top cuwb_fv_fe_align
opt_clean

[files]
rtl/pkg/cuwb_pkg.sv
rtl/fe/cuwb_fe_align.sv
dv/formal/cuwb_fv_fe_align.sv
