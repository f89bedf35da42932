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

Not yet run
-----------

Coverage collection, SymbiYosys proofs and the gate-level test of the
synthesized netlist have not been set up. Offsets and spoofed packets are not
yet part of the top-level suite, because the frequency sweep and carrier loop
are not built.
