cuwb_fp first-path unit
=======================

``cuwb_fp`` evaluates a CIR stream of tap powers. It runs once for every
preamble pass from ``cuwb_sfd`` and once per packet on the final STS CIR from
``cuwb_seg_comb``. While a pass streams in, the unit compresses every power to
a 16-bit code, keeps the codes of the search span in a 256-entry flop array,
builds a cumulative log-power histogram of the noise region and tracks the
peak. When the last tap has been taken, a fixed sequence computes the noise
floor as a quantile of the histogram, forms the detection threshold, finds the
first path by a parallel search back from the peak, moves to the local maximum
of that path and interpolates its position to 1/64 tap with a sequential
divider. A preamble pass yields the preamble first-path tap. The STS pass
yields the packet result: first-path tap and fraction, timestamp, powers,
noise floor, quality and the no-first-path and consistency flags.

The arithmetic below is exact. Divisions are integer divisions of
non-negative values (floor), and a shift right of a non-negative value is a
floor.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 8 18 56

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
   * - ``i_pre_cir``
     - in
     - ``cir_t``
     - preamble pass, taps in any order
   * - ``i_sts_cir``
     - in
     - ``cir_t``
     - STS pass, taps 0 to 255 in ascending order
   * - ``i_acq_evt``
     - in
     - ``acq_evt_t``
     - ``blk_start`` and the ``lag`` of ``confirm`` place each preamble pass
   * - ``i_sfd_evt``
     - in
     - ``sfd_evt_t``
     - ``match`` and ``rmarker`` fix the preamble first path, ``timeout`` clears the results
   * - ``i_feed_evt``
     - in
     - ``feed_evt_t``
     - ``win_base``, ``frac_sum`` and ``frac_rmarker`` for the timestamp
   * - ``i_fe_evt``
     - in
     - ``fe_evt_t``
     - ``slip`` for the timestamp
   * - ``i_noncoh``
     - in
     - 1 bit
     - the STS pass carries the non-coherent sum (``o_res.noncoh`` of ``cuwb_seg_comb``), read with the first STS tap
   * - ``i_sts_energy``
     - in
     - ``sts_energy_t``
     - pulse energy ``E[0..15]`` of taps 0 to 15 (``o_energy`` of ``cuwb_sts_corr``), final before the first STS tap
   * - ``i_sts_blank``
     - in
     - ``sts_blank_t``
     - blanked samples ``B[0..15]`` of taps 0 to 15 (``o_blank`` of ``cuwb_sts_corr``), final before the first STS tap
   * - ``o_pre_fp``
     - out
     - ``pre_fp_t``
     - preamble first path ``F``
   * - ``o_res``
     - out
     - ``fp_res_t``
     - packet result and ``idle``

A pass is the sequence of valid taps from the tap with ``first`` set to the tap
with ``last`` set. Taps may be separated by cycles with ``valid`` low. Every
tap address of the pass appears exactly once. The two inputs are never valid
in the same cycle, and a pass never starts while the unit is receiving or
evaluating the previous one. Assertions check these two rules and the number
of span taps in each pass.

Power code
----------

Every tap power ``x`` (unsigned, up to 54 bits) is stored as a 16-bit code
with a 6-bit exponent field ``E`` (bits 15:10) and a 10-bit mantissa field
``M`` (bits 9:0). Powers below 1,024 are stored unchanged (``E = 0``). For
larger powers, with ``e = floor(log2(x))``, the code has ``E = e - 9`` and
``M = floor(x / 2^(e-10)) - 1024``, so the mantissa is truncated. The code is
monotonic in ``x``, and a comparison of codes is used wherever powers are
compared. The value of a code is

``lin(E, M) = M`` for ``E = 0``, and ``(1024 + M) * 2^(E-1)`` otherwise.

``pack(x)`` denotes this conversion below. The results ``fp_pow``,
``peak_pow`` and ``noise`` are codes in this format.

For a code with fields ``E`` and ``M``, ``mant = M`` and ``sh = 0`` if
``E = 0``, otherwise ``mant = 1024 + M`` and ``sh = E - 1``, so that
``lin = mant << sh``. The base-2 logarithm of a code is

``LG(E, M) = 64*E + T[M >> 4]``, with
``T[n] = floor(64 * log2(1 + (2n + 1) / 128) + 0.5)`` for ``n`` from 0 to 63.

``LG`` is 13 bits wide and equals ``64 * (log2 x - 9)`` up to table error for
codes with ``E >= 1``. For ``E = 0`` it overstates small powers, which arise
only from inputs near zero. ``LG`` never decreases as the code grows.

Pass geometry
-------------

Each tap address is mapped to a span index ``i = addr - B``. A tap is in the
span if ``0 <= i < SL``. For the preamble, ``N = 2 * CODE_LEN * SPREAD``,
``Q = floor(N / 4)`` and ``P = min(256, Q)``.

.. list-table::
   :header-rows: 1
   :widths: 26 37 37

   * - Quantity
     - Preamble pass
     - STS pass
   * - peak region
     - taps ``P`` to ``P + H - 1``, ``H = floor(P / 4)``
     - not used
   * - span base ``B``
     - ``max(0, P + H - 256)``
     - 0
   * - span length ``SL``
     - ``P + H - B``
     - 256
   * - noise region
     - taps ``P + Q`` to ``P + 3*Q - 1``
     - taps ``NS`` to 255, ``NS = min(224, max(192, WIN_PRE + 160))``

The preamble span therefore holds the taps before the peak (all ``P`` of them
while ``P + H <= 256``) and the peak region. The preamble noise region is the
half of the circle opposite the peak, and it never overlaps the span. At
``N = 1,024`` the span is taps 64 to 319 and the noise region taps 512 to
1,023.

Stream processing
-----------------

The following state is cleared by the first tap of a pass and updated by every
tap.

Span array
   Entry ``i`` receives ``pack(x)`` of the span tap with index ``i``.
   Entries at ``SL`` and above are ignored by the search.

Histogram
   A noise-region tap falls into bin ``bin = min(63, floor(code / 512))``, so
   a bin is half an octave. The histogram is kept in cumulative form:
   ``C[b]`` counts the noise-region taps of the pass with ``bin <= b``.
   ``C[63]`` is the number of noise taps ``K``.

Peak
   The peak is the span entry with the largest code. Among equal codes the
   lowest span index wins. Its index is ``pk`` and its code ``peak_pow``.

Consistency window
   In the STS pass, ``w`` is the largest code among taps ``WIN_PRE - 1``,
   ``WIN_PRE`` and ``WIN_PRE + 1`` that exist (0 to 255).

Noise floor
-----------

The noise floor is the ``QUANTILE / 64`` quantile of the noise-region powers,
interpolated linearly inside its histogram bin.

#. ``k = floor(K * QUANTILE / 64)``, the rank of the quantile tap counted from
   zero.
#. ``b`` is the lowest bin with ``C[b] > k``.
#. ``lo = C[b-1]`` (zero for ``b = 0``), ``cnt = C[b] - lo`` and
   ``r = k - lo``.
#. ``noise = 512 * b + floor((2*r + 1) * 256 / cnt)``.

The result is a power code. Its linear level is ``lin(noise)``. Because
``r < cnt``, the fraction is below 512 and ``noise`` stays inside bin ``b``.
If ``K`` is zero, ``noise`` is zero. On white Gaussian noise the estimate
follows the order statistic of rank ``k`` among ``K`` exponential powers. At
the default ``QUANTILE`` with ``K = 64`` its expectation is 0.717 times the
mean power, not ``ln 2``.

Threshold
---------

.. code-block:: text

   thr = max(pack(floor(lin(noise) * NOISE_FACTOR / 8)),
             pack(floor(lin(peak_pow) * PEAK_FRAC / 256)))

``NOISE_FACTOR`` is unsigned with three fraction bits (1/8 step) and applies to
the quantile, not to the mean. ``PEAK_FRAC`` is unsigned in units of 1/256.
The search compares ``thr`` with tap-pair powers, and the ``no_fp`` rule
compares it with ``peak_pow``.

Search
------

The search tests the power of adjacent tap pairs. A path between two taps
spreads its energy over both of them. Wherever the path falls, its larger
pair holds 1.3 to 1.5 times the peak power of the pulse, so a pair crosses the
threshold where each of its taps alone would not.

The pair ``i`` is formed from ``span[i]`` and ``span[i+1]`` for ``i`` from 0 to
``SL - 1``. The neighbour of the last pair (``span[SL]``, and tap 256 for an
STS pass) counts as code 0, so ``pair[SL-1] = span[SL-1]``. There is no pair
ahead of tap 0. With ``hi`` the larger and ``lo`` the smaller of the two codes
(either when they are equal),

.. code-block:: text

   sum     = mant(hi) + (mant(lo) >> (sh(hi) - sh(lo)))
   pair[i] = pack(sum << sh(hi))

The smaller power is truncated to the step of the larger before the add, and
``sum`` is at most 4,094 (12 bits). ``pack`` of the sum has the exponent field
``E(hi)``, or ``E(hi) + 1`` when the add carries into the next octave. A pair
whose exponent field would exceed 63 saturates to 0xFFFF, which powers below
2^54 never reach.

#. ``above[i]`` is set when ``i < SL`` and ``pair[i] >= thr``.
#. ``run[i]`` is set when ``i <= pk`` and ``above`` is set at every index from
   ``i`` to ``i + RUN_LEN - 1``. An index of 256 or more counts as not set.
   ``RUN_LEN`` therefore counts overlapping pairs, and a run of ``n`` pairs
   covers ``n + 1`` taps.
#. The run start ``s`` is the lowest ``i`` with ``run[i]`` set.
#. ``no_fp`` is set when ``peak_pow < thr`` or no ``run[i]`` is set.
#. ``desc[i]`` is set when ``i = SL - 1`` or ``span[i+1] <= span[i]``. The
   first-path tap ``j`` is the lowest ``i >= s`` with ``desc[i]`` set, the
   top of the rising edge that starts at the run. It never lies beyond
   ``pk``.

The run start can be the noise tap just ahead of a path, because the pair
that crosses contains the path's first tap. The local-maximum step then moves
``j`` onto the path. The first-path power is ``fp_pow = span[j]``.

Sub-tap interpolation
---------------------

A parabola through the logarithms of the powers ``a = span[j-1]``,
``b = span[j]`` and ``c = span[j+1]`` gives the offset of its vertex from tap
``j``. A fit on the logarithms is exact for a Gaussian lobe, and at 15 dB SNR
it places more first paths within 0.3 ns than a fit on linear powers (see the
default study in the accuracy runs document).

#. ``La = LG(a)``, ``Lb = LG(b)`` and ``Lc = LG(c)``. At the first tap of
   the span (``j = 0``) ``La = 2*Lb - Lc - EDGE_CURV`` instead, and at the
   last tap (``j = SL - 1``) ``Lc = 2*Lb - La - EDGE_CURV``. These values are signed
   and can be negative.
#. If ``La > Lb`` or ``Lc > Lb``, ``q = 32``.
#. Otherwise ``den = 2*Lb - La - Lc`` and ``mag = |Lc - La|``, so that
   ``mag <= den``, and ``q = floor((64*mag + den) / (2*den))``, between 0
   and 32. When ``den`` is zero, ``q = 0``.
#. ``pos = 64*j + q`` if ``Lc >= La``, otherwise ``pos = max(0, 64*j - q)``.

``c`` never exceeds ``b``, and ``a`` exceeds ``b`` only when the truncation of
a pair lets a run start at ``j`` behind a larger tap.

At an edge tap of the span one neighbour is missing, and the parabola is
given the curvature of the pulse instead (``EDGE_CURV`` of ``FP_EDGE``), so
that ``den = EDGE_CURV`` there. The curvature is ``2*Lb - La - Lc`` for a
path exactly on a tap, in the units of ``LG``. Its reset value of 223 is
computed from the raised-cosine pulse of roll-off 0.8 at two taps per chip
(the pulse of the accuracy runs document) and rounded. Firmware sets it for
another transmit pulse from the same formula. On the default pulse the edge estimate is
within 0.01 tap of the true position for a path up to half a tap inside the
window. A path ahead of tap 0 yields ``pos = 0``, and a path beyond the last
tap yields at most half a tap beyond it. In the STS pass ``SL`` is 256, so
the edges are taps 0 and 255 and ``pos`` never exceeds ``64*255 + 32``.

The STS first path is ``fp_tap = floor(pos / 64)`` and ``fp_frac = pos mod 64``,
so that its position is ``fp_tap + fp_frac / 64`` taps (1/64 tap is
15.65 ps).

Preamble result
---------------

A preamble pass with a first path produces ``B + j``, the local-maximum tap
without interpolation. The result becomes available 37 cycles after the
last tap of the pass (its cycle 37, see Timing). A pass with ``no_fp``
produces no result.

Each result also carries the power code ``span[j]`` of the pass (its
``fp_pow``) and the pass count ``n`` of the pass, which counts the preamble
passes since ``arm``, ``abort`` or the latest ``i_sfd_evt.timeout``, this
pass included (1 to 64). A pass discarded at a timeout is not counted. The
preamble CIR of pass ``n`` is the sum of ``n`` block CIRs, so a path of
amplitude ``a`` per pulse has an amplitude of ``8 * Wc * n * a`` in it, where
``Wc`` is the number of +1 and -1 elements among the first ``CODE_LEN``
elements of the preamble code.

The preamble first path ``F`` is the latest result of a pass whose block
ends before the first SFD symbol. Each pass is the accumulation of one
eight-symbol block, and the unit places it from ``i_acq_evt``:

#. ``k`` counts the cycles with ``i_acq_evt.blk_start`` since ``arm``, and
   ``p`` is ``i_acq_evt.lag`` in the latest cycle with
   ``i_acq_evt.confirm`` (zero before the first).
#. A pass whose first tap comes when ``k`` block starts have been counted,
   including one in the same cycle, is the pass of block ``k - 2``. Its
   block ends at sample ``E = 8*N*max(k - 1, 0) + p``, the end of the
   block's last symbol on the confirmed grid.
#. With ``M`` the cycle of the first ``i_sfd_evt.match`` after ``arm`` or
   ``abort``, ``R`` the value of ``i_sfd_evt.rmarker`` in ``M`` and
   ``K = SFD_LEN``, the SFD starts at sample ``R - K*N``. A result is
   eligible if ``E <= R - K*N`` and it is available in ``M`` or earlier.
#. ``F`` is the eligible result of the latest pass, and ``pre_pow`` and
   ``pre_n`` are its power code and pass count. If no result is eligible,
   ``F = P``, ``pre_pow`` and ``pre_n`` are zero and ``pre_none`` is set.

``F`` is fixed in cycle ``M + 1``. ``o_pre_fp.valid`` is high from ``M + 2``
until the next ``arm`` or ``abort``, and ``o_pre_fp.tap`` carries ``F``
while it is high. A pass that has not completed by ``M`` is evaluated but
not used, so the STS window never waits for a pass. The unit keeps the nine
latest results in flops, each as its tap, ``E + K*N`` (36 bits), its power
code and its pass count, and
compares the nine values with ``R`` in parallel in cycle ``M``. With an SFD
of at most 64 symbols no more than eight passes of blocks that overlap the
SFD complete before the match, so the latest eligible result is always among
them.

``i_sfd_evt.timeout`` clears the kept results, because the next confirmation
starts a new preamble CIR, and the result of a pass in progress at the
timeout is discarded. A pass is in progress at a cycle if its first tap came
in that cycle or earlier and its cycle 37 comes later.

A block that holds SFD symbols can qualify for the preamble CIR, and when it
is the reference block it can even be the only pass. Its coherent gain is
low and its first path can lie many taps early, so such a pass never sets
``F``.

The preamble search assumes a code with ideal periodic autocorrelation, as
the ternary preamble codes of IEEE 802.15.4 have. With any other code the
periodic sidelobes of the strongest path appear in the preamble CIR, and a
sidelobe above the threshold is reported as an early path.

STS result
----------

Timestamp
   ``ts_rel`` is the sample index, counted from chip 0 at the ADC, at which
   the first path of the RMARKER arrived, in 1/64 sample (1/128 chip). It is
   a signed 40-bit value:

   .. code-block:: text

      ts_rel = 64 * (W0 - 2*STS_OFFSET + fp_tap + slip) + fp_frac + ft
      ft     = floor((frac_rmarker + 2) / 4) - floor((frac_sum + 128*U) / (256*U))
      U      = (SEG_COUNT_M1 + 1) * SEG_LEN

   ``W0`` is ``i_feed_evt.win_base``. ``slip`` is ``i_fe_evt.slip`` in
   cycle ``M`` of the preamble result, and zero without a match since
   ``arm``. It
   converts the aligned index at the RMARKER to the ADC index.
   ``frac_sum`` and ``frac_rmarker`` are taken from ``i_feed_evt``, which
   holds them from before the first STS tap. ``ft`` is the aligner
   fraction at the RMARKER minus the mean fraction over the ``64*U`` STS
   pulses, both rounded to 1/64 sample. An aligned sample ``L`` was taken at
   transmitter time ``L - (frac - 128)/256`` (see the drift aligner of
   ``cuwb_fe``), so the STS CIR shows a path late by the mean fraction, which
   is subtracted. The RMARKER fraction is added back, which refers the
   transmitter time of the RMARKER to its ADC sample.

Consistency
   The window places the preamble first path at STS tap ``WIN_PRE``, so a
   genuine path shows the same power per pulse at STS tap ``WIN_PRE`` as at
   the preamble first path. Energy whose STS polarities do not follow the key
   unit's words leaves only about ``1/(S*Np)`` of its power per pulse in the
   STS CIR, where ``S = SEG_COUNT_M1 + 1`` is the segment count and
   ``Np = 64 * SEG_LEN`` the pulses per segment. The levels per pulse are
   compared in the units of ``LG``, with ``LC(x) = LG(pack(1024 * x)) - 64``
   for a count ``x >= 1``:

   .. code-block:: text

      Lpre = LG(pre_pow) - 2*LC(8 * Wc * pre_n)
      Lsts = LG(w) - 2*LC(S * Np)              for the coherent sum (i_noncoh low)
      Lsts = LG(w) - 2*LC(Np) - LC(S)          for the non-coherent sum

   The coherence of the first path compares its STS power with the energy
   that the samples of the same pulse phase carry without correlation.
   ``Ef`` is element ``j mod 16`` of ``i_sts_energy``, with ``j`` the
   first-path tap of the search, whose power is ``fp_pow``. For ``j`` from 16
   on, ``E[j mod 16]`` covers the pulses of each segment moved by
   ``floor(j / 16)`` pulse periods, which changes a sum of at least 1,024
   pulses per segment by at most 15 of them. ``COH_MIN`` is 192, a fixed
   constant.

   The blanking test takes ``Bf`` as the largest of the 16 elements of
   ``i_sts_blank``. ``BLANK_SHARE`` is 64, a fixed constant.

   All terms are signed. ``inconsistent`` is set when any of these holds:

   * ``no_fp`` is set;
   * ``pre_none`` is set;
   * ``|pos - 64*WIN_PRE| > 64*CONS_TAPS``;
   * ``w < pack(floor(lin(fp_pow) * CONS_POW / 256))``;
   * ``Lsts + 2*CONS_PRE < Lpre``;
   * ``LG(fp_pow) < LG(pack(Ef)) + COH_MIN``;
   * ``BLANK_SHARE * Bf > S * Np``.

   ``i_noncoh`` is taken with the first tap of the STS pass, and
   ``i_sts_energy`` and ``i_sts_blank`` with the first tap or later.

   Why the coherence test holds. For a path of amplitude ``a`` per sample at
   a tap whose other signal and noise have power ``v`` per sample, with
   ``n`` pulses summed coherently, the tap power is about ``n^2 * a^2 + n *
   v`` and the energy ``n * (a^2 + v)``, so their ratio is about one plus the
   SNR of the tap after correlation. Energy whose polarities are independent
   of the key unit's words, at any power, gives a tap power with the energy
   as its mean. For noise that power is exponentially distributed. For a
   single path of fixed phase it is the square of one Gaussian component,
   which exceeds eight times its mean with a probability of
   ``erfc(2)``, 0.47%, per tested tap. ``COH_MIN`` is three octaves of
   ``LG``. A first path at 15 dB SNR in the coherent sum has a ratio of about
   32 and passes unless its noise takes away more than half its amplitude.
   With the non-coherent sum the ratio of a genuine path is about one plus
   its SNR in one segment, and at that SNR the threshold usually loses the
   path first. The phase of each later segment is estimated from the
   strongest taps of the same CIR, so where those taps are residue the
   coherent sum of ``S`` segments can be aligned at the tested tap and its
   power is then larger than the single-segment law says.

   ``E`` covers the samples that the first 16 taps correlate. Taps from 16 on
   also correlate up to 240 samples after the last pulse of a segment, which
   ``E`` does not see. Energy placed only there would have to exceed the
   noise per sample by ``8 * S * Np`` (39 dB at 1,024 pulses) to pass, more
   than the 8-bit ADC holds at the AGC target. A tone that the notch leaves
   more than about 17 dB above the signal per sample raises ``E`` more than
   the noise floor of the CIR, and then flags genuine packets.

   Why the blanking test holds. The front end zeroes every saturated pair
   and the ``BLANK_HOLD`` pairs after it. Energy that repeats at the pulse
   period and saturates the ADC together with a path changes the taps of
   that path in two ways. Where it saturates in every pulse, the path loses
   the samples of its centre. Where it saturates only in the pulses in which
   it adds to the path, the key decides which pulses are blanked, so the
   pulses that remain carry the energy with the sign opposite to the path
   and it correlates coherently against it. Neither change is seen by the
   position, power or coherence tests. At the taps ``j - 1``, ``j`` and
   ``j + 1`` it moves the local maximum and the interpolation early. At the
   peak it lowers the peak term of the threshold, and a run can then start
   on the leading edge of the true path. The samples of that edge ahead of
   the first saturated pair are never blanked, so the edge correlates in
   full and can pass every other test. In the noise region it lowers the
   noise term. The peak and the noise region can lie at any phase, so the
   test bounds the share of pulses that blanking took at every phase. A
   sample that is not blanked lies within the ADC range, so at a phase that
   passes the coherent remainder is at most about
   ``(128 + a) / (BLANK_SHARE * a)`` of a path of peak ``a`` LSB per sample,
   8% at 30 LSB. From tap 16 on, a tap takes the pulses of its phase moved
   by ``floor(k / 16)`` pulse periods, as for ``E``, so the blanked share of
   tap ``k`` can exceed that of its phase by ``floor(k / 16) / Np`` per
   segment, at most 15 of the 1,024 pulses of the shortest STS, and the
   samples after the window of a segment's last pulse are counted by no
   element. A genuine path that saturates the ADC in more than 1/64 of its
   pulses at one phase is flagged as well, because its blanking shapes the
   threshold in the same way.

   A saturation burst that is not locked to the pulses blanks every phase of
   the pulses it covers. A 64-sample burst with the default ``BLANK_HOLD``
   covers 72 samples and takes 4 or 5 pulses from every tap, so three such
   bursts pass in the 1,024 pulses of the shortest STS and a fourth that
   does not overlap the others sets the flag.

   Scope. With the reset values, at least 99% of the packets of each of these
   kinds end with ``INCONSISTENT`` or ``NO_FP`` (populations and figures in the
   accuracy runs document):

   * early energy whose STS pulses are uncorrelated with the key unit's
     polarities, at any power relative to the true path, more than
     ``CONS_TAPS`` taps ahead of it, that carries a copy of the preamble at
     the same power per pulse as its STS pulses;
   * a packet whose STS does not match the key unit's polarities, sent at the
     same power per pulse as its preamble;
   * a sender that sends its STS pulses, uncorrelated with the key unit's
     polarities, much stronger per pulse than its copy of the preamble, so
     that one tooth of their residue, which repeats every 16 taps, reaches
     the level that the preamble copy predicts at ``WIN_PRE``, with one
     segment or with four.

   Early energy that carries no copy of the preamble and is present only
   during the STS is outside that scope. The preamble first path then lies
   at the true path, and where the residue stays under the threshold the
   packet reports the true path without the flag. Where the residue becomes
   the first path, the coherence test rejects it except with the probability
   above, also within ``CONS_TAPS`` taps of the true path. Because the gain
   is held from confirmation, such energy can saturate the ADC. Where the
   blanking that follows takes more than 1/64 of the pulses at any phase,
   the blanking test sets the flag, and otherwise the taps that place the
   first path and set the threshold change by at most the bound above. In
   the accuracy runs, with the gain held, the packets of this kind that
   report a first path more than 0.3 ns early with both flags clear are no
   more than on the same channels without the energy, at the SNR of use
   case 1, at high SNR and with the energy one pulse period ahead of a
   single path, where it saturates together with that path.

   The rule assumes that the transmitter sends preamble and STS pulses at the
   same amplitude. For a peer that sends its preamble ``r`` dB above its STS
   per pulse, ``CONS_PRE`` must be raised by ``r`` dB (``r / 0.094`` steps).

Quality
   The first-path SNR in quarter-dB. With ``D = LG(fp_pow) - LG(noise)``,
   ``quality = max(0, (771 * D + 2048) >> 12)`` (arithmetic shift). The
   factor 771 is ``round(4096 * 4 * 10 * log10(2) / 64)``.

When ``no_fp`` is set, ``fp_tap``, ``fp_frac``, ``fp_pow``, ``quality`` and
``ts_rel`` are zero.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Field of ``o_res``
     - Width
     - Meaning
   * - ``done``
     - 1
     - one-cycle pulse, every other field except ``idle`` is valid and holds until the next ``arm``
   * - ``no_fp``
     - 1
     - no first path
   * - ``inconsistent``
     - 1
     - STS and preamble first paths disagree
   * - ``pre_none``
     - 1
     - no pass result was eligible for ``F``, set from the freeze, zero before it
   * - ``ts_rel``
     - 40
     - timestamp in 1/128 chip from chip 0, signed
   * - ``fp_tap``, ``fp_frac``
     - 8, 6
     - first-path position in taps and 1/64 tap
   * - ``fp_pow``
     - 16
     - first-path power code
   * - ``peak_pow``
     - 16
     - peak power code
   * - ``noise``
     - 16
     - noise floor power code
   * - ``quality``
     - 16
     - first-path SNR in quarter-dB
   * - ``pre_fp``
     - 10
     - preamble first path ``F`` from the freeze, zero before it
   * - ``idle``
     - 1
     - no pass is being received or evaluated

All fields except ``idle`` are cleared by ``arm``.

Configuration
-------------

.. list-table::
   :header-rows: 1
   :widths: 16 10 16 58

   * - Field
     - Reset
     - Scale
     - Meaning
   * - ``NOISE_FACTOR``
     - 0xB0
     - 1/8
     - noise threshold over the noise quantile (22.0)
   * - ``PEAK_FRAC``
     - 0x04
     - 1/256
     - threshold relative to the peak (1/64, -18.1 dB)
   * - ``QUANTILE``
     - 32
     - 1/64
     - noise quantile (the median)
   * - ``RUN_LEN``
     - 1
     - pairs
     - consecutive tap pairs at or above the threshold, 1 to 7
   * - ``CONS_TAPS``
     - 8
     - taps
     - largest accepted STS to preamble first-path distance
   * - ``CONS_POW``
     - 0x40
     - 1/256
     - least accepted STS power at the preamble first path, relative to ``fp_pow``
   * - ``CONS_PRE``
     - 0x80
     - 1/32 octave
     - largest accepted shortfall of the STS power per pulse at the preamble first path against the preamble power per pulse there (12.0 dB)

The reset values follow from white Gaussian noise, where a tap power is
exponential with mean ``m`` and the STS taps of different indices are
independent. The power of a pair then exceeds ``x * m`` with probability
``exp(-x) * (1 + x)``. At most 1% of noise-only packets may report a first
path. The defaults aim at 0.1% per packet, which leaves room for packets lost
before the STS, and spread over the 255 pair positions of the span this is
4e-6 per position, reached at ``x = 15.4``. The quantile estimate has an
expectation of ``0.717 m``, so the default threshold is ``22.0 * 0.717 m =
15.8 m`` (2.3e-6 per position). With the spread of the estimate and the
search limit at the peak, the rate is about 5.5e-4 per packet (first-path
defaults in the accuracy runs document). The pair of a first path at 15 dB SNR holds 1.3 to 1.5 times its
peak power of ``31.6 m``, 4.2 dB or more above the default threshold. A run of
two pairs adds nothing against noise, because one large noise tap sets both
pairs, so ``RUN_LEN`` is 1. The peak fraction of -18.1 dB lies 6 dB below a
first path 12 dB under the strongest path. ``CONS_POW`` of -6 dB tolerates a
preamble first path one tap off the STS local maximum. ``CONS_PRE`` of
12.0 dB lies 18 dB above the mean residue of uncorrelated energy at the
shortest STS (1,024 pulses, -30.1 dB). The residue is a real Gaussian sum of
random polarities times a path of fixed phase, so its power is chi-square
with one degree of freedom, and it reaches the limit with a probability of
``erfc(sqrt(32))``, about 1e-15. A genuine path loses against the limit only
through noise on the preamble first path and the residual carrier offset
across the STS.

Timing
------

Cycle 0 is the cycle in which the last tap of a pass is valid at the input.
The figures are fixed and do not depend on the data or the configuration.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Cycle
   * - STS ``o_res.done`` and ``o_res.idle`` high again
     - 58
   * - preamble evaluation complete and ``o_res.idle`` high again
     - 36
   * - preamble result available for ``F``
     - 37

``o_res.idle`` is low from the cycle after the
first tap of a pass is valid at the input until the figures above.

The level ``Lpre`` of the consistency rule is formed from ``pre_pow`` and
``pre_n`` in the cycles after the freeze and is complete in cycle ``M + 12``.
An STS pass must therefore have its ``done`` in cycle ``M + 13`` or later,
which always holds in the block, where the STS pass starts long after the match.

The coherence test selects ``Ef`` by the search's first-path tap in cycle 52
of the STS pass and converts it with its own pack and log stages.

Arm and abort
-------------

``arm`` clears the results, the kept preamble results, the block count, the
freeze and the latched slip. ``abort`` stops any pass or evaluation at once
and clears the kept results and the freeze, so
``o_pre_fp.valid`` falls and ``o_res.idle`` is high in the cycle after the
abort. Neither produces ``done``. A pass that starts after the abort is
processed normally. Taps that arrive after an abort without a new first tap
are ignored.

The pass geometry (span, noise region and peak tap) is derived from the
active configuration through four register stages, so the first tap of a pass
must come at least four cycles after ``arm``. In the block the first pass follows ``arm`` by several blocks.
