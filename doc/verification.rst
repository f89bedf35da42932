Verification
============

The design is checked against one transaction-level fixed-point model in C++
(``dv/model``), written from this specification without reading the RTL. The
testbenches call it through DPI-C and compare every result register and every
CIR word bit for bit. A NumPy channel model (``dv/chan``) generates the
packets from fixed seeds at test time and gives the truth against which the
first-path time is judged. Accuracy targets are held against that truth
(``doc/accuracy.rst``).

Testbenches
-----------

All testbenches are plain SystemVerilog classes run in Verilator 5.052 with
``--timing`` and ``--assert``, every register started from a random value
(``+verilator+rand+reset+2``) and fixed seeds. A failed check prints a
``MISMATCH`` line with the case, seed, cycle, expected and got values. A run
with no check, a failed assertion or a cycle watchdog fails. Every run ends
with ``N passed, N failed``.

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Testbench
     - Target
     - Scope
   * - Top level
     - ``make test-top``
     - ADC, AXI4-Stream and APB agents, scoreboard against the model, the truth and the latency limit. One packet or a sequence of packets per case file in ``dv/tests/cases``, and constrained-random packets drawn from fixed seeds.
   * - ``cuwb_acq``
     - ``make test-unit-acq``
     - every block CIR lag with its cycle, detection, confirmation, qualification, block starts, SFD timeout, abort, re-arm and reset in traffic
   * - ``cuwb_sts_corr``
     - ``make test-unit-sts_corr``
     - every tap of every handed bank, hand-off timing, both window parities, overlapping segments, drops and inserts, an insert inside a segment's first pulse, the pulse energy and the blanked-sample counts in every cycle, with blanking drawn in runs, locked to the pulse phase and on every chip, next to inserts of both parities, cleared by reset, arm and abort, up to its largest value over four segments of 131,072 chips
   * - ``cuwb_fp``
     - ``make test-unit-fp``
     - every result field and its cycle, the preamble first path fixed at the SFD match, first path on tap 0 and tap 255, the edge-tap rule at its limit on tap 0 and at its clamp on both edge taps, both edge taps with an ``EDGE_CURV`` of 189, a weak path ahead of the peak, noise only, the STS power per pulse against the preamble's on both sides of ``CONS_PRE`` and within 0.1 octave of it, with both combining modes, random preamble codes, a pass count restarted by an SFD timeout, and the coherence test decided both ways by one step of ``LG`` from its limit, with the other energies on the opposite side, and the blanking test at its limit for ``S * Np`` from 64 to 65,536 on every pulse phase, with the first-path elements and with only a phase away from them above it
   * - Register header
     - part of ``make test-top``
     - ``sw/cuwb_regs.h`` against the register map and against values read back through APB

The unit testbenches model the neighbouring units from their chapters
(pulse delivery for ``cuwb_sts_corr``, symbol timing for ``cuwb_acq``) and take
every data value from the model's unit entry points.

Top-level cases
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Cases
   * - Clean channels
     - line of sight and multipath, one to four segments with gaps up to the largest ``STS_GAP`` (1,048,568 chips), L and D of 31/4, 31/16, 32/2, 63/2, 63/8, 64/8, 127/1, 127/2 and 127/4 (symbols of 64 to 512 chips), SFD lengths 4 to 64, polarity stream stalled up to 80% of cycles
   * - Peak position
     - confirmed peak lag near 0 and near N - 1 with the first path 20 to 30 ns ahead, an STS window that starts 440 samples ahead of the STS offset
   * - Resets
     - reset in acquisition, SFD search, each segment and the result, with an APB access and a beat offered in the first cycle after reset, FLUSH required before START while the key unit still offers old words, a reset of one cycle in an idle block after DONE and in segment 0, APB transfers held across a reset of 2 to 5 cycles
   * - Aborts
     - ABORT in every phase, in the cycles around confirmation, match and result, START with ABORT in one write
   * - Stream errors
     - underrun in mid-segment, early and late TLAST, stale beats after a timeout and an abort, extra beats after the last needed word, ADC gap, each followed by a packet whose polarities must match exactly, a packet of 32 words right after one of 64 words
   * - Acquisition errors
     - SFD timeout after a false preamble detection followed by a good packet in the same receive window, a decoy preamble without SFD whose search ends by preamble loss well before ``SFD_TIMEOUT``, receive timeout in the acquisition and in the SFD search
   * - Hostile input
     - an interferer 20 dB above the signal at the first-path SNR of use case 3, an interferer switched on at the first STS chip that the notch takes up inside the segment while the held gain lets it clip, the same interferer with the notch disabled (``NBI_EN`` 0) and with a raised detection threshold and a slower weight step (``NBI_THR``, ``NBI_MU``), one 64-sample saturating burst in every segment of a four-segment packet, a DC offset at the ADC, energy 20 ns ahead of the first path that repeats the preamble and SFD but not the STS, the same at twice the amplitude of a line-of-sight path 29.2 samples behind it, and a packet whose STS pulses do not follow the key unit's words
   * - Registers
     - every field written and read back, reset values, byte strobes, PSLVERR cases, EVENTS cleared in the cycle of a new event, IRQ_EN against ``o_irq``, every configuration check, address bits 1:0 ignored, configuration written during a packet, CIR window while busy, an AGC gain code that changes before and after confirmation

The offset cases (``*_ppm_*``) give the channel a common carrier and
sample-clock offset and run the frequency sweep, the estimate, the alias
check and the carrier loop. The offset lies in each of the seven bins of a
sweep in turn, with the preamble starting inside the first block of its bin.
Two cases run four segments of 131,072 chips at +40 and -40 ppm, so that the
aligner inserts or drops about 45 samples ahead of every stream consumer.
Further cases cover the minimum preamble at 40 ppm, a 64-symbol preamble that
ends before the sweep reaches its bin (a receive timeout, then the full
packet), the aligner fraction in the timestamp at +20 and -20 ppm, two
near-equal paths 7 taps apart, the 64-symbol SFD on and off a block boundary,
a 4-symbol SFD and an SFD timeout that restarts the sweep.
``los_l31_d4_decoy_pre_loss`` sends a 64-symbol decoy preamble without SFD
and 6,000 chips of noise ahead of the packet, with ``SFD_TIMEOUT`` 400. The
search on the decoy must end by preamble loss (``expect_pre_loss`` 1), in
time for the packet, which must be received within 0.3 ns. With
``LOSS_COUNT`` 0 the model driver keeps searching on the grid of the decoy
until the receive window ends, and the packet is lost. Later cases put
the offset half a bin from the nearest bin centre, run a noise-only sweep
that must not confirm, place a strong preamble 1.8 turns per block from its
bin, follow a decoy preamble without an SFD by noise, and take the preamble
first path from a pass that ends just before the SFD or leave out one still
running at the match. Where the preamble
meets the limit of the interface specification, the scoreboard also checks
``RES_FREQ`` against the channel's offset within the tolerance given there.

Two cases send a raised-cosine pulse of roll-off 0.5 instead of 0.8, with
``EDGE_CURV`` set to 189 as ``dv/chan/pulse_curvature.py`` computes it from
that pulse, and place the first path on tap 0
(``los_l31_d4_roll05_win_first``) and on tap 255
(``los_l31_d4_roll05_win_last``). On these two packets the model driver
places the first path 0.07 ns from the truth with the reset value 223 and
0.02 ns with 189. A roll-off of 0.3 does not suit these cases, because at the
reset ``PEAK_FRAC`` the preamble search takes a sidelobe of that pulse three
taps ahead of the path as the first path.

Three cases take the short-SFD limit of the preamble first path. Each SFD
starts exactly at the end of a block, and the confirmed lag ``q`` is 59. The
result of that block's pass is ready after the last lag of the pass (the
table of pass timing in the acquisition chapter), the accumulation (12
cycles) and the evaluation (37 cycles). The match comes
``(K-1)*L*D + D*(L-1) + 58 + q/2`` cycles after the block boundary, so the
result is late and must not be used.

.. list-table::
   :header-rows: 1

   * - Case
     - L, D, K
     - Preamble
     - Result ready (cycles)
     - Match (cycles)
     - Preamble first path
   * - ``mp_l127_d1_tern_i9_sfd4_fallback``
     - 127, 1, 4
     - 48 symbols
     - 819
     - 594
     - from the block before, consistent
   * - ``mp_l127_d1_tern_i9_sfd4_pre_none``
     - 127, 1, 4
     - 40 symbols
     - 819
     - 594
     - ``PRE_NONE``, INCONSISTENT expected
   * - ``mp_l127_d4_tern_i9_sfd5_pre_none``
     - 127, 4, 5
     - 40 symbols
     - 2,718
     - 2,623
     - ``PRE_NONE``, INCONSISTENT expected

With a 40-symbol preamble the late pass is the reference block and the only
pass. No result is eligible, ``PRE_NONE`` is set and the STS window is placed
by the peak, 22 taps (D 1) or 29 taps (D 4) behind the first path, which that
pass had found. The two cases at D 1 share the channel seed and differ only in
the preamble length.

Two line-of-sight cases hold the consistency flag to the STS power per pulse.
Both use the length-31 code of index 1 of IEEE 802.15.4 spread by 3 chips,
an 8-symbol SFD, one STS segment of 1,024 pulses and ADC levels given outright
(``pulse_peak_lsb``, ``noise_lsb``).
``los_l31_d3_spoof_early_p6`` adds a copy 29.2 samples ahead of a 48 LSB path
at twice its amplitude, with the preamble and SFD of the packet and STS
polarities of its own, at a noise of 0.34 LSB. ``los_l31_d3_sts_nokey`` sends
a 39 LSB path at a noise of 1.7 LSB whose STS pulses all take polarities apart
from the key unit's words. In both the residue in the STS CIR lies within
``CONS_TAPS`` of ``WIN_PRE`` and passes ``CONS_POW``, so only the power per
pulse against the preamble raises INCONSISTENT. The seed of each is the first
from 3118 up at which the model sets the flag through that condition alone,
3119 and 3121.

Three cases hold the flag to the coherence test, each with a copy of the
preamble and SFD 18 ns ahead of a line-of-sight path of code length 127,
spread 4, 6 dB under it, and STS pulses of their own raised so that the
residue reaches the level that the copy predicts (``early_sts_db``).
``los_l127_d4_spoof_boost_seg1`` has one segment and 30.1 dB,
``los_l127_d4_spoof_boost_seg4`` and ``los_l127_d4_spoof_boost_seg4_noncoh``
four segments and 36.1 dB, the second of them reporting the non-coherent
sum. Their seeds were chosen so that the rules without the coherence test
report a consistent first path about 18 ns early (``RES_FLAGS`` 0x101, 0xF01
and 0x109), and only the coherence test raises INCONSISTENT.

Random packets
--------------

The packet class ``tb_packet`` (``dv/tb/cuwb_tb_packet.svh``) holds, as
``rand`` fields, everything that firmware, the key unit and the channel can
vary. One ``randomize()`` call draws a whole packet. ``post_randomize`` then
fills the preamble code and the SFD pattern and turns the drawn action into a
step. The testbench binary run with ``+draw=<file> +seed=<n>`` writes the
packet as a case file, the channel model renders it, and the testbench runs it
like a directed case. The constraint solver behind ``randomize()`` is ``z3``,
and a run without it fails. Left to itself the solver returns values from a
few corners of the allowed space, so ``pre_randomize`` draws the weights and
a soft target for every field from the seed, and the hard constraints move a
target only where it breaks one of them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Fields
     - Range
   * - ``CODE_LEN``, ``SPREAD``
     - 31 to 127 elements, ``CODE_LEN * SPREAD`` of 64 to 512 chips
   * - preamble code
     - ternary with ideal periodic autocorrelation in three draws of four (lengths 31, 52, 91 and 124), otherwise random ±1
   * - preamble length, SFD
     - 32 to 64 symbols, ``SFD_LEN`` 4 to 64 with a random ternary pattern, ``SFD_THR`` 64 to 192, ``SFD_TIMEOUT`` 16 to 400
   * - STS
     - 1 to 4 segments of 16 to 256 units of 512 chips, gap of 0 to 1,048,568 chips in steps of 8, ``STS_OFFSET`` 0 to 2,048, ``WIN_PRE`` 0 to 96
   * - detection and first path
     - ``DET_FACTOR``, ``LAG_TOL``, ``DC_SHIFT``, ``BLANK_HOLD``, ``NOISE_FACTOR``, ``PEAK_FRAC``, ``QUANTILE``, ``RUN_LEN``, ``CONS_TAPS``, ``CONS_POW`` and ``REL_FRAC`` around their reset values
   * - channel
     - line of sight or multipath, SNR of -4 to 25 dB (at least 8 dB in four packets of five), first path up to 12 dB below the peak, a continuous-wave interferer in one packet of five, ADC peak level of 64 to 192 so that the larger pulses clip
   * - offsets
     - carrier and sample-clock offset up to 40 ppm in three packets of ten, either within half a turn per block of ``NCO_START`` with a short preamble or swept over half-turn bins with the preamble of the interface limits, 0 ppm in the others
   * - timing
     - polarity source stalled in 0 to 80% of cycles, 0 to 4 idle APB cycles between accesses
   * - action ahead of the checked packet
     - none, ABORT (with or without FLUSH), reset (with FLUSH before or with START), FLUSH or START while busy, early or late TLAST, underrun, ADC gap, at a phase, a segment or a few cycles around confirmation, match or DONE

The ternary codes are built from perfect sequences. The length-31 code is
code index 1 of the length-31 ternary codes of IEEE Std 802.15.4-2011, clause
14.2.5.1 (SHR preamble). The product of perfect sequences of coprime lengths
is perfect, so 52, 91 and 124 are built from the perfect sequences of length 4
(``+++-``), 7, 13 and 31. A cyclic shift, a decimation by a unit and a sign
change are drawn on top. Every drawn ternary code is checked for ideal
periodic autocorrelation before it is written. Most directed cases keep
m-sequence codes. ``mp_l31_d4_tern_i3`` and the short-SFD cases use code
index 3 of length 31 and code index 9 of length 127 of the same clause, read
from ``dv/tests/fixtures`` through the ``code_file`` key of the channel model.
These two codes were copied from public implementations of the standard that
agree with each other, not read from the standard's own table, and each has
ideal periodic autocorrelation.

The checked packet may end in any way. The model decides the expected events,
status and result registers, and the CIR memories are compared word for word
whenever the packet raised DONE. Actions need a packet that the model
completes, so they are drawn only with an SNR of at least 8 dB and a ternary
code, and they are left out, with a line in the log, when the model finds no
result.

``make test-top`` runs the packets of seeds 1 to 24 (``rand_1`` to
``rand_24``). ``TB_RAND_COUNT`` and ``TB_RAND_FIRST`` select other seeds
outside CI, for example ``make test-top TB_RAND_COUNT=500 TB_RAND_FIRST=1000``.
The draw depends on the solver, so a failing seed is kept as a directed case
file (``dv/tests/cases/rnd_<seed>.txt``) rather than by its number.

``make test-rand`` runs the random packets of the same range without the
directed cases, into ``build/tb/soak`` (``<BUILD>/tb/soak`` when ``BUILD``
is set), and also counts the packets drawn with an offset
(``make test-rand TB_RAND_FIRST=25 TB_RAND_COUNT=376``).

Case seeds
----------

``make test-seeds`` runs directed cases again with other case seeds, outside
CI. Each case named in ``TB_SEED_CASES`` runs ``TB_SEED_COUNT`` times from
seed ``TB_SEED_FIRST`` on, as a copy of its case file in which only the seed
line changes, into ``build/tb/seeds/<case>_seed<N>``. The seed draws the
channel, the noise, the packet start, the testbench agents and the initial
state. The target prints a pass or fail line per seed and the totals, and
fails when any seed fails. A failing seed is copied to
``dv/tests/cases/<case>_seed<N>.txt``, so ``make test-top`` runs it from then
on.

.. code-block:: text

   make test-seeds TB_SEED_CASES="los_l31_d4_sfd_timeout" TB_SEED_FIRST=31001 TB_SEED_COUNT=50

The three SFD timeout cases and ``los_l31_d4_decoy_pre_loss`` ran with 50
case seeds each on the SFD rule with the new run at 1/32 turn per symbol,
before the merge of the shared angle CORDIC and conjugate-product modules
(``make test-seeds TB_JOBS=2
TB_SEED_CASES="los_l31_d4_sfd_timeout los_l31_d4_ppm_p3_sfd_timeout
los_l31_d4_decoy_sfd_timeout200 los_l31_d4_decoy_pre_loss"
TB_SEED_FIRST=31001 TB_SEED_COUNT=50``). No run differed from the model. Of
the 150 runs with a counter step, the first search ended by preamble loss in
118 and by the SFD timeout in 30, and in 2 the model found no result.

.. list-table::
   :header-rows: 1
   :widths: 36 16 48

   * - Case
     - Seeds 31001 to 31050
     - Failing seeds
   * - ``los_l31_d4_sfd_timeout``
     - 50 passed
     - none
   * - ``los_l31_d4_ppm_p3_sfd_timeout``
     - 48 passed
     - 31029 and 31041, kept as case files. In the search on the packet after the decoy's timeout, the frequency step of the estimate starts a new run at symbol 12, and no window matches before the SFD timeout at symbol 32, so the packet ends at the receive timeout.
   * - ``los_l31_d4_decoy_sfd_timeout200``
     - 50 passed
     - none
   * - ``los_l31_d4_decoy_pre_loss``
     - 50 passed
     - none

Two earlier versions of the rule ran the same seeds. The first, without the
settled reference, the step floor, the new run and the clip, passed 148 of
the 150 runs of the three SFD timeout cases. Seeds 31029 and 31041 of
``los_l31_d4_ppm_p3_sfd_timeout`` failed there because the packet was
confirmed too late for a qualified pass or a settled frequency ahead of the
SFD (``RES_FREQ`` 8,878 and 17,331 against 403), so it reported ``PRE_NONE``
and ``INCONSISTENT`` and a first path 31.7 ns and 14.8 ns early. The second
started a new run at a step of 1/64 turn per symbol, and 12 of the 50 seeds
of that case then ended without a match. They are kept as case files and
passed in the later run.

Features at the top level
-------------------------

The table gives, for each feature of the block, the top-level tests that
exercise it and what they are checked against. "Every case" means every
directed case and random packet of ``make test-top``. Each compares the
events, the result registers and both counters of its checked packet with
the model, and every CIR word after DONE. The packets of ``make accuracy-ci``
run through the same testbench.

.. list-table::
   :header-rows: 1
   :widths: 28 40 32

   * - Feature
     - Top-level tests
     - Checked against
   * - Saturation blanking, ``BLANK_HOLD``, blanked samples per segment
     - ``mp_l127_d1_sat_seg4`` (one burst in each of four segments), random packets (``BLANK_HOLD`` drawn)
     - model (``RES_BLANK0`` to 3), truth
   * - DC removal, ``DC_SHIFT``
     - ``los_l31_d4_dc_offset`` (20 and -14 LSB on I and Q), random packets (``DC_SHIFT`` drawn)
     - model, truth
   * - NCO derotation, ``NCO_START``
     - offset cases, ``los_l31_d4_ppm_p20_ts_frac`` and ``los_l31_d4_ppm_m20_ts_frac`` (``NCO_START`` set)
     - model, ``RES_FREQ`` against the channel
   * - Interferer detection and notch, ``NBI_EN``, ``NBI_THR``, ``NBI_MU``
     - ``los_l31_d4_cw``, ``mp_l127_d4_cw20``, ``mp_l127_d4_cw20_nbi_off``, ``mp_l127_d4_cw20_nbi_slow``, ``mp_l127_d4_cw_mid``
     - model (``RES_NBI``), truth
   * - Drift aligner, net slip
     - ``los_l31_d4_ppm_p40_seg4_long``, ``los_l31_d4_ppm_m40_seg4_long``, both ``ts_frac`` cases
     - model (``RES_GAIN``), truth
   * - AGC hold
     - every directed case with a result, the abort steps
     - ``o_agc_hold`` low before START, high during the packet, low after DONE and after ABORT
   * - Gain code at confirmation, ``GAIN_CHANGED``
     - ``los_l31_d4_gain_steps`` (code 20, then 26 before confirmation and 27 in the STS)
     - model (``RES_GAIN``, ``RES_FLAGS``)
   * - ADC gap
     - ``los_l31_d4_stream_errors`` (``adcgap:seg0``)
     - ADC_GAP and ABORTED, the next packet exact
   * - Block correlation and detection, ``DET_FACTOR``
     - every case, random packets (``DET_FACTOR`` drawn)
     - model
   * - Confirmation, ``CONF_FACTOR``, ``LAG_TOL``, peak lag at the ends of the symbol
     - ``*_lag*`` cases, sweep cases with ``CONF_FACTOR`` 0x70 and ``LAG_TOL`` 0
     - model, truth
   * - False detections, ``CNT_FALSE_DET``
     - ``los_l127_d4_noise_sweep`` (5 in the model), sweep cases
     - model
   * - Frequency sweep, estimate, alias check and carrier loop
     - offset cases in each bin of a seven-bin sweep, ``los_l127_d4_ppm_p28_two_turns``, ``mp_l127_d4_ppm_m40_psr384``
     - model, ``RES_FREQ`` within 16 LSB of the channel
   * - Code length 31 to 127, symbol of 64 to 512 chips, ternary codes
     - L and D of the clean channels, ``mp_l32_d2_symbol64``, ``los_l64_d8_symbol512`` (all 1,024 taps of the preamble CIR), ``mp_l31_d4_tern_i3``, the ``tern_i9`` cases, random packets (ternary lengths 52, 91 and 124)
     - model, truth
   * - SFD match, ``SFD_LEN`` 4 to 64, ``SFD_THR``
     - ``sfd4`` and ``sfd64`` cases, random packets (``SFD_THR`` drawn)
     - model, truth
   * - SFD timeout after a false detection, ``CNT_SFD_TO``
     - ``los_l31_d4_sfd_timeout``, ``los_l31_d4_ppm_p3_sfd_timeout`` (both with a counter write in the timeout cycle), ``los_l31_d4_sfd_timeout_weak_ref``, ``los_l31_d4_decoy_noise_search`` (a second search on noise)
     - model, SFD_TIMEOUT event
   * - Preamble loss, ``CNT_PRE_LOSS``, PRE_LOSS event
     - ``los_l31_d4_decoy_pre_loss`` (counter write in the loss cycle), ``los_l31_d4_decoy_sfd_timeout200``, ``los_l31_d4_sfd_timeout_seed31007``
     - model, ``expect_pre_loss``
   * - Preamble CIR of 1,024 taps, CIR readout window
     - every case (four pages, both fields)
     - model, word by word
   * - Preamble first path, pass rule, ``PRE_NONE``
     - ``mp_l31_d4_psr128_sfd4_pass_before_match``, ``mp_l31_d4_sfd4_match_in_pass``, the three short-SFD cases
     - model, ``expect_pre_none``
   * - Polarity feed, backpressure, stalls
     - every case (30% of beats held back), ``los_l31_d4_seg1_stall`` (80%)
     - every accepted beat against the source, beat count, polarity-order assertion
   * - Underrun in mid-segment, early and late TLAST, drain, FLUSH
     - ``los_l31_d4_stream_errors``, ``los_l127_d1_underrun``, ``los_l31_d4_abort_phases``
     - events, ``STATUS.DRAIN``, START_ERR while draining, the next packet exact
   * - STS correlator, 24-bit accumulators
     - every case, ``los_l31_d4_seg256_full`` (four segments of 131,072 chips near full scale)
     - model (STS CIR), accumulator-range assertion
   * - Segment count, length and gap, ``STS_OFFSET``
     - one to four segments, ``STS_GAP`` up to 1,048,568 (``los_l31_d4_gap_max``), ``STS_OFFSET`` 0 to 512
     - model, truth
   * - STS window, ``WIN_PRE``
     - ``los_l31_d4_win_first``, ``los_l31_d4_win_last``, ``mp_l127_d1_win_first``, ``los_l127_d1_win_last``, ``mp_l127_d4_win_first_late_peak``, ``mp_l127_d4_sts_window_early`` (window 440 samples ahead of the STS offset)
     - model, first path on tap 0 and tap 255 against the truth
   * - Segment phase, reliability, coherent and non-coherent combining
     - cases with two to four segments, ``mp_l31_d4_seg4_noncoherent`` (``REL_FRAC`` 255)
     - model (``RES_PHASE0`` to 3, ``RELIABLE``, ``NONCOH``, CIR fields 0 to 3)
   * - Noise histogram, threshold, search back, ``QUANTILE``, ``NOISE_FACTOR``, ``PEAK_FRAC``, ``RUN_LEN``
     - every case, random packets (all four drawn), ``los_l64_d8_symbol512`` (``PEAK_FRAC`` 0x10)
     - model (``RES_FP``, ``RES_POW``, ``RES_NOISE``)
   * - Weak first path 30 ns ahead of the peak
     - ``mp_l31_d4_weak_fp30``, ``mp_l127_d1_weak_fp30``
     - model, truth
   * - Sub-tap interpolation, edge-tap rule, ``EDGE_CURV``
     - ``los_l31_d4_win_first``, ``los_l31_d4_win_last``, ``los_l31_d4_roll05_win_first``, ``los_l31_d4_roll05_win_last``
     - model, truth
   * - Consistency flag, ``CONS_TAPS``, ``CONS_POW``, ``CONS_PRE``
     - ``mp_l31_d4_early_energy``, ``los_l31_d3_spoof_early_p6``, ``los_l31_d3_sts_nokey``, the ``los_l127_d4_spoof_boost_*`` cases, the ``los_l31_d3_spoof_sts_only_sat*`` cases (early energy in the STS only that saturates under the held gain, with ``BLANK_HOLD`` 4, 0 and 7, and in ``_edge`` one pulse period ahead of a true path of 90 LSB, where blanking lowers the peak and the search starts on the unblanked leading edge of that path), ``mp_l127_d4_cw20_nbi_off``, the ``pre_none`` cases, ``los_l31_d4_sts_absent`` (no STS pulse, so no first path)
     - model, ``expect_no_fp``, ``expect_inconsistent``
   * - Timestamp with the aligner fraction, quality figure
     - every case, both ``ts_frac`` cases
     - model, truth within 0.3 ns
   * - Configuration checks at START
     - ``los_l31_d4_requests`` (``cfgerr``)
     - CFG_ERR for each check, elements past the lengths ignored
   * - START while busy, while draining and with ``FLUSH_REQ`` set
     - ``los_l31_d4_requests``, ``los_l31_d4_stream_errors``, ``los_l31_d4_reset_phases``
     - START_ERR, the running packet unchanged
   * - ABORT in every phase, START with ABORT, ABORT around the result and after DONE
     - ``los_l31_d4_abort_phases``, ``mp_l31_d4_abort_done``, ``los_l31_d4_abort``, ``los_l31_d4_abort_weak_ref`` (ABORT in segment 0 at an ADC level of 2 LSB)
     - model run with the same ABORT cycle, BUSY clear within 18 cycles of the request
   * - Receive timeout
     - ``los_l31_d4_stream_errors`` (acquisition), ``mp_l31_d4_rx_timeout``, ``mp_l127_d4_ppm_m40_psr64_rx_timeout``, ``los_l31_d4_rx_timeout_sfd`` (SFD search)
     - RX_TIMEOUT and ABORTED, the next packet exact, ``o_irq`` in cycle A + 3 + 256 x ``RX_TIMEOUT`` for the ``rxtimeout`` steps
   * - START accepted, results cleared, CIR window refused while busy
     - every START of every case
     - BUSY and PHASE, ``RES_FLAGS`` zero, PSLVERR with zero data and no wait state
   * - Configuration shadowed at START
     - ``mp_l31_d4_seg1`` (writes during the packet), ``los_l31_d4_requests`` (``cfgnext``)
     - model, CFG_ERR at the next START
   * - Reset in every phase, access in the first cycle after reset, FLUSH_REQ, FLUSH with START in one write
     - ``los_l31_d4_reset_phases``, ``los_l31_d4_seg2_reset``, the start of every case
     - reset values, START refused until FLUSH, the next packet exact, port assertions in reset
   * - Reset of one cycle
     - ``los_l31_d4_reset1_done`` (400 cycles after DONE), ``los_l31_d4_reset1_seg0`` (segment 0)
     - the first access in the first cycle after reset without wait state, reset values, START refused until FLUSH, the next packet exact, every bound assertion
   * - APB transfer held across reset
     - ``los_l31_d4_apb_reset_access`` (STATUS read, reset of 2 cycles from the access cycle), ``los_l31_d4_apb_reset_wait`` (CIR window read, reset of 5 cycles from its second wait state), ``los_l31_d4_apb_reset_setup`` (STATUS read whose setup cycle is the last of a reset of 3 cycles), ``los_l31_d4_apb_reset_write`` (IRQ_EN write, reset of 4 cycles from the access cycle), ``los_l31_d4_apb_reset_write_setup`` (``CTRL.FLUSH`` write whose setup cycle is the last of a reset of 2 cycles)
     - ``o_pready`` low in every reset cycle, PREADY with PSLVERR and zero read data in the second cycle after reset (R+1, ``APB_RESET_READY``), STATUS, EVENTS and IRQ_EN at their reset values, the next access without wait state
   * - Polarity stream shorter than the previous packet's
     - ``los_l31_d4_seg1_after_seg2`` (a packet of two segments and 64 words, then without reset the case's packet of one segment and 32 words)
     - model for both packets, the first on the case's stimulus with ``SEG_COUNT`` raised and filler words, truth, polarity-order assertion
   * - Register map, write masks, byte strobes, PSLVERR, wait states, ``i_pprot`` and ``i_paddr`` bits 1:0 ignored
     - ``los_l31_d4_registers``, ``regs_check``
     - interface register map, ``sw/cuwb_regs.h``
   * - EVENTS, IRQ_EN, ``o_irq``, EVENTS write meeting an event
     - ``los_l31_d4_registers`` (``events`` step), every step that ends in DONE
     - ``o_irq`` against the DONE cycle of the model
   * - Counters cleared by any write, system time after reset
     - every directed case with a result, the start of every case
     - zero after a write without strobes, ``SYSTIME_LO`` against the cycle count
   * - Use case 1, ranging in multipath
     - every multipath case, eight ranging packets of ``make accuracy-ci``
     - truth within 0.3 ns per packet
   * - Use case 2, noise only
     - ``los_l127_d4_noise_sweep``, 24 noise packets of ``make accuracy-ci``
     - model
   * - Use case 2, early energy and an STS without the key
     - ``mp_l31_d4_early_energy``, ``los_l31_d3_spoof_early_p6``, ``los_l31_d3_sts_nokey``, four early packets and four packets without the key of ``make accuracy-ci``
     - INCONSISTENT expected, model
   * - Use case 3, interferer and saturation bursts
     - ``mp_l127_d4_cw20``, ``mp_l127_d1_sat_seg4``
     - model, truth
   * - Use case 4, result latency
     - every directed case with a result, the latency packet of ``make accuracy-ci``
     - at most 1,024 cycles from the last STS chip to DONE
   * - CIR taps against floating point
     - ``make accuracy-ci``
     - bound of the accuracy chapter per packet
   * - Every polarity used once
     - every case
     - polarity-order assertion bound into ``cuwb_sts_feed``

A symbol of 512 chips needs a code of 32 or 64 elements, and neither length
has a code with ideal periodic autocorrelation. Random ±1 codes of these
lengths have periodic sidelobes 15 to 18 dB below the peak, which reach the
floor of the reset ``PEAK_FRAC`` (4/256 of the peak) in the tap-pair powers
of the search. The preamble search then takes a sidelobe as the first path
and the packet raises INCONSISTENT, so ``los_l64_d8_symbol512`` sets
``PEAK_FRAC`` to 0x10.

The features below have no case in ``make test-top``. Each has a proof on its
unit (Formal proofs), and the same properties run as concurrent assertions in
every top-level case.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Feature
     - Reason
     - Check
   * - ``SYSTIME_HI`` latched by a read of ``SYSTIME_LO``, wrap of the system time
     - bits 39:32 first change after 2^25 cycles (33.6 million), and the time wraps after 2^33
     - ``csr_regs``, and ``make test-systime`` through the first change of ``SYSTIME_HI``
   * - saturation of ``CNT_FALSE_DET`` and ``CNT_SFD_TO``
     - needs 65,535 events
     - ``csr_regs``
   * - saturation of the net slip at -128 and 127 samples
     - needs about 3,000 symbols after confirmation at 40 ppm, about 1.5 million cycles
     - ``fe_align_wrap``, ``fe_align_slip`` (fails)
   * - wrap of the chip index at 2^24
     - the receive window must end before it
     - ``fe_align_wrap``

``make test-systime`` runs outside CI on a testbench of its own
(``dv/tb/cuwb_tb_systime.sv``) with every bound assertion. It holds the block
idle, reads ``SYSTIME_HI`` before any read of ``SYSTIME_LO``, and reads
``SYSTIME_LO`` 4 cycles before bits 39:32 first change and ``SYSTIME_HI`` 8
cycles after, then both again after the change and ``SYSTIME_HI`` once more
alone. Each value is checked against the testbench's own cycle count. One
run passed its 8 checks over 33,554,498 cycles. It took 86 minutes on a heavily
loaded machine, 4 minutes of build and 1,666 s of processor time for the
simulation, about 20,000 cycles per second. The wrap of the whole 40-bit time
would take 2^33 cycles, about five days at that rate, so it has no run. The
noise estimate against the chi-square expectation is a statistical property,
measured by ``make accuracy`` (Statistical runs).

Initial values
--------------

Every top-level run starts the registers and memories of the design from a
random value (``--x-initial unique`` and ``+verilator+rand+reset+2``). By
default the Verilator seed is the case seed, so a case always starts from the
same state. ``TB_INIT_SEED`` sets that seed apart from the case seed while the
stimulus stays the same, because the agents draw it from the case seed alone
(``make -f dv/tb/tb.mk TB_INIT_SEED=7001 $(pwd)/build/tb/run/<case>/result``).
The seed must not be zero, because Verilator then draws a seed of its own and
the run cannot be repeated.

``make test-xinit`` runs a fixed set of cases again with each seed of
``TB_XINIT_SEEDS`` (7001, 7002 and 7003) into ``build/tb/xinit/<seed>`` and
fails when any run fails. The set is ``los_l31_d4_seg1``,
``mp_l127_d1_seg4``, ``los_l31_d4_abort``, ``los_l31_d4_sfd_timeout`` and
``mp_l31_d4_seg4_noncoherent``, and ``make test`` runs it after
``make test-top``. Random packets can be added through ``TB_XINIT_CASES``,
as in the runs below. Every run must match the model bit for bit as in
``make test-top``. A case that passes with one seed and fails with another
reads state before it is reset or written.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Run
     - Result
     - Wall time
   * - ``make test-xinit TB_JOBS=2`` with ``rand_1`` to ``rand_4`` added
     - 27 of 27 passed
     - 247 s
   * - the same with ``TB_XINIT_SEEDS="7004 7005 7006"``
     - 27 of 27 passed
     - 228 s
   * - ``make test-xinit TB_JOBS=2 TB_XINIT_SEEDS=7101`` with every directed case and ``rand_1`` to ``rand_24`` in ``TB_XINIT_CASES``
     - 107 of 108 passed, ``los_l31_d4_decoy_sfd_timeout200`` failed as in ``make test-top`` (a known issue)
     - 1,365 s

The same set was run on the build of mutant m11 (``make mutants
MUT_IDS=m11``), whose reset of the imaginary low total of the SFD reference
is removed. ``rand_3`` failed with seeds 7001 and 7002 and with its case seed,
and passed with 7003 and with every register started at zero
(``+verilator+rand+reset+0``). The other cases passed with every seed.

Verilator leaves two kinds of state out of the random start. Two-state
variables (``int``, ``bit``) start at zero as the language defines. Every
element of an unpacked array starts from the same random word, which is drawn
from the seed and the name of the array, so a RAM model starts filled with one
value. A read of an unwritten entry is therefore seen only where that value
differs from what the model expects.

Statistical runs
----------------

``make accuracy`` runs the use cases of the requirements through the RTL and
measures their targets. The chapter ``doc/accuracy.rst`` gives the channel
parameters, the two statistical properties and the measured figures.

``make accuracy-ci`` runs a fixed subset of 37 packets of the same
populations as part of ``make test``. It is a regression and measures no
target. Every packet must end with the testbench result, without a mismatch
against the model inside the testbench, and with the result registers equal
to those of the model driver on the same stimulus (the timestamp taken back
to a zero ``T0``). The latency limit and the CIR bound are checked per packet.
The share of packets that meet each use-case rule is printed for information
only.

Coverage
--------

``make coverage`` reads the coverage data of every directed case, the random
packets of seeds 1 to 48 (``COV_RAND_COUNT``) and the unit testbenches on
their own seeds with ``dv/tb/cov_report.py``. The testbenches are built with
``--coverage-line --coverage-user``. ``make test`` builds them the same way,
and each of its runs leaves its data with a stamp of the binary, the case
file, the channel model and the draw budget. ``make coverage`` takes over the
data whose stamp still matches and runs the rest on the same build, which
after ``make test`` leaves the random packets of seeds 25 to 48. Run alone, it
builds the testbenches and runs everything. Line and branch points of the files in ``rtl/`` are
summed over instances, so a source line counts as covered when any instance
executed it. The target fails when lines or branches are below 90%, when a
case leaves no coverage data, when an exclusion matches nothing, or when a
cover point is unhit and not listed below. Test failures are reported by
``make test``, not by this target.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Figure
     - Result
     - Target
   * - Lines in ``rtl/``
     - 1,088 of 1,203 points (90.44%)
     - 90%
   * - Branches in ``rtl/``
     - 1,402 of 1,418 points (98.87%)
     - 90%
   * - Cover points
     - 42 of 42 hit
     - all hit or listed

Cover points
~~~~~~~~~~~~

The cover points are covergroups of the class ``tb_coverage``
(``dv/tb/cuwb_tb_cov.svh``). Verilator returns zero from ``get_coverage()``,
so the report reads every bin from the coverage data.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Covergroup
     - Bins and their source
   * - ``cg_config``
     - shortest and longest ``CODE_LEN`` (31, 127), symbol (64 and 512 chips), ``SEG_LEN`` (16, 256), ``STS_GAP`` (0 and 1,048,568 chips), one and four segments, ``SFD_LEN`` 4 and 64, from the configuration at every START
   * - ``cg_end``
     - every packet end: result, no first path, receive timeout, underrun, early and late TLAST, ADC gap, ABORT and reset in each phase. A phase counts only where the testbench read it from ``STATUS.PHASE`` just before the action
   * - ``cg_first_path``
     - ``FP_TAP`` 0 and 255 in ``RES_FP``
   * - ``cg_flag``
     - INCONSISTENT and NONCOH in ``RES_FLAGS``, INCONSISTENT raised by the coherence test alone and by the blanking test alone (from the conditions that the model reports, with ``RES_FLAGS`` checked against the model), an SFD timeout (event or counter), the CIR window read during a packet answered with PSLVERR, and an interferer detected (``NBI_STATE`` notching or tracking in ``RES_NBI``)
   * - ``cg_blank``
     - blanked samples in each segment (``RES_BLANK0`` to ``RES_BLANK3``)
   * - ``cg_aligner``
     - a drop or an insert as the sign of the net aligner slip in ``RES_GAIN``

The interferer bin is read from ``RES_NBI`` of the RTL after DONE, where
``NBI_STATE`` 2 or 3 shows that the notch took up a detected interferer. A
detection whose notch was not yet enabled when the packet ended is not
counted. The aligner moves are not visible per segment at any port, so they
are read as the net slip.

Unhit cover points
~~~~~~~~~~~~~~~~~~

Every cover point is hit.

Coverage exclusions
~~~~~~~~~~~~~~~~~~~

No line or branch is excluded. The points that were not reached are written
to ``build/cov/uncovered.txt``.

.. list-table::
   :header-rows: 1
   :widths: 35 15 50

   * - File
     - Lines
     - Reason

Mutation check
--------------

``make mutants`` applies each deliberate one-line bug of ``dv/mutants.csv`` to
a copy of the RTL and runs the test named in its row (``doc/mutants.rst``).

Formal proofs
-------------

``make formal`` runs every proof with SymbiYosys on the Yosys ``read_slang``
front end and passes only when each one ends in PASS. A failed, undecided or
unfinished proof fails the target, and so does a proof that runs longer than
30 minutes. The front end takes no sequences, so every property is an
immediate assertion over helper registers, placed in a wrapper or in a checker
bound into the unit (``dv/formal``). The same properties are written as
concurrent assertions in bound checkers that Verilator runs in the top-level
testbench and in the unit testbenches of ``cuwb_acq``, ``cuwb_sts_corr`` and
``cuwb_fp``. Every proof starts from reset for the base case, and the
induction step starts from any state that satisfies the assertions.

.. list-table::
   :header-rows: 1
   :widths: 18 24 18 20 20

   * - Proof
     - Unit
     - Engine
     - Method
     - Result (``make formal``)
   * - ``sts_feed_pol``
     - ``cuwb_sts_feed``
     - smtbmc, yices
     - k-induction, depth 4
     - proved, 66 s
   * - ``sts_corr_lane``
     - ``cuwb_sts_corr_lane``
     - smtbmc, bitwuzla
     - induction, depth 1
     - proved, 26 s
   * - ``seg_comb_sum``
     - ``cuwb_seg_comb_dp``
     - smtbmc, bitwuzla
     - k-induction, depth 10
     - proved, 1,722 s, run by name only
   * - ``idle_fe``
     - ``cuwb_fe``
     - smtbmc, yices
     - k-induction, depth 4
     - proved, 9 s
   * - ``idle_acq``
     - ``cuwb_acq``
     - smtbmc, yices
     - k-induction, depth 4
     - proved, 54 s
   * - ``idle_sfd``
     - ``cuwb_sfd``
     - smtbmc, yices
     - k-induction, depth 4
     - proved, 4 s
   * - ``idle_sts_feed``
     - ``cuwb_sts_feed``
     - smtbmc, yices
     - k-induction, depth 4
     - proved, 1 s
   * - ``idle_sts_corr``
     - ``cuwb_sts_corr``
     - smtbmc, yices
     - k-induction, depth 4
     - proved, 29 s
   * - ``idle_seg_comb``
     - ``cuwb_seg_comb``
     - smtbmc, yices
     - k-induction, depth 4
     - proved, 13 s
   * - ``idle_fp``
     - ``cuwb_fp``
     - smtbmc, yices
     - k-induction, depth 10
     - proved, 35 s
   * - ``idle_pkt``
     - ``cuwb_csr_pkt``
     - smtbmc, yices
     - k-induction, depth 4
     - proved, 1 s
   * - ``csr_regs``
     - ``cuwb_csr_regs``
     - smtbmc, yices
     - k-induction, depth 4
     - proved, 4 s
   * - ``fe_align_wrap``
     - ``cuwb_fe_align``
     - smtbmc, yices
     - k-induction, depth 4
     - proved, 1 s
   * - ``fe_align_slip``
     - ``cuwb_fe_align``
     - smtbmc, yices
     - k-induction, depth 4
     - fails, see Chip index and net slip

The times are wall-clock times of one run of ``make formal FORMAL_JOBS=1``,
and those of ``csr_regs`` and ``fe_align_wrap`` of one run of each proof by
name. A later run of ``make formal FORMAL_JOBS=2`` on a heavily loaded
machine took 7 min 34 s and ended with 12 proved and ``fe_align_slip``
failed.
The time of ``seg_comb_sum`` is from a run with ``FORMAL_JOBS=2``. That
proof is close to the 30-minute limit of a proof, so ``make formal`` leaves
it out and it runs by name
(``make -f dv/formal/formal.mk "$PWD"/build/formal/seg_comb_sum/result``).

Polarity order
~~~~~~~~~~~~~~

The wrapper ``cuwb_fv_sts_feed_pol`` proves that the feed gives every
polarity of a packet to exactly one pulse, in stream order. A pulse index
``j`` is chosen freely in the first cycle and held. Pushed words and consumed
pulses are counted from ``arm``, and the bit ``j mod 32`` of pushed word
``j / 32`` is recorded. Every other pushed bit is held at zero, so the marked
bit is the only one in the packet that can be 1. The assertion is that pulse
``k`` (delivered or late) carries the marked bit when ``k = j`` and zero
otherwise. Because ``j`` is free, every pulse reads exactly its own bit, and
none is read twice or skipped. The count of consumed pulses never reaches
``NSEG*NP`` before the last one, ``done`` comes only after exactly that many
(or in the cycle after an abort that met the last pulse), and no more than
``NW`` words are pushed.

``SEG_LEN`` is 1 to 3 and ``SEG_COUNT`` 1 to 4, both free and held, so a
packet has up to 768 pulses and 24 words and the FIFO pointers wrap. The
chip index of ``i_smp`` is free in every cycle, which covers whole-chip
drops, inserts, late bases and arbitrary gaps. The stream handshake, TLAST,
``match``, ``pre_fp`` and FLUSH are free, which covers underrun and early
and late TLAST. ``arm`` and ``abort`` are free apart from the rules of
``cuwb_csr_pkt``: never together, ``arm`` only while the feed is idle and
either the stream is clean or FLUSH comes with it. The induction is made to
hold at depth 4 by invariants that tie the FIFO count and pointers, the
stored words, ``bit_r``, ``seg_r``, ``left_r`` and ``words_left_r`` to the
two counters.

Accumulator range
~~~~~~~~~~~~~~~~~

The wrapper ``cuwb_fv_sts_corr_lane`` proves that no entry of a correlator
lane wraps. One bank and entry are chosen freely and held. A helper register
grows by 511 with every add written into that entry and is cleared with it
(``arm``, ``abort``, release of the bank). The inductive invariant is
``|acc| <= 511 * n`` for both parts, where ``n`` is the number of adds since
the entry was emptied, and the add in flight is bounded the same way.
The proof assumes the following, each of which runs as an assertion in
Verilator:

* samples are within +-511 on both parts;
* an entry takes at most 16,384 adds between releases, the pulses of the
  longest segment;
* a bank is not released in a cycle in which it is read or written.

The largest reachable value is 511 x 16,384 = 8,372,224, below 2^23.

Segment sums
~~~~~~~~~~~~

The wrapper ``cuwb_fv_seg_comb_sum`` proves that neither the coherent sum
``A`` (27 bits per part) nor the non-coherent sum ``N`` (49 bits) of
``cuwb_seg_comb`` wraps when four segments of the longest length are
combined. The proof runs on ``cuwb_seg_comb_dp``, which holds the products and
both adders, with the token pipeline rebuilt in the wrapper as the sequencer
runs it. The combined CIR memory is replaced by one word for a tap chosen
freely in the first cycle and held. That word is written whenever the tap
reaches the write stage, and a helper counter holds the number of segments
summed into it, set to 1 by a copy and raised by 1 by every later add.

Two bounds per segment are used:

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Bound
     - Value
     - Four segments
   * - derotated part ``|D|``
     - 511 x 32,778 = 16,749,558
     - 66,998,232, below 2^26
   * - segment power
     - 2 x 8,372,224^2
     - 5.608 x 10^14, below 2^49

The first holds because ``|t.re| <= |C.re| |u| + |C.im| |v|``, and the
rounding shift by 15 then leaves at most 511 x 32,778. The inductive invariant
for the tracked word is ``|A| <= n x 16,749,558`` on both parts and
``N <= n x 2 x 8,372,224^2``, with ``n`` the helper count. Besides it, the
assertions require that every sum reaching the write stage fits, which are
the checks ``a_coh_no_overflow`` and ``a_nc_no_overflow`` of the unit, so the
adds before the truncation to 27 and 49 bits lose nothing.

The proof assumes the following on the wrapper inputs:

* both parts of a bank tap are within +-8,372,224 (511 x 16,384), the range
  that ``sts_corr_lane`` proves for the lane;
* both parts of the derotation factor ``(u, v)`` are within +-32,778, which
  follows from the gain bound of ``cuwb_seg_comb_cordic`` given in its unit
  chapter;
* the tracked tap is read with no write of it in flight, and every later
  segment is read after a copy and with at most three segments in the word;
* the old sum read for any other tap is within three segments
  (3 x 16,749,558 per part and 3 x 2 x 8,372,224^2), which the invariant
  gives for the tracked tap and therefore for every tap;
* no list token enters the pipeline, because those tokens never write the
  sums.

The checker ``cuwb_sva_seg_comb_sum`` is bound into ``cuwb_seg_comb`` in the
top-level testbench. It keeps a segment count for every one of the 256 taps
and asserts the same bounds on every memory write, that a later segment only
adds to a copied tap, that no tap takes more than four segments, and the
bank and rotation ranges above. The read order of the tracked tap follows
from the pass structure, with one read per tap and pass.

The rotation range is not proved formally. Over all 2^15 direction sequences
of the 15 CORDIC iterations from +-19,898 the largest part is 32,774, so the
assumed range has a small margin. The induction runs at depth 10, because a
tap reaches the write stage 6 cycles after its bank read and the operands are
taken one cycle before that.

The proof passed in one run, in 1,722 s, almost all of it in the induction
step because of the multipliers. At depth 10 no write reaches the checked
stage from reset, so the base case checks no sum and the induction step
carries the proof. The checker passes in the top-level case
``los_l31_d4_ppm_p40_seg4_long`` (four segments of 131,072 chips).

Return to idle
~~~~~~~~~~~~~~

For every unit a checker bound into the unit sets a flag at reset and at the
``abort`` pulse and clears it at ``arm``. While the flag is set the unit must
show idle, so every unit is idle from the cycle after ``abort`` or reset
until the next ``arm``. All inputs other than the control pulses are free.
Some units also prove an output quiet over the same span, as listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Unit
     - Idle signal
     - Also quiet
   * - ``cuwb_fe``
     - ``o_evt.idle``
     - ``o_agc_hold`` and the input window
   * - ``cuwb_acq``
     - ``o_evt.idle``
     -
   * - ``cuwb_sfd``
     - ``o_evt.idle``
     - ``o_cir.valid``
   * - ``cuwb_sts_feed``
     - ``o_evt.idle``
     - ``o_pulse.valid``
   * - ``cuwb_sts_corr``
     - ``o_idle``
     - ``o_bank.ready`` and the slot grid
   * - ``cuwb_seg_comb``
     - ``o_res.idle``
     -
   * - ``cuwb_fp``
     - ``o_res.idle``
     - ``o_res.done`` and the open pass

``cuwb_fp`` is proved under the assumption that no CIR pass starts (no tap
with ``first``) while the flag is set. ``cuwb_sfd`` is proved to send no tap
at all over that span, and ``cuwb_seg_comb`` is checked for it in simulation
only.

``cuwb_csr_pkt`` is proved under the assumption that every unit keeps its
idle flag as above. ``STATUS.BUSY`` is then low from the second cycle after
the ``abort`` pulse, which is the third cycle after the command or event that
caused it, and in the first cycle after reset. This is well within the 16
cycles that the interface allows.

System time and counters
~~~~~~~~~~~~~~~~~~~~~~~~

The wrapper ``cuwb_fv_csr_regs`` runs a reference system time from zero at
reset, 128 per cycle and modulo 2^40, a reference ``SYSTIME_HI`` that takes
bits 39:32 of that time in the setup cycle of every read of ``SYSTIME_LO``,
and two reference counters. A counter is cleared by every completed write to
its address without PSLVERR, whatever the strobes, and then counts its event
of the same cycle unless it holds 65,535. The assertions are that
``o_systime`` equals the reference time in every cycle after reset, and that
a read of ``SYSTIME_LO``, ``SYSTIME_HI``, ``CNT_FALSE_DET`` or ``CNT_SFD_TO``
returns the reference value of its setup cycle without PSLVERR. The APB4
requester follows the protocol and is idle in reset. The event inputs, BUSY
and every address are free, so CIR window reads and refused accesses are
included.

The wrap of the system time lies 2^33 cycles and the first change of
``SYSTIME_HI`` 2^25 cycles after reset, and a counter saturates after 65,535
events, so no base case reaches them. They are proved in the induction step,
which starts from any state that satisfies the invariants tying the counters,
the latch, the carry flag of the low time half and the APB completion state to
the references. The checker ``cuwb_sva_csr_regs`` runs the same references in
every top-level case, and also asserts that the time grows by 128 in every
cycle.

Chip index and net slip
~~~~~~~~~~~~~~~~~~~~~~~

The wrapper ``cuwb_fv_fe_align`` keeps the index ``m`` of the last pair taken
since ``arm`` (-1 before the first), the net whole-chip moves ``w`` and the net
sample moves of the aligner. All inputs except the samples are free, so the drift
rate can change sign at every multiplier result. Task ``wrap`` asserts that
every valid output carries the chip index ``m - w`` modulo 2^24 and that the
net slip moves by at most one sample per cycle, so it saturates and never
wraps. Task ``slip`` asserts that ``o_slip`` equals ``2*w + e`` saturated to
-128 to 127, as the front-end chapter defines it. The checker
``cuwb_sva_fe_align`` runs the same three properties in every top-level case.

``fe_align_slip`` fails. ``cuwb_fe_align`` counts the slip in an 8-bit
saturating register, which leaves the net count once it saturates. After 128
drops and one insert the register reads 126 where the definition gives 127.
The induction step fails on this state. From reset it takes at least 256
cycles of the largest drift rate and a second multiplier result of the
opposite sign, beyond the depth of a base case. In a packet it needs a drift
that reverses after the slip has saturated, which lies beyond the preamble
limit of the interface specification. The model follows the definition.

Port assertions
~~~~~~~~~~~~~~~

``cuwb_top`` asserts that the APB4 requester keeps PSEL, the address, the
write flag, the data and the strobes stable from the setup cycle until
PREADY, raises PENABLE only after a setup cycle and drops it after PREADY.
It asserts that the AXI4-Stream source holds TVALID, TDATA and TLAST while
TVALID is high and TREADY low, as long as a packet runs in the feed. Between
packets the key unit may be reset and drop its beat, so the rule is not
checked there. These two are rules for the testbench. It also asserts
that ``o_sts_tready``, ``o_pready``, ``o_irq`` and ``o_agc_hold`` are low in
reset and that ``o_sts_tready`` stays low until the first FLUSH after reset.

Gate-level simulation
---------------------

Two targets outside CI simulate a synthesized netlist. By default they take
the whole-block netlist of ``make synth`` or the one named by
``GLS_NETLIST``, which must keep the eight units as modules under its own
``cuwb_top``. With ``GLS_UNITS=1`` they take the unit netlists of ``make
synth SYN_DESIGN=cuwb_<unit>`` for all eight units, found through
``GLS_UNIT_WORK``, and connect them with ``rtl/top/cuwb_top.sv`` compiled with
``SYNTHESIS`` defined. That file contains only the wiring between the units
and the port assertions, which ``SYNTHESIS`` removes, so every simulated gate
comes from a netlist.

Both simulators read the same conversion of each netlist.
``dv/gls/gls_cells.py`` takes the cell functions from the five ASAP7 RVT
Liberty files of the slow corner, which ``make synth`` maps to. It replaces
every cell by one continuous assignment of its Liberty function for each
output, and a flip-flop by a register clocked on its ``clocked_on`` pin. The
logic of a cell is not changed. Every module of the netlist is written to its
own file in ``build/gls/cells/<mode>``, and both simulators find the
submodules of a unit there through ``-y``. A module that synthesis names
after its instance path (``\cuwb_acq$cuwb_top.u_acq``) is renamed to the part
in front of the ``$`` when no other module has that name.

The cells are taken in blocks of 4,096, and the nets named ``_<n>_`` by Yosys
and the registers of each block are declared in a generate block of their own
(``gls_part_<k>``), with one always block for each clock. Other blocks reach
these nets by hierarchical names. Icarus searches the signals of a scope
linearly and merges the events of a clock slowly, so a unit netlist in one
scope did not compile within half an hour. Verilator takes the blocks as they
are.

The clock-gate cells have no function in the Liberty files, so a netlist that
uses one stops the conversion. The script also stops on a latch, a flip-flop
with clear or preset, an unconnected input and a connected output without a
function. The registers have no reset and no initial value. The register-file
macro stays an instance and is simulated by ``syn/fakeregfile_128x64.sv``.
Delays are zero.

The testbenches in ``dv/gls`` share the DUT signals and the APB transfer
(``cuwb_gls_dut.svh``). They change inputs 0.2 ns after the rising edge and
sample outputs on the falling edge.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Target
     - Check
   * - ``make gls-reset``
     - Icarus Verilog runs the netlist with four states, so every flop and
       memory word is X at time zero. Reset is held for 8 cycles.
       From the first edge of reset on, ``o_sts_tready``, ``o_pready``,
       ``o_irq`` and ``o_agc_hold`` must be low. For 400 cycles after reset
       these four and ``o_pslverr`` must be known in every cycle. 18 APB
       reads, the first starting in the first cycle after reset, must return
       known data equal to the reset values of the register map (the system
       time is only required to be known), and PSLVERR only on the unmapped
       address.
   * - ``make gls-top``
     - Verilator runs the converted netlist with two states, and every
       register starts at a random value drawn from ``GLS_SEED``. One
       top-level case (``GLS_CASE``, by default ``los_l31_d4_seg1``) is
       generated by the channel model. The testbench writes FLUSH, the
       register writes of the stimulus and START, plays the ADC pairs from
       chip 0, offers a polarity beat in every cycle, waits for the interrupt
       and for BUSY to clear, and reads EVENTS, STATUS, the result registers,
       both counters and, with ``GLS_CIR=1``, the four fields of the STS CIR
       window. The result registers are read twice, with one idle cycle
       between the passes. Every transfer takes two cycles, so without the
       idle cycle a result flop that toggles instead of holding its value
       would be read in the same phase in every case. ``gls_check`` runs the model on the same stimulus and
       START time and compares every word, as the top-level testbench does.

Each unit is verilated on its own into a library (``--lib-create``), and
the testbench build links the libraries through the wrapper modules that
Verilator writes for them, so each Verilator run holds one unit. The libraries are compiled at ``GLS_OPT`` (``-O0`` by default)
because compile time, not run time, limits a gate-level run. The testbench
build keeps the width warnings on, so a unit netlist whose ports no longer
match the RTL stops it.

Icarus returns a wrong ``$isunknown`` for a concatenation, so the reset
testbench tests for X with a reduction XOR instead.

Not yet run
-----------

At the top level, early energy and an STS without the key run in
``mp_l31_d4_early_energy``, ``los_l31_d3_spoof_early_p6``,
``los_l31_d3_sts_nokey``, the three ``los_l127_d4_spoof_boost_*`` cases and
eight packets of ``make accuracy-ci``. Their
detection rates are measured only by ``make accuracy``.

``los_l31_d4_seg1`` is the only case run at gate level. The reduced sizes of
the layout flow are parameters of single units, and the model has no reduced
sizes, so a reduced netlist cannot be compared with it.
