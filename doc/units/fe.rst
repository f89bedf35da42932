cuwb_fe front end
=================

``cuwb_fe`` turns the ADC pairs into the aligned sample stream. Each pair
passes, in this order, saturation blanking, DC removal, narrowband interferer
detection and notch, derotation by the NCO, a symmetric clamp to ±511 and the
drift aligner. The unit also delays the stream by ``STS_DELAY`` cycles for the
STS units, counts blanked samples per STS segment and drives the AGC hold.

Below, ``A`` is the cycle in which ``i_ctrl.arm`` is high and pair ``c`` is
the ADC pair presented in cycle ``A + 1 + c``. For an input sampled in cycle
``V``, ``c_V = V - A - 1``. All arithmetic is on two's complement integers,
``>>>`` is an arithmetic shift right (floor) and ``mod`` gives a non-negative
result.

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
     - ``NCO_START``, ``DC_SHIFT``, ``BLANK_HOLD``, ``DRIFT_RATIO``, ``NBI_EN``, ``NBI_THR``, ``NBI_MU``
   * - ``i_adc``
     - in
     - ``adc_t``
     - ADC pair, saturation flag and gain code
   * - ``i_nco``
     - in
     - ``nco_ctrl_t``
     - NCO increment, phase step and drift rate, taken when ``valid``
   * - ``i_acq_evt``
     - in
     - ``acq_evt_t``
     - ``confirm`` only
   * - ``i_sfd_evt``
     - in
     - ``sfd_evt_t``
     - not used
   * - ``i_seg_state``
     - in
     - ``seg_state_t``
     - STS segment being received, for the blanked counts
   * - ``i_feed_evt``
     - in
     - ``feed_evt_t``
     - ``done`` only
   * - ``o_smp``
     - out
     - ``smp_t``
     - aligned sample stream
   * - ``o_smp_sts``
     - out
     - ``smp_t``
     - the same stream delayed by ``STS_DELAY`` = 320 cycles
   * - ``o_agc_hold``
     - out
     - 1 bit
     - AGC hold, from confirmation to the close of the input window
   * - ``o_evt``
     - out
     - ``fe_evt_t``
     - gap, gain, blanked counts, slip, notch status, idle

Configuration
-------------

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Reset
     - Meaning
   * - ``NCO_START``
     - 0
     - NCO increment at ``arm``, signed, in ``2^-24`` cycle per sample
   * - ``DC_SHIFT``
     - 10
     - DC estimator shift ``s``, 0 to 15. The time constant is about ``2^s`` pairs
   * - ``BLANK_HOLD``
     - 4
     - pairs blanked after each saturated pair, 0 to 255
   * - ``DRIFT_RATIO``
     - 0x2000
     - sample rate over carrier frequency, unsigned in ``2^-16``. 0x2000 is 0.125 (998.4 MHz over 7,987.2 MHz)
   * - ``NBI_EN``
     - 1
     - interferer detection on. When clear, no window detects and every sample leaves the notch unchanged
   * - ``NBI_THR``
     - 96
     - detection fraction of the window power, in ``2^-8``, 0 to 255
   * - ``NBI_MU``
     - 1
     - weight step shift of the canceller, 0 to 7. A larger value adapts more slowly

Packet and stream window
------------------------

The input window opens in cycle ``A + 1`` and closes after cycle ``Z``, the
first of these:

* ``D + 160``, where ``D`` is the first cycle of the window with
  ``i_feed_evt.done`` high. This lets the window of the last STS pulse reach
  the correlator;
* a cycle ``g`` with ``i_adc.valid`` low. ``o_evt.adc_gap`` is then high for
  one cycle, in ``g + 1``, and the register block aborts the packet;
* the cycle of ``i_ctrl.abort``.

Every pair of the window is taken into the pipeline, except the pair of a gap
cycle. Pairs leave in order, one per cycle. Pair ``m`` reaches the aligner
output, and ``o_smp``, in cycle ``A + 13 + m``. ``o_smp`` is valid in that
cycle unless the aligner drops it. ``o_smp_sts`` equals ``o_smp`` of 320
cycles earlier in every cycle, except that its ``valid`` is low up to cycle
``A + 320`` and after an abort.

``i_ctrl.abort`` in cycle ``X`` clears every valid flag of the pipeline and
the delay, so ``o_smp.valid``, ``o_smp_sts.valid`` and ``o_agc_hold`` are low
and ``o_evt.idle`` is high from ``X + 1``. ``i_ctrl.arm`` restarts the unit
from any state. Otherwise ``o_evt.idle`` rises in cycle ``Z + 333``, after the
last cycle of ``o_smp_sts``.

Blanking
--------

A pair is blanked when its ``i_adc.sat`` is set or when one of the
``BLANK_HOLD`` pairs before it was saturated. A hold counter is loaded with
``BLANK_HOLD`` by every saturated pair, counts down by one on each pair that
is not saturated, and blanks the pair while it is non-zero. The counter is
cleared at ``arm``. A blanked pair leaves DC removal as zero (both samples,
both components), carries ``blank`` through the pipeline and freezes the DC
estimator.

DC removal
----------

Each component (I and Q) has its own accumulator ``Acc``, signed 25 bits,
cleared at ``arm``. For pair ``m`` with samples ``x0``, ``x1`` of that
component and ``s = DC_SHIFT``:

.. code-block:: text

   est = Acc >>> s
   y0  = 4*x0 - est,   y1 = 4*x1 - est
   Acc = Acc + 2*(x0 + x1) - est

A blanked pair gives ``y0 = y1 = 0`` and leaves ``Acc`` unchanged. ``est`` is
always taken from ``Acc`` before the update by the same pair. ``y`` is in
quarter ADC LSB and lies within ±1,021 (11 bits), and ``Acc`` stays within
``-2^24`` to ``509 * 2^s``, so neither needs saturation.

Interferer detection and notch
------------------------------

The stage between DC removal and derotation removes one continuous-wave
interferer. A detector looks for a tone in windows of 4,096 samples. The first
window that finds one enables a canceller, which subtracts a weighted tone
from its own NCO from every sample. The weight follows the interferer by LMS
at a decimated rate, and the canceller frequency follows the rotation of the
weight, so no loop closes at the sample rate. Until the canceller is enabled
every sample leaves the stage unchanged, so a packet without an interferer
passes exactly as it entered. The stage adds 4 cycles to the pipeline. The
derotation table values are delayed by the same 4 cycles, so the NCO rules
below still refer to the same pairs.

Here ``m`` counts the pairs taken since ``arm`` (blanked pairs included),
pair ``m`` holds the DC-removed samples ``y(2m)`` and ``y(2m+1)``, and
``y(k) = 0`` for ``k < 0``. ``conj`` is the complex conjugate, and ``>>>``
and clamps apply to each component of a complex value. Every product and sum
is exact unless a shift or clamp is written.

Parameters
   ``NBI_EN``, ``NBI_THR`` and ``NBI_MU`` are configuration fields (see
   Configuration). Like every field they are taken from the active set, so a
   change takes effect at the next START. The other values are fixed.

   .. list-table::
      :header-rows: 1
      :widths: 20 12 68

      * - Name
        - Value
        - Meaning
      * - ``NBI_WIN``
        - 2,048
        - non-blanked pairs per detector window (``2^k`` samples, ``k = 12``)
      * - ``NBI_LAG``
        - 32
        - long lag, in samples
      * - ``NBI_WAIT``
        - 64
        - pairs from the end of the detecting window to the enable
      * - ``NBI_BLOCK``
        - 64
        - pairs per weight update
      * - ``NBI_HOLD``
        - 16
        - blocks before the frequency follows the weight
      * - ``NBI_FLL``
        - 4
        - frequency step shift

Detector
   Every pair ``m`` that is not blanked adds to three window sums, with ``k``
   over ``2m`` and ``2m + 1``:

   .. code-block:: text

      P  += |y(k)|^2
      R1 += y(k) * conj(y(k-1))
      RD += y(k) * conj(y(k-NBI_LAG))

   A blanked pair adds nothing and does not count, and its samples are zero
   where they appear as ``y(k-1)`` or ``y(k-NBI_LAG)``. The first window
   starts at pair 0. A window ends at its ``NBI_WIN``-th non-blanked pair
   ``m_w``, and the sums restart from zero with the next non-blanked pair.
   ``P`` is below ``2^33`` and each component of ``R1`` and ``RD`` lies
   within ``±2^33``.

   At the end of a window the five sums are scaled to 12 bits. With
   ``mag(v) = v`` for ``v >= 0`` and ``mag(v) = -v - 1`` otherwise, ``M`` is
   the bitwise OR of ``P`` and ``mag`` of the four components of ``R1`` and
   ``RD``. ``s`` is the smallest non-negative integer for which
   ``M >> s < 2048``. Each sum is shifted right by ``s`` (floor), giving
   ``Pn`` in 0 to 2,047 and components of ``R1n`` and ``RDn`` in -2,048 to
   2,047. The window detects an interferer when

   .. code-block:: text

      T = (Pn * NBI_THR) >> 8
      RDn.re^2 + RDn.im^2 > T^2

   A tone keeps its autocorrelation magnitude at the long lag, while UWB
   pulses, the ternary preamble and noise lose it. The threshold detects a
   tone from about 2 dB below the noise power.

Frequency estimate
   ``a1 = angle(R1n)`` and ``aD = angle(RDn)`` come from the CORDIC below, in
   ``2^-16`` turn. ``a1`` is the phase advance over one sample. ``aD`` is the
   advance over ``NBI_LAG`` = 32 samples and is known only modulo one turn,
   and ``32*a1`` selects the turn:

   .. code-block:: text

      f     = (32*a1 + wrap16(aD - 32*a1)) mod 2^21
      F_det = (8*f) mod 2^24, read as signed

   ``wrap16(v)`` reduces ``v`` modulo ``2^16`` into ``-2^15`` to
   ``2^15 - 1``. ``F_det`` is in ``2^-24`` cycle per sample, the unit of the
   NCO increment. The turn is right while the error of ``a1`` stays below
   1/64 turn.

Enable
   The first window after ``arm`` that detects an interferer enables the
   canceller from pair ``m_e = m_w + NBI_WAIT``. Later windows change
   nothing, and the canceller stays enabled until the next ``arm`` or abort.
   With ``NBI_EN`` clear no window detects, so the stage passes every sample
   unchanged. The window sums and the frequency estimate still run.

Angle
   ``angle(x, y)`` is a 14-step CORDIC in vectoring mode, with ``z`` in
   ``2^-16`` turn:

   .. code-block:: text

      if x < 0:  x = -x,  y = -y,  z = 2^15    else z = 0
      for i in 0 .. 13:
         if y >= 0:  x, y, z = x + (y >>> i), y - (x >>> i), z + T(i)
         else:       x, y, z = x - (y >>> i), y + (x >>> i), z - T(i)
      angle = z mod 2^16, read as signed

   Each step updates ``x``, ``y`` and ``z`` from their values before the
   step. ``T(i) = round(2^16 * atan(2^-i) / (2*pi))``, which gives 8192,
   4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3 and 1.

   The iterations are the module ``cuwb_angle_cordic``, which
   ``cuwb_acq`` also uses. Each unit scales the inputs itself before
   they reach it.

Canceller
   From ``m_e`` on, the pairs form blocks of ``NBI_BLOCK``. Block ``b`` holds
   pairs ``m_e + NBI_BLOCK*b`` to ``m_e + NBI_BLOCK*(b+1) - 1`` and uses the weight ``W_b``
   (two signed 24-bit components, in ``2^-12`` of the sample unit) and the
   frequency ``F_b`` (24 bits). The canceller phase ``phi`` (24 bits) is zero
   at sample ``2*m_e`` and advances after every sample ``k`` by the ``F_b``
   of the block that holds ``k``, including blanked samples. The tone comes
   from the derotation table with ``p = phi(k) >> 14``, ``c = cosv(p)`` and
   ``s = sinv(p)``. Each sample of a non-blanked pair of a block becomes

   .. code-block:: text

      w    = W_b >>> 12
      u.re = w.re*c - w.im*s
      u.im = w.re*s + w.im*c
      e(k) = clamp(y(k) - ((u + 1024) >>> 11), -1023, 1023)

   A blanked pair leaves as zero, and pairs before ``m_e`` leave unchanged.
   While ``w`` is zero ``e(k)`` equals ``y(k)``.

Weight update
   Every non-blanked pair ``m`` of block ``b`` adds to the gradient ``G_b``,
   whose components stay within ``±2^21``:

   .. code-block:: text

      g(k) = e(k) * (c - j*s)             for k = 2m and 2m + 1
      G_b += (g(2m) + g(2m+1)) >>> 8

   ``W_0 = W_1 = 0``, and for ``b >= 2``
   ``W_b = sat24(W_(b-1) + (G_(b-2) >>> NBI_MU))``, where ``sat24`` clamps to
   ``-2^23`` to ``2^23 - 1``. The gradient of a block acts one block later,
   which leaves the pipeline time to deliver it. A weight error shrinks by
   about 1/8 per block, a time constant of 8 blocks (1.03 µs).

Frequency update
   ``F_b = F_det`` for ``b < NBI_HOLD``. From ``b = NBI_HOLD`` on, with
   ``th_b = angle(W_b.re >>> 8, W_b.im >>> 8)``:

   .. code-block:: text

      F_b = (F_(b-1) + ((wrap16(th_b - th_(b-1)) + 8) >>> NBI_FLL)) mod 2^24

   A residual frequency makes the weight rotate, and each block removes about
   1/32 of it. The hold lets the weight grow before its angle is used.

Status
   ``o_evt.nbi_state`` and ``o_evt.nbi_freq`` show the notch to the register
   block, which copies them into ``RES_NBI`` at DONE. By then the input window
   has closed, so the status describes the whole packet.

   .. list-table::
      :header-rows: 1
      :widths: 12 18 70

      * - State
        - Name
        - Condition after the last pair taken
      * - 0
        - off
        - ``NBI_EN`` is clear
      * - 1
        - searching
        - ``NBI_EN`` is set and pair ``m_e`` was not taken, because no window detected or the packet ended first
      * - 2
        - notching
        - pair ``m_e`` was taken, but pair ``m_e + NBI_BLOCK*NBI_HOLD`` (the first of block ``NBI_HOLD``) was not
      * - 3
        - tracking
        - pair ``m_e + NBI_BLOCK*NBI_HOLD`` was taken, so the frequency follows the weight

   ``nbi_freq`` is ``F_det`` of the window that enabled the canceller once
   pair ``m_e`` is taken, and zero before. It keeps that value while the
   canceller frequency moves in the tracking state.

Arm and abort
   ``arm`` and ``i_ctrl.abort`` clear the window sums and count, the pending
   enable, the canceller enable, the weights, the gradient, the phase and the
   status. A window evaluation in progress is dropped.

NCO
---

The NCO phase ``phi`` is 24 bits, in ``2^-24`` cycle. Sample ``k`` (sample
``2m`` is the first of pair ``m``, ``2m + 1`` the second) is derotated by
``phi(k)``, with ``phi(0) = 0`` and ``phi(k+1) = phi(k) + inc(k) mod 2^24``.
The increment is ``NCO_START`` from ``arm``.

``i_nco.valid`` in cycle ``V`` loads ``i_nco.inc`` and adds ``i_nco.phase``
once. With ``q = c_V + 2``:

.. code-block:: text

   phi(2q)   = phi(2q - 1) + inc_old + i_nco.phase
   phi(2q+1) = phi(2q) + i_nco.inc,   and i_nco.inc from then on

The step takes effect only if pair ``q - 1`` is taken, and ``i_nco`` is
ignored while the unit is idle. Two ``i_nco.valid`` pulses must be at least
three cycles apart. The drift field is described under Drift aligner.

Derotation
----------

The table index of sample ``k`` is ``p = phi(k) >> 14`` (the top ten bits).
The derotator uses

.. code-block:: text

   sinv(p) = round(2047 * sin(2*pi*(p + 0.5)/1024))
   cosv(p) = round(2047 * cos(2*pi*(p + 0.5)/1024))

with rounding to the nearest integer (no value lies near a tie). The ROM holds
``sinv(k)`` for ``k`` from 0 to 255, 11 bits unsigned, and the other three
quarters follow by symmetry with exactly these values. The ROM module is
generated by ``scripts/gen_sine_table.py``.

For the DC-removed sample ``(yr, yi)``:

.. code-block:: text

   zr = yr*cosv(p) + yi*sinv(p)
   zi = yi*cosv(p) - yr*sinv(p)
   out = clamp((z + 1024) >>> 11, -511, 511)    per component

which multiplies by ``exp(-j*2*pi*phi/2^24)`` with a gain of ``2047/2048``. A
full-scale ADC sample of 127 leaves as 508. The products are 11 x 12 bits in
one stage and the two sums in the next. A positive increment removes a
positive frequency offset.

Drift aligner
-------------

The aligner moves the stream by whole samples so that it follows the
transmitter's sample clock. It keeps a drift accumulator ``acc`` (24 bits,
unsigned, in ``2^-24`` sample), a tap excursion ``e`` (-1, 0 or +1 sample) and
a whole-chip count ``w``. At ``arm``, ``acc = 2^23``, ``e = 0`` and ``w = 0``.

Rate
   ``i_nco.valid`` in cycle ``V`` captures ``i_nco.drift``, the carrier offset
   as an NCO increment. From cycle ``V + 18`` the rate is

   ``rate = sat24((drift * DRIFT_RATIO) >>> 15)``

   where ``sat24`` saturates to ``-2^23`` to ``2^23 - 1``, in ``2^-24``
   sample per cycle. The rate is zero from ``arm``. ``cuwb_acq`` sends its
   increment as the drift with every command, the first in cycle ``A + 2``
   with ``NCO_START``, so the rate follows the NCO from cycle ``A + 20``. A second ``i_nco.valid`` within 17 cycles restarts the
   computation, and the earlier drift is never applied.

Enable
   The aligner steps only after the confirmation: the step of a pair in cycle
   ``V + 1`` or later, where ``V`` is the first cycle after ``arm`` with
   ``i_acq_evt.confirm`` high. Before that, ``acc``, ``e`` and ``w`` keep
   their ``arm`` values.

Step
   Pair ``m`` steps in cycle ``A + 11 + m``. With ``t = acc - rate`` (exact):

   * ``t < 0``: one sample is inserted, ``acc = t + 2^24``. If ``e = -1``,
     then ``e = 0`` and ``w = w - 1`` (whole-chip insert), else ``e = e - 1``;
   * ``t >= 2^24``: one sample is dropped, ``acc = t - 2^24``. If ``e = +1``,
     then ``e = 0`` and ``w = w + 1`` (whole-chip drop), else ``e = e + 1``;
   * otherwise ``acc = t``.

Output
   With ``x[k]`` the clamped samples of the packet (``x[k] = 0`` for a sample
   before chip 0 or after the last pair taken), the output of pair ``m``
   after its step is

   .. list-table::
      :header-rows: 1

      * - ``e``
        - ``s0``
        - ``s1``
        - ``blank``
      * - -1
        - ``x[2m-1]``
        - ``x[2m]``
        - blank of pair ``m-1`` or ``m``
      * - 0
        - ``x[2m]``
        - ``x[2m+1]``
        - blank of pair ``m``
      * - +1
        - ``x[2m+1]``
        - ``x[2m+2]``
        - blank of pair ``m`` or ``m+1``

   with ``chip = m - w`` and ``frac = acc >> 16``. In the cycle of a
   whole-chip drop ``valid`` is low and the chip index repeats that of the
   cycle before. A whole-chip insert makes the chip index skip one value.
   ``o_evt.slip = 2*w + e``, saturated to -128 to 127, is the net number of
   samples dropped (negative when inserted). It is updated with each output
   and cleared at ``arm``.

A positive drift means that the transmitter's clock is fast, so samples are
inserted. To first order, the sample labelled ``L`` on the stream was taken at
transmitter time ``L - (frac - 128)/256`` sample. The delay line covers one
sample of excursion either way and whole chips take up the rest, so the
latency of the aligner is fixed.

AGC hold and gain
-----------------

At the first cycle ``V`` after ``arm`` with ``i_acq_evt.confirm`` high,
``o_evt.gain`` takes ``i_adc.gain`` of cycle ``V``, and ``o_agc_hold`` is high
from ``V + 1`` to cycle ``Z``. ``o_evt.gain_changed`` is set in cycle
``u + 1`` when ``i_adc.gain`` in a cycle ``u`` from ``V + 1`` to ``Z`` differs
from the captured code. A confirmation after ``Z`` is ignored here, and later
confirmations of the same packet change nothing. Both fields are cleared at
``arm`` and hold until the next one.

Blanked counts
--------------

``o_evt.blanked[s]`` counts blanked samples of STS segment ``s`` on the
delayed stream. In every cycle ``t`` with ``o_smp_sts.valid`` and
``o_smp_sts.blank`` high, where ``i_seg_state`` in cycle ``t + 1`` is active
with segment ``s``, ``blanked[s]`` increases by 2, as seen from cycle
``t + 2``, and saturates at ``2^18 - 1``. The counts are cleared at ``arm``
and hold until the next one. ``i_seg_state`` in ``t + 1`` is the state that
``cuwb_sts_feed`` derives from stream cycle ``t``.

Events
------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Meaning
   * - ``adc_gap``
     - one-cycle pulse in ``g + 1`` after the first gap cycle ``g``
   * - ``gain``, ``gain_changed``
     - captured gain code and change flag, see AGC hold and gain
   * - ``blanked[s]``
     - blanked samples of segment ``s``, 18 bits, saturating
   * - ``slip``
     - net aligner slip in samples, signed
   * - ``nbi_state``, ``nbi_freq``
     - notch state and detected frequency, see Interferer detection and notch
   * - ``idle``
     - high when no packet runs in the unit, including its delayed stream
