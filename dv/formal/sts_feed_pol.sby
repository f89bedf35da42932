[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS cuwb_pkg.sv cuwb_sts_feed_fifo.sv cuwb_sts_feed.sv cuwb_fv_sts_feed_pol.sv --top cuwb_fv_sts_feed_pol
prep -top cuwb_fv_sts_feed_pol

[files]
rtl/pkg/cuwb_pkg.sv
rtl/sts_feed/cuwb_sts_feed_fifo.sv
rtl/sts_feed/cuwb_sts_feed.sv
dv/formal/cuwb_fv_sts_feed_pol.sv
