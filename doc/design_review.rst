Design review
=============

The architecture plan was reviewed before design work by reviewers who had no
part in it, working concrete cases through it. A second set of cases was
raised against the plan afterwards, a third (rows 16 to 23) against the
design of acquisition under offset, a fourth (rows 24 to 26) against the
confirmation with its own factor, rows 27 to 34 against the preamble first
path, rows 35 to 40 against the SFD matcher and rows 41 to 52 against
the SFD decision on the preamble reference with its preamble-loss exit, and
rows 53 to 55 against the consistency test of the STS power per pulse
against the preamble, rows 56 to 61 against the coherence test of the first path against the
pulse energy, rows 62 to 67 against the blanking test of the first path
and the rows from 68 on against that test taken over every pulse phase.
Every case below held. The fix column
gives the change the design carries, or the reason why there is none, and
the last column names the test or run that covers it or says that none does.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - After a receive timeout with 16 of 32 polarity words taken, word 16 stays on the bus and becomes pulse 0 of the next packet. With 33 beats, beat 33 opens the next packet, which then underruns.
     - high
     - A packet that ends without TLAST leaves the feed discarding up to and including TLAST. START is refused during the drain, and FLUSH ends it.
     - Top-level cases ``los_l31_d4_stream_errors``, ``los_l31_d4_abort_phases``, ``los_l127_d1_underrun`` and ``mp_l31_d4_rx_timeout`` (``make test-top``), each followed by a packet whose polarities are checked exactly
   * - 2
     - A circular preamble CIR searched as linear. Peak at lag 12 with the first path 20 taps earlier stores the path at lag 1,008, and the search stops at lag 0.
     - high
     - Each block CIR is written at ``(l - p + P) mod N``, so the peak sits near tap ``P`` with the search span before it.
     - Top-level cases ``*_lag_*`` with the peak lag swept from 0 to N - 1 and the first path 20 to 30 ns ahead (``make test-top``)
   * - 3
     - The sweep left a bin before the block's detection was known, so a confirmation came from a block folded in another bin.
     - high
     - Two blocks per bin, candidate then confirmation. The bin holds while a candidate is pending, and the last block of a bin never becomes a candidate, so both blocks of a confirmation share a bin.
     - Offset cases that confirm in bins 0 to 6 (``*_ppm_*_bin*``, ``make test-top``), compared with the model
   * - 4
     - At 40 ppm acquisition needs 7 bins, up to 16 blocks to confirm and about 10 qualified blocks for the carrier loop. A 64-symbol preamble never confirms above about 23 ppm.
     - high
     - Block-rate carrier loop over qualified blocks, with the frequency gain falling from 1/8 to 1/32. The interface specification counts the preamble block by block, 312 symbols at 40 ppm with seven bins and 184 with a start bin within half a bin.
     - ``mp_l127_d4_ppm_m40_psr312`` and ``los_l31_d4_ppm_m40_bin6`` (``make test-top``), which also check ``RES_FREQ`` against the channel's offset. The probability of confirmation is not measured by a test
   * - 5
     - A 16-sample aligner delay line runs out after 100,000 chips at 40 ppm, so segments land 31 taps apart.
     - high
     - Every second move in one direction is a whole chip, dropped or inserted, and units schedule on "reached or passed".
     - Drop and insert in every stream consumer at unit level (``make test-unit-acq``, ``make test-unit-sts_corr``). Every NCO command now carries its increment as drift, so the aligner moves after confirmation. Four 131,072-chip segments at ±40 ppm in ``los_l31_d4_ppm_p40_seg4_long`` and ``los_l31_d4_ppm_m40_seg4_long`` (``make test-top``)
   * - 6
     - The timestamp dropped the aligner's sub-sample residual, up to 0.4 ns at 10 ppm.
     - high
     - The timestamp adds the RMARKER fraction minus the mean fraction over the STS pulses. The first specification of this term had its sign reversed, and the first-path chapter now derives it from the aligner's definition of the fraction.
     - ``los_l31_d4_ppm_p20_ts_frac`` and ``los_l31_d4_ppm_m20_ts_frac`` (``make test-top``) compare ``RES_TS`` with the model, which follows the corrected sign. ``cuwb_fp`` applies the reversed sign until it is changed
   * - 7
     - The preamble pass overran its block, needed a third SRAM access per cycle and could still run when the STS CIR arrived.
     - high
     - Batches drain while the next computes, the first-path unit snoops the accumulation stream, and the preamble first path is published at block boundaries and frozen at the SFD match.
     - Publication and freeze timing in ``make test-unit-fp``, the SFD match swept across the pass start in ``make test-unit-acq``, and STS offset zero after an SFD ending early in a block (``*_sfd_early``, ``make test-top``)
   * - 8
     - Result latency with a late peak and a sequential search reached 1,041 cycles, and the search walked a RAM.
     - medium
     - Parallel compare, run mask and priority encoder over a 256-tap flop array, and a quantile by prefix sum.
     - Result latency checked against 1,024 cycles in every top-level case, worst case with ``WIN_PRE`` 0 (``*_win_first*``, ``make test-top``)
   * - 9
     - A 32-bit non-coherent sum overflows for a line-of-sight tap of 128 LSB on the longest segment.
     - medium
     - 49-bit non-coherent sum, modelled bit-exactly.
     - Four 131,072-chip segments with a full-scale tap, compared bit-exactly with the model (``los_l31_d4_seg256_full``, ``make test-top``)
   * - 10
     - Two paths 0.5 dB and 120 degrees apart make a single peak lag hop between blocks, read as 41 kHz of offset.
     - medium
     - Inner product over the candidate's 8 strongest lags for the estimate. The loop takes the inner product with running sums at the 8 strongest lags of its first qualified block, which equal the preamble CIR at those taps.
     - ``mp_l127_d4_ppm_p33_two_paths``, two paths 1 dB and 7 ns apart at 33 ppm (``make test-top``)
   * - 11
     - SFD blocks steer the carrier loop and enter the preamble CIR, so the loop steps the NCO inside the SFD.
     - medium
     - Only qualified blocks steer the loop or enter the CIR, and the loop freezes at the SFD match.
     - Negative and zero symbols against qualification in ``make test-unit-acq``, and the 64-symbol SFD in ``mp_l127_d2_seg2_sfd64`` (``make test-top``). The loop reads the qualified flag of each pass, and an assertion in ``cuwb_acq_nco`` checks that no command follows the match in every case of ``make test-top``, including the SFD inside a block at an offset (``los_l31_d4_ppm_m33_sfd64_midblock``, ``los_l31_d4_ppm_p27_sfd64_aligned``)
   * - 12
     - An insert during a segment's first pulse skips the first-pulse write of two taps, so the previous packet's sums stay there and give two false taps ahead of the path.
     - high
     - A written bit per accumulator entry, cleared at arm, abort and bank release. An unwritten entry counts as zero.
     - An insert inside a segment's first pulse after a packet with strong taps (``make test-unit-sts_corr``)
   * - 13
     - A strong preamble detected 10 ppm off the centre bin confirms there, and the phase step of 0.65 cycle per block aliases to -0.35, so the NCO ends one turn per block wrong and no block qualifies.
     - high
     - Hold the bin one more block after confirmation and take the phase step between adjacent despread symbols to choose the turn, limited to one turn either way of the block estimate.
     - ``mp_l31_d4_ppm_p12_bin1`` and the other offset cases off the centre of their bin (``make test-top``), compared with the model
   * - 14
     - At 15 dB final SNR a despread symbol is only 3 dB above noise, so the rule that all eight symbols of a block pass rejects 82% of good blocks.
     - high
     - Qualify on the real part of the coherent sum of the eight symbols, referred to the preamble phase, against half its running mean.
     - Qualification of every block in ``make test-unit-acq``, and the ranging run of ``make accuracy``
   * - 15
     - After a reset in mid-packet the key unit still offers the old packet's words, so later packets take the wrong polarities with no error.
     - high
     - After reset START is refused and ``o_sts_tready`` stays low until FLUSH, written after firmware resets the key unit.
     - Reset in every phase with the old words still offered, START refused until FLUSH (``los_l31_d4_reset_phases``, ``make test-top``)
   * - 16
     - At the lowest SNR a dwell of two blocks confirms in 40% of packets at 0.4 turn from the bin centre and 13% at half a bin, and a missed dwell returns only after a full sweep.
     - high
     - Bins of half a turn per block with twice as many positions (``BIN_COUNT`` widened to four bits), and a confirmation factor ``CONF_FACTOR`` of its own, tested only at the lags within ``LAG_TOL`` of the candidate. The 40 ppm search uses 7.0 at ``LAG_TOL`` 0, and its preamble limit is 408 symbols.
     - Monte Carlo of the detection, confirmation and sweep rules at the lowest SNR: confirmation within the preamble limit in 97.6% of packets (93.4% with the offset in the last bin), first visit 92.7% averaged over the bin, 1.5 false confirmations in 10,000 noise blocks. The 97% first-visit aim is not reached. On 47 tuning channels at 40 ppm the half-turn search had 37 packets within 0.3 ns against 41 for one-turn bins with the same factor, because its longer preamble gave the SFD matcher more chances to match falsely, so the accuracy runs use one-turn bins (328 symbols). The accuracy run at 40 ppm (``make accuracy ACC_ENGINE=model ACC_PPM_MAX=40``) measures the ranging figure
   * - 17
     - A strong preamble 1.55 turns from bin 0 confirms there, and the turn clamp of ±1 leaves the NCO one turn per block off, so nothing qualifies and every retry fails the same way.
     - high
     - The turn is clamped to ±3 and the estimate widened to 19 bits.
     - Offset cases of ``make test-top`` compared with the model; no case places a strong preamble two turns from its bin yet
   * - 18
     - The one-symbol phase step picks the wrong turn in 4 to 9% of packets at the lowest SNR.
     - high
     - The step over two symbols of adjacent sums picks the turn, and the one-symbol step only unwraps it. The estimate is taken between the confirming block and the next, because a candidate block that holds the preamble only in part biases it.
     - ``mp_l31_d4_ppm_p33_far_bin``, whose candidate block holds the preamble only in part (``make test-top``), and the other offset cases compared with the model. The wrong-turn rate has not been measured on the design
   * - 19
     - The running sum as loop reference trails the block phase, so 12 updates leave more than 990 Hz in 40% of packets.
     - high
     - The reference stays at the first qualified block for twelve updates and accumulates afterwards, and the preamble limit counts sixteen updates.
     - Block-level loop simulation: below 990 Hz in 98.5% of packets at 8 kHz RMS start error, 95% at 11 kHz
   * - 20
     - The preamble limit budgets one false detection in the sweep, while 0.3 false detections per block give 2.6 extra blocks on average over six wrong bins.
     - medium
     - The limit budgets the 95th percentile, four extra blocks, and is 312 symbols at 40 ppm.
     - Stated in the interface specification; no test
   * - 21
     - An RMARKER within 68 chips before a block boundary with a short STS offset lets a loop command change the NCO inside segment 0.
     - low
     - None. The case is stated as a limit. Deferring the command cannot help, because the same distance recurs in every block.
     - Not covered
   * - 22
     - At 40 ppm the slip saturates about 3,000 symbols after confirmation.
     - low
     - Stated as a limit on the preamble length after confirmation.
     - Not covered
   * - 23
     - Open outcomes: a timeout next to a command cycle, the counts at the estimate restart, the alias-check budget and the divide for the reciprocal.
     - low
     - A timeout in the cycle before a command cycle turns that command into the restart, and the restart clears both counts. The budget is restated. The reciprocal is a 25-step restoring division and the product a serial multiply.
     - Timeout cases of ``make test-top`` compared with the model
   * - 24
     - The preamble limit budgets five extra blocks for false detections in ten wrong bins, as if each bin could hold at most once. A held block is evaluated normally and can detect again, so the extra blocks per bin are geometric, and only about 75% of packets stay within five. The count of row 20 had the same slip (six wrong bins need six blocks).
     - medium
     - The limit counts the 95th percentile of the chained holds, eight blocks for ten wrong bins, and is 408 symbols at 40 ppm.
     - Monte Carlo of the sweep rule on noise (95th percentile 8 blocks over ten bins, 6 over six bins). No test
   * - 25
     - With ``LAG_TOL`` 0 the confirmed lag is the candidate lag, the peak of the block before. At 40 ppm the path drifts by a third of a sample per block before the aligner starts, so the despreading grid and the preamble CIR start up to two thirds of a sample off, and under multipath the candidate block can peak on another path.
     - medium
     - The confirmed lag is the strongest lag of the confirming block within ``max(LAG_TOL, 1)`` of the candidate, while the test still reads only the lags within ``LAG_TOL``. The grid and the STS window are stated on the confirmed lag.
     - Offset cases of ``make test-top`` and the unit testbench (``make test-unit-acq``), compared with the model. The accuracy run at 40 ppm on tuning seeds showed more SFD matches on a wrong symbol before this fix
   * - 26
     - The README still described a sweep over up to eight bins and kept the first-visit figure of row 16 as an open issue.
     - low
     - The README text is replaced with the sixteen-bin sweep and the confirmation figures of row 16.
     - None
   * - 27
     - A 32-symbol preamble gives one qualified block, whose pass ends about 100 cycles before the SFD match with no block start in between. Nothing is published, ``F`` falls back to the peak tap, and a multipath packet reports INCONSISTENT. In use case 2, 10 of 1,000 packets with early energy kept the flag clear. Three never confirmed, four had no qualified block, two had a pass whose result came 1,615 and 1,990 cycles after the match, and one had a preamble first path.
     - high
     - ``F`` is the latest result complete at the match, with no publication step. The packets without a preamble first path are reported by ``PRE_NONE``.
     - ``mp_l31_d4_abort_done`` (``make test-top``), whose only pass turned out to come from a block with SFD symbols (row 28), so it reports ``PRE_NONE`` and still INCONSISTENT. The early population of ``make accuracy ACC_ENGINE=model ACC_KINDS=early``, where all 1,000 packets have a preamble first path and report INCONSISTENT, measured together with the confirmation factor of the acquisition
   * - 28
     - A block that holds SFD symbols qualifies when it is the reference block, and its pass can then be the only one. The rule of row 27 took its result, or waited for it, so line-of-sight packets with a 32-symbol preamble took ``F`` up to 57 taps early or reported INCONSISTENT, and with a long ``STS_OFFSET`` the window opened 152 taps early.
     - high
     - Only a pass of a block that ends before the first SFD symbol sets ``F``. ``cuwb_fp`` places each pass from the block starts and the confirmed lag and compares its end with ``R - SFD_LEN*N`` at the match. The reference block itself is not changed.
     - ``los_l31_d4_registers``, ``los_l31_d4_stream_errors`` and ``mp_l31_d4_abort_done``, whose only pass comes from a block with SFD symbols (``make test-top``)
   * - 29
     - A wait for a pass in progress longer than ``257 + SPREAD`` cycles made ``cuwb_sts_feed`` read the RMARKER fraction after the RMARKER, which moved the timestamp by up to 63 ps, or by a sample when an aligner step fell in between.
     - medium
     - The match no longer waits for a pass, and the first path is fixed in the cycle after the match.
     - Every top-level case compares ``RES_TS`` with the model (``make test-top``)
   * - 30
     - A pass that ``cuwb_sfd`` starts just before the match reaches ``cuwb_fp`` after it and was never used, although the interface text let ``F`` wait for it.
     - low
     - The interface text says that a pass not complete at the match is not used.
     - Text only
   * - 31
     - The available preamble result survived an SFD timeout, so a packet that confirmed again with no new result took ``F`` from the old preamble CIR.
     - low
     - ``i_sfd_evt.timeout`` clears the kept results and discards the result of a pass in progress at the timeout.
     - Timeout cases of ``make test-unit-fp`` (a result before the timeout, and a timeout during an evaluation), and the SFD timeout cases of ``make test-top`` compared with the model
   * - 32
     - The port row of ``cuwb_sts_feed`` still said that ``F`` freezes at the match, and ``i_acq_evt`` was left unused on ``cuwb_fp``.
     - low
     - The row gives the cycle in which ``F`` is valid, and ``cuwb_fp`` now uses ``i_acq_evt`` to place the passes.
     - Text only
   * - 33
     - With ``SFD_LEN`` below 6 and ``CODE_LEN`` of 64 or more, the result of the block that ends at the SFD start comes up to 632 cycles after the match (about 15% of SFD positions at L 127, D 4 with four SFD symbols), so ``F`` comes from the block before it, or ``PRE_NONE`` is set when that block was the only one.
     - low
     - None. The window base must be known about 36 cycles after the first path is fixed, so no wait of that length fits. Listed as a limit in the known issues.
     - Not covered by a case
   * - 34
     - A match and an abort in the same cycle have no stated order, and the slip text describes a match after an abort, which cannot happen because ``cuwb_sfd`` stays idle after an abort until the next arm.
     - low
     - The SFD chapter now states that a match or timeout due in the abort cycle is dropped and that the unit stays idle until the next arm, which the RTL and the model both did already. The timestamp text no longer describes a match after an abort.
     - ``mp_l31_d4_abort_done`` step ``abort:match`` (``make test-top``)
   * - 35
     - Under a clock offset the despread preamble fades between aligner slips and jumps back at each slip. A window of faded symbols followed by recovered ones passes the correlation test for a pattern whose +1 elements lie late, so in 7 of about 208 use case 3 packets at up to 40 ppm the SFD matched 112 to 221 symbols inside the preamble and the packet ended with NO_FP and INCONSISTENT.
     - high
     - Besides the correlation test, the +1 and -1 classes of the pattern are tested on their own. A class of three or more elements must carry half of its share of the threshold against the preamble reference, and a class of one or two must project onto it with the right sign. The -1 positions of such a window hold weak symbols in phase with the reference and fail.
     - Symbol streams of tuning packets (seeds 950000 and up) run in the model without a match and decided offline by both rules. At up to 40 ppm (108 packets of use cases 1 and 3) the correlation test alone matched 2 packets 10 and 149 symbols early and the class test none, at 0 ppm (97 packets) both found the same SFDs, and both miss one 40 ppm packet whose aligned window projects against the reference. The SFD and offset cases of ``make test-top`` compared with the model
   * - 36
     - A class share of three quarters makes the aligned window fail for classes of one or two elements at low SNR (-1 -1 +1 -1 at 3 dB, 0.8% then 12.1%).
     - medium
     - Classes of one or two elements only need a positive projection, and larger classes half of their share.
     - Floating-point Monte Carlo of the review's patterns at 3 and 6 dB per symbol, 4,000 packets per row. The aligned window is found at most 0.4 points less often than with the correlation test alone (-1 -1 +1 -1 at 3 dB, 96.2% then 95.8%)
   * - 37
     - A pattern with one -1 element is still matched early in the preamble at low SNR, and a pattern without -1 elements has no protection against faded preamble windows.
     - medium
     - None in the statistic. The unit chapter states that the guard rests on the -1 class and that patterns should hold at least three -1 elements.
     - Same Monte Carlo. +1 +1 -1 +1 finds the aligned window in 21.9% at 3 dB and 85.1% at 6 dB, against never with the correlation test alone
   * - 38
     - The 64-symbol example pattern at ``SFD_THR`` 240 misses its aligned window below about 25 dB per symbol, because its 32 zero positions add noise to the magnitude sum. This predates the class test.
     - medium
     - Stated in the unit chapter as a limit of the statistic. The pattern cannot be used at the SNR of the requirements.
     - Review Monte Carlo only
   * - 39
     - A slow carrier rotation (5.6 degrees per symbol) makes the reference, summed from the first symbol, lag the window phase, so both tests rarely find the aligned window.
     - low
     - Stated in the unit chapter as a limit. A reference over a bounded span before the window was not tried.
     - Review Monte Carlo only
   * - 40
     - The unit chapter said that each class of an aligned noiseless window scores 0.98 to 1.06, while a class scores its share of that.
     - low
     - Wording corrected.
     - Not applicable
   * - 41
     - Symbols despread between the confirmation and the estimate command turn at the offset from the confirmed bin, up to 22.5 degrees per symbol with bins of one turn, and entered the reference. The pattern ``0 +1 0 -1 +1 0 0 -1`` then matched at symbol 9, 119 symbols before its SFD, in a noiseless walk at 22.5 degrees per symbol, and inside the preamble in every noiseless packet from 18 degrees per symbol.
     - high
     - A step of ``i_acq_evt.freq`` by at least 1/32 turn per symbol during the search starts a new run, which clears the window, the reference, its step floor and both counts, so the turned symbols are dropped at the estimate command. Clearing at every estimate command, as proposed, was not taken, because a 32-symbol preamble at 0 ppm then keeps no reference symbol before its SFD. A first limit of 1/64 turn started new runs at the moderate estimate steps of a 32-symbol preamble at +3 ppm confirmed late in a sweep, and ``los_l31_d4_ppm_p3_sfd_timeout`` failed with 8 of the case seeds 31001 to 31040 (one of them failing before). With 12 turning symbols at 22.5 degrees the aligned window is found in 95.1% of packets at 5.9 dB and 99.9% at 10 dB, against 19.9% and 24.3% without the new run.
     - ``acc_sfd_study.py --study rotate --seed 1001``. The offset cases of ``make test-top``, compared with the model
   * - 42
     - The reference is judged from its first kept symbol, when it holds a quarter of its settled value, so the threshold starts at a quarter. ``+1 +1 0 +1`` matched at symbol 5 inside the preamble at any ``SFD_THR``, the 64-symbol example matched 1 to 3 symbols early with 2 to 15 preamble symbols after the confirmation, and decoys that ended soon after the confirmation matched in up to 96%.
     - high
     - No symbol is lost and no window matches until the reference has taken ``2^(sr+1)`` kept symbols (8 at the reset value), by which it holds 90% of its value.
     - ``acc_sfd_study.py`` studies with ``--seed 1001`` (SFD chapter). The SFD and decoy cases of ``make test-top``, compared with the model
   * - 43
     - A confirmation on noise builds the reference from noise, so noise windows are judged against noise. 300 symbols of noise after a confirmation matched in 87% to 97% of searches, a fifth of them at the first decision.
     - high
     - A leaky sum ``T`` of the magnitude of the step between successive reference symbols measures the noise. No window matches while ``mag(R) < T``, which holds back a reference of noise and passes a preamble down to about 2 dB per symbol. With no preamble symbol in the search 2.1% of searches matched on noise, against 88% without the floor, and the loss ended the others after a median of 38 symbols. The floor costs faded packets at the lowest SNR (SFD chapter).
     - ``acc_sfd_study.py --study start --seed 1001``. No top-level case confirms on noise alone
   * - 44
     - The SFD chapter took 5.9 dB per symbol as the lowest SNR. A ternary code of length 127 has 64 non-zero elements, which against 1,024 STS pulses at 15 dB gives 3.0 dB, so every figure at the lowest SNR was quoted 3 dB too high.
     - medium
     - The chapter derives 3.0 dB from the code weight and restates its table there. At 3.0 dB an 8-symbol pattern with two zero elements passes 5.6e-3 of noise windows after a preamble and 8.4% of decoys match.
     - ``acc_sfd_study.py --study false`` and ``--study detect`` with ``--seed 1001``
   * - 45
     - The false-match rate depends on the pattern, and ``0 +1 0 -1 +1 0 0 -1`` (four zero elements) passes four to five times more noise windows than the 8-symbol pattern of the chapter's table.
     - medium
     - The chapter gives the rates per pattern (2.8e-2 per window and 40% of decoys for that pattern at 3.0 dB, 2.8e-3 and 2.6% at 10 dB). A threshold scaled by the noise spread of the pattern was not built, and the README lists the rates as a limit.
     - ``acc_sfd_study.py --study false --seed 1001``
   * - 46
     - A 3 to 1 slip fade at 40 ppm costs a third of the faded packets at 5.9 dB and more at 3 dB, because the reference trails a fading window, and use case 1 at 40 ppm was not run with the rule.
     - medium
     - None within the rule. Stated in the SFD chapter (67.1% found at 5.9 dB against 89.1% for the previous rule) and listed in the README. ``make accuracy ACC_PPM_MAX=40`` has not been run on this revision.
     - ``acc_sfd_study.py --study detect --seed 1001``
   * - 47
     - A preamble loss also raises ``o_evt.timeout``, and the interface did not say whether ``CNT_SFD_TO`` counts it, nor what a counter write meeting an increment leaves.
     - low
     - ``CNT_SFD_TO`` counts timeouts only, which the register row now says, and a row of Requests that meet gives 1 for a write meeting an increment of any of the three counters, as the register unit already did.
     - ``los_l31_d4_decoy_pre_loss`` and the SFD timeout cases with their counter step (``make test-top``), compared with the model
   * - 48
     - The 64-symbol example at ``SFD_THR`` 224 tolerates about 0.5 degree per symbol, not the 1.3 degrees that the chapter derived from a threshold of 0.5.
     - medium
     - The chapter states the tolerance as the arc cosine of the threshold over the distance between the centres, 0.5 degree per symbol for the example, and asks for a settled loop ahead of its first symbol.
     - The review's run (85% found at 15 dB and 0.5 degree per symbol, 36% at 0.7). None in the repository
   * - 49
     - A lost symbol leaves the reference unchanged, so a reference that a rotation has turned away from the symbols stays there and the search ends by loss on a live preamble. A preamble confirmed one turn per block off turned 45 degrees per symbol before the estimate and ended by loss 100 symbols before its SFD.
     - high
     - The new run at a frequency step (row 41) clears a reference built before the estimate command, which removes that case. A constant rotation after the estimate still ends searches by loss, in 10.7% before the SFD at 5.6 degrees per symbol and 3.0 dB and in 0.2% at 5.9 dB. A reference that predicts its phase from the step between symbols, as proposed, is not built. Listed in the README.
     - ``acc_sfd_study.py --study detect --seed 1001`` and ``--study rotate``
   * - 50
     - One strong symbol, such as an impulsive interferer below saturation, carried a window or turned the reference, because no symbol was bounded against the preamble amplitude. With one symbol four times the preamble, 7% to 15% of packets matched early.
     - medium
     - Each arriving symbol is clipped per part to ``2^b`` with ``b = max(0, nR - sr + 1)``, two to four times the preamble amplitude, once the reference has settled. The review measured every packet aligned with 4x and 8x bursts and the decoy and aligned rates moved by less than one point.
     - The Monte Carlo of the SFD chapter includes the clip. No top-level case has a burst during the SFD search
   * - 51
     - The chapter dropped the weak-pattern limit of row 37, and under the new rule ``+1 +1 -1 +1`` in a faded preamble matched inside it in 61% to 95% of packets.
     - medium
     - The chapter again says that the guard rests on the -1 class and that patterns should hold at least three -1 elements, with the review's figures, and the README keeps the limit.
     - The review's run. None in the repository
   * - 52
     - ``SFD_TIMEOUT`` no larger than the symbols the search needs before its first decision, and a pattern without non-zero elements, can never match, and START accepts both.
     - low
     - Stated in the SFD chapter as firmware rules. A START check was not added, because the random packets of the testbench draw such timeouts and a check would refuse them.
     - Text only
   * - 53
     - A sender copies the preamble 20 taps ahead of the true path, 6 dB under it, and sends its own random polarities at that delay during the STS at about 3.3 times the noise per pulse (1,024 pulses, ``WIN_PRE`` 32). Its residue repeats every 16 taps. When the teeth at taps 0 and 16 stay under the threshold and the one at 32 crosses it, the first path lies at ``WIN_PRE`` with STS power per pulse above the preamble copy's, and 15% of such packets report a consistent first path 20 taps early.
     - high
     - ``cuwb_sts_corr`` sums the energy of the samples of taps 0 to 15 over the packet, and ``cuwb_fp`` sets ``INCONSISTENT`` when the STS power of the first path is less than eight times the energy of its pulse phase (coherence test, rows 56 to 61).
     - The review's Monte Carlo (14.9% to 15.9% of packets pass without the coherence test). Boosted-STS populations of the accuracy runs with the coherence test: one segment 991 of 1,000 flagged (``make accuracy ACC_ENGINE=model ACC_KINDS=boost``, 138 passed without it), four segments 996 of 1,000 (``ACC_KINDS=boost4``). Top-level cases ``los_l127_d4_spoof_boost_seg1``, ``los_l127_d4_spoof_boost_seg4`` and ``los_l127_d4_spoof_boost_seg4_noncoh`` (``make test-top``) fail without the test
   * - 54
     - The chapter took the residue power as exponential and gave ``exp(-63)`` for reaching ``CONS_PRE``. A residue of real random polarities times a path of fixed phase is chi-square with one degree of freedom.
     - low
     - The chapter gives ``erfc(sqrt(32))``, about 1e-15.
     - Text only
   * - 55
     - A peer that sends its preamble 12 dB or more above its STS per pulse raises ``INCONSISTENT`` on every genuine packet, and nothing said that the rule assumes equal amplitudes.
     - low
     - The chapter states the assumption and how much ``CONS_PRE`` must be raised for another ratio.
     - Text only
   * - 56
     - The coherence test took the energy of tap ``fp_tap mod 16``, the tap after interpolation, while ``fp_pow`` is the power of the search's tap ``j``. For a path just ahead of a tap ``fp_tap`` is ``j - 1``, whose pulse phase holds 0.3 to 0.9 of the energy at ``j``, so the limit fell from 8 to about 2.4 to 7. In the review's Monte Carlo 45 of 4,000 boosted packets passed at ``WIN_PRE`` 32 and 93 of 4,000 at ``WIN_PRE`` 8, against 10 and 16 with ``j``.
     - high
     - ``Ef`` is element ``j mod 16``. ``j`` is known before the divider runs, so ``done`` stays in cycle 58.
     - ``make test-unit-fp`` draws the element of ``j`` near the limit and other elements on the other side; with ``Ef`` taken at ``fp_tap`` in a copy of the RTL it fails 287 checks. Boosted-STS populations of the accuracy runs (see row 53)
   * - 57
     - The chapter gave ``exp(-8)`` as the probability that uncorrelated energy passes. A single path of fixed phase leaves a residue with one degree of freedom, which passes with ``erfc(2)``, 0.47%, per tested tap.
     - medium
     - The chapter gives ``erfc(2)`` and leaves the per-packet figure to the accuracy runs.
     - Text only; the per-packet figures are those of row 53
   * - 58
     - The interface paragraph promised 99% for early energy with and without a preamble copy, although no run had measured the rule, no population covers energy near the true path without a copy, and the energy is that of the tap's pulse phase, not of the tap's own samples.
     - medium
     - The paragraph names the energy of the pulse phase and points to the scope of the chapter, which names the measured populations and says that the near case is not measured.
     - Text only; the populations of row 53
   * - 59
     - Taps from 16 on also correlate up to 240 samples after the last pulse of each segment, which ``E`` never counts. A spike placed there builds teeth at ``WIN_PRE`` with nothing earlier and leaves ``E`` unchanged.
     - low
     - None. The spike must exceed the noise per sample by ``8 * S * Np`` (39 dB at 1,024 pulses), which the 8-bit ADC does not hold at the AGC target. The chapter states the limit.
     - None
   * - 60
     - A tone that the notch leaves 20 dB above the signal per sample raises ``E`` above the CIR noise floor. At 18 dB first-path SNR the review's Monte Carlo flagged 156 of 478 packets with a first path by this test alone, about none at 14 dB or less.
     - low
     - None. The measured notch suppression is at least 40.7 dB, which leaves no effect. The chapter states the limit.
     - A sample of 500 packets of the interferer population and 500 of the saturation population, run through the model outside ``make``, had no packet flagged by the coherence test alone; the full populations have not been run with the test
   * - 61
     - Taking ``Ef`` after the divider would delay ``done``, the 35-bit accumulation breaks the rule of one 24-bit add per stage, and ``o_energy`` is 560 wires between two layout rows.
     - low
     - ``Ef`` is selected by ``j`` in cycle 52 and ``done`` stays in cycle 58. Each energy is a 24-bit add with a carry in one stage and an 11-bit increment in the next. The wires stay.
     - ``make test-unit-fp`` checks ``done`` in cycle 58, ``make test-unit-sts_corr`` every energy bit-exactly, and the layout rows ``cuwb_sts_corr`` and ``cuwb_fp`` time the stages, both clean at both corners
   * - 62
     - A pulse 165 LSB high with random polarity, 0.5 tap after a 30 LSB first path, in 100 of 1,024 pulses, clips only where it adds to the first path, so the key chooses the 55 blanked pulses and the remaining ones correlate coherently with the sign opposite to the path. In the review's sample-level model the first path moved 0.22 to 0.27 tap early, and the rule then under review (``16 * (Bf - Bmin) > S * Np``) left 9 of 10 packets unflagged.
     - high
     - The test counts the blanked pulses of the first-path taps against all pulses at a share of 1/64 (``64 * Bf > S * Np``). The chapter bounds the coherent remainder by ``(128 + a) / (64 * a)`` of the path and no longer says that blanking only lowers a tap. In the same model 30 attacker pulses (14 to 19 blanked) moved the path 3 to 4/64 tap.
     - ``make test-unit-fp`` at the limit for ``S * Np`` from 64 to 65,536; the STS-only populations of the accuracy runs at high SNR, whose early path clips by the key's sign where it is near the headroom
   * - 63
     - The least blanked phase as the reference lets energy that blanks every phase alike (bursts whose blanked length is a multiple of 16 samples) raise ``Bmin`` to 0.6 of the pulses, after which 63 more blanked pulses at the first path pass and move it 4 to 5/64 tap.
     - medium
     - The test has no reference phase, so blanking of other phases cannot raise its limit.
     - ``make test-unit-fp`` draws counts above the limit on the 13 untested elements only, which must not flag, and on each tested element
   * - 64
     - With ``BLANK_HOLD`` 7 (or 15, 23) a single clipped pair blanks 16 samples, so every phase is blanked equally, ``Bf`` equals ``Bmin`` and the rule then under review could never fire; one of four packets in the review's model was 0.52 tap early with no flag.
     - medium
     - The count of the first-path taps is taken against all pulses, so it does not depend on the phases being blanked unequally.
     - Directed case ``los_l31_d3_spoof_sts_only_sat_hold7`` ends flagged, but it also does so on the RTL without any blanking test, so it does not show this case; ``make test-unit-fp`` checks that the flag follows the count of the tested elements alone
   * - 65
     - No accuracy run set the gain as a held AGC does, so no population reached the blanking test, and the first-path chapter still put STS-only early energy out of scope.
     - medium
     - The STS-only and boosted-STS populations hold the gain at the preamble and clip with ``i_adc_sat``, at their own SNR and at high SNR, and report the packets more than 0.3 ns early with both flags clear beside the same channels without the energy. The scope statements give the measured result.
     - ``make accuracy ACC_ENGINE=model ACC_KINDS=stsonly,stsonly_hi,boost,boost_hi,boost4,boost4_hi``; directed cases ``los_l31_d3_spoof_sts_only_sat`` and ``_hold0``
   * - 66
     - The chapter said that blanking cannot start a run earlier. Blanking of a later, stronger peak lowers the peak part of the threshold, and blanking of the noise region lowers the quantile.
     - low
     - The sentence is replaced: a run may then start on noise or residue, which the coherence test judges. No case was found that passes every test.
     - Text only
   * - 67
     - The chapter gave about 2/64 tap for a loss of 1/16 of the pulses at one tap. For a path between taps the review's model gave 3/64.
     - low
     - The figure is gone with the rule it belonged to. The chapter gives the bound of the coherent remainder instead.
     - Text only
   * - 68
     - Early energy present only during the STS, one pulse period (15.8 to 16.2 samples) ahead of a line-of-sight path and 0 to 5 dB above it, clips only in the pulses in which its polarity agrees with the key's pulse before, so blanking takes about half the pulses at phases 4 to 13. The peak loses 10 to 12 dB, the peak term of the threshold falls with it, and the run starts on the leading edge of the true path, whose phases hold no blanked sample. The test of rows 62 to 64 read only the phases of ``j - 1``, ``j`` and ``j + 1`` and left first paths 2.3 to 2.9 ns early with both flags clear.
     - high
     - ``Bf`` is the largest of the 16 elements of ``i_sts_blank``. ``cuwb_fp_blank`` compares every element with ``floor(S * Np / 64)`` and takes the OR of the 16 results in a stage of its own. The stages run free and are read in ``ST_FINISH``, more than 300 cycles after the counts are final. The ports ``i_valid`` and ``i_tap`` and their select are gone, and ``COH_SEL_W`` still serves the coherence test.
     - The review's run of 4,000 packets of this population on the fixed-point model (seeds 900,000 to 903,999, peak 60 to 96 LSB, noise 0.3 to 1.5 LSB, ``WIN_PRE`` 16 to 48, the gain set on the true path, each packet paired with the same channel without the energy, both rules decided from the same trace): 62 packets (1.55%) more than 0.3 ns early with both flags clear under the old test, none under the new one, none on the same channels. Seed 900,598 (``WIN_PRE`` 21, peak 83.3 LSB, 3.5 dB above, ``B[4]`` to ``B[13]`` 494): ``RES_FLAGS`` 0x101 and tap 18.36 on the model of 9514729, 0x105 on the RTL testbench of this revision, which passes its 9,427 checks against the model. ``make lint`` and ``make elab`` clean, ``make test-top`` 156 passed with the 3 listed known issues, ``make test-xinit`` 15 passed. A synthesis of ``cuwb_fp_blank`` alone (Yosys, ASAP7 RVT SS, 2,003 ps) gives 229 ps for the OR stage, and the compare stage is unchanged. ``make pnr-unit-cuwb_fp`` and ``make pnr-report PNR_UNITS=cuwb_fp``: routed with no DRC violation, hold met at both corners, setup met at BC and missed at WC by 16.2 ps on the path from the input port ``i_cfg`` to ``ts_offset_r``, which the blanking test does not touch (known issues)
   * - 69
     - ``make test-unit-fp`` fails with this revision and the model of the same rule (2,194,984 passed, 154 failed), because the testbench checks ``Bf`` against its own function of ``j - 1`` to ``j + 1`` and its ``BLANK_OTHERS`` draws expect counts above the limit away from the first path not to flag. Without that model the branch compares the RTL with a model of the old test. No test of the project's testbench yet fails before this change and passes after it, and no directed case holds the packet of row 68.
     - high
     - The unit testbench takes ``Bf`` over all 16 elements. Its ``BLANK_OTHERS`` draws are replaced by draws with one phase away from ``j - 1`` to ``j + 1`` above the limit while those three stay at most at it (``blank_away_*``), and by ``Bf`` alone at and one above the limit on each phase (``blank_phase_*``). The directed case ``los_l31_d3_spoof_sts_only_sat_edge`` holds the packet of row 68 with ``expect_inconsistent 1``, and the population of row 68 is the paired accuracy run ``stsonly_pulse``. Mutant rows m35 and m36 cover the reduction.
     - ``make test-unit-fp``: 2,796,477 checks passed on this revision, 595 failed on the RTL before it (all 16 ``blank_away_*`` cases and 11 ``blank_phase_*`` cases). ``los_l31_d3_spoof_sts_only_sat_edge`` (seed 4265, tap 18.42 against the true 20.89): passes on this revision, fails on the RTL before it with ``RES_FLAGS INCONSISTENT`` expected 1, got 0. ``make mutants MUT_UNITS=fp MUT_IDS="m34 m35 m36"``: all three killed by ``test-unit-fp``. ``make accuracy ACC_KINDS=stsonly_pulse`` with the model and the RTL engines (accuracy runs chapter)
   * - 70
     - Documents outside the two changed paragraphs still describe the test of the first-path taps: the README feature list and its known issues on the 1/64 of the first-path taps and on the high-SNR flags "with an earlier form of the blanking test", the known issues chapter on the same two points, the architecture bullet on blanking ("a first path whose taps lost more than 1/64"), the unit row of the verification plan ("on each tested element, with only the other elements above it") and the tests named in rows 63 and 64. The STS-only figures of the README and the accuracy runs (145 and 544 of 1,000) are those of the old test. Row m34 of ``dv/mutants.csv`` names line 33 of ``cuwb_fp_blank.sv``, now line 30, which the mutant script finds by its text.
     - medium
     - The README, the known issues, the architecture bullet, the verification plan and the accuracy runs now describe the test over every phase and carry its figures. Row m34 names line 30.
     - Review runs of ``acc_chan.packet_case`` and ``acc_chan.generate`` with the model for ``stsonly``, ``stsonly_hi``, ``boost_hi`` and ``boost4_hi`` (1,000 packets each, paired), which give the figures of the old test (145, 544, 997, 996) from the same traces. ``make accuracy ACC_ENGINE=model`` for every STS-only and boosted-STS kind, ``sat`` and ``ranging`` on this revision: 157 and 617 flagged in the STS-only runs, 993, 998, 999 and 996 in the boosted runs, consistent early first paths unchanged, ``sat`` 1,982 and ``ranging`` 1,899 within 0.3 ns as before
   * - 71
     - ``B[r]`` counts the samples of taps 0 to 15. Tap ``k`` from 16 on takes the same phase ``floor(k/16)`` pulses later, so its blanked pulses differ from ``B[k mod 16]`` by up to ``floor(k/16)`` per segment, and the samples after the window of a segment's last pulse are counted by no element. The chapter says that at a phase that passes the first-path taps, the peak and the noise taps move by no more than ``(128 + a) / (BLANK_SHARE * a)`` of the path. The noise region and a late peak can lose up to 15 more pulses per segment, 31 of 1,024 against the 16 of the limit at the shortest STS.
     - low
     - The chapter states that the blanked share of tap ``k`` can exceed that of its phase by ``floor(k / 16) / Np`` per segment and that samples after the last window are counted by no element. The rule needs no change, because the share stays below 1/32 of the pulses at the shortest STS and falls with longer segments.
     - The review's run: a line-of-sight packet with its path at tap 200 and ``sat`` set on the 240 samples after the last STS window keeps ``B`` at 0 (1 at phase 15 from the first marked pair) and ``RES_FLAGS`` 0x101, while taps 199 to 201 lose 1.2% of their amplitude (12 pulses)
   * - 72
     - Blanking that stays at or under ``S * Np / 64`` at every phase, or that four segments concentrate in one segment (up to 1/16 of its pulses), passes. The remainder lowers the peak term by up to about 0.75 dB at 30 LSB and 0.32 dB at 96 LSB, and with four segments turns the phase of the blanked segment, which scales all its taps alike and stays far from the reliability limit of 0.5. The count at the phase of a clipped sample equals the clipped pulses, so the rule does not depend on ``BLANK_HOLD`` from 0 to 7.
     - low
     - None. The bound holds: a lowered threshold can start a run only on a component within that margin, and the local-maximum step takes it to the top of the path's edge.
     - Review runs with the sum of the two pulse peaks at 100 to 160 LSB, so that few pulses clip: one pulse period ahead (3,000 packets, seeds 910,000 on), 1 to 40 samples ahead (3,000, seeds 930,000 on), four segments (1,000, seeds 920,000 on). Over these and the runs of rows 68 and 70, 120 high-SNR packets had ``0 < Bf <= S * Np / 64``; the 104 with both flags clear lay within 0.11 ns of the same channel. At 15 dB, of 95 such packets with both flags clear, one lay more than 0.3 ns early where its channel without the energy did not (0.34 against 0.28 ns). Four segments: 5 early first paths with both flags clear under the old test, none under the new one
   * - 73
     - A genuine path that clips in more than 1/64 of its pulses at any phase is now flagged, also where only a later multipath tap clips. Bursts not locked to the pulses add up over all phases.
     - low
     - None. The added flags are few. The known issues are to carry the figures.
     - Review runs, paired as in row 70: the genuine channels of ``stsonly_hi``, ``boost_hi`` and ``boost4_hi`` flagged 150, 145 and 121 of 1,000 against 148, 145 and 119 under the old test, every added packet within 0.3 ns. Use case 3 (``sat``, seeds 600,000 to 600,999): largest ``Bf`` 6, flags and the 990 packets within 0.3 ns unchanged. Line-of-sight packets with three 64-sample bursts (300): largest ``Bf`` 15, none flagged; with four (300): 292 flagged against 286, and the 8 unflagged each had two bursts that overlapped
   * - 74
     - The changed ``RES_FLAGS.INCONSISTENT`` paragraph of the interface gives the reason of the rule ("because the taps that set the threshold can lie at any phase"), which belongs to the first-path chapter, and states the limit at any phase twice. It says that early energy present only during the STS is flagged where it becomes the first path, while the coherence test passes a residue with ``erfc(2)`` per tested tap, as the chapter says.
     - low
     - The paragraph states the condition once without its reason and says that such a first path is flagged except with the probability of the coherence test.
     - The review's run of row 72 at 1 to 40 samples ahead: 6 of 3,000 packets with no blanked sample reported the residue of the energy 2.1 to 8.0 ns early with both flags clear (ratio of tap power to ``Ef`` 8.7 and 9.0 in the two traced), none on the same channels
   * - 75
     - The Consistency section states why the peak and the noise region count twice, in the definition of ``Bf`` and again in "Why the blanking test holds". That paragraph says that the leading edge "passes every other test", where it can pass them. The Scope says that the first path and the threshold move by at most the bound above, which bounds tap amplitudes, not the position. The burst paragraph says that a fourth 64-sample burst sets the flag, which does not hold where bursts overlap.
     - low
     - The definition keeps the rule alone, the reasoning stays in "Why the blanking test holds" and says "can pass", the Scope bounds the taps and points to the paired accuracy runs for the position, and the burst sentence says "a fourth that does not overlap the others".
     - Text, and the burst run of row 73 (8 of 300 packets with four bursts unflagged, largest ``Bf`` 15 and 16)
