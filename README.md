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
- SFD: despreader, SFD matcher over a programmed ternary pattern judged
  against a leaky reference of the preamble symbols before the window, with
  a correlation test, a test of each pattern class and a noise floor, a new
  reference at a large frequency step, a preamble-loss exit and an SFD
  timeout that restart the sweep, preamble CIR of 1,024 taps accumulated in
  a RAM with the peak rotated to a fixed tap.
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
| `make test` | unit testbenches, directed and random top-level cases, register header check, five cases from random initial states (`make test-xinit`) and the bit-exact CI subset of the accuracy runs |
| `make coverage` | line and branch coverage of the RTL over the unit and top-level tests, and the test plan's cover points |
| `make formal` | SymbiYosys proofs of polarity order, accumulator range and return to idle |
| `make mutants` | the deliberate one-line bugs of `dv/mutants.csv`, each against the one test its row names |
| `make accuracy` | the full channel counts of the use cases, outside CI |
| `make synth` | synthesis of the whole block, or of one unit with `SYN_DESIGN`, and timing at both corners on ASAP7 with the OpenROAD flow, outside CI |
| `make pnr` | layout of the units named in `PNR_UNITS` with the same flow, and one table of the results, outside CI |
| `make gls-reset` | the synthesized netlist started from X in Icarus, checking that every control output is known after reset, outside CI |
| `make gls-top` | one short top-level case on the synthesized netlist in Verilator, each unit built into its own library, checked against the model, outside CI |

The tools are Verilator 5.052 with `z3` for `randomize()`, slang, Yosys with
`read_slang`, SymbiYosys with yices and bitwuzla, `eqy`, the OpenROAD flow
with the ASAP7 platform, Icarus Verilog for the gate-level reset check, g++
and Python 3 with NumPy.

## Measured results

Figures come from the RTL of this revision unless the row says otherwise.
The accuracy rows that ran packets through the RTL, and the soak rows marked
so, ran before the fix of the qualification reference scaling in
`cuwb_acq_qual`, which the model had always followed. The model-engine rows
are unaffected by that fix.
A run that did not meet its target is marked as a miss and is also in the
known issues. "Model engine" means the transaction-level model alone, which
is bit-exact with the RTL on every top-level case, used where the full count
does not fit a simulation run.

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Lint | Verilator `-Wall` and slang clean on `cuwb_top`, one reasoned waiver | clean | `make lint` |
| Elaboration | no latch, loop, undriven or multiply driven net | clean | `make elab` |
| Top-level cases | 110 of 113 directed cases, 24 random packets (seeds 1 to 24, eight of them with offsets up to 40 ppm) and the register header check pass, every result register and CIR word bit-exact against the model; `los_l31_d4_ppm_p3_sfd_timeout_seed31029`, `los_l31_d4_ppm_p3_sfd_timeout_seed31041` and `mp_l127_d4_cw20_nbi_off` fail as listed in the known issues, with the RTL equal to the model in each | all pass | `make test-top` |
| SFD timeout cases over case seeds | `los_l31_d4_sfd_timeout` and `los_l31_d4_decoy_sfd_timeout200` 50 of 50, `los_l31_d4_ppm_p3_sfd_timeout` 48 of 50 (31029 and 31041 kept as cases), seeds 31001 to 31050 | all pass | `make test-seeds TB_SEED_CASES="los_l31_d4_sfd_timeout los_l31_d4_ppm_p3_sfd_timeout los_l31_d4_decoy_sfd_timeout200" TB_SEED_FIRST=31001 TB_SEED_COUNT=50` |
| Initial values | 15 of 15 runs pass, five directed cases each started from three random initial states apart from the case seed | all pass | `make test-xinit` |
| Random soak | On the RTL before the fix of the qualification reference scaling in `cuwb_acq_qual`, 974 of 976 random packets passed (seeds 25 to 1000), 300 of them with offsets up to 40 ppm and 381 with an action ahead of the checked packet, of which 45 were left out because the model found no result. The two failures, `rand_857` and `rand_909`, differed from the model in result registers and CIR words and found that bug. After the fix both are kept as the passing cases `rnd_857` and `rnd_909`, and seeds 850 to 909 pass 60 of 60 (19 with an offset) and seeds 1001 to 1246 pass 246 of 246 (a run stopped for time). Seeds 1001 to 1357, also before the fix, passed 356 of 357 in a run stopped at the merge. `rand_1335` failed because the testbench expected PSLVERR from a CIR window read made after an early TLAST had already ended the packet. That check now applies only while the block is busy, and the packet is kept as the passing case `rnd_1335`. No assertion failed and no watchdog timed out. With five more initial states (7201 to 7205), 25 of 25 initial-value runs passed before the fix | all pass | `make test-rand TB_RAND_FIRST=25 TB_RAND_COUNT=376`, `make test-rand TB_RAND_FIRST=401 TB_RAND_COUNT=600`, `make test-rand TB_RAND_FIRST=850 TB_RAND_COUNT=60`, `make test-rand TB_RAND_FIRST=1001 TB_RAND_COUNT=600`, `make test-xinit TB_XINIT_SEEDS="7201 7202 7203 7204 7205"` |
| Unit testbenches | acq 2,225,007, sts_corr 870,105, fp 432,881 checks, none failed | all pass | `make test-unit` |
| Accuracy CI subset | every packet's outcome through the RTL bit-exact with the model on the same input | all match | `make accuracy-ci` |
| First-path error, window edges | 0.009 ns with the path on tap 0, 0.042 ns on tap 255 (`los_l31_d4_win_first`, `los_l31_d4_win_last`) | 0.3 ns | `make test-top` |
| Result latency | worst 830 cycles over the top-level cases (`los_l31_d4_ppm_m40_seg4_long`), 825 over the accuracy latency cases and 772 over 29 RTL packets at up to 40 ppm | 1,024 cycles | `make test-top`, `make accuracy ACC_KINDS=latency` |
| Frequency result | `RES_FREQ` within 16 LSB of the channel's offset in every offset case that meets the preamble limit, every bin of a seven-bin sweep and a case half a bin from a bin centre | 16 LSB | `make test-top` |
| Use case 1, ranging at 0 ppm | 1,907 of 2,000 within 0.3 ns (95.35%), model engine, full count (seeds 100,000 to 101,999); CIR bound worst 5.13 sigma over 1,957 packets | 95% | `make accuracy ACC_ENGINE=model ACC_KINDS=ranging` |
| Use case 1 at up to 40 ppm | 1,140 of 1,277 within 0.3 ns (89.27%), model engine, a partial count of 2,000 that was stopped; even with every remaining packet within 0.3 ns the figure would be at most 93.15%; 26 genuine packets raised `INCONSISTENT` | 95% | `make accuracy ACC_ENGINE=model ACC_PPM_MAX=40 ACC_KINDS=ranging` (**miss**) |
| Use case 2, noise only | 1,000 of 1,000 report no first path (100.00%), model engine, 0 ppm | 99% | `make accuracy ACC_ENGINE=model ACC_KINDS=noise,early` |
| Use case 2, early energy | 1,000 of 1,000 raise the consistency flag (100.00%), none of them by `PRE_NONE` alone, model engine, 0 ppm | 99% | `make accuracy ACC_ENGINE=model ACC_KINDS=noise,early` |
| Use case 3, interferer 20 dB above the signal | 971 of 1,010 within 0.3 ns (96.14%) at up to 40 ppm, model engine, seeds 500,000 to 501,009, a partial count of 2,000 stopped for time, no verdict | use case 1 at 3 dB more SNR | `make accuracy ACC_ENGINE=model ACC_PPM_MAX=40 ACC_KINDS=cw,sat` |
| Use case 3, 64-sample saturation bursts | 960 of 1,010 within 0.3 ns (95.05%) at up to 40 ppm, model engine, seeds 600,000 to 601,009, a partial count of 2,000 stopped for time, no verdict | use case 1 at 3 dB more SNR | `make accuracy ACC_ENGINE=model ACC_PPM_MAX=40 ACC_KINDS=cw,sat` |
| Notch suppression | at least 46.8 dB in 95% of 999 interferer packets (median 52.0 dB, within 6 dB of the floor of the measurement in 978), up to 40 ppm, model engine, same partial run | reported | `make accuracy ACC_ENGINE=model ACC_PPM_MAX=40 ACC_KINDS=cw,sat` |
| CIR taps against floating point | worst 4.71 sigma, rms 1.000 sigma over 900 packets at up to 40 ppm (model engine), and 4.01 sigma over 19 RTL packets at up to 40 ppm; bound 6 sigma | bound of `doc/accuracy.rst` | `make accuracy ACC_ENGINE=model ACC_PPM_MAX=40 ACC_KINDS=ranging` |
| Noise estimate on white noise | mean 0.7275 m against the expected 0.7216 m ± 0.0117, KS 0.0251, model engine | KS under 0.0617 | `make accuracy ACC_ENGINE=model ACC_KINDS=noise,early` |
| RTL at offsets | 30 packets at up to 40 ppm through the RTL, equal to the model in every result register and CIR word; 16 of 20 ranging packets within 0.3 ns, 10 of 10 early-energy packets flagged, `RES_FREQ` within 16 LSB in 30 of 30 | bit-exact | `make accuracy ACC_PPM_MAX=40 ACC_KINDS=ranging,early ACC_COUNTS=ranging=20,early=10` |
| Coverage | lines 992 of 1,093 (90.76%), branches 1,327 of 1,342 (98.88%), no exclusion, 40 of 40 cover points hit, over the unit testbenches, 98 directed cases and 48 random packets | 90% lines and branches, every cover point | `make coverage` |
| Proofs | 10 proved, 0 failed: polarity order (k-induction, depth 4), lane accumulator range (induction), return to idle for every unit and the packet controller; the combiner sums proved by name only | every property proved | `make formal` |
| Mutation check | 27 of 30 rows killed, m17 proved equivalent by `eqy`, m13 and m14 waived | every row killed or proved, at most two waived | `make mutants` |
| Reset from X, gate level | passes, 425 checks over 408 cycles: `o_sts_tready`, `o_pready`, `o_pslverr`, `o_irq` and `o_agc_hold` known after reset and 18 APB reads known and at their reset values, on the whole-block netlist of `make synth` (1,090,762 cells) from the revision before the fix of `cuwb_acq_qual`, which changes only that submodule; conversion 26 s at 0.9 GB, compile 48 s at 6.2 GB, run 37 s; a second run passed the same way | every control output known after reset | `make gls-reset` |
| One top-level case on a netlist | passes, 1,063 of 1,063 result and CIR words equal to the model (`los_l31_d4_seg1`, seed 1, 22,851 cycles) on the same netlist; 1,468 s in all at 3.3 GB peak, of which the eight unit libraries took 1,206 s (`cuwb_acq` 425 s at 3.3 GB) and the run 246 s; figures of the first run, a confirming run was stopped to free memory | passes | `make gls-top` |
| CI time | on 4 cores (`taskset -c 0-3`, clean clone, empty HOME, with layouts and synthesis running on the other four cores): lint and elab 17 s, test 676 s, coverage 105 s, formal 45 s, mutants 880 s, 1,723 s in all; the previous revision took 4,222 s on 2 cores | near 30 minutes on 8 cores, well inside 2 hours on 2 | `.ci/run` steps |

`make synth` synthesizes the whole block at full size with the OpenROAD flow
on ASAP7, from `syn/config.mk` and `syn/constraint.sdc`, and times the
netlist at the slow (WC) and fast (BC) corners. It uses the flow's
hierarchical synthesis with the eight units kept as modules
(`syn/keep_units.tcl`). Everything inside a unit is flattened, and ABC maps
each unit on its own. The netlist (`1_2_yosys.v` in the flow's results folder
under `SYN_WORK`) contains `cuwb_top`, which has no cells of its own, and one
module per unit named `cuwb_<unit>$cuwb_top.u_<unit>`. The flow's default of
keeping every module above 1,000 gates makes Yosys 0.69 crash in `opt_clean`,
and a flat run of the block did not finish technology mapping in 1 h 53 min.
The figures below come from the revision just before the fix of
`cuwb_acq_qual`, which changes only the scale search of that submodule. That
run of `make synth` took 1 h 20 min on the shared machine. Yosys
took 1 h 08 min at 3.4 GB peak, and timing took about 5 min per corner at
4.3 GB.

Slack is from the netlist before placement, with ideal clocks and no wires.
The figures of a unit are the worst over its register and macro endpoints,
whether the path starts in the unit, in another unit or at an input port of
the block. The worst hold slack at the output ports of the block is -21.6 ps
(WC) and -66.4 ps (BC), because before placement the launching flops have no
clock-tree delay while the port constraint carries 60 ps of it. Output hold
is therefore left to the layout, as is the negative hold at the inputs of the
register-file macros (`wdata_in`, `wen_in`) at the fast corner.

| Unit | Cells | Area (um2) | Flops | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) |
|---|---|---|---|---|---|---|---|
| cuwb_fe | 64,608 | 10,025 | 4,961 | 583.1 | 40.9 | 1,146.2 | -15.8 |
| cuwb_acq | 467,773 | 64,304 | 74,874 | 390.4 | 53.8 | 1,224.8 | 16.7 |
| cuwb_sfd | 47,768 | 8,773 | 6,553 | 615.7 | 53.8 | 1,022.4 | -1.2 |
| cuwb_sts_feed | 5,512 | 750 | 864 | 897.7 | 55.0 | 1,078.3 | 17.2 |
| cuwb_sts_corr | 210,202 | 26,106 | 27,443 | 1,008.2 | 53.8 | 1,407.4 | 16.7 |
| cuwb_seg_comb | 72,677 | 11,320 | 8,851 | 603.4 | 35.0 | 1,031.8 | -18.5 |
| cuwb_fp | 210,384 | 24,526 | 13,173 | 716.8 | 53.8 | 1,372.8 | 16.7 |
| cuwb_csr | 11,838 | 1,622 | 1,898 | 641.2 | 74.8 | 952.3 | 26.9 |
| cuwb_top | 1,090,762 | 147,426 | 138,617 | 390.4 | 35.0 | 952.3 | -18.5 |

The whole block meets setup at both corners. Its worst path at WC runs
inside the `cuwb_acq` correlator, from `u_corr.lane_req` to
`u_corr.drain_r`. The paths between units are those launched by a flop or
macro that enter a unit through one of its input pins (32,201 endpoints).
For each receiving unit the table below gives the worst of them, and every
one meets setup and hold at both corners. The worst setup path at WC runs
from `u_align.o_smp` in `cuwb_fe` to `u_nco.k_target_r` in `cuwb_acq`. The
worst hold path at BC runs from the CIR page register of `cuwb_csr`
(`u_regs.cir_page_r`) to the read enable of the CIR RAM of `cuwb_sfd`.

| Receiving unit | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) |
|---|---|---|---|---|
| cuwb_fe | 684.9 | 54.8 | 1,369.3 | 17.1 |
| cuwb_acq | 642.7 | 57.2 | 1,353.2 | 18.1 |
| cuwb_sfd | 917.0 | 57.7 | 1,472.1 | 14.1 |
| cuwb_sts_feed | 969.5 | 96.4 | 1,376.8 | 37.3 |
| cuwb_sts_corr | 1,008.2 | 59.9 | 1,407.4 | 19.3 |
| cuwb_seg_comb | 653.0 | 55.0 | 1,337.3 | 17.2 |
| cuwb_fp | 952.4 | 55.0 | 1,497.9 | 17.2 |
| cuwb_csr | 1,367.5 | 108.3 | 1,685.8 | 42.5 |

A unit can also be synthesized alone (`make synth SYN_DESIGN=cuwb_<unit>`),
flat and with its ports constrained like ports of the block. In these runs
setup is the worst over register and output endpoints, and hold is given at
register endpoints. Every unit shows about -22 ps (WC) and -66 ps (BC) of
hold at its output ports, for the reason given above. These runs are of the
previous revision. Of the RTL changes since, only the scale search of
`cuwb_acq_qual` reaches a netlist. `cuwb_acq` was also run before the unread
strongest-lag list of its peak drain and an unused port were removed and its
ratio checks were held in reset, which leaves its netlist unchanged because
synthesis had already dropped that list.

| Unit | Cells | Area (um2) | Flops | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) |
|---|---|---|---|---|---|---|---|
| cuwb_fe | 64,991 | 10,061 | 4,961 | 133.2 | 40.9 | 690.2 | -15.8 |
| cuwb_acq | 467,604 | 64,371 | 74,881 | 75.6 | 53.8 | 678.7 | 16.7 |
| cuwb_sfd | 47,973 | 8,786 | 6,553 | 242.1 | 53.8 | 761.3 | -1.5 |
| cuwb_sts_feed | 5,602 | 761 | 864 | 179.9 | 55.0 | 453.6 | 17.2 |
| cuwb_sts_corr | 206,550 | 25,707 | 27,443 | 757.8 | 53.8 | 1,015.7 | 16.7 |
| cuwb_seg_comb | 71,590 | 11,155 | 8,807 | 5.4 | 35.0 | 648.0 | -18.5 |
| cuwb_fp | 210,750 | 24,499 | 13,173 | 242.8 | 53.8 | 758.7 | 16.7 |
| cuwb_csr | 12,654 | 1,690 | 1,898 | 541.6 | 73.7 | 623.2 | 26.3 |
| sum of the units | 1,087,714 | 147,030 | 138,580 | | | | |

Every unit meets setup at both corners when synthesized alone. The tightest
are `cuwb_seg_comb` (5.4 ps, a term register of the combiner datapath) and
`cuwb_acq` (75.6 ps, a split product of the candidate ratio test).

Layout (`make pnr`) runs the stock flow on one unit or piece at a time from
`syn/config.mk` and `syn/constraint.sdc`, and slack at each corner comes from
the routed design with extracted parasitics. The table is printed by
`make pnr-report` over the runs of `make pnr PNR_UNITS=<unit or piece>`.

| Unit | Cells after synthesis | Area (um2) | Util | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | DRC | Unrouted nets |
|---|---|---|---|---|---|---|---|---|---|
| cuwb_sts_feed | 5,602 | 829 | 0.44 | 180.1 | 14.3 | 506.8 | 13.1 | 0 | 0 |
| cuwb_sts_corr at LANES 4 | 27,797 | 3,681 | 0.42 | 435.4 | 46.4 | 943.4 | 12.2 | 0 | 0 |
| cuwb_fp at SPAN 32 BINS 16 | 39,026 | 5,039 | 0.42 | 17.2 | 44.9 | 772.7 | 12.9 | 0 | 0 |
| cuwb_acq_nco | 18,485 | 2,548 | 0.42 | 20.9 | 37.7 | 540.8 | 10.1 | 0 | 0 |
| cuwb_acq_peak | 14,468 | 1,977 | 0.42 | 265.7 | 46.9 | 876.6 | 23.4 | 0 | 0 |
| cuwb_acq_dot at COUNT 2 | 8,140 | 1,113 | 0.43 | 599.9 | 38.1 | 1,187.5 | 20.2 | 0 | 0 |
| cuwb_acq_fold at BANKS 4 SYMBOL_MAX 16 | 8,426 | 1,199 | 0.43 | 303.8 | 32.9 | 863.6 | 17.6 | 0 | 0 |
| cuwb_acq_qual | 6,255 | 918 | 0.42 | 697.1 | 12.2 | 1,079.9 | 10.6 | 0 | 0 |
| cuwb_acq_corr at LANES 4 | 5,647 | 814 | 0.45 | 193.2 | 12.0 | 515.4 | 16.5 | 0 | 0 |
| cuwb_acq_pow | 3,540 | 633 | 0.44 | 720.7 | 18.3 | 1,088.0 | 8.9 | 0 | 0 |
| cuwb_acq_strong at COUNT 2 | 3,102 | 481 | 0.45 | 358.2 | 5.4 | 587.1 | 12.3 | 0 | 0 |
| cuwb_acq_ctl | 1,597 | 289 | 0.49 | 662.0 | 5.5 | 728.5 | 11.7 | 0 | 0 |
| sum of the nine pieces of cuwb_acq | 69,660 | 9,972 | | | | | | | |
| cuwb_seg_comb_strong | 14,170 | 2,015 | 0.42 | 861.5 | 62.6 | 1,156.2 | 20.6 | 0 | 0 |
| cuwb_fe_align | 1,602 | 274 | 0.47 | 990.3 | 4.3 | 1,211.2 | 11.8 | 0 | 0 |
| cuwb_fe_nco | 2,977 | 374 | 0.42 | 995.8 | 9.9 | 1,221.5 | 19.9 | 0 | 0 |
| cuwb_fe_blank_dc | 2,374 | 307 | 0.43 | 725.6 | **-0.8** | 1,229.0 | 10.6 | 0 | 0 |

Every row has every net routed and no router DRC violation, and every row
but `cuwb_fe_blank_dc` has positive slack at both corners. `cuwb_sts_feed` was laid out whole, and `cuwb_sts_corr` and
`cuwb_fp` at their layout sizes, all three on RTL that this revision leaves
unchanged (`cuwb_sts_feed` and `cuwb_sts_corr` on earlier revisions).
`cuwb_csr` stopped in clock-tree synthesis in both attempts, and `cuwb_sfd`
did not finish in two attempts (see the known issues).

Units past 40,000 cells are laid out at reduced sizes, which are parameters
of each unit's top module set by `PNR_PARAMS_<unit>` in `syn/config.mk`.
`make pnr` applies them, and `make synth SYN_DESIGN=<unit> SYN_REDUCED=1`
synthesizes a unit at the same sizes. At the slow corner, before placement,
with the size parameters (on the previous revision, whose RTL of these units
differs only in the scale search of `cuwb_acq_qual`):

| Unit | Layout sizes (full size) | Cells | Area (um2) | Flops | Worst setup slack (ps) |
|---|---|---|---|---|---|
| cuwb_acq | LANES 4 (64), SYMBOL_MAX 16 (1,024), STRONG 2 (8) | 65,784 | 8,880 | 7,890 | 63.4 |
| cuwb_sts_corr | LANES 4 (32) | 27,797 | 3,548 | 3,993 | 857.8 |
| cuwb_fp | SPAN 32 (256), BINS 16 (64) | 35,713 | 4,295 | 2,890 | 256.4 |

`cuwb_acq` stays above the 60,000 cells that take 18 GB to route here,
because the rest of it is fixed-width arithmetic that no size reaches (the
alias products and angles, the two ratio tests, the qualification, the power
and the inner product). `cuwb_fe` and `cuwb_seg_comb` have no layout sizes
for the same reason. These three units are laid out as pieces instead, each
piece one of their submodules with the parameters that its parent passes to
it (`PNR_PIECES` in `syn/config.mk`, Layout pieces in `doc/architecture.rst`
and `doc/units/acq.rst`). The pieces leave out the wires between them, so a
path from one piece to another is timed only against the port delays of the
constraints, and no layout contains one of these units whole.

All nine pieces of `cuwb_acq` are laid out at the layout sizes of the unit,
on the RTL of this revision, and only the five cells of `cuwb_acq` itself
(the flop `pass_qual_r` and four gates) are in no layout. The tightest piece
is `cuwb_acq_nco` (20.9 ps at WC, from the port `i_bin_step`, where the input
delay of the constraints takes most of the cycle). Of the eleven pieces of
`cuwb_fe` and `cuwb_seg_comb`, four were laid out on this revision.
`cuwb_seg_comb_strong`, `cuwb_fe_align` and `cuwb_fe_nco` meet every check, and
`cuwb_fe_blank_dc` routes clean but misses hold by 0.8 ps at WC. The others
are in the known issues.

## Known issues

One list of what fails, what misses its target and what is not built yet.
Each line names the reason. A failing top-level case is listed as
``- Test case `name`: reason``, and `make test-top` then reports it without
failing.

- Test case `los_l31_d4_ppm_p3_sfd_timeout_seed31029`:
  `los_l31_d4_ppm_p3_sfd_timeout` with case seed 31029. The 32-symbol
  packet after the decoy is not matched, and the receive window ends with
  RX_TIMEOUT and no result. The RTL and the model agree. With the previous
  SFD rule the packet was confirmed in a wrong bin (`RES_FREQ` 8,878 against
  403) and reported `PRE_NONE` and `INCONSISTENT`. The likely cause, not
  traced, is the new SFD run at the large step of the estimate command,
  which leaves too few preamble symbols to settle the reference. The
  preamble is shorter than the preamble limit of the interface specification
  for a sweep.
- Test case `los_l31_d4_ppm_p3_sfd_timeout_seed31041`: the same case with
  case seed 31041 fails the same way.
- Test case `mp_l127_d4_cw20_nbi_off`: with the notch off, the interferer
  20 dB above the signal dominates the despread symbols, whose phase swings
  from symbol to symbol. The SFD search ends by preamble loss, no second
  confirmation follows, and the receive window ends with RX_TIMEOUT, where
  the case expects a result with `NO_FP` and `INCONSISTENT`. The RTL and the
  model agree. The rule before matched on such symbols because it judged
  every window against its own magnitude.
- Test case `mp_l127_d4_ppm_m40_psr64_rx_timeout_seed31005`:
  `mp_l127_d4_ppm_m40_psr64_rx_timeout` with case seed 31005. The packet
  after the RX timeout reads `RES_FREQ` -5,309 against a true offset of
  -5,368.7 (60 LSB off, limit 16) and ends with `NO_FP` and `INCONSISTENT`.
  The RTL and the model agree. Copies with only the seed changed end
  without a first path with 3 of the case seeds 31001 to 31015, one of them
  with `RES_FREQ` in a wrong bin (3,228), like the offset misses of use
  case 1 below.
- A preamble whose only qualified blocks hold SFD symbols gives no preamble
  first path. Such a packet reports `PRE_NONE`, its STS window is placed by
  the peak tap, and a multipath packet can then report `INCONSISTENT`, as
  `mp_l31_d4_abort_done` (32-symbol preamble) does and expects. The reference
  block of the qualification can itself hold SFD symbols.
- With an SFD shorter than 6 symbols and a code of 64 or more elements, the
  pass of the block just before the SFD can complete after the match and is
  not used (design review 33), about 15% of SFD positions at length 127 and
  spread 4. `mp_l127_d1_tern_i9_sfd4_fallback` shows the fallback to the
  block before, and `mp_l127_d1_tern_i9_sfd4_pre_none` and
  `mp_l127_d4_tern_i9_sfd5_pre_none` show `PRE_NONE` and `INCONSISTENT`
  when that late block was the only one.
- Use case 1 at up to 40 ppm misses its target after two attempts:
  1,140 of 1,277 packets within 0.3 ns (89.27%, model engine, a stopped
  partial count that cannot reach 95% at 2,000). Of the 137 misses, 84 lie
  between 0.3 and 1 ns, 6 lie further off and 47 end without a first path
  or a result. Those follow an SFD match on a wrong symbol or end with no
  match at all, which the carrier loop item below and the SFD matcher items
  explain. Only 30 offset packets
  have run through the RTL engine, all bit-exact with the model.
- Use case 3 at up to 40 ppm has a partial count of about half of 2,000
  packets of each kind on this revision (96.14% with the interferer, 95.05%
  with saturation bursts), with no verdict. Saturation sits on the target,
  so the full count could fall on either side. The largest miss classes are
  packets without a result (11 and 18) and `NO_FP` after an SFD match on a
  wrong symbol (13 and 10). The notch figure is limited by the floor of the
  measurement rather than by the notch.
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
- The SFD decision guards against faded preamble windows through the -1
  elements of the pattern and, more weakly, its zero elements. A pattern
  with one or two -1 elements is matched inside a faded preamble at low SNR,
  and one without -1 or zero elements is not protected (design review 37,
  SFD chapter).
- The 64-symbol SFD example of the SFD chapter (`SFD_THR` 224, `REF_SHIFT`
  3) finds its aligned window in 99.6% of packets from 15 dB per symbol
  (89.0% at 10 dB) and tolerates about 0.5 degree per symbol, so it cannot
  be used at the lowest SNR of the requirements (design review 38,
  `dv/accuracy/acc_sfd_study.py --study long`).
- At the lowest SNR of the requirements (3 dB per symbol) the SFD decision
  passes noise windows after a preamble at a rate that depends on the
  pattern, from 5.6e-3 per window for an 8-symbol pattern with two zero
  elements to 2.8e-2 for `0 +1 0 -1 +1 0 0 -1`. The preamble-loss exit ends
  the search about 16 to 19 symbols after the preamble, so 8% to 40% of
  decoys match at that SNR (SFD chapter, floating-point Monte Carlo).
- A 3 to 1 slip fade at 40 ppm costs the SFD decision more than the rule it
  replaced (67.1% of aligned windows found at 5.9 dB against 89.1%), and a
  rotation of 5.6 degrees per symbol that the loop has not removed ends
  some searches by preamble loss at 3 dB. Use case 1 at 40 ppm has not been
  run with this rule (`make accuracy ACC_PPM_MAX=40`). A reference that
  predicts its phase from the step between symbols was proposed and is not
  built.
- A confirmation on noise still ends in an SFD match on noise in about 2% of
  searches (floating-point Monte Carlo, SFD chapter). No top-level case
  confirms on noise alone.
- The edge-tap rule of the first-path interpolation uses the curvature (223)
  of the raised-cosine pulse of roll-off 0.8, so another pulse needs another
  constant.
- Most directed top-level cases use ±1 m-sequence codes. Four use ternary
  codes of the standard (length 31 index 3, length 127 index 9), which were
  copied from public implementations that agree with each other rather than
  read from the standard's table. The built ternary codes of lengths 52, 91
  and 124 reach the block only in the random packets.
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
  (26 bits) and the sample-index adds of `cuwb_sfd` (25 bits). The peak
  search of `cuwb_acq_peak` compares 39-bit powers in one stage, and `cuwb_fp` compares nine kept block ends of 26 bits
  with the RMARKER in one stage at the SFD match.
- The layout of `cuwb_csr` stops in clock-tree synthesis after two attempts:
  inputs captured straight into result flops need more hold buffers than the
  flow allows, and the worst hold slack left is -11.7 ps. `cuwb_sfd` did not
  finish in two attempts. The second, on an earlier revision, was stopped
  in detailed routing at 40% of its first iteration after 55 minutes (1,277
  violations open, 9.7 GB) to free the machine.
- `cuwb_fe` and `cuwb_seg_comb` are laid out only in part, on a first
  attempt. `cuwb_fe_blank_dc` misses hold by 0.8 ps at WC after routing.
  `cuwb_fe_nbi_det` (29,177 cells) was stopped in the second pass of
  detailed routing with 3,789 violations open, and `cuwb_fe_nbi_cancel`
  (22,787 cells) early in the same pass with 3,701, both to free memory and
  lanes for other layouts. Both had positive setup and hold slack at the
  global-route estimate. `cuwb_fe_delay` failed in floorplan because the
  macro placer found no tiling for its six register-file macros at 40%
  utilization. At 20% (set in `syn/config.mk`) it fails hold in clock-tree
  synthesis (-167.6 ps at the macro `wdata_in` pins, -87.9 ps after repair
  stopped at the buffer limit), because its input ports drive the macro
  pins directly, as in `cuwb_csr`. Registering the write port would fix it
  and is not done. The layouts of `cuwb_fe_derot`, `cuwb_seg_comb_rel`,
  `cuwb_seg_comb_csa` and `cuwb_seg_comb_cordic` had not finished when this
  revision landed. No piece holds 51,887 of the 89,411 cells of a
  hierarchical synthesis of `cuwb_seg_comb`, because its eight
  partial-product blocks have no clock port and the configuration takes one
  set of parameters per module name (Layout pieces in `doc/architecture.rst`).
- The layout pieces of `cuwb_acq`, `cuwb_fe` and `cuwb_seg_comb` leave out
  the wires between pieces and the cells of each unit's own module, so no
  layout shows one of these units meeting timing whole. The whole-block
  synthesis times the paths between units and pieces only before placement.
- The layout checks may not see the port clock latency of
  `syn/constraint.sdc`. From clock-tree synthesis on, the flow propagates
  the clocks, and `syn/pnr_check.tcl` reads the constraints the flow writes
  (`6_final.sdc`), which appear to time the ports without the 60/140 ps
  latency of the virtual port clock. Re-timed against
  `syn/constraint.sdc`, `cuwb_fe_align` and `cuwb_seg_comb_strong` stay
  clean and `cuwb_fe_blank_dc` also misses BC hold by 0.9 ps at
  `o_s0_im[10]`. The other rows have not been re-timed this way.
- Release 1.0 is not declared. `make pnr` does not pass for `cuwb_csr`,
  `cuwb_sfd` and most pieces of `cuwb_fe` and `cuwb_seg_comb`, the SFD
  matches on noise after a false preamble detection in a fifth of the seeds
  of that corner case (the three SFD timeout cases above), a few register
  features have no top-level test (below), and use case 1 at 40 ppm misses
  its target.
- `make gls-top` runs one case, `los_l31_d4_seg1` with seed 1, and one
  fault has been planted at gate level: the D input of bit 3 of the
  first-path power register of `cuwb_csr` inverted in a copy of the netlist.
  That flop then toggles instead of holding. Every APB transfer takes two
  cycles, so the flop was read in the same phase in this case and in six
  other directed cases (run on the `cuwb_csr` unit netlist with the RTL of
  the other units), and none of them caught it. The testbench now reads the
  result block a second time after one idle cycle, and with the fault
  `make gls-top` fails on register 0x110.
- With `GLS_UNITS=1` the gate-level targets have not run on all eight unit
  netlists of this revision, because the synthesis of `cuwb_acq` alone was
  stopped to free memory for the layouts. Only the whole-block netlist has
  run through both targets.
- Icarus gives a wrong `$isunknown` on a concatenation, so the gate-level
  testbenches test for X with a reduction XOR.
- The interferer-detected cover point of `make coverage` is read from the
  model's notch trace on the same stimulus, not from `RES_NBI`.
- `cuwb_acq_vangle` repeats the sequential angle CORDIC of
  `cuwb_fe_nbi_cordic` behind its own input scaling. One module should serve
  both.
- `scripts/mutants.py` now draws with simpler rules than the ones that drew
  the 30 rows of `dv/mutants.csv`, so a new draw from the same seed does not
  reproduce those rows. Later draws only add rows.
- Mutation row m11 (the flush reset of the imaginary low total of the SFD
  reference) needs two SFD searches and a weak reference, so its case
  `los_l31_d4_sfd_timeout_weak_ref` runs at an ADC level of 2 LSB. The kill
  also rests on the random start value of that flop, which the case seed
  draws: in a replay on the model, 1,023 of 1,024 start values change the
  result.
- `.ci/run` has not been timed on 8 cores of an idle machine, nor on 2 cores
  on this revision. On 4 cores it took 1,723 s. On 2 cores the previous
  revision took 4,222 s, inside the two-hour limit, with the test step
  (1,764 s) and the mutants (1,963 s) taking most of it. This revision adds
  13 directed cases to the test step.
- The acquisition unit testbench does not catch mutant m08 (the snapshot of
  the qualification sum taken in every cycle but the pass start), so its row
  runs the top-level case `los_l31_d4_seg1`, which does.
- These features have no top-level test: the latch of `SYSTIME_HI` and the
  wrap of the system time (2^25 cycles before bits 39:32 change), the
  saturation of `CNT_FALSE_DET` and `CNT_SFD_TO` (65,535 events), the
  saturation of the net slip (about 1.5 million cycles at 40 ppm) and the
  wrap of the chip index at 2^24. The noise estimate on white noise is
  measured on the model only. The verification chapter (Features at the top
  level) maps every other feature to its cases.
