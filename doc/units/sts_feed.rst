cuwb_sts_feed polarity feed
===========================

``cuwb_sts_feed`` takes the STS polarities from the AXI4-Stream into a
16-word FIFO and hands them to ``cuwb_sts_corr``, one per pulse, scheduled on
the chip index of the delayed sample stream. It consumes exactly the
polarities of one packet, in order, and keeps the stream clean between
packets by discarding beats up to TLAST whenever a packet ends early.

Below, ``S = 512*SEG_LEN`` is the segment length in chips, ``G = STS_GAP``,
``NSEG = SEG_COUNT`` and ``NP = S/8 = 64*SEG_LEN`` is the number of pulses per
segment. A packet needs ``NW = 2*NSEG*SEG_LEN`` words of 32 polarities. A
comparison "``a`` reaches or passes ``b``" means that the 24-bit difference
``a - b`` (``CHIP_W`` bits) is non-negative as a signed number. ``i_smp`` is
the delayed stream ``o_smp_sts`` of ``cuwb_fe``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 8 16 58

   * - Port
     - Dir
     - Type
     - Use
   * - ``i_ctrl``
     - in
     - ``ctrl_t``
     - ``arm``, ``abort``, ``flush``
   * - ``i_cfg``
     - in
     - ``cfg_t``
     - ``CODE_LEN``, ``SPREAD``, ``SEG_COUNT``, ``SEG_LEN``, ``STS_GAP``, ``STS_OFFSET``, ``WIN_PRE``
   * - ``i_tvalid``, ``o_tready``
     - in, out
     - 1 bit
     - AXI4-Stream handshake
   * - ``i_tdata``, ``i_tlast``
     - in
     - 32 bits, 1 bit
     - polarities, bit 0 first, and last beat
   * - ``i_smp``
     - in
     - ``smp_t``
     - delayed sample stream, for the chip index and the aligner fraction
   * - ``i_sfd_evt``
     - in
     - ``sfd_evt_t``
     - ``match`` with the RMARKER sample index ``R``
   * - ``i_pre_fp``
     - in
     - ``pre_fp_t``
     - preamble first path ``F``, valid from the second cycle after the match
   * - ``o_pulse``
     - out
     - ``pulse_t``
     - one polarity per pulse
   * - ``o_seg_state``
     - out
     - ``seg_state_t``
     - segment being received
   * - ``o_evt``
     - out
     - ``feed_evt_t``
     - events, drain and flush state, window base, fractions, idle

Polarity FIFO
-------------

The FIFO holds 16 words of 33 bits (``i_tdata`` and ``i_tlast``) in flops. A
beat accepted in cycle ``t`` can be used from ``t + 1``. A word leaves the
FIFO in the cycle in which its bit 31 is consumed, so its place counts as free
from the next cycle. The FIFO is emptied at ``arm`` and at ``abort``.

``o_tready`` is high in a cycle when ``i_rst_n`` is high, ``FLUSH_REQ`` is
clear and either of these holds:

* the packet is open, fewer than ``NW`` words have been accepted, and the FIFO
  held fewer than 16 words at the start of the cycle;
* the feed is draining.

A packet is open from the cycle after ``arm`` until TLAST or the last needed
word is accepted, a drain starts, or the packet is aborted. Accepted beats of
an open packet enter the FIFO in order.

Schedule
--------

Let ``M`` be the first cycle after ``arm`` with ``i_sfd_evt.match`` high, and
``Fc`` the first cycle from ``M`` on with ``i_pre_fp.valid`` high. ``R`` is
``i_sfd_evt.rmarker`` in ``M`` and ``F`` is ``i_pre_fp.tap`` in ``Fc``. With
``P = min(256, floor(N/4))`` and ``N = 2*CODE_LEN*SPREAD``, the window base is

``W0 = (R + 2*STS_OFFSET + F - P - WIN_PRE) mod 2^25``

and it is shown on ``o_evt.win_base`` from cycle ``Y = Fc + 4``. Pulse ``n``
(0 to ``NP - 1``) of segment ``s`` is due at chip

``d(s, n) = ((W0 >> 1) + s*(S + G) + 8*n) mod 2^24``

and its window starts at sample ``2*d(s, n) + W0[0]``. Pulses are consumed one
at a time in the order segment 0 pulse 0, pulse 1, and so on, at most one per
cycle. Pulse ``j`` of the packet uses bit ``j mod 32`` of word ``j / 32``.

Delivery
--------

From cycle ``Y`` on, in every cycle ``t`` the oldest pulse not yet consumed,
due at chip ``d``, is handled as follows. ``cp`` is the chip index of the last
valid ``i_smp`` cycle before ``t``.

#. If ``cp`` reaches or passes ``d``, the pulse is late. It is consumed but not
   delivered.
#. Otherwise, if ``i_smp.valid`` is high and ``i_smp.chip`` reaches or passes
   ``d``, the pulse is due. It is delivered in cycle ``t``, except that while
   no pulse of the packet has been delivered yet, a pulse with
   ``i_smp.chip`` not equal to ``d`` is consumed but not delivered.
#. Otherwise the pulse waits.

A delivered pulse sets ``o_pulse.valid`` in cycle ``t`` itself, so that it is
seen with the ``i_smp`` cycle it is due on. The other fields are:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Value
   * - ``pol``
     - the polarity bit, 1 for a positive pulse
   * - ``seg``
     - ``s``
   * - ``first``
     - the pulse is the first delivered pulse of segment ``s``
   * - ``last``
     - ``n = NP - 1``
   * - ``odd``
     - ``W0[0]``

In normal operation pulses arrive every 8 chips, on the valid cycle whose chip
equals ``d`` or, after a whole-chip insert skipped ``d``, on the next valid
cycle. The base is normally known well before the first due chip, because the
STS units see the stream 320 cycles late. If it is known late, the pulses
whose chip has already passed are consumed at one per cycle without being
delivered, and the first delivered pulse is always exactly on its chip. The
correlator can therefore place every pulse on the 8-chip grid of the first
delivered pulse. A late pulse contributes nothing to the CIR, but its
polarity is used, so the polarities that follow keep their positions.

Segment state
-------------

``o_seg_state`` becomes active with ``seg = s`` in the cycle after the first
delivered pulse of segment ``s``. When the last pulse of segment ``s`` is
consumed at due chip ``d``, the end chip ``d + 128`` is noted, and
``o_seg_state.active`` falls in the cycle after the first valid ``i_smp``
cycle whose chip reaches or passes it. The first delivery of segment ``s + 1``
replaces the state of segment ``s`` and cancels its end.

Errors and drain
----------------

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Case in cycle ``t``
     - Outcome
   * - a pulse must be consumed (late or due) and the FIFO is empty
     - ``o_evt.underrun`` in ``t + 1``. The feed consumes nothing more and waits for ``abort``. Drain if the packet is open
   * - a beat with TLAST accepted while more than one word was still owed
     - ``o_evt.underrun`` in ``t + 1``. The feed consumes nothing more and waits for ``abort``. No drain
   * - the last needed word accepted without TLAST
     - ``o_evt.length_err`` in ``t + 1``. The packet completes and the feed drains
   * - ``abort`` while the packet is open
     - drain

A drain starts in ``t + 1``. While draining, ``o_tready`` is high and accepted
beats are discarded. A beat with TLAST ends the drain, so ``o_evt.draining``
is low from the cycle after its acceptance. ``i_ctrl.flush`` clears
``draining`` and ``flush_req`` in the next cycle, including a drain that
starts in that cycle. ``flush_req`` is set by reset and only ``flush`` clears
it. A packet counts as open in cycle ``t`` only if no TLAST is accepted in
``t``.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Meaning
   * - ``done``
     - one-cycle pulse in the cycle after the last pulse of the packet is consumed
   * - ``win_base``
     - ``W0``, from cycle ``Y`` until the next ``arm``, zero before
   * - ``frac_sum``
     - sum of ``i_smp.frac`` over every consumed pulse, taken in the cycle of its consumption
   * - ``frac_rmarker``
     - ``i_smp.frac`` in the first valid ``i_smp`` cycle from ``Y`` on whose chip reaches or passes ``R >> 1``
   * - ``underrun``, ``length_err``
     - one-cycle pulses, see Errors and drain
   * - ``draining``, ``flush_req``
     - flops, see Errors and drain
   * - ``idle``
     - high when no packet runs in the feed. A drain does not count as a packet

``frac_sum``, ``frac_rmarker`` and ``win_base`` are cleared at ``arm`` and
hold until the next one. ``frac_sum`` counts every pulse of the packet,
delivered or late, so the mean fraction is ``frac_sum / (NSEG*NP)``.

The feed is busy from the cycle after ``arm``. It returns to idle in the cycle
in which ``o_seg_state`` of the last segment falls, and in the cycle after
``abort``. ``arm`` while draining or while ``flush_req`` is set is allowed
only together with ``flush``, which is then applied first.
