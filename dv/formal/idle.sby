[tasks]
fe
acq
sfd
sts_feed
sts_corr
seg_comb
fp
pkt

[options]
mode prove
fe: depth 4
acq: depth 4
sfd: depth 4
sts_feed: depth 4
sts_corr: depth 4
seg_comb: depth 4
pkt: depth 4

# the pass pipeline ahead of the evaluation is longer than four cycles
fp: depth 10

[engines]
smtbmc yices

[script]
fe: read_slang -DSYNTHESIS -DFV_FE -f rtl/cuwb.f cuwb_fv_idle.sv cuwb_fv_idle_bind.sv --top cuwb_fe
acq: read_slang -DSYNTHESIS -DFV_ACQ -f rtl/cuwb.f cuwb_fv_idle.sv cuwb_fv_idle_bind.sv --top cuwb_acq
sfd: read_slang -DSYNTHESIS -DFV_SFD -f rtl/cuwb.f cuwb_fv_idle.sv cuwb_fv_idle_bind.sv --top cuwb_sfd
sts_feed: read_slang -DSYNTHESIS -DFV_STS_FEED -f rtl/cuwb.f cuwb_fv_idle.sv cuwb_fv_idle_bind.sv --top cuwb_sts_feed
sts_corr: read_slang -DSYNTHESIS -DFV_STS_CORR -f rtl/cuwb.f cuwb_fv_idle.sv cuwb_fv_idle_bind.sv --top cuwb_sts_corr
seg_comb: read_slang -DSYNTHESIS -DFV_SEG_COMB -f rtl/cuwb.f cuwb_fv_idle.sv cuwb_fv_idle_bind.sv --top cuwb_seg_comb
fp: read_slang -DSYNTHESIS -DFV_FP -f rtl/cuwb.f cuwb_fv_idle.sv cuwb_fv_idle_bind.sv --top cuwb_fp
pkt: read_slang -DSYNTHESIS -DFV_PKT -f rtl/cuwb.f cuwb_fv_pkt_idle.sv cuwb_fv_idle_bind.sv --top cuwb_csr_pkt
prep

[files]
rtl
dv/formal/cuwb_fv_idle.sv
dv/formal/cuwb_fv_idle_bind.sv
dv/formal/cuwb_fv_pkt_idle.sv
