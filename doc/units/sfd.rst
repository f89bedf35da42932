cuwb_sfd preamble CIR and SFD unit
==================================

``cuwb_sfd`` starts work when the acquisition confirms the preamble. From then
on it despreads every received preamble symbol on the acquisition grid, hands
the symbol values to ``cuwb_acq``, and correlates the most recent symbol
values against the programmed SFD pattern. A match gives the RMARKER. In
parallel it accumulates every qualified block CIR from ``cuwb_acq`` into the
preamble CIR, a 1,024-tap complex memory, and streams the power of every
written tap to ``cuwb_fp``. While the unit is idle the preamble CIR can be
read through the CIR readout window.

Below, ``L = CODE_LEN``, ``D = SPREAD``, ``N = 2*L*D`` is the symbol length in
samples and ``P = min(256, floor(N/4))``. All arithmetic is on two's
complement integers. ``>>>`` is an arithmetic shift right (floor), and a
shift right of a non-negative value is a floor.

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
     - active configuration, stable from ``arm`` to the end of the packet
   * - ``i_smp``
     - in
     - ``smp_t``
     - aligned sample stream, input of the despreader
   * - ``i_blk``
     - in
     - ``blk_t``
     - block CIR stream, one lag per beat
   * - ``i_acq_evt``
     - in
     - ``acq_evt_t``
     - ``confirm`` with the peak lag ``p`` (``lag``) and the grid ``G`` (``grid``)
   * - ``i_cir_rd``
     - in
     - ``cir_rd_t``
     - CIR readout request
   * - ``o_cir_rd_data``
     - out
     - 32 bits
     - CIR readout data
   * - ``o_sym``
     - out
     - ``sym_t``
     - despread symbol value and its start sample
   * - ``o_cir``
     - out
     - ``cir_t``
     - accumulation stream of tap address and power
   * - ``o_evt``
     - out
     - ``sfd_evt_t``
     - ``match`` with ``rmarker``, ``timeout``, ``idle``

Configuration
-------------

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Reset
     - Meaning
   * - ``CODE_LEN``, ``SPREAD``
     - 127, 4
     - ``L`` and ``D``
   * - ``PRE_CODE``
     - 0
     - code element ``c[e]`` for ``e`` from 0 to ``L - 1``, ternary
   * - ``SFD_LEN``
     - 8
     - number of SFD symbols ``K``, 4 to 64
   * - ``SFD_PAT``
     - 0
     - pattern element ``s[i]`` for ``i`` from 0 to ``K - 1``, element 0 sent first
   * - ``SFD_THR``
     - 0x80
     - match threshold in units of 1/256 of a perfect match (0.5)
   * - ``SFD_TIMEOUT``
     - 256
     - symbols after confirmation without a match before the timeout

A ternary element is +1 (``2'b01``), -1 (``2'b11``) or 0 (``2'b00``).

Operation
---------

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - Behaviour
   * - idle
     - entered after reset, ``abort``, or the end of the last pass after a match. ``o_evt.idle`` is high and the readout is served.
   * - wait
     - entered at ``arm`` and after a timeout. The unit waits for ``i_acq_evt.confirm``.
   * - search
     - entered in the cycle after the confirmation and left at the match or the timeout. Symbols are despread and matched, and passes start.
   * - finish
     - entered at the match and left when a pass in progress has completed and its last tap has left ``o_cir``.

A confirmation is taken only in the wait state. Let ``t_c`` be the cycle in
which ``i_acq_evt.confirm`` is high and ``c_ref`` the chip index on ``i_smp``
in that cycle (valid or not).

Despreader
----------

The first despread symbol starts at ``g_1 = G + k*N`` with the smallest
``k >= 0`` for which ``g_1 >= 2*c_ref + 128``, so its first element arrives at
least 64 chips after ``t_c``. Symbol ``j`` (counted from 1) starts at
``g_j = g_1 + (j-1)*N``. Its value is

.. code-block:: text

   v_j = sum over e = 0 .. L-1 of c[e] * x[g_j + 2*D*e]

computed separately on the real and imaginary parts, in element order, where
``x[n]`` is sample ``n`` of ``i_smp``. Every element sample of a symbol has the
parity of ``g_1``, so sample ``g_j + 2*D*e`` is field ``s0`` (even) or ``s1``
(odd) of chip ``floor(g_j/2) + D*e``. An element whose chip the stream skips
(insert) contributes zero. A drop delays the element to the next valid cycle.
``v_j`` is exact in 17 bits (``|v| <= 127 * 511``), so no rounding or
saturation is applied.

``o_sym.valid`` is high for one cycle per symbol, with ``o_sym.val = v_j`` and
``o_sym.start = g_j``. It is asserted exactly 4 cycles after the cycle in which
``i_smp`` delivered the last element sample, chip ``floor(g_j/2) + D*(L-1)``.
If the stream skipped that chip, the reference is the first valid cycle whose
chip index passed it. Symbols are produced until the match or the timeout,
including the symbol whose decision raises it, and none after.

The search for ``g_1`` steps once per cycle, so ``G`` must lie less than 56
symbols before ``2*c_ref``. An assertion checks that the stream has not
reached ``g_1`` when the search ends.

SFD matcher
-----------

Every symbol ``j`` is followed by one decision over the window of the last
``K`` symbols, ``v_{j-K+1}`` to ``v_j``. Pattern element ``s[i]`` is paired
with ``v_{j-K+1+i}``. Window positions before symbol 1 hold nothing and
contribute zero to every sum. The magnitude measure of a complex value ``z``,
with ``a`` the larger and ``b`` the smaller of ``|z.re|`` and ``|z.im|``, is

.. code-block:: text

   mag(z) = max(a, a - (a >> 3) + (b >> 1))

It lies within about 3% of ``|z|``. The positive elements and the negative
elements of the pattern form two classes, with ``n_p`` and ``n_n`` the number
of +1 and -1 elements among ``s[0]`` to ``s[K-1]`` and ``n = n_p + n_n``.
The decision for symbol ``j`` is computed as follows.

#. Exact window sums are ``A = sum of v_{j-K+1+i}`` over the positions with
   ``s[i] = +1`` and ``B = -sum of v_{j-K+1+i}`` over the positions with
   ``s[i] = -1`` (complex, 23 bits), ``M = sum of mag(v)`` over the window
   (unsigned, 23 bits) and ``W`` the complex sum of the window symbols.
#. The phase reference is ``R = T - W`` with ``T`` the sum of ``v_1`` to ``v_j``
   (29 bits per part). ``R`` is the sum of all symbols before the window,
   which holds only preamble symbols when the window is aligned with the SFD.
   It is zero while ``j <= K``.
#. For the scaling of ``A``, ``B`` and ``M``, with ``nM`` the bit length of
   ``M`` (0 for zero), ``sc = max(0, nM - 11)``, ``M' = M >> sc``,
   ``A' = A >>> sc`` and ``B' = B >>> sc`` per part. ``M'`` is at most 2,047
   and ``A'`` and ``B'`` lie in -2,048 to 2,047.
#. For the scaling of ``R``, ``u = ones(R.re) | ones(R.im)`` with
   ``ones(x) = x`` for ``x >= 0`` and ``-x - 1`` otherwise, ``nR`` the bit
   length of ``u``, ``sr = max(0, nR - 11)`` and ``r = R >>> sr`` per part,
   in -2,048 to 2,047.
#. ``lhs_p = A'.re * r.re + A'.im * r.im`` and
   ``lhs_n = B'.re * r.re + B'.im * r.im`` (25 bits, signed),
   ``lhs = lhs_p + lhs_n`` (26 bits, signed) and
   ``rhs = SFD_THR * M' * mag(r)`` (31 bits, unsigned).
#. The positive class passes when ``n_p = 0``, when ``n_p`` is 1 or 2 and
   ``lhs_p > 0``, or when ``n_p >= 3`` and ``512 * n * lhs_p > n_p * rhs``.
   The negative class passes under the same conditions with ``n_n`` and
   ``lhs_n``.
#. The window matches when ``256 * lhs > rhs`` and both classes pass.

The first condition is the correlation test
``Re((A + B) * conj(R)) / (M * |R|) > SFD_THR / 256`` with the magnitudes
replaced by ``mag`` and the stated truncations. A class of three or more
elements must carry at least half of its share of the threshold,
``Re(A * conj(R)) / (M * |R|) > (1/2) * (n_p / n) * SFD_THR / 256`` and
likewise for ``B``. A class of one or two elements only has to project onto
``R`` with the right sign, because the sum of so few symbols is too noisy for
a share at low SNR. A zero pattern element takes no part in ``A`` or ``B``,
but its symbol counts in ``M``, so preamble energy in a zero position lowers
every score. With ``R`` or ``M`` zero, or without a nonzero pattern element,
the window never matches. An aligned window without noise scores between
about 0.98 and 1.06 in the correlation test, and each class scores its share
``n_p / n`` or ``n_n / n`` of that.

The class conditions are needed because the despread preamble is not constant
under a clock offset. The sample aligner corrects the drift in steps of one
sample, so the despread value at the grid lag fades as the timing drifts off
the strongest path and jumps back at each slip. With 1,016-sample symbols at
40 ppm this repeats about every 25 symbols, and in multipath the magnitude can
swing by 3 to 1 or more. A window that holds faded symbols in its first
positions and recovered ones in its last positions passes the correlation
test for a pattern whose +1 elements lie late. Its -1 positions hold weak
symbols that are mostly in phase with ``R``, so the negative class fails. The
factor of one half leaves room for a class whose symbols fade within the SFD
itself. The protection rests on the -1 class. With three or more -1
elements it asks for half a share, with one or two only for the sign of a few
noisy symbols, and a pattern without -1 elements has none, so its windows are
judged by the correlation test alone. Patterns should therefore hold at least
three -1 elements.

The reference sums every symbol since the confirmation, so a carrier
rotation that the loop has not yet removed makes it lag the window phase. At
5.6 degrees per symbol both tests find the aligned window rarely, and the
class test only rejects the faded preamble windows once the rotation is gone.

The first window over the threshold matches, so for a pattern whose
elements repeat, ``SFD_THR`` must lie above the score of the windows one or
two symbols early. The 64-symbol pattern that repeats each element of
``0 +1 0 -1 +1 0 0 -1`` eight times, for example, scores 0.84 one symbol
early (up to 0.90 after the magnitude error) and would need a threshold of
about 0.94 (240). Its 32 zero positions add their noise magnitude to ``M``,
so the aligned window scores only about 0.92 at 20 dB per symbol and reaches
240 from about 25 dB. The pattern therefore cannot be used at the SNR of the
requirements with this statistic.

On a match ``o_evt.match`` is high for one cycle and ``o_evt.rmarker`` is
``g_j + N``, the start of the grid symbol after the last SFD symbol.
``rmarker`` holds its value until the next match. The match is asserted
exactly 58 cycles after the cycle in which ``i_smp`` delivered the last
element sample of symbol ``j`` (54 cycles after its ``o_sym``), with the same
rule for a skipped chip as above.

SFD timeout
-----------

If the decision for symbol ``j`` is not a match and ``j >= SFD_TIMEOUT``,
``o_evt.timeout`` is high for one cycle, 58 cycles after the last element
sample of symbol ``j``, as a match would be. An ``SFD_TIMEOUT`` of 0 or 1
times out at the first decision. The unit then returns to the wait state. Symbol values, window,
reference and the pass count are cleared, so the next confirmation starts a
fresh preamble CIR and a fresh symbol count.

Preamble CIR accumulation
-------------------------

A pass is the accumulation of one qualified block. A block on ``i_blk`` runs
from the beat with ``first`` to the beat with ``last``, with one lag ``l`` per
valid beat and every lag of ``0`` to ``N - 1`` exactly once. ``qualified`` is
read on the beat with ``first``. A block becomes a pass when all of these hold
on that beat:

* ``qualified`` is set.
* The unit is in the search state, so the beat is later than ``t_c`` and
  earlier than the cycle in which ``o_evt.match`` or ``o_evt.timeout`` is
  high.
* Fewer than 64 passes (``PRE_BLK_MAX``) have started since the confirmation.

Qualified blocks after the 64th pass are ignored. They neither change the
preamble CIR nor appear on ``o_cir``. Every beat of a pass is processed, also
after a match or a timeout that occurs while the pass is in progress.

Lag ``l`` of a pass is stored at tap

.. code-block:: text

   a = (l - p + P) mod N

where ``p`` is the peak lag of the confirmation in force when the pass
started. The first pass after a confirmation writes the block value, and
every later pass adds it to the stored tap. The stored taps are 26 bits per
part. With at most 64 blocks of 20-bit values the sum cannot overflow, so no
saturation is applied. Taps ``N`` to 1,023 are not used.

Each lag is read, added and written back in a pipeline that accepts one lag per
cycle. A lag is read three cycles after its beat and written three cycles
after the read. A later lag for the same tap whose beat follows within three
cycles would therefore read the old value, so the pipeline forwards the newer
sum from its own write stages instead. The result is always the sum in
arrival order. Within one pass this cannot happen because every tap appears
once, but the last lags of one block and the first of the next can meet.

Accumulation stream
-------------------

Every tap written by a pass appears once on ``o_cir``, exactly 12 cycles after
its beat was valid on ``i_blk``:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Field
     - Value
   * - ``addr``
     - tap ``a``
   * - ``pow``
     - ``re^2 + im^2`` of the new tap value, exact, at most 52 bits, zero-extended
   * - ``first``, ``last``
     - copied from the beat, so they frame the pass

CIR readout
-----------

A request with ``i_cir_rd.en`` high and ``mem = CIR_MEM_PRE`` in a cycle in
which ``o_evt.idle`` is high reads tap ``addr``. Two cycles later
``o_cir_rd_data`` holds:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Request
     - Data
   * - ``field`` 0, ``addr < N``
     - real part of the tap, sign-extended to 32 bits
   * - ``field`` 1, ``addr < N``
     - imaginary part, sign-extended
   * - ``field`` 2 or 3, or ``addr >= N``
     - zero
   * - no pass since the last ``arm`` or timeout
     - zero
   * - ``mem = CIR_MEM_STS``, unit not idle, or no request
     - zero

``N`` is taken from the active configuration, which persists after the packet.
If a packet was aborted during its first pass, the taps that pass had not yet
written are undefined.

Arm, abort and idle
-------------------

``arm`` clears the unit and enters the wait state. ``abort`` clears it and
enters the idle state. Both stop every pass and pipeline at once, with no
further RAM write, ``o_sym`` or ``o_cir`` beat from the next cycle, so
``o_evt.idle`` is high in the cycle after an ``abort``. Neither raises
``match`` or ``timeout``, and a match or timeout due in the cycle of an
``abort`` is dropped. After an ``abort`` the unit stays idle until the next
``arm``. ``o_evt.idle`` is low in the wait, search and
finish states. The preamble CIR memory is not cleared.

Timing summary
--------------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Event
     - Cycles after the reference
   * - ``o_sym``, after the last element sample of the symbol
     - 4
   * - ``o_evt.match`` or ``timeout``, after the same sample
     - 58
   * - ``o_cir`` beat, after its ``i_blk`` beat
     - 12
   * - ``o_cir_rd_data``, after the request
     - 2 (``CIR_RD_LAT``)
   * - ``o_evt.idle``, after ``abort``
     - 1

Memory
------

The preamble CIR is one ``cuwb_ram_1r1w`` of 1,024 words of 52 bits (real
part in bits 51:26, imaginary part in bits 25:0). The symbol window is 64
flop entries of 34 bits.
