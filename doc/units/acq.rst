cuwb_acq preamble acquisition
=============================

``cuwb_acq`` finds the preamble in the aligned sample stream. It folds the
stream modulo the symbol length over blocks of eight symbols into one of two
fold buffers. While the next block folds into the other buffer, a 64-lane
ternary correlator correlates the finished block circularly against the
preamble code and streams the block CIR, one lag per cycle, to ``cuwb_sfd``.
A drain on that stream computes the power of every lag, the peak, the
off-peak mean and the eight strongest lags. A block detects when its peak
stands far enough above the off-peak mean, and its peak lag becomes the
candidate. The next block confirms the preamble when its power at the
candidate lag passes a second, lower factor. Before confirmation the unit
steps the NCO through a sweep of frequency bins, two blocks per bin. At
confirmation it estimates the residual frequency from the two confirming
blocks, resolves the alias of that estimate from the despread symbols, and
corrects the NCO. From then on it marks as qualified the blocks whose
despread symbols agree in phase with the preamble, so that only those enter
the preamble CIR, and a block-rate carrier loop steers the NCO phase and
increment from the qualified blocks until the SFD match.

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
     - ``code_len``, ``spread``, ``code``, ``det_factor``, ``conf_factor``,
       ``lag_tol``, ``nco_start``, ``bin_step``, ``bin_count``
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
     - NCO commands at block boundaries, see Frequency search
   * - ``o_blk``
     - out
     - ``blk_t``
     - block CIR stream
   * - ``o_evt``
     - out
     - ``acq_evt_t``
     - block start, confirmation, false detection, frequency, idle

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
   * - ``CONF_FACTOR``
     - confirmation factor ``Kc``, u4.4 like ``DET_FACTOR``. The reset value
       0x80 is 8.0
   * - ``LAG_TOL``
     - largest circular lag distance, in samples, from the candidate lag of
       the lags that the confirmation test reads. The reset value is 2
   * - ``BIN_COUNT``
     - number of frequency bins minus one, 0 to 15. The reset value 0 searches
       one bin, ``NCO_START``
   * - ``NCO_START``
     - centre increment of the sweep, signed, in ``2^-24`` cycle per sample
   * - ``BIN_STEP``
     - increment between adjacent bins, unsigned, in ``2^-24`` cycle per
       sample. A bin must not be wider than one turn per block,
       ``BIN_STEP <= 2^23 / B``, which is 2,064 (122.8 kHz) for ``B = 4,064``

With noise alone, independent on every lag, and ``N = 1,024``, a factor of
8.0 lets about three blocks in ten detect. The reset value is kept because a
false detection only costs one block. A higher factor would lose good blocks
at the lowest SNR of the requirements, where their peak is about 12 dB above
the off-peak mean.

The confirmation test reads only the ``2*LAG_TOL + 1`` lags around the
candidate, so its false-alarm rate on noise is about ``(2*LAG_TOL + 1) *
exp(-Kc)`` per candidate. A false confirmation holds the unit until the SFD
timeout, which at the longer preambles is the rest of the packet. With
``LAG_TOL`` 0 and ``Kc`` 7.0 a noise candidate confirms about once in 1,100,
fewer than with the reset values (once in 600), while the preamble at the
candidate lag passes with a power 0.6 dB lower than detection asks for. This
setting is used with the narrow bins of the 40 ppm search (see Frequency
search).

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

The same block also takes the candidate test. Let ``c`` be the candidate lag
in force in the pass start cycle of the block, and the candidate window the
lags ``l`` with ``dist(l, c) <= LAG_TOL`` (see Confirmation). ``Pc`` is the
largest power in the window. The confirmed lag ``q`` is the lowest lag of
the largest power among the lags with ``dist(l, c) <= max(LAG_TOL, 1)``.
Before confirmation the path drifts by up to a third of a sample per block
at 40 ppm, so ``q`` is taken from the confirming block even when the test
reads ``c`` alone. With the same ``k``, ``S1`` and ``Noff``,

* ``C1 = min(Pc >> k, 2^24 - 1)``;
* the candidate test passes when ``16 * C1 * Noff > CONF_FACTOR * S1``.

The test is taken in every block, and its result is used only when there is
a candidate.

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
     - the candidate test passes
     - confirmation, the unit is confirmed and the candidate is cleared
   * - ``c``
     - otherwise
     - ``false_det`` pulse, then ``p`` becomes the candidate if ``det``,
       else the candidate is cleared

``dist(l, c) = min(|l - c|, N - |l - c|)`` is the circular lag distance. A
confirmation by block ``b`` sets ``o_evt.lag = q`` and
``o_evt.grid = 2*b*B + q`` (25 bits) and pulses ``o_evt.confirm``. Both values
hold until the next confirmation and are zero after ``arm`` or ``abort``.
The confirming block need not detect, and its own peak lag ``p`` plays no
part in the confirmation.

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

The first block whose count is eight after the last restart of the
qualification becomes the phase reference ``R = S_b``. The qualification is
restarted by a confirmation and by the estimate command (see Frequency
search). ``R`` is scaled to 12 bits by the smallest shift
``r >= 0`` for which both components of ``R >> r`` lie in -2,048 to 2,047,
and ``R1 = R >> r``. For every block with a count of eight, including the
reference,

``v = S_b.re * R1.re + S_b.im * R1.im`` (33 bits signed).

The reference block qualifies and sets the running mean ``M = v``. A later
block qualifies when ``2*v >= M`` and then updates

``M = M + ((v - M) >> 3)``.

A block that does not qualify leaves ``M`` unchanged. A restart clears the
reference and the counts of both fold buffers in its cycle. A symbol received
in the restart cycle or later still counts for its block. ``cuwb_sfd`` despreads from the first grid symbol
that starts at least 64 chips after the confirmation. The confirmation by
block ``b`` is signalled during block ``b+1``, after the first symbol of block
``b+1`` has started, so block ``b+1`` never has eight symbols. The estimate
command restarts the qualification in cycle ``K_(b+3)``, before any symbol
value of block ``b+3`` arrives and after the first symbol values of block
``b+2``, so block ``b+3`` is the earliest block that can qualify and it is
normally the reference.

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

The NCO of ``cuwb_fe`` starts each packet at ``NCO_START``. The unit changes
it only at block boundaries, through commands on ``o_nco``, and sends no
command after the SFD match, so the NCO holds its phase and increment
through the STS.

Notation
   ``inc`` is an NCO increment in ``2^-24`` cycle per sample, 24 bits signed,
   and every sum of increments is taken modulo ``2^24``. An angle is in
   ``2^-16`` turn. ``LD = L*D``.

   ``mag(v)`` is ``v`` for ``v >= 0`` and ``-v - 1`` otherwise. The 12-bit
   scaling ``sc12`` of a set of complex values takes ``M``, the bitwise OR of
   ``mag`` of every component in the set, finds the smallest ``s >= 0`` with
   ``M >> s < 2048`` and shifts every component right by ``s`` (floor). The
   scaled components lie in -2,048 to 2,047.

   ``angle(x, y)`` is the 14-step CORDIC of the interferer detector of
   ``cuwb_fe`` (section Interferer detection and notch, Angle),
   applied to ``sc12`` of the single value ``x + jy``. It returns a signed
   16-bit angle, and ``angle(0, 0) = 0``. ``angle(X)`` means
   ``angle(X.re, X.im)``.

   The inner product of two lists of eight complex values ``a`` and ``b`` is
   ``dot(a, b) = sum over i of a'[i] * conj(b'[i])`` with ``a' = sc12(a)`` and
   ``b' = sc12(b)``, each list scaled as one set, exact in 28 bits signed per
   component.

   The reciprocal ``RCP = floor(2^24 / LD)`` (19 bits unsigned) is formed
   after ``arm``. An angle ``t`` per block converts to an increment with
   shift ``g`` as

   ``conv(t, g) = (((t * RCP) >> (19 + g)) + 1) >> 1``

   which is ``t * 16 / (LD * 2^g)`` rounded half up. One block is ``2*B``
   samples, so one turn per block is ``2^23 / B`` in increment units.

Command timing
   Boundary ``m`` is the start of block ``m``, for ``m >= 1``. Its command
   cycle ``K_m`` is the cycle after the first valid stream cycle whose chip
   index reaches or passes ``m*B - 15``, and its decision cycle ``D_m`` is
   the first valid stream cycle whose chip index reaches or passes
   ``m*B - 96``. Before the aligner moves, stream chip ``c`` arrives in cycle
   ``A + 13 + c``, so a command in ``K_m`` changes the NCO from the first
   sample of chip ``m*B``, the first of block ``m``.

   A command is ``o_nco.valid`` high for one cycle with ``inc``, ``phase`` and
   ``drift``. Every command carries ``drift = inc``, because carrier and
   sample clock come from one crystal. Commands are sent only in the cycles
   listed below, and a command is not sent if ``i_sfd_evt.match`` was high in
   an earlier cycle after ``arm``. While ``o_nco.valid`` is low, the other
   fields of ``o_nco`` are zero.

   The first command is sent in cycle ``A + 2``, with ``inc = NCO_START``,
   ``phase = 0`` and ``drift = NCO_START``. It leaves the NCO unchanged and
   starts the drift rate of the aligner from ``NCO_START``.

Sweep
   The unit holds a bin position ``j`` from 0 to ``BIN_COUNT``, zero at
   ``arm``. Position ``j`` has the offset ``k(j) = (j + 1)/2`` for odd ``j``
   and ``-j/2`` for even ``j`` (0, +1, -1, +2, -2, ... , -7, +8), and the
   increment ``inc(j) = NCO_START + k(j)*BIN_STEP``. A dwell counter ``c``
   counts the blocks folded in the current bin. It is 1 at ``arm`` and
   saturates at 3.

   At every boundary ``m`` at which the unit is searching, in ``K_m``:

   * if a restart is pending (see SFD timeout), ``j = 0``, ``c = 1`` and a
     command with ``inc(0)`` is sent;
   * else if ``BIN_COUNT > 0``, ``c >= 2`` and there is no candidate, the
     bin switches. ``j`` becomes ``j + 1``, or 0 after ``BIN_COUNT``,
     ``c = 1`` and a command with ``inc(j)`` of the new ``j`` is sent;
   * otherwise ``c = c + 1`` and no command is sent.

   Sweep commands carry ``phase = 0``. A boundary at which the bin switched
   or restarted closes the old bin. The block before it, block ``m-1``, is
   evaluated after ``K_m`` and cannot become the candidate. It is handled as
   in the confirmation table with ``det`` and the candidate test taken as
   low, except that a ``false_det`` pulse is still raised if a candidate was
   present and the block did not confirm it. With that rule a candidate and
   its confirmation always come from two adjacent blocks of one bin, and the
   bin is held while a confirmation is pending. With ``BIN_COUNT = 0`` no bin
   switches.

   A block folded ``x`` turns per block away from the offset keeps about
   ``sinc(x)^2`` of its peak power, 0.9 dB less at a quarter turn and 3.9 dB
   less at half a turn. Bins of one turn per block therefore confirm poorly
   near their edges at the lowest SNR, and a wide search uses bins of half a
   turn (``BIN_STEP = 2^22 / B``) with twice as many positions. The
   interface specification gives the resulting preamble (section Limits).

Strongest lags
   For every pass the unit forms a list of the ``ACQ_STRONG = 8``
   strongest lags of the block, with their complex values ``C_b[l]``. The key
   of a lag is ``pow[l] >> 15`` (24 bits). The list holds the lags of the
   eight highest keys, ordered by key from high to low and, among equal keys,
   by lag from low to high. The list of block ``b`` is used after the pass of
   block ``b`` and is replaced by the next pass.

Estimate
   Let block ``b`` confirm the candidate block ``b-1``. The estimate is taken
   between block ``b`` and the next block, which is folded in the same bin,
   because the candidate block may hold the preamble only in its last part
   and would bias the step. With ``l_0`` to ``l_7`` the list of block ``b``,
   ``u[i] = C_b[l_i]`` and ``v[i] = C_(b+1)[l_i]``, the estimate of the phase
   step per block is

   ``te = angle(dot(v, u))``

   which is known only modulo one turn per block. The pass of block ``b+1``
   ends at least 47 cycles before ``D_(b+3)``.

Alias
   The despread symbols choose the turn. Let ``y_0, y_1, ...`` be the values
   of ``i_sym`` received after the confirmation pulse, up to and including
   the cycle before ``D_(b+3)``. ``s_y`` is the smallest ``s >= 0`` with
   ``(mag(y_0.re) | mag(y_0.im)) >> s < 512``, and every value is scaled to
   ``y'_n = clamp(y_n >>> s_y, -2048, 2047)`` per component. Then

   .. code-block:: text

      Y1 = sum over n >= 1 of y'_n * conj(y'_(n-1))      30 bits signed
      z_n = (y'_n + y'_(n+1)) >>> 1                      for every n with y'_(n+1)
      Y2 = sum over n >= 2 of z_n * conj(z_(n-2))        30 bits signed
      c1 = 8 * angle(Y1)                                 step per block, one-symbol lag
      c2 = 4 * angle(Y2)                                 step per block, two-symbol lag
      c  = c2 + 2^18 * ((c1 - c2 + 2^17) >> 18)
      k  = clamp((c - te + 2^15) >> 16, -3, 3)
      tf = te + k * 2^16                                 19 bits signed

   A symbol is ``N`` samples, an eighth of a block. ``c1`` resolves the step
   per block within four turns either way but is noisy at the lowest SNR.
   ``c2`` is the step over two symbols of adjacent sums, which has about half
   the noise and a range of two turns, so ``c1`` only chooses its turn. With
   fewer than four symbol values (no term in ``Y2``) ``c = c1``, and with
   fewer than two ``k = 0``. The clamp keeps ``tf`` within 19 bits, and a
   strong preamble can confirm in a bin up to about two turns from the
   offset.

Estimate command
   The bin is held for one more block after the confirmation, so that blocks
   ``b-1`` to ``b+2`` are folded at one increment ``inc_c`` and the symbols
   of the alias check do not straddle a change. In ``K_(b+3)`` the unit sends

   ``inc = inc_c + conv(tf, 0)``, ``phase = 0``, ``drift = inc``

   and restarts the qualification in the same cycle. ``inc`` becomes the loop
   increment ``inc_l``. No command is sent in ``K_(b+1)`` or ``K_(b+2)``.

Carrier loop
   The loop follows the phase of every qualified block against the preamble
   CIR. Its reference lags are the list ``r_0`` to ``r_7`` of the first
   block that qualifies after the estimate command (the qualification
   reference). The sums ``Q[i]`` (26 bits signed per component) are loaded
   with ``C_ref[r_i]``. They stay fixed for the first twelve updates, because
   a running sum of blocks that still rotate trails the current phase and
   shrinks the error, and then they accumulate the next 63 qualified blocks.

   For every later qualified block ``q``, with ``w[i] = C_q[r_i]``:

   .. code-block:: text

      e  = angle(dot(w, Q))                    Q before the update by block q
      g  = 3 for n < 4, 4 for n < 12, 5 otherwise
      inc_l = inc_l + conv(e, g)
      Q[i]  = Q[i] + w[i]                      for 12 <= n < 75

   where ``n`` counts the qualified blocks between the reference and block
   ``q``. Block ``q`` sends its correction in ``K_(q+2)``:

   ``inc = inc_l``, ``phase = 128 * e``, ``drift = inc``

   The phase step is half the measured error and the frequency gain starts at
   1/8 and falls to 1/32 after twelve updates. A block that does not qualify
   changes nothing. Before its correction is sent the loop has already seen
   the next block, so the frequency gain is kept at or below 1/8 to keep the
   loop stable with that delay. After 75 updates ``Q`` is frozen, and the
   loop keeps running against it.

Frequency output
   ``o_evt.freq`` is zero from ``arm``. A confirmation sets it to the
   increment of the confirmed bin in the cycle of the ``confirm`` pulse, and
   every later command of the estimate or the loop sets it to its ``inc`` in
   the command cycle. It holds between these events, through an SFD timeout,
   and after the SFD match, so in the match cycle and later it is the
   increment that the NCO applies through the STS. ``abort`` clears it.

SFD timeout
   ``i_sfd_evt.timeout`` clears the estimate, the alias sum and the loop, and
   makes a restart pending, if the unit is confirmed. A timeout while the
   unit searches has no effect here either. The restart takes effect at the first boundary
   whose command cycle follows the timeout cycle, and the sweep starts again
   from ``j = 0`` as after ``arm``. It repeats while the receive window is
   open. A restart pending at a boundary is sent even with
   ``BIN_COUNT = 0``, because the loop may have moved the NCO. A timeout in
   the cycle before ``K_m`` makes ``K_m`` carry the restart in place of any
   estimate or loop command. A timeout in ``K_m`` itself does not stop the
   command of ``K_m``, which still sets ``o_evt.freq``.

Abort and arm
   ``abort`` and ``arm`` clear every state of the sweep, the estimate and the
   loop, and the NCO itself restarts from ``NCO_START`` at ``arm`` in
   ``cuwb_fe``. No command is sent in a cycle after an ``abort``.

Timing
   Boundary ``m`` acts on the result of the pass of block ``m-2``, whose
   last lag leaves at least 183 cycles before chip ``m*B`` reaches the unit
   (see Pass timing). Each loop update completes within 70 cycles of that
   last lag. The alias check starts from the symbols received before
   ``D_m`` and completes within 60 cycles, at least 20 cycles before
   ``K_m``. ``RCP`` is formed by a 25-step restoring division after ``arm``,
   and ``t * RCP`` by a serial shift-and-add multiply of one 20-bit add per
   cycle, so no stage holds a divide or a wide multiply.

Size parameters
---------------

The top module takes the size parameters below. Each defaults to the size
of the block, and everything above describes the unit at these defaults.
Smaller values serve the layout of the unit alone (``PNR_PARAMS_cuwb_acq``
in ``syn/config.mk``). They keep every submodule and pipeline stage but
shrink the fold buffers, the correlator and the strongest-lag list. A unit
built with smaller values is not simulated, because every legal
configuration needs a longer symbol and the estimate reads eight lags.

.. list-table::
   :header-rows: 1
   :widths: 16 12 30 42

   * - Parameter
     - Default
     - Legal values
     - Sets
   * - ``LANES``
     - 64
     - power of two, at least 4
     - correlator lanes and fold banks per buffer
   * - ``SYMBOL_MAX``
     - 1,024
     - multiple of ``LANES``, at most 1,024
     - longest symbol ``N`` in samples, and so the rows of each fold bank
   * - ``STRONG``
     - 8
     - 2 to 8
     - entries of the strongest-lag list of the estimate and the carrier
       loop, and the length of the inner product ``dot``

Layout pieces
-------------

At its layout sizes the unit still synthesizes to more than 60,000 cells,
because most of its arithmetic has fixed widths that no size parameter
reaches. It is laid out as its nine submodules, each with the parameters
that ``cuwb_acq`` passes to it at its layout sizes (see the architecture
chapter, Layout pieces).

.. list-table::
   :header-rows: 1
   :widths: 22 14 30 34

   * - Piece
     - Instance
     - Layout parameters
     - Contains
   * - ``cuwb_acq_nco``
     - ``u_nco``
     - none
     - frequency sweep, estimate and carrier loop, with the alias check
       (``cuwb_acq_alias``), its two sums of conjugate products
       (``cuwb_acq_conj_sum``) and its two angle CORDICs
   * - ``cuwb_acq_peak``
     - ``u_peak``
     - none
     - peak, off-peak mean, candidate window and the two ratio tests
   * - ``cuwb_acq_dot``
     - ``u_dot``
     - ``COUNT`` 2
     - inner product of the strongest lags and its angle CORDIC
   * - ``cuwb_acq_fold``
     - ``u_fold``
     - ``BANKS`` 4, ``SYMBOL_MAX`` 16
     - both fold buffers and their register files
   * - ``cuwb_acq_qual``
     - ``u_qual``
     - none
     - block qualification
   * - ``cuwb_acq_corr``
     - ``u_corr``
     - ``LANES`` 4
     - ternary correlator and its rotator
   * - ``cuwb_acq_pow``
     - ``u_pow``
     - none
     - lag power
   * - ``cuwb_acq_strong``
     - ``u_strong``
     - ``COUNT`` 2
     - strongest-lag list
   * - ``cuwb_acq_ctl``
     - ``u_ctl``
     - none
     - block timing, fold writes, search and confirmation

No piece contains the cells of ``cuwb_acq`` itself, which are one flop
(``pass_qual_r``) and four gates.
