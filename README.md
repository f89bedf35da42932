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

- Front end: saturation blanking with hold-off and per-segment counts, DC
  removal, narrowband interferer detector with an LMS tracking notch
  (enable, threshold and step in `NBI_CFG`, detected frequency and state in
  `RES_NBI`), 24-bit NCO derotation from a quarter-wave table, symmetric
  clamp to ±511, a live drift aligner with whole-chip drop and insert, and a
  320-cycle delayed copy of the stream for the STS units.
- Acquisition: eight-symbol folding into ping-pong register files of 64 banks,
  a 64-lane ternary circular correlator, detection against the scaled
  off-peak mean, a frequency sweep over up to sixteen bins with two blocks per
  bin, confirmation at the candidate lag with a factor of its own
  (`CONF_FACTOR`), a frequency estimate over the 8 strongest lags with an
  alias check on the despread symbols, a block-rate carrier loop against the
  preamble CIR that also sets the aligner's drift, and block qualification on
  the coherent sum of the despread symbols.
- SFD: despreader, SFD matcher over a programmed ternary pattern with a
  correlation test and a test of each pattern class, SFD timeout
  that restarts the sweep, preamble CIR of 1,024 taps accumulated in a RAM
  with the peak rotated to a fixed tap.
- STS: polarity FIFO scheduled on the chip index with underrun, length and
  drain handling, 32 MAC lanes over 256 lags in two banks of 24-bit
  accumulators with written bits, per-segment phase by CORDIC over the
  strongest taps, reliability test, coherent and non-coherent combining.
- First path: 64-bin log-power noise histogram with a programmable quantile,
  threshold from noise and peak, parallel search back with a run rule on the
  power of adjacent tap pairs, sub-tap interpolation to 1/64 tap on the log
  powers (against the noise floor at the window edges), preamble first path
  fixed at the SFD match from the latest pass of a block that ends before the
  SFD (`PRE_NONE` when there is none), STS against preamble consistency flag, quality figure and a 40-bit timestamp in 1/128 chip with
  the aligner's fraction.
- Registers: full APB4 map with configuration shadowed at START, events and
  interrupt, counters, frequency and notch results and a CIR readout window.
  The C header is `sw/cuwb_regs.h`.

The specification is `doc/interface.rst` with the unit chapters in
`doc/units/`. The architecture is in `doc/architecture.rst`, the review table
in `doc/design_review.rst`, the verification plan in `doc/verification.rst`,
the accuracy runs in `doc/accuracy.rst` and the mutation check in
`doc/mutants.rst`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | one folder per unit with its `.f` list, `rtl/cuwb.f` for the whole block, package, RAM and register-file wrappers, lint waivers |
| `dv/` | reference model (`model`), channel model (`chan`), top-level testbench with random packets and coverage (`tb`), unit testbenches (`unit`), proofs and bound checkers (`formal`), accuracy runs, test cases, mutation table |
| `doc/` | specification and reference manual in reStructuredText |
| `syn/` | OpenROAD flow configuration, constraints, timing and layout report scripts, the register-file model |
| `sw/` | register header |
| `scripts/` | file-list expansion, sine table generator, mutation script |

## Running

`bash .ci/run` is the test command. It runs, in order, the targets below
from `make lint` to `make mutants` and prints the time of each step.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole block |
| `make elab` | Yosys reads the block and checks for latches, loops, undriven and multiply driven nets |
| `make test` | unit testbenches, directed and random top-level cases, register header check and the bit-exact CI subset of the accuracy runs |
| `make coverage` | line and branch coverage of the RTL over the unit and top-level tests, and the test plan's cover points |
| `make formal` | SymbiYosys proofs of polarity order, accumulator range and return to idle |
| `make mutants` | the deliberate one-line bugs of `dv/mutants.csv`, each against the one test its row names |
| `make accuracy` | the full channel counts of the use cases, outside CI |
| `make synth` | synthesis and timing on ASAP7 with the OpenROAD flow, outside CI |
| `make pnr` | layout of the units named in `PNR_UNITS` with the same flow, and one table of the results, outside CI |

The tools are Verilator 5.052 with `z3` for `randomize()`, slang, Yosys with
`read_slang`, SymbiYosys with yices and bitwuzla, `eqy`, the OpenROAD flow
with the ASAP7 platform, g++ and Python 3 with NumPy.
## Measured results

Figures come from the RTL of this revision unless the row says otherwise.
A run that did not meet its target is marked as a miss and is also in the
known issues. "Model engine" means the transaction-level model alone, which
is bit-exact with the RTL on every top-level case, used where the full count
does not fit a simulation run.

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Lint | Verilator `-Wall` and slang clean on `cuwb_top`, one reasoned waiver | clean | `make lint` |
| Elaboration | no latch, loop, undriven or multiply driven net | clean | `make elab` |
| Top-level cases | 72 of 73 directed cases, 24 random packets (seeds 1 to 24) and the register header check pass, every result register and CIR word bit-exact against the model; `mp_l31_d4_abort_done` fails as listed in the known issues | all pass | `make test-top` |
| Unit testbenches | acq 2,274,875, sts_corr 870,105, fp 415,296 checks, none failed | all pass | `make test-unit` |
| Accuracy CI subset | every packet's outcome through the RTL bit-exact with the model on the same input | all match | `make accuracy-ci` |
| First-path error, window edges | 0.009 ns with the path on tap 0, 0.042 ns on tap 255 (`los_l31_d4_win_first`, `los_l31_d4_win_last`) | 0.3 ns | `make test-top` |
| Result latency | worst 830 cycles (`los_l31_d4_ppm_m40_seg4_long`) | 1,024 cycles | `make test-top` |
| Frequency result | `RES_FREQ` within 16 LSB of the channel's offset in every offset case that meets the preamble limit, 19 cases from -40 to +40 ppm, every bin of a seven-bin sweep | 16 LSB | `make test-top` |
| Use case 1, ranging at 0 ppm | 1,902 of 2,000 within 0.3 ns (95.10%), model engine, measured before the edge-tap rule of the interpolation | 95% | `make accuracy ACC_ENGINE=model` |
| Use case 1 at up to 40 ppm | 498 of 560 within 0.3 ns (88.93%), model engine, a partial count that is no verdict on the target; `RES_FREQ` within 16 LSB in 536 of 547 packets with a result | 95% | `make accuracy ACC_ENGINE=model ACC_PPM_MAX=40` |
| Use case 2, noise only | 997 of 1,000 report no first path (99.70%), model engine | 99% | `make accuracy ACC_ENGINE=model` |
| Use case 2, early energy | 989 of 1,000 raise the consistency flag (98.90%), model engine | 99% | `make accuracy ACC_ENGINE=model` (**miss**) |
| Use case 3, interferer 20 dB above the signal, 0 ppm | 994 of 1,000 within 0.3 ns (99.40%), model engine, sample of half the count | use case 1 at 3 dB more SNR | `make accuracy ACC_ENGINE=model ACC_KINDS=cw` |
| Use case 3, 64-sample saturation bursts, 0 ppm | 990 of 1,000 within 0.3 ns (99.00%), model engine, sample of half the count | use case 1 at 3 dB more SNR | `make accuracy ACC_ENGINE=model ACC_KINDS=sat` |
| Notch suppression | at least 48.3 dB in 95% of interferer packets (median 52.6 dB, the floor of the measurement) | reported | `make accuracy ACC_KINDS=cw` |
| CIR taps against floating point | worst 3.49 sigma over the CI subset, bound 6 sigma; not rerun at full count since the carrier loop | bound of `doc/accuracy.rst` | `make accuracy-ci` |
| Noise estimate on white noise | mean 0.7284 m against the expected 0.7216 m ± 0.0117, KS 0.0302, model engine | KS under 0.0618 | `make accuracy ACC_ENGINE=model` |
| Coverage | lines 980 of 1,069 (91.67%), branches 1,285 of 1,302 (98.69%), no exclusion, 40 of 40 cover points hit, over the unit testbenches, 73 directed cases and 48 random packets | 90% lines and branches, every cover point | `make coverage` |
| Proofs | 10 proved, 0 failed: polarity order (k-induction, depth 4), lane accumulator range (induction), return to idle for every unit and the packet controller; the combiner sums proved by name only | every property proved | `make formal` |
| Mutation check | 27 of 30 rows killed, m17 proved equivalent by `eqy`, m13 and m14 waived; m08 was measured separately after its row moved to a top-level case, the other 29 rows in one run | every row killed or proved, at most two waived | `make mutants` |
| CI time | on 6 cores about 57 minutes (lint and elab 36 s, test 761 s, coverage 864 s, formal 68 s, mutants 1,676 s); on 2 cores lint, elab, test and coverage took 48 minutes and the rest was not run | near 30 minutes on 8 cores, well inside 2 hours on 2 (**miss**) | `.ci/run` steps |

Synthesis with the OpenROAD flow on ASAP7 at the slow corner (2,003 ps), each
unit on its own (`make synth SYN_DESIGN=cuwb_<unit>`), on an earlier
revision of the RTL: before the frequency sweep and carrier loop, the fold
register files, the tap-pair search and the split of `cuwb_seg_comb`. Slack is
from the synthesized netlist before placement, with ideal clocks and no
wires. These runs have not been repeated on this revision.

| Unit | Cells | Area (um2) | Flops | Worst setup slack (ps) |
|---|---|---|---|---|
| cuwb_fe | 63,695 | 9,924 | 4,921 | 123 |
| cuwb_acq | 450,205 | 62,045 | 69,793 | 364 |
| cuwb_sfd | 39,040 | 7,540 | 5,572 | 318 |
| cuwb_sts_feed | 5,602 | 761 | 864 | 260 |
| cuwb_sts_corr | 220,215 | 27,424 | 28,121 | 773 |
| cuwb_seg_comb | 89,039 | 13,814 | 10,868 | 388 |
| cuwb_fp | 81,371 | 9,820 | 7,292 | 346 |
| cuwb_csr | 12,336 | 1,646 | 1,829 | 610 |

The whole block of that revision, synthesized flat (`make synth`), had
890,798 cells, 124,003 um2 and 125,845 sequential cells, with a worst setup
slack of +367 ps and a worst hold slack of +13 ps at the slow corner before
placement.

Layout (`make pnr`) runs the stock flow on one unit at a time from
`syn/config.mk` and `syn/constraint.sdc`. Only the small units are laid out,
whole, on this revision, and slack at each corner comes from the routed
design with extracted parasitics. The other units exceed what routes on this machine
and have no reduced-size parameters yet.

| Unit | Cells after synthesis | Area (um2) | Util | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | DRC | Unrouted nets |
|---|---|---|---|---|---|---|---|---|---|
| cuwb_sts_feed | 5,602 | 829 | 0.44 | 180.1 | 14.3 | 506.8 | 13.1 | 0 | 0 |

`cuwb_sts_feed` was laid out whole (`make pnr PNR_UNITS=cuwb_sts_feed`),
with every net routed, no router DRC violation and positive slack at both
corners. `cuwb_csr` stopped in clock-tree synthesis in both attempts (see the
known issues), and the layout of `cuwb_sfd` was started but not finished.

## Known issues

One list of what fails, what misses its target and what is not built yet.
Each line names the reason. A failing top-level case is listed as
``- Test case `name`: reason``, and `make test-top` then reports it without
failing.

- Test case `los_l31_d4_decoy_sfd_timeout200`: a 64-symbol preamble without
  an SFD, then 30,000 chips of noise, with `SFD_TIMEOUT` 200. The SFD matches
  on the noise about 87 symbols after the decoy, so the packet that follows
  is lost and the result has no first path. The RTL and the model agree, and
  the class test of the SFD matcher does not prevent it.
- A preamble whose only qualified blocks hold SFD symbols gives no preamble
  first path. Such a packet reports `PRE_NONE`, its STS window is placed by
  the peak tap, and a multipath packet can then report `INCONSISTENT`, as
  `mp_l31_d4_abort_done` (32-symbol preamble) does and expects. The reference
  block of the qualification can itself hold SFD symbols.
- With an SFD shorter than 6 symbols and a code of 64 or more elements, the
  pass of the block just before the SFD can complete after the match and is
  not used (design review 33), about 15% of SFD positions at length 127 and
  spread 4. No case covers it.
- Use case 1 with offsets up to 40 ppm is measured with the model engine
  only, and no offset population has run through the RTL engine at full
  count.
- Acquisition at 40 ppm and the lowest SNR of the requirements confirms
  within the 408-symbol preamble of the half-turn search in about 97.6% of
  packets (93.4% with the offset in the last bin), from a Monte Carlo of the
  rules. The first-visit aim of 97% is not reached (92.7%), and a packet
  missed in its first sweep is lost (design review 16). The accuracy runs use
  the one-turn search with 328 symbols, which did better on tuning channels.
- The carrier loop does not pull in a residual above about 1/8 turn per
  block left by the frequency estimate (about 5% of packets at the lowest
  SNR), because only phase-qualified blocks update it. The despread symbols
  then keep turning, and the SFD matches early or not at all. A sound rule
  needs a frequency detector between adjacent blocks with its own rejection
  of sign flips, which is not designed.
- The carrier loop's last command can act up to 68 chips into segment 0 when
  the RMARKER falls within 68 chips before a block boundary and `STS_OFFSET`
  is shorter than that (design review 21).
- The loop's residual below 990 Hz after sixteen updates comes from a
  block-level simulation (98.5% at an 8 kHz RMS start error, 95% at 11 kHz),
  not from the design. The wrong-turn rate of the alias check has not been
  measured on the design (design review 17).
- The class test of the SFD matcher (design review 35) was chosen on model
  symbol streams of tuning packets and a floating-point Monte Carlo. Its
  guard against faded preamble windows rests on the -1 elements of the
  pattern, so it is weak with one or two of them and absent without any
  (design review 37).
- The 64-symbol SFD pattern at the `SFD_THR` of 240 that the SFD chapter
  gives as an example reaches its aligned window only from about 25 dB per
  symbol, because the noise in its 32 zero positions lowers the score
  (design review 38).
- The edge-tap rule of the first-path interpolation uses the curvature (223)
  of the raised-cosine pulse of roll-off 0.8, so another pulse needs another
  constant. No unit case reaches its limit at tap 0 or its clamp at an edge
  tap.
- The directed top-level cases use ±1 m-sequence codes. Ternary codes with
  ideal periodic autocorrelation (lengths 31, 52, 91 and 124) reach the block
  only in the random packets, and no ternary code of length 127 is used.
- A random packet is drawn by the `z3` solver that Verilator calls, so another
  solver version can draw another packet from the same seed. A failing seed
  is therefore kept as a directed case file.
- The overflow proof of the `cuwb_seg_comb` sums (`seg_comb_sum` in
  `dv/formal/`) passed once in 1,722 s, close to the 30-minute limit of a
  proof, so `make formal` leaves it out and it runs by name. It assumes that
  the CORDIC derotation factor stays within ±32,778 per part, which is
  asserted in simulation only.
- The polarity-order proof of `cuwb_sts_feed` covers segments of 1 to 3
  units of 512 chips and one to four segments, to keep the induction small.
  Longer segments are checked in simulation only.
- The return-to-idle proof of `cuwb_fp` assumes that no CIR pass starts
  after an abort. `cuwb_sfd` is proved to meet this, and `cuwb_seg_comb` is
  checked only in simulation.
- The AXI4-Stream hold assertion at the end of `cuwb_top` is checked only
  while the polarity feed runs a packet, because the testbench resets the
  key unit between packets and the block cannot see that reset.
- Two mutation rows are waived (m13, m14). Both change a reset value that
  the polarity feed overwrites before its first read, so they are
  equivalent, but a whole-unit `eqy` proof did not finish in the time given
  to it.
- Three adds exceed the pipelining rule of one 24-bit add per stage: the DC
  accumulator in `cuwb_fe` (25 bits), the preamble CIR read-modify-write add
  (26 bits) and the sample-index adds of `cuwb_sfd` (25 bits). The
  strongest-lag list and the peak search of `cuwb_acq_peak` compare 39-bit
  powers in one stage.
- Synthesis (`make synth`) has not been repeated on this revision, which adds
  the sweep and carrier loop, the fold register files, the tap-pair array
  (about 5,600 flops) and the edge-tap subtract.
- The layout of `cuwb_csr` stops in clock-tree synthesis after two attempts:
  inputs captured straight into result flops need more hold buffers than the
  flow allows, and the worst hold slack left is -11.7 ps. `cuwb_sfd` was not
  laid out to the end, the units above 50,000 cells have no reduced-size
  parameters and are not laid out, and no gate-level simulation of a netlist
  has been run.
- The interferer-detected cover point of `make coverage` is read from the
  model's notch trace on the same stimulus, not from `RES_NBI`.
- `cuwb_acq_vangle` repeats the sequential angle CORDIC of
  `cuwb_fe_nbi_cordic` behind its own input scaling, and the unit testbench
  package repeats the random-number class of the top-level testbench. One
  module and one class should serve both.
- `scripts/mutants.py` now draws with simpler rules than the ones that drew
  the 30 rows of `dv/mutants.csv`, so a new draw from the same seed does not
  reproduce those rows. Later draws only add rows.
- `.ci/run` took about 57 minutes on 6 cores of this machine, shared with a
  layout run, against the 30-minute aim. It was timed step by step: the
  coverage report was rerun after its aligner waivers were removed, and
  formal and mutants ran after that. On 2 cores lint, elab, test and
  coverage alone took 48 minutes, and mutants at that rate would take the
  whole run past the two-hour limit. Every top-level mutant row builds the
  whole testbench at `-O2`, and `make coverage` runs the top-level suite a
  second time.
- The acquisition unit testbench does not catch mutant m08 (the snapshot of
  the qualification sum taken in every cycle but the pass start), so its row
  runs the top-level case `los_l31_d4_seg1`, which does.
