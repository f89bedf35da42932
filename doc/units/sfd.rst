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
     - ``match`` with ``rmarker``, ``timeout``, ``loss``, ``idle``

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
   * - ``LOSS_FRAC``
     - 0x60
     - loss level in units of 1/256 of the preamble amplitude (0.375)
   * - ``LOSS_COUNT``
     - 8
     - loss count that ends the search, 0 for no loss exit
   * - ``REF_SHIFT``
     - 2
     - leak of the preamble reference, ``s = max(1, REF_SHIFT)``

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
     - entered at ``arm`` and after a timeout or a preamble loss. The unit waits for ``i_acq_evt.confirm``.
   * - search
     - entered in the cycle after the confirmation and left at the match, the preamble loss or the timeout. Symbols are despread and matched, and passes start.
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
chip index passed it. Symbols are produced until the match, the loss or the timeout,
including the symbol whose decision raises it, and none after.

The search for ``g_1`` steps once per cycle, so ``G`` must lie less than 56
symbols before ``2*c_ref``. An assertion checks that the stream has not
reached ``g_1`` when the search ends.

SFD matcher
-----------

The symbols of a search form one run, which starts at the confirmation and
starts again at a frequency step (see Frequency step). Within the run the
symbols are renumbered ``i = 1, 2, ...``, and below ``v_i`` is the value of
the run's symbol ``i``. The symbol count ``j`` of the SFD timeout counts from
the confirmation and is not affected by a new run. Every symbol ``i`` is
followed by one decision over the window of the last ``K`` symbols of the
run, ``v_{i-K+1}`` to ``v_i``. Pattern element ``s[k]`` is paired with
``v_{i-K+1+k}``. Window positions before symbol 1 of the run hold nothing
and contribute zero to every sum. Below, ``sr = max(1, REF_SHIFT)``.

Each symbol value is clipped as it arrives, so that one strong symbol, such
as an impulsive interferer below the saturation level, cannot carry a window
or turn the reference. While ``kept >= 2^(sr+1)`` (see below) and the symbol
does not start a new run, each part is clamped to ``[-2^b, 2^b]`` with
``b = max(0, nR - sr + 1)``, where ``nR`` is the bit length of
``ones(R.re) | ones(R.im)`` for ``R`` as it stands when the symbol arrives,
before the update by that symbol. That bound lies between two and four times
the preamble amplitude. ``v_i`` below is the clipped value, and the
reference takes clipped values too. ``o_sym`` carries the value before the
clip.

The window is judged against the preamble reference ``R`` of the next
section, which holds only symbols before the
window and carries both the phase and the amplitude of the preamble. The
score of a window is its correlation with the pattern projected onto ``R``,
in units of the preamble amplitude, so noise after the end of a preamble
scores near zero however weak it is.

The positive, negative and zero elements of the pattern form three classes,
with ``n_p``, ``n_n`` and ``n_z`` the number of +1, -1 and 0 elements among
``s[0]`` to ``s[K-1]`` and ``n = n_p + n_n``. The decision for symbol ``i`` uses ``R``, ``T`` and ``kept`` after the update
by symbol ``i`` (see below) and is computed as follows.

#. Exact window sums, complex and 23 bits per part, are ``A``, the sum of
   ``v_{i-K+1+k}`` over the positions with ``s[k] = +1``, ``B``, minus the sum
   over the positions with ``s[k] = -1``, ``Z``, the sum over the positions
   with ``s[k] = 0``, and ``C = A + B - Z``.
#. For the scaling, ``q`` is the bitwise OR of ``ones(x)`` over the eight
   parts ``x`` of ``R``, ``C``, ``A`` and ``B``, with ``ones(x) = x`` for
   ``x >= 0`` and ``-x - 1`` otherwise, ``nq`` is the bit length of ``q`` (0
   for zero) and ``t = max(0, nq - 11)``. Then ``r = R >>> t``,
   ``c = C >>> t``, ``a = A >>> t`` and ``b = B >>> t`` per part, each in
   -2,048 to 2,047.
#. ``lhs = c.re * r.re + c.im * r.im``, ``lhs_p = a.re * r.re + a.im * r.im``
   and ``lhs_n = b.re * r.re + b.im * r.im`` (25 bits, signed), and
   ``e = r.re^2 + r.im^2`` (24 bits, unsigned).
#. The correlation test passes when ``2^(8+sr) * lhs > SFD_THR * n * e``.
#. The positive class passes when ``n_p = 0``, when ``n_p`` is 1 or 2 and
   ``lhs_p > 0``, or when ``n_p >= 3`` and
   ``2^(9+sr) * lhs_p > SFD_THR * n_p * e``. The negative class passes under
   the same conditions with ``n_n`` and ``lhs_n``.
#. The window matches when ``n > 0``, ``kept >= 2^(sr+1)``,
   ``mag(R) >= T`` and the correlation test and both classes pass.

Every product and comparison is exact. Because ``R`` settles at ``2^sr``
times the preamble symbol, ``|R| / 2^sr`` is the preamble amplitude ``a``, and
the correlation test reads ``Re(C * conj(R)) / |R| > (SFD_THR / 256) * n *
a``. The conditions on ``kept`` and ``T`` are described with the reference
below. A window aligned with the SFD scores about 1 without noise, less the
cosine of any phase turn between ``R`` and the window. A window of noise
scores zero on average, with a spread of ``sqrt((n + n_z) / 2) / (n * a)``
for unit noise per symbol. With ``R`` zero, or without a nonzero pattern
element, the window never matches.

A zero element enters the correlation with weight -1, because the preamble
has energy where the SFD has none. A window that holds preamble symbols in
zero positions therefore scores less, and a pattern without -1 elements but
with zero elements still differs from the preamble. A zero position of an
aligned window adds only noise with no bias.

The class tests guard against a preamble whose despread value is not
constant. Under a clock offset the sample aligner corrects the drift in steps
of one sample, so the despread value at the grid lag fades as the timing
drifts off the strongest path and jumps back at each slip. With 1,016-sample
symbols at 40 ppm this repeats about every 25 symbols, and in multipath the
magnitude can swing by 3 to 1 or more. A window that holds recovered symbols
in its +1 positions can pass the correlation test while ``R`` still holds
faded ones. Its -1 positions hold preamble symbols in phase with ``R``, so
``lhs_n`` is negative and the negative class fails. A class of one or two
elements only has to project onto ``R`` with the right sign, because the sum
of so few symbols is too noisy for a share at low SNR. The guard therefore
rests on the -1 class, and patterns should hold at least three -1 elements.
With one, the single -1 symbol decides the negative class by its sign alone,
and ``+1 +1 -1 +1`` at ``SFD_THR`` 0xC0 under the slip fade matched inside the
preamble in 61% to 95% of packets at 5.9 to 20 dB in the review of this rule,
while ``-1 -1 +1 -1`` was found in 70.5% at 5.9 dB with 10% early. A pattern
without -1 elements is protected only by its zero elements.

The first window over the threshold matches. A window ``k`` symbols early
holds ``k`` preamble symbols in its first positions, and without noise it
scores

.. code-block:: text

   S_k = ( sum over i < k of w[i] + sum over i >= k of w[i] * s[i-k] ) / n

with ``w[i] = s[i]`` for a nonzero element and -1 for a zero element.
``SFD_THR / 256`` must lie above the largest ``S_k`` for ``k`` from 1 to
``K`` by the margin that the SNR needs. For the 64-symbol pattern that
repeats each element of ``0 +1 0 -1 +1 0 0 -1`` eight times, ``S_1`` is 0.75,
and ``SFD_THR`` 224 (0.875) with ``REF_SHIFT`` 3 finds the aligned window in
89.0% of packets at 10 dB per symbol and 99.6% at 15 dB, against about 25 dB
for ``SFD_THR`` 240 with the rule that this one replaces
(``acc_sfd_study.py --study long --seed 1001``). The pattern cannot be used
at the lowest SNR of the requirements. A window of preamble alone scores
``S_K``, which is 0.67 for ``+1 +1 0 +1``, so that pattern needs a threshold
above 0.67.

No window can match before ``kept`` reaches ``2^(sr+1)``, that is before
symbol ``K + 2^(sr+1)`` of a run, so ``SFD_TIMEOUT`` must exceed the
preamble symbols that the search can see before the SFD plus ``K +
2^(sr+1)``, and a pattern without nonzero elements never matches. START
does not check either, so firmware must.

On a match ``o_evt.match`` is high for one cycle and ``o_evt.rmarker`` is
``g_j + N``, with ``j`` the symbol count of the matching symbol, the start of
the grid symbol after the last SFD symbol.
``rmarker`` holds its value until the next match. The match is asserted
exactly 58 cycles after the cycle in which ``i_smp`` delivered the last
element sample of symbol ``j`` (54 cycles after its ``o_sym``), with the same
rule for a skipped chip as above.

Preamble reference and loss
---------------------------

``R`` is a leaky sum of the symbols that have left the window, ``T`` a leaky
sum of the magnitude of the step between successive such symbols, ``h`` a
loss count and ``kept`` the number of kept symbols, saturating at 16. All four
are zero at the start of a run. The magnitude measure of a complex value
``z``, with ``x`` the larger and ``y`` the smaller of ``|z.re|`` and
``|z.im|``, is

.. code-block:: text

   mag(z) = max(x, x - (x >> 3) + (y >> 1))

and lies within about 3% of ``|z|``. For every symbol ``i > K`` of the run,
the symbol ``u = v_{i-K}``, which has just left the window, is tested against
``R`` and then enters, before the decision for symbol ``i``:

#. ``nR`` is the bit length of ``ones(R.re) | ones(R.im)`` and
   ``w = max(0, nR - 11)``. ``r = R >>> w`` per part, and
   ``y = clamp(u >>> w, -2048, 2047)`` per part.
#. ``p = y.re * r.re + y.im * r.im`` (25 bits, signed) and
   ``e = r.re^2 + r.im^2`` (24 bits, unsigned).
#. ``u`` is lost when ``kept >= 2^(sr+1)`` and ``2^(8+sr) * p < LOSS_FRAC * e``,
   that is when its projection onto a settled ``R`` is below
   ``LOSS_FRAC / 256`` of the preamble amplitude.
#. A lost symbol sets ``h = min(h + 1, 255)`` and leaves ``R`` and ``kept``
   unchanged. A kept symbol sets ``h = max(h - 1, 0)``,
   ``kept = min(kept + 1, 16)`` and ``R = R - (R >>> sr) + u`` per part.
#. Every entering symbol, lost or kept, sets ``T = T - (T >> sr) + m`` with
   ``m = mag(u - u')``, where ``u'`` is the symbol that entered before ``u``
   in the same run, and ``m = 0`` for the first symbol to enter in a run.
   The difference is exact in 18 bits per part.

For symbols ``i <= K`` nothing enters and ``R``, ``T``, ``h`` and ``kept`` keep
their values. ``R`` is 20 bits per part and ``T`` 21 bits unsigned, and
neither can overflow, because ``|R| <= 2^sr * 64,898`` follows from
``|u| <= 64,897`` and the floor of the shift, and ``T`` is bounded by
``2^sr`` times the largest ``m``. The weight of a symbol in ``R`` falls by
``1 - 2^-sr`` with every kept symbol after it, so ``R`` settles at ``2^sr``
times a steady preamble symbol and trails the window by about
``(K + 2^(sr+1) - 1) / 2`` symbols at its centre.

``R`` holds only ``1 - (1 - 2^-sr)^kept`` of its settled value after ``kept`` kept
symbols, which would lower the threshold to a quarter at the first decision.
No symbol is lost and no window matches until ``kept`` reaches ``2^(sr+1)``, by
which ``R`` holds 90% of its value at ``sr = 2``. ``T`` settles at ``2^sr``
times the mean step between symbols, which for noise alone is about 1.25
times the noise amplitude and for a steady preamble much less. The condition
``mag(R) >= T`` therefore holds for a preamble down to about 2 dB per symbol
and fails for a reference built from noise, as after a confirmation on noise.

The search ends by preamble loss after the decision for a symbol when that
decision is not a match, ``LOSS_COUNT`` is not zero and
``h >= LOSS_COUNT``. ``o_evt.timeout`` and ``o_evt.loss`` are then high for
one cycle, 58 cycles after the last element sample of the symbol, as a
match would be. A loss and a timeout due for the same symbol give the loss.
The count rises by one for a lost symbol and falls by one for a kept one, so
occasional weak symbols of a faded preamble cancel, while noise after the
preamble, which is lost in most symbols, reaches ``LOSS_COUNT`` between
``K + LOSS_COUNT`` and about ``K + 1.5 * LOSS_COUNT`` symbols after the last
preamble symbol. Because only
symbols that have left the window are tested, the SFD itself never counts
while the window is aligned with it, whatever runs of zero elements its
pattern holds.

The reset values were chosen with the floating-point Monte Carlo
``dv/accuracy/acc_sfd_study.py --study tune --seed 1`` (tuning seeds, at
5.9 dB and 10 dB per symbol, before the clip was added) and checked with
``--study false`` and ``--study detect`` with ``--seed 1001`` (check seeds),
on symbol streams with unit noise. The lowest SNR per symbol of the
requirements is 3.0 dB. A ternary code of length 127 has 64 non-zero
elements, so against the 1,024 STS pulses of one segment at 15 dB a preamble
symbol has 15 + 10 log10(64/1,024) dB. The m-sequences of 127 elements that
the ranging runs use give 5.9 dB at the strongest sample of a packet whose
first path is also its strongest path (``--study snr``). The figures below
are from the check seeds with the reset values (``LOSS_FRAC`` 0x60,
``LOSS_COUNT`` 8, ``REF_SHIFT`` 2) and ``SFD_THR`` 0x80, for an 8-symbol
pattern with two zero elements drawn as the channel model draws it, 2,000
packets or 4,000 decoys of 64 preamble symbols per entry. The rule that this
one replaces, which normalized every window by its own magnitude and took
every symbol since the confirmation as its reference, is given for
comparison (``--rule old``).

.. list-table::
   :header-rows: 1
   :widths: 36 16 16 16 16

   * - Figure
     - 3.0 dB
     - 5.9 dB
     - 10 dB
     - 20 dB
   * - false match per window of noise after the preamble
     - 5.6e-3 (old 1.4e-2)
     - 3.0e-3 (old 1.4e-2)
     - 1.3e-4 (old 1.4e-2)
     - none in 36,000 (old 1.4e-2)
   * - decoys matched before the search ends
     - 8.4% (old 95%)
     - 3.8% (old 95%)
     - 0.13% (old 95%)
     - none (old 94%)
   * - preamble loss after the last preamble symbol, median and 99th percentile
     - 19 and 49 symbols
     - 18 and 44
     - 16 and 24
     - 16 and 16
   * - aligned window found, no offset
     - 82.3% (old 97.5%)
     - 98.4% (old 100%)
     - 100% (old 100%)
     - 100% (old 100%)
   * - aligned window found, 5.6 degrees per symbol
     - 37.5% (old 21.2%)
     - 79.1% (old 0%)
     - 98.5% (old 0%)
     - 100% (old 0%)
   * - aligned window found, 3 to 1 slip fade every 25 symbols
     - 38.0% (old 67.4%)
     - 67.1% (old 89.1%)
     - 93.9% (old 99.5%)
     - 98.8% (old 100%)

The noise spread of a window is ``sqrt((n + n_z) / 2) / (n * a)``, so the
false-match rate at a fixed ``SFD_THR`` depends on the pattern. At the
lowest SNR no pattern of 8 symbols or fewer keeps noise windows below one in
a hundred by a wide margin. What bounds the damage is the loss exit, which
ends the search 16 to 19 symbols after an 8-symbol preamble at the median.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Pattern
     - false match per window, decoys matched, 3.0 dB
     - the same at 10 dB
   * - 4 symbols, one zero element (drawn)
     - 2.8e-2, 36%
     - 2.1e-3, 1.9%
   * - ``-1 -1 +1 -1``
     - 1.1e-2, 16%
     - 4.7e-4, 0.45%
   * - 8 symbols, two zero elements (drawn)
     - 5.6e-3, 8.4%
     - 1.3e-4, 0.13%
   * - ``0 +1 0 -1 +1 0 0 -1``
     - 2.8e-2, 40%
     - 2.8e-3, 2.6%
   * - 16 symbols, four zero elements (drawn)
     - 8.2e-4, 1.2%
     - none in 40,057, none
   * - 64 symbols, 16 zero elements (drawn)
     - none in 61,661, none
     - none in 40,161, none

A decoy case at 10 dB per symbol with ``0 +1 0 -1 +1 0 0 -1`` therefore
passes 50 case seeds only about one time in four (0.974^50). The slip fade costs more than with the old rule, because ``R`` trails
the window and stands above a fading window, and the floor
``mag(R) >= T`` then holds back some faded windows. In the tuning run a
``LOSS_FRAC`` of 0x80 kept slightly more faded packets and lost rotated
ones, and a ``REF_SHIFT`` of 1 kept more rotated packets at the cost of more
false matches on noise. Holding ``R`` while the loss count is non-zero
lowered the false matches and lost more faded and rotated packets. A
rotation that the loop has not removed can turn ``R`` away from the
symbols, which then count as lost, so at 5.6 degrees per symbol and 3 dB
10.7% of searches end by preamble loss before the SFD.

A search that starts after the preamble has ended has only noise to build
``R`` from. This happens after a confirmation on noise or on the last block
of a short preamble. Without the floor 88% of such searches matched on noise
before the loss ended them. With it 2.1% did, and the loss ended the others
after a median of 38 symbols (``--study start --seed 1001``, 8-symbol
pattern, 4,000 searches).

Frequency step
--------------

Symbols despread between the confirmation and the estimate command of
``cuwb_acq`` turn at the offset of the carrier from the confirmed bin, up to
half a turn per block (22.5 degrees per symbol) with bins of one turn. A
reference built from them would point away from the corrected symbols that
follow. The unit therefore starts a new run when the acquisition steps the
carrier frequency by a large amount. A smaller step is left alone, because a
new run needs ``K + 2^(sr+1)`` preamble symbols after it, which a short
preamble confirmed late in a sweep does not have. With 12 symbols that turn by 22.5
degrees before the command, the example pattern ``0 +1 0 -1 +1 0 0 -1``
found its aligned window in 19.9% of packets at 5.9 dB and 24.3% at 10 dB
without the new run, and in 95.1% and 99.9% with it
(``--study rotate --seed 1001``).

Let ``F(t)`` be ``i_acq_evt.freq`` in cycle ``t``. In every cycle ``t`` in
the search state, a step with ``|F(t) - F(t-1)| * N >= 2^19`` (the
difference of the two signed increments, not taken modulo 2^24), at least
1/32 turn (11.25 degrees) per symbol, makes a new run pending. The run starts at the first symbol
whose ``o_sym.valid`` is in cycle ``t + 4`` or later: that symbol becomes
symbol 1 of the new run, and ``R``, ``T``, ``h`` and ``kept`` are cleared
before it is processed. A decision in progress is made with the old state. A
pending run is dropped at the match, the timeout, the preamble loss, ``arm``
and ``abort``. The loop commands of ``cuwb_acq`` change the increment by at
most 1/16 turn per block (2.8 degrees per symbol) and never start a run.

Residual frequency
------------------

A carrier rotation left by the tracking turns ``R`` against the window by the
rotation per symbol times the distance between their centres, about
``(K + 2^(sr+1) - 1) / 2`` symbols. The carrier loop brings the residual below
990 Hz (0.37 degree per symbol of 1,018 ns) after its first sixteen updates,
and it pulls in a residual of up to 1/8 turn per block, 5.6 degrees per
symbol, left by the frequency estimate. The design figure is therefore 5.6
degrees per symbol, at which an 8-symbol pattern at the reset values finds the
aligned window in 79.1% of packets at 5.9 dB and 98.5% at 10 dB (table
above). The tolerance falls with the length of the pattern, to about 45
degrees between the centres at ``SFD_THR`` 0x80, and to the arc cosine of
the threshold in general. The 64-symbol example at ``SFD_THR`` 224 and
``REF_SHIFT`` 3 has 29 degrees over about 39.5 symbols, so it tolerates about
0.5 degree per symbol (found in 85% of packets at 15 dB and 0.5 degree, 36%
at 0.7, in the review of this rule). It needs a settled loop, which the
acquisition reaches after sixteen updates, ahead of its first symbol. A larger
``REF_SHIFT`` averages more symbols into ``R``, which lowers the false matches
on noise at the cost of rotation.

SFD timeout
-----------

If the decision for symbol ``j`` is neither a match nor a preamble loss and
``j >= SFD_TIMEOUT``, ``o_evt.timeout`` is high for one cycle, 58 cycles
after the last element sample of symbol ``j``, as a match would be, and
``o_evt.loss`` stays low. An ``SFD_TIMEOUT`` of 0 or 1 times out at the first
decision. After a timeout or a preamble loss the unit returns to the wait
state. Symbol values, window, reference, loss count and the pass count are
cleared, so the next confirmation starts a fresh preamble CIR and a fresh
symbol count. Every other unit treats a preamble loss as a timeout.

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
   * - no pass since reset, or since the last ``arm`` or timeout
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
``match``, ``timeout`` or ``loss``, and a match, loss or timeout due in the
cycle of an ``abort`` is dropped. After an ``abort`` the unit stays idle until the next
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
   * - ``o_evt.match``, ``timeout`` or ``loss``, after the same sample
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
