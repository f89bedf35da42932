# Corridor-UWB receive baseband

Corridor-UWB is the secure-ranging receive baseband of a smartphone UWB
coprocessor, in SystemVerilog. It takes two complex 8-bit ADC samples per
cycle at 499.2 MHz (998.4 MS/s), acquires a ternary preamble, finds the SFD,
correlates up to four STS segments over a 256-tap window against polarities
from an AXI4-Stream, combines them and reports the first-path time through an
APB4 register port with an interrupt.

```
 ADC pairs --> cuwb_fe --+--> sample stream --> cuwb_acq --> block CIR --> cuwb_sfd --> preamble CIR
  sat, gain      ^  notch |                         ^   symbols              | passes
                 |        |                         +----- cuwb_sfd <--------+  v
                 +--------+-- NCO                                           cuwb_fp <-- final CIR
                          |                                                   |            ^
                          +--> delayed stream --> cuwb_sts_corr <-- pulses <-- cuwb_sts_feed <-- AXI4-Stream
                                                      | banks                  ^ first path
                                                      v                        |
                                                cuwb_seg_comb -----------------+
 APB4 <--> cuwb_csr: registers, active configuration, system time, packet control, CIR window, IRQ
```

## Features

- Front end: saturation blanking with per-segment counts, DC removal,
  narrowband interferer detector with an LMS tracking notch, 24-bit NCO
  derotation, a drift aligner with whole-chip drop and insert, and a delayed
  copy of the stream for the STS units.
- Acquisition: eight-symbol folding into ping-pong buffers, a 64-lane ternary
  circular correlator, detection against the scaled off-peak mean, a
  frequency sweep with two blocks per bin, confirmation, a frequency estimate
  over the strongest lags with an alias check, a block-rate carrier loop and
  block qualification.
- SFD: despreader and matcher over a programmed ternary pattern, judged
  against a leaky reference of the preamble symbols before the window, with
  class tests, a noise floor, a preamble-loss exit and an SFD timeout that
  restart the sweep, and a 1,024-tap preamble CIR in RAM.
- STS: polarity FIFO scheduled on the chip index with underrun and drain
  handling, 32 MAC lanes over 256 lags into 24-bit accumulators, per-segment
  phase by CORDIC, reliability test, coherent and non-coherent combining.
- First path: 64-bin log-power noise histogram with a programmable quantile,
  threshold from noise and peak, parallel search back with a run rule,
  sub-tap interpolation to 1/64 tap with a programmable edge curvature, STS
  against preamble consistency flag (position, power and power per pulse
  against the preamble, STS power against the pulse energy of its tap, and
  the share of pulses that blanking took at any pulse phase),
  quality figure and a 40-bit timestamp.
- Registers: APB4 map with configuration shadowed at START, events and
  interrupt, counters and a CIR readout window. The C header is
  `sw/cuwb_regs.h`.

The specification is `doc/interface.rst` with the unit chapters in
`doc/units/`. `doc/architecture.rst` describes the design,
`doc/design_review.rst` holds the review findings, `doc/verification.rst`
the verification plan, `doc/accuracy.rst` the accuracy runs,
`doc/mutants.rst` the mutation check, `doc/implementation.rst` synthesis and
layout, and `doc/known_issues.rst` the detail of every known issue below.

## Running

`bash .ci/run` is the test command. It installs what it needs and runs
`make lint`, `make elab`, `make test`, `make coverage`, `make formal` and
`make mutants`, printing the time of each step. Outside CI, `make accuracy`
runs the full channel counts, `make accuracy-chain` the block-level study of
acquisition under offset, `make test-seeds` and `make test-rand` repeat cases
over seeds, `make test-systime` runs through the first change of
`SYSTIME_HI`, `make synth` and `make pnr` run the OpenROAD flow on ASAP7, and
`make gls-reset` and `make gls-top` simulate the netlist. `make pnr` lays out
the whole block as 26 rows (`cuwb_sts_feed`, `cuwb_csr` and `cuwb_sfd` whole,
`cuwb_sts_corr` and `cuwb_fp` at their layout sizes, and the 21 pieces of
`cuwb_acq`, `cuwb_fe` and `cuwb_seg_comb`), one row at a time because the
route of `cuwb_sfd` takes about 21 GB, and `make pnr-report` fails on a
missing, unclean or stale row or an unconstrained endpoint. The tools are
Verilator 5.052 with `z3`, slang, Yosys with `read_slang`, SymbiYosys with
yices and bitwuzla, `eqy`, the OpenROAD flow, Icarus Verilog, g++ and Python
3 with NumPy.

## Results

Figures come from the RTL of this revision unless the row says otherwise.
"Model engine" is the transaction-level model alone, which is bit-exact with
the RTL on every top-level case.

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Lint, elaboration | clean, one reasoned waiver | clean | `make lint`, `make elab` |
| Top-level cases | 132 of 135 directed cases, 24 random packets (seeds 1 to 24) and the register header check pass, every result register and CIR word bit-exact against the model; three cases fail as listed below, with the RTL equal to the model | all pass | `make test-top` |
| SFD timeout corner case over case seeds 31001 to 31050 | `los_l31_d4_sfd_timeout`, `los_l31_d4_decoy_sfd_timeout200` and `los_l31_d4_decoy_pre_loss` 50 of 50, `los_l31_d4_ppm_p3_sfd_timeout` 48 of 50; `los_l31_d4_sfd_timeout` and `los_l31_d4_ppm_p3_sfd_timeout` rerun on this revision, the other two on the revision before the per-pulse consistency test | all pass | `make test-seeds` |
| Unit testbenches | acq 2,225,007, sts_corr 4,214,923, fp 2,796,477 checks, none failed | all pass | `make test-unit` |
| Initial values | 15 of 15 runs pass, five directed cases each from three random initial states | all pass | `make test-xinit` |
| Use case 1 at 0 ppm | 1,899 of 2,000 within 0.3 ns (94.95%), model engine, seeds 100,000 to 101,999, 9 without a result, the same with the per-pulse consistency, coherence and blanking tests as before them; CIR bound worst 5.13 sigma (**miss** by one packet) | 95% within 0.3 ns | `make accuracy ACC_ENGINE=model ACC_KINDS=ranging` |
| Use case 1 at up to 40 ppm | 1,140 of 1,277 (89.27%), model engine, partial, before the present SFD decision (**miss**) | 95% | `make accuracy ACC_ENGINE=model ACC_PPM_MAX=40 ACC_KINDS=ranging` |
| Use case 2 at 0 ppm | noise only 994 of 1,000 (99.40%) report no first path; early energy from 6 dB below to 20 dB above the strongest path 997 of 1,000 (99.70%) and packets whose STS does not match the key 998 of 1,000 (99.80%) end with `INCONSISTENT` or `NO_FP` (these three on the revision before the blanking test); with the gain held at the preamble, early energy whose STS pulses are 30 dB stronger than its preamble copy 993 of 1,000 (99.30%), with four segments and 36 dB 998 of 1,000, at high SNR 999 and 996 of 1,000; early energy present only during the STS 157 of 1,000 (15.70%) and at high SNR 617 of 1,000 (61.70%) (**miss**); the same one pulse period ahead of a single path, clipping with it, 676 of 1,000 flagged (no target on that share), also through the RTL with every register equal to the model; in every one of these seven runs the packets more than 0.3 ns early with both flags clear are no more than on the same channels without the energy (at most 18 against 18 at 15 dB, none at high SNR or one pulse period ahead); model engine except where stated | 99% each; early first paths at most 1 point above the same channels | `make accuracy ACC_ENGINE=model ACC_KINDS=noise`, `make accuracy ACC_ENGINE=model ACC_KINDS=early,nokey`, `make accuracy ACC_ENGINE=model ACC_KINDS=boost_hi,boost4_hi,boost,boost4`, `make accuracy ACC_ENGINE=model ACC_KINDS=stsonly_hi,stsonly`, `make accuracy ACC_ENGINE=rtl ACC_KINDS=stsonly_pulse` |
| Use case 2 at up to 40 ppm | noise only 775 of 791, early energy (0 to 6 dB below the strongest path) 767 of 789, model engine, before the per-pulse consistency test, a stopped partial count of 1,000 each that can reach at most 98.4% and 97.8%; 16 and 21 packets end without a result (**miss**) | 99% each | `make accuracy ACC_ENGINE=model ACC_PPM_MAX=40 ACC_KINDS=noise,early` |
| Use case 3 | saturation bursts at 0 ppm 1,982 of 2,000 (99.10%), model engine, `make accuracy ACC_ENGINE=model ACC_KINDS=sat`; at up to 40 ppm interferer 971 of 1,010 (96.14%), saturation bursts 960 of 1,010 (95.05%), model engine, partial, before the present SFD decision, no verdict | use case 1 at 3 dB more SNR | `make accuracy ACC_ENGINE=model ACC_PPM_MAX=40 ACC_KINDS=cw,sat` |
| Use case 4, result latency | worst 794 cycles over the 41 RTL packets of the CI subset | 1,024 cycles | `make accuracy-ci` |
| Noise estimate on white noise | KS 0.0250 over 1,000 RTL packets, 0.0267 over 994 model packets at 0 ppm | KS under the limit of `doc/accuracy.rst` | `make accuracy ACC_ENGINE=rtl ACC_KINDS=noise`, `make accuracy ACC_ENGINE=model ACC_KINDS=noise,early` |
| First-path error at the window edges | within 0.05 ns on tap 0 and tap 255, also with a second pulse shape | 0.3 ns | `make test-top` |
| Coverage | lines 1,088 of 1,203 (90.44%), branches 1,402 of 1,418 (98.87%), 42 of 42 cover points | 90% lines and branches, every cover point | `make coverage` |
| Proofs | 13 proved, 0 failed: polarity order, lane accumulator range, return to idle of every unit, system time, counters, chip index and net slip (k-induction, depth stated in `doc/verification.rst`); the combiner sums proved by name only | every property proved | `make formal` |
| Mutation check | 33 of 36 rows killed, m17 proved equivalent by `eqy`, m13 and m14 waived | every row killed or proved, at most two waived | `make mutants` |
| Synthesis | whole block at full size on 08ed13a, before the three layout repairs of `cuwb_fp` and `cuwb_sfd`, and not run again after them: 1,111,365 cells, setup met at WC (+370.8 ps) and BC (+927.4 ps) before placement; hold at output ports and macro inputs left to the layout | setup met | `make synth` |
| Gate level | `make gls-reset` 425 checks and `make gls-top` 1,063 checks against the model pass on the netlist of `make synth` at 08ed13a, not run again after the layout repairs | pass | `make gls-reset`, `make gls-top` |
| Layout | on this revision 14 of the 26 rows routed with no DRC violation and timed against `syn/constraint.sdc` at both corners, constraint check included: `cuwb_fp` clean (WC setup +95.4 ps), 12 more rows clean, and `cuwb_sfd` short of WC setup by 0.1 ps (**miss**); the other 12 rows clean on earlier revisions with the same sources, not laid out again | every row clean | `make pnr`, `make pnr-report` |
| CI time | 4,209 s of steps on 2 cores pinned with `taskset`, on a clean clone with an empty HOME, with two layouts of six threads running beside it (lint and elab 26 s, test 1,551 s, coverage 232 s, formal 111 s, mutants 2,288 s); not run on 8 cores on this revision (1,320 s on 08ed13a) | 30 minutes on 8 cores, inside 2 hours on 2 | `.ci/run` |

## Known issues

A failing top-level case is listed as ``- Test case `name`: reason``, and
`make test-top` then reports it without failing. `doc/known_issues.rst`
gives the detail of each entry.

- Test case `los_l31_d4_ppm_p3_sfd_timeout_seed31029`: the frequency step of the estimate starts a new SFD run late in a 32-symbol packet, which then times out without a match (RTL and model agree).
- Test case `los_l31_d4_ppm_p3_sfd_timeout_seed31041`: fails the same way as seed 31029.
- Test case `mp_l127_d4_cw20_nbi_off`: passed before the present SFD decision; with the notch off the step floor blocks the match and the search ends by preamble loss instead of a result without a first path (RTL and model agree).
- Use case 1 at 0 ppm misses 95% by one packet (1,899 of 2,000) since the present SFD decision, which ends 9 packets without a result against 3 before; the cause is not traced.
- Use case 2 at up to 40 ppm misses 99% (a partial count reaching at most 98.4% and 97.8%), because the present SFD decision ends 2% to 3% of packets without a result at offset.
- Use case 1 at up to 40 ppm misses 95% (89.27% on a partial count, measured before the present SFD decision), because the carrier loop cannot pull in large residuals and the aligner's whole-sample moves smear the STS.
- The carrier tracking redesign (frequency detector, interpolating aligner) is studied by `make accuracy-chain` but not built, because its review found faults in the timestamp and in short preambles.
- Use case 3 at up to 40 ppm has only partial counts, taken before the present SFD decision, with no verdict.
- Use case 1 at 40 ppm and use case 3 have not been measured on the present SFD decision, because their full counts take hours of the machine.
- Confirmation at 40 ppm and the lowest SNR reaches 97.6% within the preamble limit, and a packet missed in its first sweep is lost.
- The carrier loop's last command can act up to 68 chips into segment 0 (design review 21), because the match can follow the block's command cycle.
- The carrier loop's residual and the alias check's wrong-turn rate come from block-level simulation only.
- A preamble whose only qualified blocks hold SFD symbols reports `PRE_NONE` and then always `INCONSISTENT`, because the consistency test has no preamble level; every 32-symbol preamble of code length 31 and spread 4 ends so.
- Early energy present only during the STS raises `INCONSISTENT` in 157 of 1,000 packets (617 at high SNR) against the 99% of use case 2, because a residue under the threshold leaves the true path as a consistent result; the packets more than 0.3 ns early with both flags clear are no more than without the energy.
- Blanking that takes up to 1/64 of the pulses at every phase passes the blanking test (taps from 16 on can lose up to 15 pulses per segment more), and where the key chooses the blanked pulses the remainder, at most (128 + a)/(64 a) of a path of peak a LSB, moves the first path slightly (design review 62 and 71).
- More than three 64-sample saturation bursts within 1,024 pulses raise `INCONSISTENT` through the blanking test, because the test cannot tell bursts from blanking locked to the pulses.
- At high SNR (pulse peak 30 to 96 LSB) multipath packets clip, and 150, 145 and 121 of 1,000 genuine packets of the high-SNR runs raise `INCONSISTENT` without any early energy, most by the position test; the cause is not traced.
- In the run with STS-only energy one pulse period ahead, 2 of 1,000 single-path packets without that energy report a first path about 32 ns early, flagged `INCONSISTENT`; the cause is not traced.
- The accuracy summary counts flags set by the STS power per pulse alone or by the coherence test alone without leaving out the blanking test, so those two counts can be too high.
- A single early path passes the coherence test with a probability of 0.47% per tested tap, so the boosted-STS populations pass 99% with little margin (993 to 997 of 1,000).
- A preamble pass admitted just before an SFD timeout is counted in the next preamble CIR, which makes the per-pulse test up to 6 dB more lenient, because the pass count is taken where the pass reaches the first-path unit.
- The register proof does not cover an APB access cut by a reset, because its requester never skips a setup cycle; top-level cases and an assertion do.
- With an SFD shorter than 6 symbols and a code of 64 or more elements the last block before the SFD can be lost (design review 33), because its pass ends after the match.
- The SFD decision rests on the -1 elements of the pattern against faded preamble windows, so patterns with few of them are weak (design review 37).
- The 64-symbol SFD example needs about 15 dB per symbol and cannot be used at the lowest SNR of the requirements (design review 38).
- At 3 dB per symbol the SFD decision still matches noise after a decoy in 8% to 40% of decoys, depending on the pattern.
- A slip fade or an unremoved rotation at 40 ppm costs the SFD decision more than the rule it replaced, and a confirmation on noise still matches in about 2% of searches.
- Four directed cases use standard ternary codes copied from public implementations, because the standard's table was not read.
- A random packet depends on the `z3` version, so a failing seed is kept as a case file.
- The overflow proof of the combiner sums runs by name only, because it takes about 29 minutes.
- The polarity-order proof covers segments of 1 to 3 units of 512 chips only, to keep the induction small.
- The return-to-idle proof of `cuwb_fp` assumes that no pass starts after an abort, which `cuwb_seg_comb` meets in simulation only.
- The AXI4-Stream hold assertion is checked only while a packet runs, because the block cannot see the key unit's reset.
- Mutation rows m13 and m14 are waived as equivalent, because the `eqy` proof did not finish.
- `scripts/mutants.py` draws with simpler rules than those that drew the table, so a new draw does not reproduce it.
- The acquisition unit testbench does not catch mutant m08, so its row runs a top-level case.
- The 40-bit system time wrap has no top-level run (2^33 cycles), so it is proved on the unit only.
- The random packets never change the `SFD_LOSS` fields, and no cover point samples the `PRE_LOSS` event.
- Three adds and two compares exceed the pipelining rule of one 24-bit add per stage (DC accumulator, preamble CIR add, SFD sample-index adds, acquisition peak compare, first-path block-end compare), because they were not split.
- `cuwb_sts_corr_blank` repeats the tap decode and the hold of `cuwb_sts_corr_energy`, because joining them would change a unit that is laid out and signed off on this revision.
- `make pnr-report` over the whole block fails, because `cuwb_sfd` misses by 0.1 ps and 12 rows were not laid out again on this revision; `make synth` and the gate-level runs were not repeated after its RTL changes.
- The stale check of `make pnr-report` has no committed test, because tests of the build scripts are outside the project; a run on a made-up row showed it.
- `cuwb_sfd` routes with no DRC violation but misses WC setup by 0.1 ps to `u_match.d6_te_lo_r[19]`, after the two port paths that missed by 35.7 and 31.9 ps were repaired; a third run was not made.
- The layout pieces of `cuwb_acq`, `cuwb_fe` and `cuwb_seg_comb` leave out the wires between pieces and about 19,000 cells of `cuwb_seg_comb`, so no layout shows these units whole; a whole layout of one of them (65,066 to 71,590 cells) needs more memory than the 24 GB machine has beside anything else.
- `make gls-top` runs one case, and with `GLS_UNITS=1` the gate-level targets have not run on this revision's unit netlists.
- Icarus gives a wrong `$isunknown` on a concatenation, so the gate-level testbenches test for X with a reduction XOR.
- Release 1.0 is not declared, because layout, use case 1 at 0 and 40 ppm, use case 2 at 40 ppm and against early energy in the STS alone, and three top-level cases fail.
