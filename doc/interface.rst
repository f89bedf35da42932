Corridor-UWB interface specification
====================================

Corridor-UWB is the receive baseband for STS-only secure-ranging packets. One
START arms it for exactly one packet: a periodic ternary preamble, an SFD, and
one to four STS segments separated by gaps, with no payload. The block
acquires the preamble, accumulates a preamble CIR, finds the SFD, correlates
each STS segment over a 256-tap window against polarities from the key unit,
combines the segments and reports the first-path time through the APB4
register port.

This document is the reference for verification. What it does not state is
not part of the interface. Unit-level arithmetic is given in the unit
chapters (``doc/units``), which are part of this specification.

Ports
-----

All ports are synchronous to ``i_clk``.

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - 499.2 MHz clock, one chip per cycle
   * - ``i_rst_n``
     - in
     - 1
     - synchronous active-low reset
   * - ``i_adc_valid``
     - in
     - 1
     - the ADC pair of this cycle is valid
   * - ``i_adc_i0``, ``i_adc_q0``
     - in
     - 8
     - first (earlier) complex sample of the pair, two's complement
   * - ``i_adc_i1``, ``i_adc_q1``
     - in
     - 8
     - second complex sample of the pair
   * - ``i_adc_sat``
     - in
     - 1
     - the ADC saturated on this pair
   * - ``i_adc_gain``
     - in
     - 6
     - AGC gain code in force for this pair
   * - ``o_agc_hold``
     - out
     - 1
     - asks the AGC to freeze its gain, from preamble confirmation to the close of the input window
   * - ``i_sts_tvalid``, ``o_sts_tready``
     - in, out
     - 1
     - AXI4-Stream handshake of the polarity stream
   * - ``i_sts_tdata``
     - in
     - 32
     - 32 STS polarities, bit 0 first
   * - ``i_sts_tlast``
     - in
     - 1
     - last beat of the packet's polarities
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1
     - APB4 control
   * - ``i_paddr``
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - ``i_pwdata``, ``o_prdata``
     - in, out
     - 32
     - APB4 data
   * - ``i_pstrb``
     - in
     - 4
     - byte strobes, honoured on every read-write register
   * - ``i_pprot``
     - in
     - 3
     - ignored
   * - ``o_pready``, ``o_pslverr``
     - out
     - 1
     - APB4 completion and error
   * - ``o_irq``
     - out
     - 1
     - level interrupt, high while ``EVENTS & IRQ_EN`` is non-zero

Reset
-----

The block has one clock and one reset, so a reset always resets the whole
block. While ``i_rst_n`` is low, ``o_sts_tready``, ``o_pready``, ``o_irq`` and
``o_agc_hold`` are low. In the first cycle after reset every unit is idle,
every register holds its reset value and the system time is zero. An APB
access that starts in the first cycle after reset completes normally. A reset
of one cycle is enough.

The APB requester is not reset with the block and holds ``i_psel`` and
``i_penable`` until ``o_pready``. A transfer whose access phase is still open
when reset ends, because the reset fell after its setup cycle or its setup
cycle lay inside the reset, is ended with an error. With R the first cycle
after reset, ``o_pready`` is high in R+1 together with ``o_pslverr``, and
``o_prdata`` is zero. Such a transfer has no effect, so no register is
written and no command of ``CTRL`` is carried out.

Because the key unit outside the block is not reset with it, its stream may
still hold words of the packet that was running. The block therefore leaves
reset with ``STATUS.FLUSH_REQ`` set. While it is set, ``o_sts_tready`` is low
and START is refused with a start error. Firmware resets the key unit and then
writes ``CTRL.FLUSH``, which clears ``FLUSH_REQ``.

Time and sample numbering
-------------------------

Chip index
   START is accepted in the cycle in which the APB write to ``CTRL`` completes
   (cycle A). The ADC pair presented in cycle A+1 is chip 0, and each later
   cycle presents the next chip. The ADC must deliver a valid pair in every
   cycle of the input window, from A+1 until it closes (front-end chapter,
   Packet and stream window). A cycle without ``i_adc_valid`` in the window
   aborts the packet with the ADC gap event, and later cycles are not checked.

Sample index
   Sample ``2c`` is the first sample of chip ``c`` (``i_adc_i0``,
   ``i_adc_q0``) and sample ``2c+1`` the second. One sample is one CIR tap
   (1.0016 ns).

Aligned stream
   The front end delivers the samples to the other units as the sample stream
   with chip index and sample index attached. The drift aligner may drop a
   chip (a stream cycle with valid low, chip index held) or insert one (the
   chip index skips one value). Every unit therefore schedules an event on the
   first stream cycle whose chip index reaches or passes the event's chip,
   never on equality. Before preamble confirmation the aligner does not move.

System time
   A 40-bit counter in units of 1/128 chip (15.65 ps). It is zero in the first
   cycle after reset and advances by 128 in every cycle, so bits 6:0 are
   always zero. It wraps.

Acquisition grid
   Block ``b`` covers chips ``b*B`` to ``(b+1)*B - 1``, where ``B = 8*L*D`` is
   eight symbols of ``L`` code elements spread by ``D`` chips. ``N = 2*L*D``
   is the symbol length in samples. When the acquisition confirms in block
   ``b`` with the confirmed lag ``q``, the strongest lag of that block next
   to the candidate, the grid is the set of sample indices
   ``2*b*B + q + k*N``, the starts of the received preamble symbols as seen
   through that path.

RMARKER
   The sample index of the first grid point after the last SFD symbol, on the
   grid of the confirmed path.

Timestamp
   ``RES_TS`` is the system time, in units of 1/128 chip, at which the first
   path of the RMARKER arrived at the ADC. It is
   ``T0 + 64*s_fp + f`` where ``T0`` is the system time of cycle A+1, ``s_fp``
   is the sample index of the first path at the RMARKER and ``f`` its
   fraction in 1/64 sample. The unit chapter of ``cuwb_fp`` gives the exact
   composition, including the aligner terms.

Preamble passes
   After confirmation each qualified block CIR is added into the preamble CIR
   (a pass), and the first-path unit evaluates the preamble CIR once per pass.
   A pass runs only if its first lag leaves the acquisition before the SFD
   match is signalled, and a pass in progress at the match completes. The
   preamble first path ``F`` is the latest result, complete at the match, of
   a pass whose block ends before the first SFD symbol. A pass that has not
   completed by the match is not used. If no result qualifies, ``F`` is the
   peak tap ``P`` and ``RES_FLAGS.PRE_NONE`` is set. An SFD timeout drops
   the results of the old preamble CIR. The first-path chapter gives the
   exact rule and its cycles.

STS window
   ``P = min(256, N/4)`` is the tap of the confirmed lag in the preamble CIR. With
   ``R`` the RMARKER sample index, ``S = 512*SEG_LEN`` and ``G = STS_GAP``,
   the window base is ``W0 = R + 2*STS_OFFSET + F - P - WIN_PRE``. Pulse ``n``
   of segment ``s`` has its window start at sample
   ``W0 + 2*(s*(S+G) + 8*n)``, and STS CIR tap ``k`` of that pulse is the
   sample ``k`` later. The polarity of a pulse multiplies every sample of
   its 256-sample window.

Packet operation
----------------

Firmware writes the configuration registers and then ``CTRL.START``. START is
accepted only when the block is idle, ``FLUSH_REQ`` is clear, the polarity
feed is not draining, and the configuration passes the checks below. On
acceptance the programmed configuration is copied into the active set, the
result registers are cleared, ``STATUS.BUSY`` is set and chip 0 follows in the
next cycle. Register writes during a packet change only the programmed set,
so they take effect at the next START.

The packet runs through these phases, shown in ``STATUS.PHASE``:

.. list-table::
   :header-rows: 1

   * - Value
     - Phase
     - Ends when
   * - 0
     - idle
     - START is accepted
   * - 1
     - acquisition
     - the preamble is confirmed (event PRE_CONFIRM)
   * - 2
     - SFD search
     - the SFD matches (event SFD_MATCH), or the SFD timeout or a preamble loss sends the packet back to acquisition
   * - 3
     - STS
     - the last segment's CIR has been combined
   * - 4
     - result
     - the result registers are written and the DONE event is raised

The receive window (``RX_TIMEOUT``) runs from chip 0 until the SFD match. If it
expires first, the packet ends with the RX_TIMEOUT event and no result.

Configuration checks at START
-----------------------------

START with any of these raises CFG_ERR and is ignored:

* ``CODE_LEN`` outside 31 to 127, ``SPREAD`` zero, or ``CODE_LEN * SPREAD``
  outside 64 to 512 chips;
* a preamble code element or SFD pattern element equal to ``2'b10``, in the
  first ``CODE_LEN`` or ``SFD_LEN`` elements;
* ``SFD_LEN`` outside 4 to 64;
* ``SEG_LEN`` outside 16 to 256 (8,192 to 131,072 chips);
* ``STS_GAP`` not a multiple of 8 chips;
* ``RUN_LEN`` zero.

Polarity stream
---------------

The key unit delivers ``SEG_COUNT * SEG_LEN * 512 / 8`` polarities per packet,
32 per beat, bit 0 first, segment 0 first. A bit value of 1 is a pulse of
positive polarity and 0 a pulse of negative polarity. The last beat carries
TLAST. Beats are accepted from cycle A+1 while polarities are still owed and
the FIFO has room. The key unit must offer a packet's first word no earlier
than cycle A+1, because a drain or flush that ends at START still discards in
cycle A. Every polarity is used exactly once, in order.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - FIFO empty when a pulse is due
     - underrun event, packet aborted, then drain
   * - TLAST on a beat before the last needed word
     - underrun event, packet aborted; TLAST was accepted, so no drain
   * - last needed word without TLAST
     - packet completes, LENGTH event, then drain
   * - packet ends in any other way before TLAST was accepted
     - drain
   * - START while draining
     - START_ERR event, START ignored

During the drain the feed accepts and discards beats up to and including
TLAST, and ``STATUS.DRAIN`` is set. ``CTRL.FLUSH`` ends a drain at once, for
use after firmware has reset the key unit.

Events
------

``EVENTS`` is write-one-to-clear. ``o_irq`` is high while any bit of
``EVENTS & IRQ_EN`` is set. An event raised in the same cycle as a write that
clears it stays set.

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - Bit
     - Name
     - Raised when
   * - 0
     - DONE
     - the result registers hold a new result
   * - 1
     - RX_TIMEOUT
     - the receive window ended before the SFD match
   * - 2
     - SFD_TIMEOUT
     - no SFD within ``SFD_TIMEOUT`` symbols of confirmation; acquisition restarts (not raised for a preamble loss)
   * - 3
     - UNDERRUN
     - polarity underrun or early TLAST; the packet is aborted
   * - 4
     - LENGTH
     - the last needed word came without TLAST
   * - 5
     - START_ERR
     - START while busy, while draining or while ``FLUSH_REQ`` is set
   * - 6
     - CFG_ERR
     - START with an invalid configuration
   * - 7
     - ADC_GAP
     - ``i_adc_valid`` low during a packet; the packet is aborted
   * - 8
     - ABORTED
     - a packet ended by ABORT, underrun, ADC gap or RX timeout
   * - 9
     - PRE_CONFIRM
     - the preamble was confirmed
   * - 10
     - SFD_MATCH
     - the SFD matched
   * - 11
     - PRE_LOSS
     - the despread preamble stayed below ``LOSS_FRAC`` of its reference before an SFD match (see ``SFD_LOSS``); acquisition restarts as after an SFD timeout

After any abort every unit is idle within 16 cycles of the abort, and
``STATUS.BUSY`` clears in the cycle after the last unit is idle. ABORTED is
raised in that cycle, so it follows RX_TIMEOUT, UNDERRUN and ADC_GAP by a few
cycles. Firmware that waits for the end of a packet waits for DONE or
ABORTED.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - START and ABORT in one write
     - ABORT wins. A running packet is aborted, an idle block stays idle, no START_ERR is raised
   * - ABORT in the cycle the result completes
     - the result is kept and DONE is raised; the ABORT finds the block idle and does nothing
   * - ABORT after DONE
     - no effect
   * - CIR window read while busy
     - PSLVERR, data zero, no effect on the datapath
   * - reset during an APB transfer, or during its setup cycle
     - the transfer ends after reset with PSLVERR and no effect, in the cycle given under Reset
   * - register write during a packet
     - programmed set only; the active set is unchanged until the next START
   * - FLUSH and START in one write
     - FLUSH is applied first, so the START is then judged with ``FLUSH_REQ`` and the drain clear
   * - EVENTS write and a new event of the same bit in one cycle
     - the bit stays set
   * - counter write and an increment of the same counter in one cycle
     - the counter reads 1 afterwards (``CNT_FALSE_DET``, ``CNT_SFD_TO``, ``CNT_PRE_LOSS``)

Register map
------------

Addresses are byte offsets. Unmapped addresses, and writes to read-only
registers, complete with PSLVERR and have no effect. Reads of mapped
registers complete with no wait state, except the CIR window, which inserts
two wait states.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Register
     - Access
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x43555742
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
   * - 0x008
     - CTRL
     - WO
     - 0 START, 1 ABORT, 2 FLUSH; reads as zero
   * - 0x00C
     - STATUS
     - RO
     - 0 BUSY, 3:1 PHASE, 4 DRAIN, 5 FLUSH_REQ, 6 RESULT_VALID (reset 0x20)
   * - 0x010
     - EVENTS
     - W1C
     - event bits 11:0 (reset 0)
   * - 0x014
     - IRQ_EN
     - RW
     - 11:0, reset 0
   * - 0x018
     - SYSTIME_LO
     - RO
     - system time 31:0; a read latches bits 39:32 into SYSTIME_HI
   * - 0x01C
     - SYSTIME_HI
     - RO
     - 7:0 system time 39:32 as latched
   * - 0x020
     - CNT_FALSE_DET
     - RW
     - 15:0 detections not confirmed, saturating; any write clears
   * - 0x024
     - CNT_SFD_TO
     - RW
     - 15:0 SFD timeouts, not counting preamble losses, saturating; any write clears
   * - 0x028
     - CNT_PRE_LOSS
     - RW
     - 15:0 preamble losses (reset 0), saturating; any write clears
   * - 0x040
     - PRE_CFG
     - RW
     - 6:0 CODE_LEN (reset 127), 12:8 SPREAD (reset 4)
   * - 0x044
     - ACQ_CFG
     - RW
     - 7:0 DET_FACTOR (reset 0x80), 11:8 LAG_TOL (reset 2), 15:12 BIN_COUNT, bins minus one (reset 0), 23:16 CONF_FACTOR (reset 0x80)
   * - 0x048
     - NCO_START
     - RW
     - 23:0 centre NCO increment, signed (reset 0)
   * - 0x04C
     - BIN_STEP
     - RW
     - 23:0 NCO increment between frequency bins (reset 0)
   * - 0x050
     - SFD_CFG
     - RW
     - 6:0 SFD_LEN (reset 8), 15:8 SFD_THR (reset 0x80), 27:16 SFD_TIMEOUT (reset 256)
   * - 0x054
     - STS_CFG
     - RW
     - 1:0 SEG_COUNT minus one (reset 0), 16:8 SEG_LEN in 512 chips (reset 16), 31:24 WIN_PRE (reset 32)
   * - 0x058
     - STS_GAP
     - RW
     - 19:0 chips between segments (reset 0)
   * - 0x05C
     - STS_OFFSET
     - RW
     - 19:0 chips from the RMARKER to the first STS chip (reset 0)
   * - 0x060
     - FE_CFG
     - RW
     - 3:0 DC_SHIFT (reset 10), 15:8 BLANK_HOLD (reset 4), 31:16 DRIFT_RATIO (reset 0x2000)
   * - 0x064
     - FP_CFG
     - RW
     - 7:0 NOISE_FACTOR (reset 0xB0), 15:8 PEAK_FRAC (reset 0x04), 21:16 QUANTILE (reset 32), 26:24 RUN_LEN in tap pairs (reset 1)
   * - 0x068
     - FP_CONS
     - RW
     - 7:0 CONS_TAPS (reset 8), 15:8 CONS_POW (reset 0x40), 23:16 REL_FRAC (reset 0x80), 31:24 CONS_PRE (reset 0x80)
   * - 0x06C
     - RX_TIMEOUT
     - RW
     - 23:0 receive window in units of 256 chips, 0 for none (reset 0)
   * - 0x070
     - NBI_CFG
     - RW
     - 0 NBI_EN (reset 1), 15:8 NBI_THR (reset 96), 18:16 NBI_MU (reset 1)
   * - 0x074
     - SFD_LOSS
     - RW
     - 7:0 LOSS_FRAC in 1/256 of the preamble amplitude (reset 0x60), 15:8 LOSS_COUNT in symbols with 0 for no loss exit (reset 8), 17:16 REF_SHIFT leak of the preamble reference with 0 acting as 1 (reset 2)
   * - 0x078
     - FP_EDGE
     - RW
     - 9:0 EDGE_CURV (reset 223)
   * - 0x080 to 0x09C
     - PRE_CODE0 to 7
     - RW
     - element ``16*w + j`` at bits ``2j+1:2j`` of word ``w`` (reset 0)
   * - 0x0A0 to 0x0AC
     - SFD_PAT0 to 3
     - RW
     - element ``16*w + j`` at bits ``2j+1:2j`` of word ``w``; element 0 is sent first (reset 0)
   * - 0x100
     - RES_FLAGS
     - RO
     - 0 VALID, 1 NO_FP, 2 INCONSISTENT, 3 NONCOH, 4 GAIN_CHANGED, 5 PRE_NONE, 11:8 RELIABLE per segment
   * - 0x104
     - RES_TS_LO
     - RO
     - timestamp 31:0
   * - 0x108
     - RES_TS_HI
     - RO
     - 7:0 timestamp 39:32
   * - 0x10C
     - RES_FP
     - RO
     - 7:0 FP_TAP, 13:8 FP_FRAC, 25:16 PRE_FP
   * - 0x110
     - RES_POW
     - RO
     - 15:0 FP_POW, 31:16 PEAK_POW
   * - 0x114
     - RES_NOISE
     - RO
     - 15:0 NOISE, 31:16 QUALITY
   * - 0x118
     - RES_FREQ
     - RO
     - 23:0 NCO increment in force at the SFD match, signed
   * - 0x11C
     - RES_GAIN
     - RO
     - 5:0 gain code captured at confirmation, 15:8 net aligner slip in samples, signed
   * - 0x120 to 0x12C
     - RES_PHASE0 to 3
     - RO
     - 15:0 residual phase of segment s, 2π = 65,536
   * - 0x130 to 0x13C
     - RES_BLANK0 to 3
     - RO
     - 17:0 blanked samples in segment s
   * - 0x140
     - RES_NBI
     - RO
     - 23:0 NBI_FREQ detected interferer frequency as an NCO increment, signed, 25:24 NBI_STATE (0 off, 1 searching, 2 notching, 3 tracking)
   * - 0x200
     - CIR_SEL
     - RW
     - 0 MEM (0 preamble, 1 STS), 3:2 PAGE, 5:4 FIELD
   * - 0x800 to 0xBFC
     - CIR_WIN
     - RO
     - one word of tap ``PAGE*256 + (offset - 0x800)/4``

CTRL bits are one-cycle commands. Reserved bits read as zero and ignore
writes. Result registers are cleared at START and written together when DONE
is raised. The meaning and scale of each configuration field and result is
given in the chapter of the unit that uses it.

``RES_FLAGS.INCONSISTENT`` is set when the STS first path does not agree with
the preamble first path in position or power, when the STS shows less power
per pulse at the preamble first path than the preamble does there, or when
the STS power of the first path is less than eight times the energy that the
samples of its pulse phase carry without correlation, or when blanking took
more than 1/64 of the pulses at any pulse phase (first-path chapter,
Consistency). With the reset values it is set, or ``NO_FP`` is, in at least
99% of packets whose early energy carries a copy of the preamble and STS
pulses uncorrelated with the key unit's polarities, at any power of either,
and of packets whose STS does not match those polarities. Early energy
present only during the STS is flagged where the blanking of the samples it
saturates crosses that limit, and where it becomes the first path, except
with the probability with which the coherence test passes a residue (0.47%
per tested tap). Otherwise it leaves the first path within 0.3 ns as often
as the same channel without it does.
The Consistency section of the first-path chapter states the scope and the
populations that measure it.

CIR readout window
------------------

While ``STATUS.BUSY`` is clear the window reads the two CIR memories. The
preamble CIR has 1,024 taps in four pages; FIELD 0 is the real part and FIELD 1
the imaginary part, each sign-extended to 32 bits. The STS CIR has 256 taps in
page 0; FIELD 0 and 1 are the real and imaginary parts of the coherent sum,
FIELD 2 bits 31:0 and FIELD 3 bits 16:0 the non-coherent sum. Other
combinations read zero.

Limits
------

* Preamble length against offset. At 40 ppm on channel 9 and ``B = 4,064`` the
  search uses bins of half a turn per block (``BIN_STEP`` 1,032) and needs
  eleven of them (``BIN_COUNT`` 10), with ``CONF_FACTOR`` 0x70 and ``LAG_TOL``
  0. With the offset in the last bin and no false detection, blocks 0 to 19
  sweep ten bins, block 21 confirms block 20, blocks 22 and 23 are held, the
  estimate acts from block 24, which becomes the qualification reference, and
  the sixteen loop updates of blocks 25 to 40 are applied by the start of
  block 42. A false detection holds its bin one block, and the held block can
  detect again, so the extra blocks of ten wrong bins at a detection rate of
  0.3 per block reach 8 at their 95th percentile. With one block for the
  preamble start within block 0 and those eight, a packet needs 51 blocks, 408
  preamble symbols, ahead of the SFD. With ``BIN_COUNT`` 0 and ``NCO_START``
  within half a turn per block (1,032) of the offset, block 1 confirms and the
  loop is done by block 22, so 184 preamble symbols suffice.
* Confirmation is a probability at the lowest SNR of the requirements (a block
  peak about 12 dB above the off-peak mean). A Monte Carlo of the detection,
  confirmation and sweep rules with the settings above, over offsets uniform
  within 40 ppm, confirms at the preamble lag by block 29, the latest that the
  count above allows, in 97.6% of packets, and in 93.4% of those with the
  offset in the last bin. A bin confirms at its first visit in 92.7% of
  packets averaged over its width, 95.4% at its centre and 85.7% at its edge,
  and an offset near an edge also has the neighbouring bin. The simulation
  keeps the path on one lag, while at 40 ppm it moves 0.33 sample per block
  before confirmation, which lowers the power at the candidate lag in the next
  block. A packet that is not confirmed in its first sweep comes back only
  after a full sweep of 22 blocks, past the preamble. Bins of one turn per
  block (``BIN_STEP`` 2,064, ``BIN_COUNT`` 6) with ``CONF_FACTOR`` equal to
  ``DET_FACTOR`` confirm by block 19, the count with six extra blocks, in only
  75% of packets at this SNR. False confirmations on noise occur about 1.5
  times in 10,000 blocks.
* Bins of one turn at 40 ppm. Seven bins of one turn per block (``BIN_STEP``
  2,064, ``BIN_COUNT`` 6) with ``CONF_FACTOR`` 0x70 and ``LAG_TOL`` 0 need 41
  blocks, 328 preamble symbols, counted as above with six extra blocks for six
  wrong bins. At the lowest SNR they confirm within that count in only 79.8%
  of packets, but at higher SNR the shorter preamble leaves fewer symbols in
  which the SFD matcher can match falsely before the SFD.
* The sixteen loop updates bring the residual frequency below 990 Hz in
  98.5% of packets whose estimate error is 8 kHz RMS, and in 95% at 11 kHz
  RMS, from a block-level simulation of the loop at the lowest SNR.
* If the RMARKER falls within 68 chips before a block boundary and
  ``STS_OFFSET`` is shorter than that distance, the SFD match comes after the
  command cycle of that boundary, and its loop command changes the NCO up to
  68 chips into segment 0 (about 1.7% of RMARKER positions).
* The net slip in ``RES_GAIN`` saturates at -128 and 127 samples, which a
  40 ppm offset reaches about 3,000 symbols of 508 chips after confirmation.
  The slip is counted without saturation underneath, so a slip that returns
  from beyond the limit reads its true value again. A preamble must not run
  longer than that after confirmation.
* Frequency result. ``RES_FREQ`` is the increment of the NCO in
  ``2^-24`` cycle per sample, so one LSB is 59.5 Hz and a carrier offset of
  ``x`` ppm on channel 9 (7,987.2 MHz) reads ``x * 134.2``. A positive value
  means that the received carrier is above the local one. For a packet with
  the preamble of the limit above at the SNR of use case 1, confirmed within
  the count of that limit, ``RES_FREQ`` is within 16 LSB (952 Hz) of the
  channel's true offset in at least 95% of packets. This residual costs
  less than 1 dB over a 131,072-chip STS segment.
* The STS window may start up to 511 samples before the STS offset. The STS
  units see the sample stream delayed by 320 cycles, so an STS offset of zero
  is served.
* The receive window must end before the chip index wraps, at 2^24 chips.
* The result (DONE) follows the last STS chip within 1,024 cycles. The last
  STS chip is the cycle in which the ADC presents the last chip of the last
  segment as it arrives through the first path.

Unit interfaces
---------------

The units exchange the streams below, defined in ``cuwb_pkg``. No stream has
backpressure. A pulse field is high for one cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Stream
     - From, to
     - Content
   * - ``ctrl_t``
     - csr to all
     - ``arm`` in cycle A, ``abort``, ``flush``, one-cycle pulses
   * - ``cfg_t``
     - csr to all
     - active configuration, stable from cycle A to the end of the packet
   * - ``smp_t``
     - fe to acq, sfd
     - aligned sample stream: ``chip``, two samples within ±511, ``blank``, aligner fraction
   * - ``smp_t`` (delayed)
     - fe to sts_feed, sts_corr
     - the same stream delayed by exactly ``STS_DELAY`` cycles
   * - ``nco_ctrl_t``
     - acq to fe
     - increment, one-time phase step and drift rate, applied when ``valid``
   * - ``blk_t``
     - acq to sfd
     - block CIR, one lag per cycle; ``qualified`` marks a block eligible for the preamble CIR, and the pass rule decides whether it enters
   * - ``acq_evt_t``
     - acq to all
     - ``confirm`` with peak lag and grid, ``false_det``, frequency estimate, idle
   * - ``sym_t``
     - sfd to acq
     - one despread preamble symbol value per grid symbol after confirmation
   * - ``sfd_evt_t``
     - sfd to all
     - ``match`` with the RMARKER sample index, ``timeout``, ``loss`` (high with ``timeout`` when the search ended by preamble loss), idle
   * - ``cir_t``
     - sfd, seg_comb to fp
     - one tap per cycle: address and power; ``first`` and ``last`` frame a pass
   * - ``pre_fp_t``
     - fp to sts_feed
     - preamble first-path tap, fixed in the cycle after the SFD match
   * - ``pulse_t``
     - sts_feed to sts_corr
     - one polarity per pulse with segment, first and last marks, window parity
   * - ``seg_state_t``
     - sts_feed to fe
     - the segment being received, for the blanked counts
   * - ``feed_evt_t``
     - sts_feed to csr, fp
     - underrun, length, drain, flush request, done, window base, fraction sums
   * - ``bank_t``, ``bank_rd_t``, ``bank_rel_t``
     - sts_corr and seg_comb
     - bank ready, random read with ``BANK_RD_LAT`` latency, release
   * - ``comb_res_t``
     - seg_comb to csr
     - per-segment phase and reliability, combining mode, done
   * - ``fp_res_t``
     - fp to csr
     - first path, timestamp, powers, noise, quality, flags, done
   * - ``cir_rd_t``
     - csr to sfd, seg_comb
     - CIR window read, data after ``CIR_RD_LAT`` cycles
