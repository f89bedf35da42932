cuwb_seg_comb segment combining
===============================

``cuwb_seg_comb`` combines the segment CIRs from ``cuwb_sts_corr`` into the
final STS CIR. Segment 0 is the phase reference and is copied into the
coherent sum. For every later segment the unit estimates the residual phase
against the running coherent sum, derotates the segment by it and adds it in.
The power of every segment tap is also added into a non-coherent sum. Both
sums live in the combined CIR memory, 256 words of 27 + 27 + 49 bits in
``cuwb_ram_1r1w``. Every phase estimate is tested for reliability. The pass
that adds the last segment streams the tap powers of the coherent sum to
``cuwb_fp``, or the non-coherent sum when any segment failed the test, and
the packet result follows.

The sequencer in ``cuwb_seg_comb`` issues the bank reads as tokens that travel
with the data, and owns the combined CIR memory, the stream and the result.
The products, sums, strongest taps, phase and reliability are in
``cuwb_seg_comb_dp``, and the token stages are defined in
``cuwb_seg_comb_pkg``.

All arithmetic is on two's complement integers, ``>>>`` is an arithmetic shift
right (floor), and sums are exact unless stated otherwise.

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
     - ``rel_frac`` only
   * - ``i_bank``
     - in
     - ``bank_t``
     - a segment bank is ready
   * - ``o_bank_rd``
     - out
     - ``bank_rd_t``
     - tap read request to ``cuwb_sts_corr``
   * - ``i_bank_rd_data``
     - in
     - ``acc_cplx_t``
     - tap value, 2 cycles after the request
   * - ``o_bank_rel``
     - out
     - ``bank_rel_t``
     - releases the bank after its last read
   * - ``i_cir_rd``
     - in
     - ``cir_rd_t``
     - CIR readout request
   * - ``o_cir_rd_data``
     - out
     - 32 bits
     - CIR readout data, ``CIR_RD_LAT`` (2) cycles after the request
   * - ``o_cir``
     - out
     - ``cir_t``
     - tap powers of the final CIR
   * - ``o_res``
     - out
     - ``comb_res_t``
     - phases, flags, ``done`` and ``idle``

Combining
---------

Let ``C_g[k]`` be tap ``k`` of segment ``g`` as read from the bank (24 bits
per part), ``A[k]`` the coherent sum (27 bits per part) and ``N[k]`` the
non-coherent sum (49 bits, unsigned). Banks are processed in the order in
which ``i_bank.ready`` hands them over, and every bank is processed in one
pass over ``k = 0`` to 255.

Segment 0 (``i_bank.seg`` zero) is copied: ``A[k] = C_0[k]``,
``N[k] = |C_0[k]|^2`` and its phase is 0. A later segment ``g`` first gets its
phase ``theta_g`` and derotation factor ``(u, v)`` as described below, and then

.. code-block:: text

   t.re = C.re*u - C.im*v          t.im = C.re*v + C.im*u
   D.re = (t.re + 2^14) >>> 15     D.im = (t.im + 2^14) >>> 15
   A[k] = A[k] + D                 N[k] = N[k] + C.re^2 + C.im^2

with ``C = C_g[k]``. The copy of segment 0 is the same computation with
``(u, v) = (32768, 0)`` and ``A``, ``N`` starting from zero, which gives
``D = C`` exactly. ``|C.re|, |C.im| <= 8,372,224``, so a segment power fits 47
bits and four of them fit 49 bits. ``|u + jv|`` stays below
``32,768 * 1.0003``, so ``|D|`` is below ``1.19 * 10^7`` per part and four
segments fit 27 bits. Assertions check both sums for overflow.

Strongest taps
--------------

While a pass writes ``A[k]``, the new value enters a running list of the 8
strongest taps (``ACQ_STRONG``), one tap per cycle in tap order. The power
measure is ``pow[k] = A[k].re^2 + A[k].im^2`` (54 bits, ``POW_W``). Tap ``a``
ranks above tap ``b`` when ``pow[a] > pow[b]``, or when the powers are equal and
``a < b``. The list holds the 8 highest-ranked taps of the pass with their
values ``A[k]`` and powers ``pow[k]``. It is cleared at the start of every
pass, so the list used by segment ``g`` is the one built while segment
``g - 1`` was added.

Phase estimate
--------------

For segment ``g > 0`` the inner product over the list is

.. code-block:: text

   P = sum over the 8 listed taps k of C_g[k] * conj(A[k])

with 55 bits per part, where ``A[k]`` is the value stored in the list.
``theta_g`` is the angle of ``P`` from a vectoring CORDIC:

#. If ``P`` is zero, ``theta_g = 0`` and ``(u, v) = (32768, 0)``.
#. Normalisation. ``w = ones(P.re) | ones(P.im)`` with ``ones(a) = a`` for
   ``a >= 0`` and ``-a - 1`` otherwise, ``m`` the index of the highest set bit
   of ``w`` (``-1`` for zero), ``sh = max(0, m - 19)``, ``x = P.re >>> sh`` and
   ``y = P.im >>> sh``.
#. Quadrant. If ``x < 0``: ``x = -x``, ``y = -y``, ``z = 32768``,
   ``u = -19898``. Otherwise ``z = 0``, ``u = 19898``. In both cases ``v = 0``.
#. Iterations ``i = 0`` to 14, with ``a_i`` = 8192, 4836, 2555, 1297, 651,
   326, 163, 81, 41, 20, 10, 5, 3, 1, 1 (``round(atan(2^-i) * 2^16 / (2*pi))``).
   If ``y < 0``:

   .. code-block:: text

      x, y = x - (y >>> i), y + (x >>> i)     z = z - a_i
      u, v = u - (v >>> i), v + (u >>> i)

   otherwise:

   .. code-block:: text

      x, y = x + (y >>> i), y - (x >>> i)     z = z + a_i
      u, v = u + (v >>> i), v - (u >>> i)

   All updates of one iteration use the values before it.
#. ``theta_g = z mod 65,536`` (``PHASE_W`` = 16, 2π = 65,536), and the final
   ``(u, v)`` is the derotation factor.

``(u, v)`` receives exactly the micro-rotations that turn ``P`` onto the
positive real axis. Its start value 19,898 is ``round(2^15 / K)`` with
``K = 1.64676`` the gain of the 15 iterations, so no gain correction is
needed afterwards and ``(u, v)`` is about ``2^15 * exp(-j*theta_g)``.
``x`` and ``y`` stay within 24 bits and ``u`` and ``v`` within 18 bits.

Reliability
-----------

Segment 0 is always reliable. For a later segment ``g`` the inner product
``P`` is compared against the energies over the same 8 listed taps,

.. code-block:: text

   Es = sum over the 8 listed taps k of C_g[k].re^2 + C_g[k].im^2     (50 bits)
   Ea = sum over the 8 listed taps k of pow[k]                         (57 bits)

with ``pow[k]`` as stored in the list. The segment is reliable when
``|P| / sqrt(Es * Ea)`` is at least ``REL_FRAC / 256``, evaluated on
truncated operands with no square root or divide:

#. ``es`` is the smallest even number, 0 or more, with ``Es < 2^(es + 11)``,
   and ``ms = Es >> es``. ``ea`` and ``ma`` are formed from ``Ea`` in the
   same way. Both mantissas are below 2,048.
#. ``sh = (es + ea) / 2``, ``pr = P.re >>> sh`` and ``pi = P.im >>> sh``.
   Because ``|P|^2 <= Es * Ea``, both lie in -2,048 to 2,047.
#. ``Q = pr^2 + pi^2`` (24 bits) and ``R = (r * ms) * (r * ma)``
   (38 bits), with ``r`` the value of ``REL_FRAC``.
#. The segment is reliable when ``Q * 65,536 >= R``, compared exactly.

With ``REL_FRAC = 0`` every segment is reliable, and so is a segment with
``Es`` or ``Ea`` zero. ``REL_FRAC`` (reset 0x80) is an unsigned fraction with 8
fractional bits, so the reset value accepts a segment whose normalised
correlation with the coherent sum is 0.5 or more.

An unreliable segment is still derotated by ``theta_g`` and added to both
sums, and the list for the next segment is built as usual. If any segment of
the packet is unreliable, the last pass streams the non-coherent sum instead
of the coherent powers (see below). The coherent sum in the memory is the same
in both cases.

Result and stream
-----------------

The pass of the bank with ``last_seg`` set also streams the final CIR on
``o_cir``: one tap per cycle for ``k = 0`` to 255, ``addr = k``, ``first`` on
tap 0 and ``last`` on tap 255. When every received segment is reliable,
``pow`` carries the power of the new coherent sum, ``pow[k]``. Otherwise it
carries the new non-coherent sum ``N[k]``, zero-extended to 54 bits. The
decision for the last segment is made before its pass starts, so one pass
serves both cases. One cycle after tap 255, ``o_res.done`` is high for one
cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``phase[g]``
     - ``theta_g``, 0 for segment 0 and for segments not received; cleared at ``arm``
   * - ``reliable[g]``
     - 1 when segment ``g`` was received and found reliable, so segments at or above ``SEG_COUNT`` read 0; cleared at ``arm``
   * - ``noncoh``
     - 1 when any received segment is unreliable, so that ``o_cir`` carries ``N[k]``; cleared at ``arm``
   * - ``done``
     - one cycle after the last tap on ``o_cir``
   * - ``idle``
     - high after reset, after ``done`` and from the cycle after ``abort``; low from the cycle after ``arm``

Timing
------

Let ``r`` be the cycle in which ``i_bank.ready`` is high. For segment 0 the
bank reads of taps 0 to 255 are issued in cycles ``r + 2`` to ``r + 257``.
For a later segment the 8 list reads are issued in cycles ``r + 2`` to
``r + 9`` and the tap reads in cycles ``r + 40`` to ``r + 295``. Tap ``k`` is
on ``o_cir`` 14 cycles after its read, and the bank is released 3 cycles after
its last read. For the last of several segments ``o_res.done`` is therefore
high in cycle ``r + 310``, and for a single segment in cycle ``r + 272``.
Together with the 3 cycles of the bank hand-off in ``cuwb_sts_corr``, the
combining is complete 313 cycles after the stream delivered the chip that ends
the last window (314 when an insert skipped the last chip of an odd window), within the budget of about 340 cycles for bank drain, last
combine and stream. The reliability test of a segment is complete before its
tap reads start, so it adds no latency.

A bank that becomes ready while a pass is running is a protocol error
(assertion). With segments of at least 8,192 chips it cannot happen.

CIR readout
-----------

While ``o_res.idle`` is high, a request with ``i_cir_rd.en`` and
``mem = CIR_MEM_STS`` in cycle ``t`` returns a word on ``o_cir_rd_data`` in
cycle ``t + 2``:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Field
     - Word
   * - 0
     - ``A[addr].re`` sign-extended to 32 bits
   * - 1
     - ``A[addr].im`` sign-extended to 32 bits
   * - 2
     - ``N[addr]`` bits 31:0
   * - 3
     - ``N[addr]`` bits 48:32 in bits 16:0, zero above

An address above 255, a request while not idle and a request with
``mem = CIR_MEM_PRE`` return zero. The memory is not initialised, so it holds
the sums of the last combined packet, partial sums after an abort, and
unknown values before the first packet.

Control
-------

``arm`` clears the phases, the reliability flags, the list and the pipeline,
and the unit waits for the bank of segment 0. ``abort`` ends the packet at the
end of its cycle and ``o_res.idle`` is high from the next cycle. A bank handed
over during an ``abort`` is not released, because ``cuwb_sts_corr`` clears its
own banks.
