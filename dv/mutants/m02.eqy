[options]
splitnets on

[gold]
read_slang -f gold.f m02_legal.sv --top fe_align_legal
prep -flatten -top fe_align_legal
memory_map
opt_clean

[gate]
read_slang -f gate.f m02_legal.sv --top fe_align_legal
prep -flatten -top fe_align_legal
memory_map
opt_clean

# the rate multiply stays unmatched, so its registers and the counter that
# starts it form one sequential partition behind the rate register
[match *]
gold-nomatch dut.mul_*
gate-nomatch dut.mul_*

[strategy pdr]
use sby
engine abc pdr
