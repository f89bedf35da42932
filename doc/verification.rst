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
     - ADC, AXI4-Stream and APB agents, scoreboard against the model, the truth and the latency limit. One packet or a sequence of packets per case file in ``dv/tests/cases``.
   * - ``cuwb_acq``
     - ``make test-unit-acq``
     - every block CIR lag with its cycle, detection, confirmation, qualification, block starts, SFD timeout, abort, re-arm and reset in traffic
   * - ``cuwb_sts_corr``
     - ``make test-unit-sts_corr``
     - every tap of every handed bank, hand-off timing, both window parities, overlapping segments, drops and inserts, an insert inside a segment's first pulse
   * - ``cuwb_fp``
     - ``make test-unit-fp``
     - every result field and its cycle, the preamble publication and freeze, first path on tap 0 and tap 255, a weak path ahead of the peak, noise only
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
     - line of sight and multipath, one to four segments with gaps, L and D of 31/4, 31/16, 63/2, 63/8, 127/1, 127/2 and 127/4, SFD lengths 4 to 64, polarity stream stalled up to 80% of cycles
   * - Peak position
     - confirmed peak lag near 0 and near N - 1 with the first path 20 to 30 ns ahead
   * - Resets
     - reset in acquisition, SFD search, each segment and the result, with an APB access and a beat offered in the first cycle after reset, FLUSH required before START while the key unit still offers old words
   * - Aborts
     - ABORT in every phase, in the cycles around confirmation, match and result, START with ABORT in one write
   * - Stream errors
     - underrun in mid-segment, early and late TLAST, stale beats after a timeout and an abort, extra beats after the last needed word, ADC gap, each followed by a packet whose polarities must match exactly
   * - Acquisition errors
     - SFD timeout after a false preamble detection followed by a good packet in the same receive window, receive timeout
   * - Hostile input
     - an interferer 20 dB above the signal at the first-path SNR of use case 3, an interferer switched on at the first STS chip that the notch takes up inside the segment while the held gain lets it clip, the same interferer with the notch disabled (``NBI_EN`` 0) and with a raised detection threshold and a slower weight step (``NBI_THR``, ``NBI_MU``), one 64-sample saturating burst in every segment of a four-segment packet
   * - Registers
     - every field written and read back, reset values, byte strobes, PSLVERR cases, EVENTS cleared in the cycle of a new event, IRQ_EN against ``o_irq``, every configuration check, configuration written during a packet, CIR window while busy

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
a 4-symbol SFD and an SFD timeout that restarts the sweep. Where the preamble
meets the limit of the interface specification, the scoreboard also checks
``RES_FREQ`` against the channel's offset within the tolerance given there.

Statistical runs
----------------

``make accuracy`` runs the use cases of the requirements through the RTL, and
``make accuracy-ci`` a fixed subset as part of ``make test``. The chapter
``doc/accuracy.rst`` gives the channel parameters, the two statistical
properties and the measured figures.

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

The times are wall-clock times of one run of ``make formal FORMAL_JOBS=1``.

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

The coherent and non-coherent sums of ``cuwb_seg_comb`` have not been
proved. With four segments at this lane bound and a derotation of unit
gain, the coherent sum stays below 4 x sqrt(2) x 8,372,224 (about 2^25.5,
within 27 bits) and the non-coherent sum below 8 x 8,372,224^2 (about
5.61 x 10^14, within 49 bits). The unit's own assertions (coherent and
non-coherent no-overflow) check both in simulation only.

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

Not yet run
-----------

Coverage collection and the gate-level test of the synthesized netlist have
not been set up. Offsets, the interferer notch in a
whole packet, saturation bursts and spoofed packets are not yet part of the
top-level suite, because the frequency sweep and carrier loop are not built.
