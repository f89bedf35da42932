Known issues
============

This chapter gives the detail behind each entry of the known-issues list of
the README. An entry stays until its case passes, its target is met or its
feature is built.

Failing top-level cases
-----------------------

``los_l31_d4_ppm_p3_sfd_timeout_seed31029`` is
``los_l31_d4_ppm_p3_sfd_timeout`` with case seed 31029. The frequency step
of the estimate command starts a new SFD run at symbol 12 of the search on
the 32-symbol packet that follows the decoy, and no window matches before
the SFD timeout at symbol 32, so the packet ends at RX_TIMEOUT without a
result. The RTL and the model agree. With the SFD rule before the present
one the packet was confirmed in a wrong bin (``RES_FREQ`` 8,878 against 403)
and reported ``PRE_NONE`` and ``INCONSISTENT``. The preamble is shorter than
the preamble limit of the interface specification for a sweep.
``los_l31_d4_ppm_p3_sfd_timeout_seed31041`` fails the same way. These are
the only 2 of the 50 case seeds 31001 to 31050 of that case that fail.

``mp_l127_d4_cw20_nbi_off`` passed with the SFD rule before the present one
and fails now. With the notch off, the interferer 20 dB above the signal
dominates the despread symbols, whose phase swings from symbol to symbol. At
symbol 51 the correlation and class tests pass, but the step floor blocks
the match (``mag(R)`` 11,792 against ``T`` 13,933), the search ends by
preamble loss, no second confirmation follows, and the receive window ends
with RX_TIMEOUT where the case expects a result with ``NO_FP`` and
``INCONSISTENT``. The RTL and the model agree. The earlier rule matched on
such symbols because it judged every window against its own magnitude.
Neither outcome reports a range.

Acquisition and tracking under offset
-------------------------------------

Use case 2 at up to 40 ppm, run on a stopped partial count of 791 noise-only
and 789 early-energy packets (model engine), reports no first path in 775
(97.98%) and raises the consistency flag in 767 (97.21%), and cannot reach
99% over the full counts. 16 and 21 of the packets end without a result,
because the SFD search ends by preamble loss or timeout without a match. Use
case 2 at up to 40 ppm had not been run with the earlier SFD matcher.

Use case 1 at zero offset gives 1,899 of 2,000 packets within 0.3 ns
(94.95%, model engine, seeds 100000 to 101999), one packet short of the
target. With the SFD matcher before the present decision the same seeds gave
1,907 (95.35%). The present decision ends 9 packets without a result against
3 before, and their cause, a preamble loss, the step floor or a timeout, has
not been traced. The reset values of ``SFD_LOSS`` were chosen on the
floating-point study of the SFD chapter and not on the ranging population.

Use case 1 at up to 40 ppm misses its target after two attempts: 1,140 of
1,277 packets within 0.3 ns (89.27%, model engine, a stopped partial count
that cannot reach 95% at 2,000), measured before the present SFD decision. Of the 137 misses, 84 lie between 0.3 and 1
ns, 6 lie further off and 47 end without a first path or a result. Those
follow an SFD match on a wrong symbol or end with no match at all, which the
carrier loop item below and the SFD matcher items explain. Only 30 offset
packets have run through the RTL engine, all bit-exact with the model.

Use case 3 at up to 40 ppm has a partial count of about half of 2,000
packets of each kind, measured before the present SFD decision (96.14% with the interferer, 95.05%
with saturation bursts), with no verdict. Saturation sits on the target, so
the full count could fall on either side. The largest miss classes are
packets without a result (11 and 18) and ``NO_FP`` after an SFD match on a
wrong symbol (13 and 10). The notch figure is limited by the floor of the
measurement rather than by the notch.

Acquisition at 40 ppm and the lowest SNR of the requirements confirms within
the 408-symbol preamble of the half-turn search in about 97.6% of packets
(93.4% with the offset in the last bin), from a Monte Carlo of the rules.
The first-visit aim of 97% is not reached (92.7%), and a packet missed in
its first sweep is lost (design review 16). The accuracy runs use the one-turn
search with 328 symbols, which did better on tuning channels.

The carrier loop does not pull in a residual above about 1/8 turn per block
left by the frequency estimate (about 5% of packets at the lowest SNR),
because only phase-qualified blocks update it. The despread symbols then
keep turning, and the SFD matches early or not at all. A frequency detector
between adjacent blocks is studied below and not built.

The carrier loop's last command can act up to 68 chips into segment 0 when
the RMARKER falls within 68 chips before a block boundary and ``STS_OFFSET``
is shorter than that (design review 21).

The loop's residual below 990 Hz after sixteen updates comes from a
block-level simulation (98.5% at an 8 kHz RMS start error, 95% at 11 kHz), not
from the design. The wrong-turn rate of the alias check has not been
measured on the design (design review 17).

``make accuracy-chain`` runs a block-level floating-point model of the chain
at 40 ppm that sorts the misses of the current design by cause (section
Acquisition under offset of the accuracy runs document). It also evaluates a
candidate design with a frequency detector between consecutive block CIRs
and a linearly interpolating aligner, which put 96.3% of 1,000 packets
within 0.3 ns against 92.1% for the current design, in a model about 1.6
points optimistic. An independent review of the candidate found that its
aligner drops the RMARKER fraction from the timestamp, that a 64-symbol
preamble never reaches frequency lock with the detector enabled at reset,
and that its miss budget does not yet add up to well under 5%. The candidate
is not built.

With the ``-40 ppm`` receive-timeout case and case seed 31005
(``mp_l127_d4_ppm_m40_psr64_rx_timeout_seed31005``) the packet after the RX
timeout read ``RES_FREQ`` -5,309 against a true offset of -5,368.7 (60 LSB
off, limit 16) before the present SFD decision. The case passes now, but the
frequency result of that case has not been checked over other case seeds.

SFD decision
------------

A preamble whose only qualified blocks hold SFD symbols gives no preamble
first path. Such a packet reports ``PRE_NONE``, its STS window is placed by
the peak tap, and it always reports ``INCONSISTENT``, because the
consistency test then has no preamble level to compare the STS with. Every
directed case with a 32-symbol preamble at code length 31 and spread 4 ends
this way (31 of them state it). The reference block of the qualification can
itself hold SFD symbols.

With an SFD shorter than 6 symbols and a code of 64 or more elements, the
pass of the block just before the SFD can complete after the match and is
not used (design review 33), about 15% of SFD positions at length 127 and
spread 4. ``mp_l127_d1_tern_i9_sfd4_fallback`` shows the fallback to the
block before, and ``mp_l127_d1_tern_i9_sfd4_pre_none`` and
``mp_l127_d4_tern_i9_sfd5_pre_none`` show ``PRE_NONE`` and ``INCONSISTENT``
when that late block was the only one.

The SFD decision guards against faded preamble windows through the -1
elements of the pattern and, more weakly, its zero elements. A pattern with
one or two -1 elements is matched inside a faded preamble at low SNR, and
one without -1 or zero elements is not protected (design review 37, SFD
chapter).

The 64-symbol SFD example of the SFD chapter (``SFD_THR`` 224, ``REF_SHIFT``
3) finds its aligned window in 99.6% of packets from 15 dB per symbol (89.0%
at 10 dB) and tolerates about 0.5 degree per symbol, so it cannot be used at
the lowest SNR of the requirements (design review 38,
``dv/accuracy/acc_sfd_study.py --study long``).

At the lowest SNR of the requirements (3 dB per symbol) the SFD decision
passes noise windows after a preamble at a rate that depends on the pattern,
from 5.6e-3 per window for an 8-symbol pattern with two zero elements to
2.8e-2 for ``0 +1 0 -1 +1 0 0 -1``. The preamble-loss exit ends the search
about 16 to 19 symbols after the preamble, so 8% to 40% of decoys match at
that SNR (SFD chapter, floating-point Monte Carlo).

A 3 to 1 slip fade at 40 ppm costs the SFD decision more than the rule it
replaced (67.1% of aligned windows found at 5.9 dB against 89.1%), and a
rotation of 5.6 degrees per symbol that the loop has not removed ends some
searches by preamble loss at 3 dB. Use case 1 at 40 ppm has not been run
with this rule (``make accuracy ACC_PPM_MAX=40``). A reference that predicts
its phase from the step between symbols was proposed and is not built.

A confirmation on noise still ends in an SFD match on noise in about 2% of
searches (floating-point Monte Carlo, SFD chapter). No top-level case
confirms on noise alone.

Consistency flag
----------------

Early energy that is present only during the STS, with no copy of the
preamble, raises ``INCONSISTENT`` in 157 of 1,000 packets of the STS-only
population of the accuracy runs and in 617 of 1,000 at high SNR (``make
accuracy ACC_ENGINE=model ACC_KINDS=stsonly_hi,stsonly``), against the 99%
that use case 2 asks for. Its residue mostly stays under the threshold, so
the search finds the true path where the preamble predicts it and no
condition of the rule is met. With the gain held at the preamble, the
packets that report a first path more than 0.3 ns early with both flags clear
are as many as on the same channels without the energy (18 and 18 at 15 dB,
none and none at high SNR). A test that flags pulse-aligned energy which no
tap of the STS CIR accounts for would raise the flagged share and is not
built.

The blanking test passes blanking that takes up to 1/64 of the pulses at
every phase. Where the key decides which pulses saturate, the pulses
that remain carry the early energy coherently, and that remainder, at most
``(128 + a) / (64 * a)`` of a first path of peak ``a`` LSB, can still move
the first path (design review 62). From tap 16 on, a tap can lose up to
``floor(k / 16)`` pulses per segment more than its phase counts, and samples
after the window of a segment's last pulse are not counted (design review
71). More than three 64-sample saturation
bursts within 1,024 pulses raise the flag on a genuine packet, because the
test does not tell bursts from blanking locked to the pulses.

In the high-SNR runs (pulse peak 30 to 96 LSB, noise 0.3 to 1.5 LSB) the
multipath channel clips, and without any early energy 150, 145 and 121 of
1,000 genuine packets raise ``INCONSISTENT``, 403 of the 416 through other
conditions than the blanking test, most of them by a STS first path more
than ``CONS_TAPS`` from ``WIN_PRE``. The blanking test alone flags 13 of
them (5, 4 and 4). The cause of the position flags is not traced.

In the STS-only run one pulse period ahead, 2 of the 1,000 single-path
packets without the early energy (seeds 870012 and 870693) report a first
path about 32 ns early and raise ``INCONSISTENT``. The cause is not traced.

The coherence test passes the residue of a single early path with a
probability of ``erfc(2)`` (0.47%) per tested tap, because a path of fixed
phase leaves a residue with one degree of freedom. The boosted-STS
populations therefore meet 99% with little margin (993 of 1,000 with one
segment and 997 of 1,000 with four, 997 and 996 at high SNR).

The pass count of a preamble pass is decided when its first tap reaches
``cuwb_fp``, while ``cuwb_sfd`` admits a pass by the start of its block. A
pass admitted just before an SFD timeout can reach ``cuwb_fp`` just after it
and is then counted as the first pass of the new preamble CIR, so every later
pass of that CIR is counted one too high, and its level per pulse is taken up
to 6 dB too low. That only makes the test more lenient. ``LC`` of a zero
count is not defined by the first-path chapter, and the RTL and the model
both take ``LG(0) - 64``. A zero count arises only with ``PRE_NONE``, which
sets the flag anyway, or with a code without non-zero elements.

The register proof (``make formal``, ``csr_regs``) assumes a requester that
never starts an access phase without its setup cycle, so an access cut by a
reset is covered by the top-level cases and an assertion only.

Verification
------------

Most directed top-level cases use ±1 m-sequence codes. Four use ternary
codes of the standard (length 31 index 3, length 127 index 9), which were
copied from public implementations that agree with each other rather than
read from the standard's table. The built ternary codes of lengths 52, 91
and 124 reach the block only in the random packets.

A random packet is drawn by the ``z3`` solver that Verilator calls, so
another solver version can draw another packet from the same seed. A failing
seed is therefore kept as a directed case file.

The summary of the accuracy runs counts a flag as set by the STS power per
pulse alone or by the coherence test alone without looking at the blanking
test, so where blanking is also over its limit those two counts are too
high. In the boosted-STS run 91 of the 139 packets counted for the coherence
test alone are also over the blanking limit. The count of flags set by the
blanking test alone leaves out every other condition.

The overflow proof of the ``cuwb_seg_comb`` sums (``seg_comb_sum`` in
``dv/formal/``) passed once in 1,722 s, close to the 30-minute limit of a
proof, so ``make formal`` leaves it out and it runs by name. It assumes that
the CORDIC derotation factor stays within ±32,778 per part, which is
asserted in simulation only.

The polarity-order proof of ``cuwb_sts_feed`` covers segments of 1 to 3
units of 512 chips and one to four segments, to keep the induction small.
Longer segments are checked in simulation only.

The return-to-idle proof of ``cuwb_fp`` assumes that no CIR pass starts
after an abort. ``cuwb_sfd`` is proved to meet this, and ``cuwb_seg_comb``
is checked only in simulation.

The AXI4-Stream hold assertion at the end of ``cuwb_top`` is checked only
while the polarity feed runs a packet, because the testbench resets the key
unit between packets and the block cannot see that reset.

Two mutation rows are waived (m13, m14). Both change a reset value that the
polarity feed overwrites before its first read, so they are equivalent, but
a whole-unit ``eqy`` proof did not finish in the time given to it.

``scripts/mutants.py`` now draws with simpler rules than the ones that drew
the 30 rows of ``dv/mutants.csv``, so a new draw from the same seed does not
reproduce those rows. Later draws only add rows.

The acquisition unit testbench does not catch mutant m08 (the snapshot of
the qualification sum taken in every cycle but the pass start), so its row
runs the top-level case ``los_l31_d4_seg1``, which does.

The 40-bit system time has no top-level run through its wrap (2^33 cycles,
several days of simulation). The wrap, the ``SYSTIME_HI`` latch, the
saturation of ``CNT_FALSE_DET``, ``CNT_SFD_TO`` and ``CNT_PRE_LOSS``, the
net slip and the wrap of the chip index at 2^24 are proved on their units by
``make formal`` and checked by the same properties as assertions in every
top-level case. ``make test-systime`` runs the block through the first
change of ``SYSTIME_HI`` (2^25 cycles, 86 minutes).

The random packets never change the ``SFD_LOSS`` fields, and the cover
points do not sample the ``PRE_LOSS`` event.

Implementation
--------------

Three adds exceed the pipelining rule of one 24-bit add per stage: the DC
accumulator in ``cuwb_fe`` (25 bits), the preamble CIR read-modify-write add
(26 bits) and the sample-index adds of ``cuwb_sfd`` (25 bits). The peak
search of ``cuwb_acq_peak`` compares 39-bit powers in one stage, and
``cuwb_fp`` compares nine kept block ends of 26 bits with the RMARKER in one
stage at the SFD match.

``cuwb_sts_corr_blank`` repeats the tap decode (``hit_r``) and the hold of
``cuwb_sts_corr_energy``: both count per tap from the same lane entries,
the blanked samples decoded one stage later so that a count moves in the
same cycle as the energy of its sample. One block could serve both,
with the blank mark as a second enable. They are kept apart because the
change would come after the layout and the sign-off of ``cuwb_sts_corr`` on
this revision.

``make pnr-report`` fails on this revision. ``cuwb_sfd`` routes with no DRC
violation but misses setup at WC by 0.1 ps on the internal path to
``u_match.d6_te_lo_r[19]``, after two repairs of port paths on this
revision (35.7 ps and then 31.9 ps before them; section Layout runs of the
architecture chapter). ``cuwb_fp`` now meets setup at WC by 95.4 ps. Twelve
rows (``cuwb_csr`` and eleven pieces) were not laid out again on this
revision, because the routes of ``cuwb_sfd`` and ``cuwb_fp`` take most of
the machine's memory and time; their work folders from earlier revisions
with the same sources are not kept, so the report lists them as missing.
``make synth`` and the gate-level runs were not repeated after the RTL
changes of this revision. The stale check of the report has no committed test, because tests
of the build scripts are outside the project. A run on a made-up row whose
recorded ``syn/config.mk`` blob differed from the checked-out one reported
the row as current before the check compared every source and as stale
after.

The layout pieces of ``cuwb_acq``, ``cuwb_fe`` and ``cuwb_seg_comb`` leave
out the wires between pieces and the cells of each unit's own module, so no
layout shows one of these units meeting timing whole. The whole-block
synthesis times the paths between units and pieces only before placement.
Whole layouts of the three units (``cuwb_fe`` 65,066 cells, ``cuwb_seg_comb``
71,590, ``cuwb_acq`` 66,011 at its layout sizes) were started and stopped
after clock-tree synthesis, because the detailed route of ``cuwb_sfd``
(61,751 cells) peaked at 20.8 GB in its own process, and a larger unit
would not fit beside anything else on the 24 GB machine that the flow runs
on here. After clock-tree
synthesis the flow's own report gave a worst setup slack of 124.2 ps,
3.7 ps and 6.2 ps, with estimated wires and the constraints that the flow
writes, not those of ``make pnr-report``. Their cells outside
every piece are 411 in ``cuwb_fe``, five in ``cuwb_acq`` and about 19,000
in ``cuwb_seg_comb`` (section Front end and combiner pieces of the
architecture chapter).

``make gls-top`` runs one case, ``los_l31_d4_seg1`` with seed 1. One fault
has been planted at gate level, the D input of bit 3 of the first-path
power register of ``cuwb_csr`` inverted in a copy of the netlist, so that
the flop toggles instead of holding. Every APB transfer takes two cycles, so
a single read of the result block meets such a flop in the same phase in
every case, and seven directed cases that read it once did not catch the
fault. The testbench reads the result block a second time after one idle
cycle, and with the fault ``make gls-top`` fails on register 0x110.

With ``GLS_UNITS=1`` the gate-level targets have not run on unit netlists
of this revision, because no unit has been synthesized alone on it.

Icarus gives a wrong ``$isunknown`` on a concatenation, so the gate-level
testbenches test for X with a reduction XOR.

Release 1.0 is not declared. ``make pnr`` does not pass for every unit and
piece, use case 1 misses its target at 0 ppm by one packet and at 40 ppm,
use case 2 misses at 40 ppm and against early energy in the STS alone, the
carrier tracking redesign is not built, and three top-level cases fail.
