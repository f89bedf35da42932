[options]
splitnets on

[gold]
read_slang -f gold.f m17_legal.sv --top sts_corr_legal --blackboxed-module cuwb_sts_corr_lane --blackboxed-module cuwb_sts_corr_energy --blackboxed-module cuwb_sts_corr_blank
prep -flatten -top sts_corr_legal
memory_map
opt_clean

[gate]
read_slang -f gate.f m17_legal.sv --top sts_corr_legal --blackboxed-module cuwb_sts_corr_lane --blackboxed-module cuwb_sts_corr_energy --blackboxed-module cuwb_sts_corr_blank
prep -flatten -top sts_corr_legal
memory_map
opt_clean

# the record, the hand-off and the legal-release filter form one sequential
# partition with the idle output
[match *]
gold-nomatch dut.last_bank_r*
gate-nomatch dut.last_bank_r*
gold-nomatch dut.ready_r*
gate-nomatch dut.ready_r*
gold-nomatch dut.o_bank*
gate-nomatch dut.o_bank*
gold-nomatch dut.i_bank_rel*
gate-nomatch dut.i_bank_rel*
gold-nomatch bank*
gate-nomatch bank*
gold-nomatch legal*
gate-nomatch legal*

# the release decode also feeds the lanes, so it is a cut point unless the
# idle partition takes it in
[partition *]
amend dut.release_bank* dut.armed_r
amend dut.clear dut.armed_r

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
