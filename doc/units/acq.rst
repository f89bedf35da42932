cuwb_acq preamble acquisition
=============================

``cuwb_acq`` finds the preamble in the aligned sample stream. It folds the
stream modulo the symbol length over blocks of eight symbols into one of two
fold buffers. While the next block folds into the other buffer, a 64-lane
ternary correlator correlates the finished block circularly against the
preamble code and streams the block CIR, one lag per cycle, to ``cuwb_sfd``.
A drain on that stream computes the power of every lag, the peak, the
off-peak mean and the eight strongest lags. A block detects when its peak
stands far enough above the off-peak mean, and two consecutive detections at
nearly the same lag confirm the preamble. After confirmation the unit keeps
folding and correlating, and marks as qualified the blocks whose despread
symbols agree in phase with the preamble, so that only those enter the
preamble CIR.

All arithmetic below is exact integer arithmetic. A shift right of a signed
value is arithmetic (floor). Nothing saturates unless stated.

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
     - ``arm`` restarts the unit for a packet, ``abort`` stops it
   * - ``i_cfg``
     - in
     - ``cfg_t``
     - ``code_len``, ``spread``, ``code``, ``det_factor``, ``lag_tol``
   * - ``i_smp``
     - in
     - ``smp_t``
     - aligned sample stream, ``chip``, ``s0`` and ``s1`` used
   * - ``i_sym``
     - in
     - ``sym_t``
     - despread preamble symbols after confirmation
   * - ``i_sfd_evt``
     - in
     - ``sfd_evt_t``
     - ``match`` ends the acquisition, ``timeout`` restarts the search
   * - ``o_nco``
     - out
     - ``nco_ctrl_t``
     - held at zero
   * - ``o_blk``
     - out
     - ``blk_t``
     - block CIR stream
   * - ``o_evt``
     - out
     - ``acq_evt_t``
     - block start, confirmation, false detection, idle

Configuration
-------------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Meaning
   * - ``CODE_LEN``
     - code length ``L``, 31 to 127
   * - ``SPREAD``
     - chips per code element ``D``. ``L*D`` is 64 to 512 chips
   * - ``PRE_CODE``
     - element ``e`` of the ternary code, ``e`` from 0 to ``L-1``
   * - ``DET_FACTOR``
     - detection factor ``K``, unsigned with four fraction bits (u4.4).
       The reset value 0x80 is 8.0, a peak 9 dB above the off-peak mean
   * - ``LAG_TOL``
     - largest circular lag distance, in samples, between the two peaks of a
       confirmation. The reset value is 2
   * - ``BIN_COUNT``, ``NCO_START``, ``BIN_STEP``
     - not used yet

With noise alone, independent on every lag, and ``N = 1,024``, a factor of
8.0 lets about three blocks in ten detect. The reset value is kept because a
false detection only costs one block, and a false confirmation also needs the
next block to detect within ``LAG_TOL`` of the candidate, about once in 2,400
blocks with the reset values. A higher factor would lose good blocks at the
lowest SNR of the requirements, where their peak is about 12 dB above the
off-peak mean.

Block grid
----------

``N = 2*L*D`` is the symbol length in samples and ``B = 8*L*D`` the block
length in chips. Block ``b`` contains chips ``b*B`` to ``(b+1)*B - 1``, that is
samples ``2*b*B`` to ``2*(b+1)*B - 1``, counted from chip 0 after ``arm``.
The first valid stream cycle after ``arm`` is taken as chip 0, and every later
valid cycle carries either the next chip or, after an insert, the chip after
it. Cycles with ``i_smp.valid`` low (drops) are ignored.

Fold
----

The fold position of sample ``x`` of block ``b`` is ``(x - 2*b*B) mod N``. The
fold of block ``b`` is

``F_b[k] = sum of s[x] over the samples x of block b present in the stream with (x - 2*b*B) mod N = k``

for ``k`` from 0 to ``N-1``, per component. A chip skipped by an insert is not
present and contributes nothing, and a blanked sample arrives as zero. Every
position receives at most eight samples of at most 511 in magnitude, so
``F_b`` fits 13 bits signed (``FOLD_W``) with no saturation.

Block ``b`` folds into buffer ``b mod 2``. The first symbol of a block
overwrites its positions and the other seven add to them. A skipped chip that
falls in the first symbol writes zero to its two positions, so a buffer never
carries data from an earlier block. The position is kept by counters of chip
within symbol, symbol within block and block, stepped by one or two chips per
valid cycle.

Each buffer holds 1,088 entries in 64 banks, entry ``k`` in bank ``k mod 64``
at row ``k / 64``. Entries ``N`` to ``N+63`` mirror entries 0 to 63, so any 64
consecutive positions modulo ``N`` are 64 consecutive entries. The mirror is
not written by the fold. It is copied in one cycle at the start of each pass,
through the rotator of the correlator.

Every bank of each buffer is placed behind the register-file wrapper
``cuwb_regfile_1r1w`` (flops with one write port and a combinational read).
The buffer being folded reads and rewrites one row per bank in a cycle, and
one adder per bank, shared by the two buffers, forms the new value. The other
buffer serves the correlator reads and the mirror copy. Writes are held off
while ``i_rst_n`` is low.

Correlator
----------

The correlator computes the circular block CIR

``C_b[l] = sum over e from 0 to L-1 of code[e] * F_b[(l + 2*D*e) mod N]``

for every lag ``l`` from 0 to ``N-1``, per component. The lags are taken in
``nb = ceil(N/64)`` batches. Batch ``j`` covers lags ``64*j`` to
``64*j + 63``, and its lanes beyond ``N-1`` in the last batch are computed but
never sent. Each cycle applies one code element ``e`` to the 64 lanes of a
batch. The 64 entries from ``(64*j + 2*D*e) mod N`` on are read, one row from
each bank, and a two-stage rotator aligns them to the lanes. Elements are
applied in ascending order and lane accumulators are loaded by element 0.

A batch period is ``P = max(L, 64)`` cycles, so that every batch can drain at
one lag per cycle while the next one computes. The correlator reads the fold
buffer for ``(nb-1)*P + L`` cycles, and the last lane results are complete in
cycle ``a_b + (nb-1)*P + L + 7`` (see Pass timing), at most 2,039 cycles after
the pass start (``L = 127``, ``D = 4``).

``|F_b| <= 8 * 511 = 4,088`` and at most 127 code elements are non-zero, so
``|C_b| <= 519,176 < 2^19``, and ``C_b`` fits ``BLK_W = 20`` bits signed.

Pass timing
-----------

The pass of block ``b`` is the correlation of block ``b`` and its stream on
``o_blk``. Let ``u_b`` be the first valid stream cycle whose chip index is at
least ``(b+1)*B + QOFS`` with

``QOFS = L*D + 64`` chips.

The pass starts in cycle ``a_b = u_b + 2`` (the pass start). Lag
``l = 64*j + i`` of block ``b`` is on ``o_blk`` in cycle

``a_b + L + 8 + j*P + i``.

Lags therefore leave in ascending order, contiguously within a batch. When
``L`` exceeds 64 there are ``L - 64`` idle cycles between batches.

The last symbol of block ``b`` (see Qualification) ends at most ``L*D - 1``
chips after chip ``(b+1)*B``, so ``QOFS`` leaves at least 64 cycles, after one
insert, for ``cuwb_sfd`` to deliver its value. ``cuwb_sfd`` delivers a symbol
value 4 cycles after the stream cycle of its last element sample, so every
symbol of block ``b`` arrives before cycle ``a_b - 1``.

The whole pass of block ``b`` must end before block ``b+2`` starts, with the
accumulation in ``cuwb_sfd`` and the evaluation in ``cuwb_fp`` behind it. At
one chip per cycle the last lag leaves
``QOFS + L + 9 + (nb-1)*P + N - 64*(nb-1)`` cycles after chip ``(b+1)*B``.
The smallest margin to ``B`` over all legal ``L`` and ``D`` is 183 cycles, at
``L = 64`` and ``D = 1``.

.. list-table::
   :header-rows: 1

   * - ``L``
     - ``D``
     - ``B``
     - Last lag after ``(b+1)*B``
     - Margin
   * - 64
     - 1
     - 512
     - 329
     - 183
   * - 32
     - 2
     - 512
     - 297
     - 215
   * - 127
     - 1
     - 1,016
     - 770
     - 246
   * - 127
     - 4
     - 4,064
     - 2,669
     - 1,395

The margin must cover the accumulation of the last lag in ``cuwb_sfd``
(12 cycles) and the evaluation in ``cuwb_fp`` (37 cycles after that), so the
result of every pass is complete before the block start of block ``b+2``. A
drop after confirmation adds one cycle. The fold buffer of block ``b`` is read for the
last time long before block ``b+2`` starts to overwrite it.

Block CIR stream
----------------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Value
   * - ``valid``
     - one lag of a block
   * - ``first``
     - lag 0
   * - ``last``
     - lag ``N-1``
   * - ``lag``
     - ``l``
   * - ``val``
     - ``C_b[l]``
   * - ``qualified``
     - the same on every lag of the block, see Qualification

Every block of a packet gets a pass, from block 0 on, until the SFD match.
While ``valid`` is low, ``first``, ``last`` and ``qualified`` are low and the
other fields are undefined.

Lag power, peak and off-peak mean
---------------------------------

For every lag the drain computes the power

``pow[l] = re^2 + im^2``

exactly in 39 bits unsigned. The peak lag ``p`` is the lowest lag of maximum
power, and ``Ppk = pow[p]``.

The peak window is the seven lags ``(p + d) mod N`` for ``d`` from -3 to 3.
With

* ``Sall``, the sum of ``pow[l]`` over all ``N`` lags (49 bits),
* ``Swin``, the sum of ``pow`` over the peak window,
* ``Soff = Sall - Swin`` and ``Noff = N - 7``,

the off-peak mean is ``Soff / Noff``. It is never divided out.

The drain also keeps the ``ACQ_STRONG = 8`` strongest lags of the block with
their powers and complex values, ordered by power from high to low and, among
equal powers, by lag from low to high. The list of a block is held until the
first lag of the next block. It is kept for the frequency estimate and is not
seen at the ports yet.

Detection
---------

Both sides of the comparison are first scaled by one shift so that they fit
24 bits:

* ``k = max(0, bitlen(Soff) - 24)``, where ``bitlen(0) = 0``;
* ``S1 = Soff >> k``;
* ``P1 = min(Ppk >> k, 2^24 - 1)``.

The block detects when

``16 * P1 * Noff > DET_FACTOR * S1``.

This is ``Ppk > K * Soff / Noff`` up to the truncation by ``k``. The clamp of
``P1`` never changes the outcome, because ``P1 >= S1`` then detects for every
``DET_FACTOR``. A block of all zeros does not detect.

Confirmation
------------

The unit is either searching or confirmed. ``arm`` makes it search with no
candidate. A block is evaluated when the unit is searching in its pass start
cycle ``a_b``. An evaluated block with its detection result ``det`` and peak
lag ``p`` is handled as follows.

.. list-table::
   :header-rows: 1

   * - Candidate
     - Block
     - Outcome
   * - none
     - ``det``
     - ``p`` becomes the candidate lag ``c``
   * - none
     - not ``det``
     - nothing
   * - ``c``
     - ``det`` and ``dist(p, c) <= LAG_TOL``
     - confirmation, the unit is confirmed and the candidate is cleared
   * - ``c``
     - otherwise
     - ``false_det`` pulse, then ``p`` becomes the candidate if ``det``,
       else the candidate is cleared

``dist(p, c) = min(|p - c|, N - |p - c|)`` is the circular lag distance. A
confirmation by block ``b`` sets ``o_evt.lag = p`` and
``o_evt.grid = 2*b*B + p`` (25 bits) and pulses ``o_evt.confirm``. Both values
hold until the next confirmation and are zero after ``arm`` or ``abort``.

The outcome of every block, evaluated or not, is decided in the cycle

``a_b + L + 39 + (nb-1)*P + (N - 64*(nb-1))``,

32 cycles after the last lag of the block leaves. A ``confirm`` or
``false_det`` pulse of the block is high in that cycle.

``i_sfd_evt.timeout`` makes the unit search again with no candidate. The first
block evaluated is the first one whose pass start ``a_b`` is later than the
timeout cycle. A block whose pass started earlier is not evaluated, and the
qualification of a pass in progress is kept. A timeout while the unit searches
has no effect.

Qualification
-------------

A symbol belongs to the block in which its grid start ``i_sym.start`` lies,
so block ``b`` owns the eight grid symbols that start at
``2*b*B + p_c + m*N`` for ``m`` from 0 to 7, with ``p_c`` the confirmed lag.
For each block the unit counts the symbol values it receives and sums them,
per component, in 20 bits signed (``S_b``). The count and sum of block ``b``
are taken in the pass start cycle ``a_b`` and include every symbol value
received up to cycle ``a_b - 2``. Given the ``cuwb_sfd`` latency, no symbol of
block ``b`` can arrive later. A block whose count is not eight cannot qualify.

The first block after a confirmation whose count is eight becomes the phase
reference ``R = S_b``. ``R`` is scaled to 12 bits by the smallest shift
``r >= 0`` for which both components of ``R >> r`` lie in -2,048 to 2,047,
and ``R1 = R >> r``. For every block with a count of eight, including the
reference,

``v = S_b.re * R1.re + S_b.im * R1.im`` (33 bits signed).

The reference block qualifies and sets the running mean ``M = v``. A later
block qualifies when ``2*v >= M`` and then updates

``M = M + ((v - M) >> 3)``.

A block that does not qualify leaves ``M`` unchanged. A confirmation clears the
reference and the counts. ``cuwb_sfd`` despreads from the first grid symbol
that starts at least 64 chips after the confirmation. The confirmation by
block ``b`` is signalled during block ``b+1``, after the first symbol of block
``b+1`` has started, so block ``b+1`` never has eight symbols and block
``b+2`` is the earliest block that can qualify.

A block qualifies only if the unit is confirmed in its pass start cycle. No
pass starts after the SFD match (see below). The flag is decided before the
first lag leaves and is the same on all lags of the block. If the match is
signalled in the pass start cycle or later, but before the cycle in which the
first lag leaves, the flag is cleared for the whole block. A match in that
cycle or later leaves the flag as decided, and ``cuwb_sfd`` then applies the
pass rule of the interface specification.

Block start, match and idle
---------------------------

``o_evt.blk_start`` is a one-cycle pulse two cycles after the first valid
stream cycle whose chip index reaches or passes ``b*B``, for every block ``b``
from 0 on. A pulse due in a cycle after the SFD match is not raised, and a
pulse in the cycle of the match is. A pass whose start ``a_b`` falls after the
match cycle does not start.

The pass in progress at the match completes, with its outcome handled as
above. ``o_evt.idle`` is low from the cycle after ``arm``. After the match it
rises two cycles after the later of the match cycle and the outcome cycle of
the pass in progress, if there is one.

``abort`` stops the unit in the next cycle. Every pulse and ``o_blk.valid``
are then low, and ``o_evt.idle`` is high from the cycle after the abort.
``arm`` restarts the unit from block 0 whatever it was doing, and ``abort``
wins over ``arm`` in the same cycle.

Frequency search
----------------

The frequency sweep, the frequency estimate, the carrier loop and the NCO
control are not built yet. ``o_nco.valid`` is held low, every field of
``o_nco`` is zero, ``o_evt.freq`` is zero and ``BIN_COUNT``, ``NCO_START`` and
``BIN_STEP`` are ignored. The acquisition therefore searches one frequency
bin, the NCO increment that ``cuwb_fe`` starts with.
