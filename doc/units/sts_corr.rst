cuwb_sts_corr STS correlator
============================

``cuwb_sts_corr`` correlates the delayed sample stream with the STS pulse
polarities and accumulates one 256-tap complex CIR per segment. Pulses are 8
chips apart and every window is 128 chips long, so 16 pulses are open in every
cycle. The unit has 32 lanes, one per sample of the pair and per open pulse,
and every lane adds or subtracts one sample per cycle. Lane ``(s, k)`` with
``s`` in 0 to 1 and ``k`` in 0 to 15 owns taps ``16*k + 2*i + s`` for ``i``
from 0 to 7, in a private file of eight accumulators per bank. The pulse in
lane ``k`` has passed ``8*k`` to ``8*k + 7`` chips of its window, so a lane
file entry is revisited every eight chips.

There are two banks. Segment ``g`` uses bank ``g mod 2``, and each lane writes
the bank of its own pulse, so the tail of a segment and the head of the next
one may overlap for any gap. When the last pulse of a segment has left the
last lane, the bank is handed to ``cuwb_seg_comb``, which reads it at random
and releases it.

``x[j]`` below is sample ``j`` of ``i_smp`` (``s0`` of chip ``c`` is sample
``2*c``, ``s1`` sample ``2*c + 1``). A sample whose chip never appears on a
valid cycle of ``i_smp`` (skipped by an insert) is zero. Arithmetic is exact
two's complement with no rounding.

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
     - ``arm`` starts a packet, ``abort`` ends it
   * - ``i_cfg``
     - in
     - ``cfg_t``
     - ``seg_count_m1`` only
   * - ``i_smp``
     - in
     - ``smp_t``
     - sample stream delayed by ``STS_DELAY``
   * - ``i_pulse``
     - in
     - ``pulse_t``
     - one pulse, in the cycle of the stream chip it is due on
   * - ``o_bank``
     - out
     - ``bank_t``
     - ``ready`` for one cycle with ``bank``, ``seg`` and ``last_seg``
   * - ``i_bank_rd``
     - in
     - ``bank_rd_t``
     - tap read request
   * - ``o_bank_rd_data``
     - out
     - ``acc_cplx_t``
     - tap value, ``BANK_RD_LAT`` (2) cycles after the request
   * - ``i_bank_rel``
     - in
     - ``bank_rel_t``
     - releases a handed bank
   * - ``o_energy``
     - out
     - ``sts_energy_t``
     - pulse energy of taps 0 to 15 over the packet, final from the hand-off of the last segment
   * - ``o_blank``
     - out
     - ``sts_blank_t``
     - blanked samples of taps 0 to 15 over the packet, final with ``o_energy``
   * - ``o_idle``
     - out
     - 1 bit
     - no packet in progress

Pulse placement
---------------

Pulse ``(g, n)`` has its window start at sample
``W = W0 + 2*(g*(S + G) + 8*n)`` (interface specification, STS window), and
``cuwb_sts_feed`` delivers it on the first valid stream cycle whose chip
reaches or passes ``floor(W/2)``, with ``odd = W mod 2``. Because ``S`` and
``G`` are multiples of 8 chips, every window of a packet starts on the same
chip phase modulo 8. The correlator does not receive ``W`` and rebuilds the
placement from arrival times:

#. The first pulse accepted after ``arm`` sets the packet parity
   ``q = odd`` and the grid phase ``ph = (c_a + q) mod 8``, where ``c_a`` is
   the chip of its arrival cycle. ``odd`` of every later pulse must equal
   ``q`` (assertion).
#. On every valid cycle with chip ``c`` the position is
   ``e = (c - ph) mod 8``. A slot opens in a valid cycle whose position is
   lower than that of the previous valid cycle. In the arrival cycle of the
   grid-setting pulse the previous position is taken as 7, so the first slot
   opens at once when ``q = 0`` and in the next valid cycle when ``q = 1``.
#. The start chip of a slot is ``b = c_o - e_o``, with ``c_o`` and ``e_o``
   the chip and position of the cycle in which it opens.
#. A pulse goes into the first slot that opens in or after its arrival
   cycle. Each slot takes one pulse. A pulse that arrives while another
   pulse is already waiting for the same slot is discarded and contributes
   nothing. Its ``last`` mark is not lost: the waiting pulse carries it from
   then on, so the segment is still handed off.
#. A pulse in the slot with start ``b`` has the effective window start
   ``W' = 2*b - q``.

The ``first`` mark is not used, because the written bits below take its
place.

Pulses are accepted only while ``o_idle`` is low, and not in the cycle of
``arm`` or ``abort``. A pulse must come on a valid stream cycle (assertion).

When the feed delivers every pulse on the valid cycle whose chip equals
``floor(W/2)``, or on the next valid cycle when an insert skipped that chip,
``W' = W`` for every pulse. The feed consumes late pulses without delivering
them (see the ``cuwb_sts_feed`` chapter), so this holds in the block. A pulse
delivered later than that is placed by the rules above as it comes, with a
wrong ``W'``. If the grid-setting pulse is late, the whole packet is shifted.

Accumulation
------------

With ``pol = +1`` for a polarity bit of 1 and ``-1`` for 0, bank ``B`` after
the last pulse of segment ``g`` (``B = g mod 2``) holds, for tap ``k`` from 0
to 255,

.. code-block:: text

   C_g[k] = sum over placed pulses p of segment g of pol_p * x[W'_p + k]

per component, as a signed 24-bit value. A tap that no pulse reached is zero.
In hardware a pulse of slot start ``b`` meets chip ``c`` in lane
``k = floor((c - b)/8)``, entry ``i = (c - b) mod 8``, and adds the pair
``(x[2*c - q], x[2*c + 1 - q])`` to taps ``2*(c - b)`` and ``2*(c - b) + 1``
for ``c - b`` from 0 to 127. With ``q = 1`` the pair is the previous ``s1``
and the current ``s0``, and the previous ``s1`` counts as zero unless chip
``c - 1`` appeared. A drop (valid low) leaves the lanes unchanged. After an
insert the lanes follow the chip index, so the samples of the skipped chip
contribute nothing.

With ``q = 1`` the pair of a skipped chip ``c`` still holds ``x[2*c - 1]``,
the ``s1`` of chip ``c - 1``, which did appear. The even-tap lanes add it to
tap ``2*(c - b)`` in the cycle of chip ``c + 1``, one entry behind the
odd-tap lanes, and skip the zero ``s1`` of chip ``c``. The sum above
therefore holds exactly as written for both parities, and a sample is zero
only when its own chip does not appear.

Every accumulator entry has a written bit. The bits of both banks are cleared
at ``arm`` and ``abort``, and those of one bank when it is released. An entry
whose bit is clear counts as zero, both as the addend of the next pulse and
when it is read. This replaces a first-pulse write, which would be lost for
the taps that an insert skips in the first pulse of a segment.

A segment has at most 131,072 / 8 = 16,384 pulses and every sample lies
within ±511, so ``|C_g[k]| <= 16,384 * 511 = 8,372,224 < 2^23``. The 24-bit
accumulators therefore cannot overflow. An assertion checks every add, and
another checks the sample range.

Pulse energy
------------

Beside the correlation, the unit sums the energy of the samples that the
correlation uses for the first 16 taps, over every segment of the packet.
For ``r`` from 0 to 15,

.. code-block:: text

   E[r] = sum over segments g, over placed pulses p of g, of
          x[W'_p + r].re^2 + x[W'_p + r].im^2

with ``x`` and ``W'_p`` as in the sum above, so a sample whose chip does not
appear counts as zero exactly as it does there, and the same pulses are
placed. ``E[r]`` is the energy that pulse-aligned but uncorrelated signal
leaves in the power of tap ``r``: for samples whose polarities are independent
of the key unit's words, ``|C_g[r]|^2`` has the expectation of the part of
``E[r]`` that segment ``g`` contributes.

``E[r]`` is unsigned, 35 bits wide (``STS_E_W`` in ``cuwb_sts_corr_pkg``): four
segments of at most 16,384 pulses give at most
``65,536 * 2 * 511^2 = 34,225,651,712 < 2^35``. ``o_energy`` holds ``E[r]``
in element ``r``. All 16 are cleared at ``arm`` and ``abort`` and are zero
after reset. ``o_energy`` is final from the cycle of ``o_bank.ready`` with
``last_seg`` set and holds until the next ``arm`` or ``abort``. Between
``arm`` and that cycle it holds partial sums. An assertion checks the adds
for overflow.

In hardware the energy follows lanes ``(0, 0)`` and ``(1, 0)``, which own taps
0 to 15: every sample that such a lane adds to entry ``i`` is also squared
and added to ``E[2*i + s]``. A sample that the lane adds at chip ``c`` is
included in ``o_energy`` from the sixth cycle after the cycle in which
``i_smp`` carries chip ``c``. The last entry of lane 0 comes at least 120
chips before the hand-off of its pulse, so the sum is complete well before
``o_bank.ready``. Samples that these lanes add after the hand-off of the last
segment are not included, so ``o_energy`` holds even when a pulse is placed
after the last one.

Blanked samples
---------------

For the same samples the unit counts those that the front end blanked. Sample
``j`` is blanked when its chip appears on a valid cycle of ``i_smp`` with
``blank`` set. A sample whose chip does not appear is not blanked. For ``r``
from 0 to 15,

.. code-block:: text

   B[r] = number of (g, p), over segments g and placed pulses p of g,
          for which sample W'_p + r is blanked

With ``q = 1`` the pair that a lane adds holds the ``s1`` of chip ``c - 1``,
which is blanked when that chip was, and the ``s0`` of chip ``c``.

``B[r]`` is unsigned, 17 bits wide (``STS_B_W`` in ``cuwb_sts_corr_pkg``),
since four segments of at most 16,384 pulses give at most 65,536.
``o_blank`` holds ``B[r]`` in element ``r``. It follows the same lanes, the
same clear and hold rules and the same timing as ``o_energy``: a sample that
the lane adds at chip ``c`` is included from the sixth cycle after the cycle
in which ``i_smp`` carries chip ``c``, and samples added after the hand-off
of the last segment are not included. An assertion checks the counts for
overflow.

Bank hand-off
-------------

The slot holding a pulse with ``last`` leaves lane 15 in the first valid cycle
whose chip is at or past ``b + 128``. ``o_bank.ready`` is high for one cycle,
3 cycles after the cycle in which ``i_smp`` carries that chip, with ``bank``
and ``seg`` of that pulse and ``last_seg`` set when ``seg`` equals
``SEG_COUNT - 1``. When ``q = 1`` and an insert skipped chip ``b + 127``, the
``s1`` of chip ``b + 126`` is written one cycle later, and ``o_bank.ready``
comes 4 cycles after instead. Every write of the bank has completed by then. The bank stays handed
until ``i_bank_rel.release_bank`` names it. At the end of that cycle its
written bits are cleared, and it may be written from the next cycle on. An
assertion checks that no lane writes a handed bank. With segments of at least
8,192 chips this leaves ``cuwb_seg_comb`` more than 8,000 cycles.

A read request in cycle ``t`` (``i_bank_rd.en``) returns tap
``i_bank_rd.tap`` of ``i_bank_rd.bank`` on ``o_bank_rd_data`` in cycle
``t + 2``, as zero where the written bit is clear. Reads are accepted in any
cycle and have no side effect. ``o_bank_rd_data`` is only meaningful for a
handed bank.

Control
-------

``arm`` and ``abort`` clear the slots, the grid, the lane pipelines, the bank
states and all written bits at the end of their cycle. ``arm`` starts a packet
and ``abort`` ends it. ``o_idle`` goes low in the cycle after ``arm``. It goes
high in the cycle after the release of the bank of segment ``SEG_COUNT - 1``,
or in the cycle after an ``abort``, and is high after reset.
