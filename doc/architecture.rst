Architecture
============

Corridor-UWB runs on one clock, ``i_clk`` at 499.2 MHz, which is the chip
rate. Each cycle carries one chip as two complex samples, so one sample is
one CIR tap of 1.0016 ns. The APB port runs on the same clock and the block
has no clock-domain crossing. ``cuwb_top`` only instantiates and connects
eight units, each a folder under ``rtl/`` with its own file list.

.. code-block:: text

    ADC pairs --> cuwb_fe --+--> sample stream --> cuwb_acq --> block CIR --> cuwb_sfd --> preamble CIR
     sat, gain     ^        |                  \               ^ symbols       | passes
                   | NCO    |                   +--> cuwb_sfd (despreader) ----+  v
                   +--------+----- cuwb_acq                                      cuwb_fp <-- final CIR
                            |                                                       |          ^
                            +--> delayed stream --> cuwb_sts_corr <-- pulses <-- cuwb_sts_feed <-- AXI4-Stream
                                                        | banks                      ^ first path
                                                        v                            |
                                                  cuwb_seg_comb ---------------------+
    APB4 <--> cuwb_csr: registers, active configuration, system time, packet control, CIR window, interrupt

Data path
---------

``cuwb_fe`` blanks saturated pairs, removes DC, derotates by a 24-bit NCO
advanced once per sample, clamps to ±511 and aligns the stream to the
transmitter's time with the drift aligner. It numbers chips from START and
hands the same stream to the STS units again after a fixed delay of 320
cycles. The delay lets the STS window open before the SFD match is known,
because the window may start up to 511 samples ahead of the STS offset.

``cuwb_acq`` folds eight-symbol blocks into ping-pong buffers and correlates
the folded symbol with the ternary code on 64 lanes. It detects a block whose
peak stands out from the off-peak mean, and confirms a detection when the
next block has enough power at the same lag. Before confirmation it sweeps
the NCO over up to sixteen frequency bins, two blocks per bin, holding a bin
while a confirmation is pending. At
confirmation it estimates the frequency from the inner product of the two
blocks over the eight strongest lags of the first, picks the turn of that
estimate from the phase step between despread symbols, and corrects the NCO
one block later. It then qualifies each block from its despread symbols,
streams the block CIR to ``cuwb_sfd``, and runs a carrier loop on the
qualified blocks until the SFD match.

``cuwb_sfd`` despreads every grid symbol at the peak lag, accumulates the
qualified block CIRs into the preamble CIR (1,024 taps in SRAM, rotated so
that the peak sits at tap ``P``), and correlates the last symbols against the
SFD pattern. The accumulation stream feeds ``cuwb_fp``, which evaluates the
preamble first path once per pass.

``cuwb_sts_feed`` schedules each STS pulse from the SFD match, the STS offset
and the preamble first path, and hands one polarity per pulse to
``cuwb_sts_corr``. The correlator keeps 256 complex lags per segment in 32
lanes and two banks. ``cuwb_seg_comb`` estimates each segment's residual phase,
combines the segments and streams the final CIR to ``cuwb_fp``, which reports
the first path, the timestamp and the quality figures to ``cuwb_csr``. Its
consistency flag also compares the STS power per pulse at the preamble first
path with the preamble power per pulse there, which energy whose polarities
do not follow the key cannot match.

Carrier and drift
-----------------

The NCO increment is changed only at block boundaries, by commands that
``cuwb_acq`` sends 15 chips ahead of the block so that they act on its first
sample. The carrier loop measures each qualified block against the block
CIR values at the eight strongest lags of the first qualified block. After
twelve updates these values become running sums over the later qualified
blocks, that is the preamble CIR at those taps without its early blocks, kept
in ``cuwb_acq`` so that the loop needs no read port on the preamble CIR
memory. The loop corrects
half the phase error and a falling fraction of the frequency error two
blocks after the measured block, and it freezes at the SFD match, so the NCO
holds its phase and increment through the STS.

Carrier and sample clock come from one crystal, so every command also carries
its increment as the drift of the aligner, which steps by the increment times
``DRIFT_RATIO``. The aligner moves only after confirmation. Its fraction
travels with the stream, and the timestamp corrects for the fraction at the
RMARKER and the mean fraction over the STS pulses.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Owner
     - Size
     - Kind
   * - Fold buffers
     - acq
     - 2 x 1,088 samples x 2 x 13 bits
     - register-file wrapper (flops), 64 banks each
   * - Preamble CIR
     - sfd
     - 1,024 taps x 2 x 26 bits
     - RAM wrapper, one read and one write port
   * - STS delay line
     - fe
     - 320 pairs of the sample stream
     - RAM wrapper, one read and one write port
   * - STS accumulators
     - sts_corr
     - 2 banks x 256 x 2 x 24 bits
     - flops, 32 lane files
   * - Combined CIR
     - seg_comb
     - 256 x (2 x 27 + 49) bits
     - RAM wrapper, one read and one write port
   * - Search span
     - fp
     - 256 taps x about 16 bits
     - flops
   * - Polarity FIFO
     - sts_feed
     - 16 x 33 bits
     - flops

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Item
     - Budget
     - Plan
   * - Clock
     - 2.003 ns at the slow ASAP7 corner
     - at most one 24-bit add or one 12 x 12 multiply per stage
   * - Correlator per block
     - within 8 symbols
     - ``ceil(N/64) * L`` cycles plus pipeline, started after the block's last despread symbol
   * - Preamble pass
     - result 37 cycles after the last tap, preamble first path fixed in the cycle after the SFD match
     - pass, accumulation and first-path evaluation end before block ``b+2`` starts. The match takes the latest result that is complete and comes from a block before the SFD, and never waits for a pass
   * - STS MACs
     - 32 per cycle
     - 32 lanes, eight-cycle reuse, no stall
   * - Accumulator range
     - 24 bits
     - 511 x 16,384 pulses < 2^23
   * - NCO command
     - ready by the command cycle of its boundary
     - estimate, alias check and loop update each within 80 cycles of their last input, at least 136 cycles before the command
   * - Result latency
     - 1,024 cycles from the last STS chip
     - front end and delay 350, window tail 128, hand-off and combining about 340, first path about 100

Design decisions
----------------

The plan was reviewed before the design started, and further cases were
raised against it later. The fixes are part of the design:

* Each STS accumulator entry carries a written bit, cleared at arm, abort and
  bank release, and an unwritten entry counts as zero. A first-pulse write
  would be lost when the aligner inserts a chip inside the first pulse's
  window.
* A block qualifies for the preamble CIR on the coherent sum of its eight
  despread symbols, referred to the preamble phase, against half its running
  mean. A test of each symbol alone rejects most good blocks at the required
  SNR.
* After reset the feed refuses START and holds ``o_sts_tready`` low until
  firmware has reset the key unit and written FLUSH, so that no beat of an
  interrupted packet reaches the next one.
* The preamble first path is the latest result complete at the SFD match
  from a block that ends before the SFD, so the STS window never waits for a
  pass. A result published only at block boundaries was lost when the match
  came between a pass and the next block start, and a block that holds SFD
  symbols has too little gain for a first path.
* A packet without such a result reports ``PRE_NONE`` and ``INCONSISTENT``,
  because its STS has no preamble level per pulse to be checked against.
* The consistency test scales both CIRs to one pulse from the configuration
  and the pass count alone (``8 * Wc * n`` for the preamble, the STS pulse
  count for the STS). A sender that sends its STS pulses far stronger than
  its copy of the preamble passes that test (design review 53), so
  ``cuwb_sts_corr`` also sums the energy of the samples of taps 0 to 15, and
  ``cuwb_fp`` requires the STS power of the first path to be eight times the
  energy of its tap, which only correlated signal reaches.
* Blanking removes the samples of every saturated pair, so energy that
  saturates the ADC in step with the STS pulses takes away the centre of a
  first-path pulse in every pulse and moves the first path early with every
  other test passed. ``cuwb_sts_corr`` therefore also counts the blanked
  samples of taps 0 to 15, and ``cuwb_fp`` flags a packet in which blanking
  took more than 1/64 of the pulses at any phase. The phase of the first path
  is not enough, because blanking of the peak or of the noise region lowers
  the threshold, and the search can then start on the unblanked leading edge
  of the true path. Blanking that follows the key also leaves the energy
  coherent in the pulses that remain, so the share is counted against all
  pulses, not against the least blanked phase.

``doc/design_review.rst`` lists every finding with its test.

Layout sizes
------------

The stock OpenROAD flow routes about 30,000 ASAP7 cells in an hour, and its
detailed route needed 20.8 GB for the 61,751 cells of ``cuwb_sfd``. A unit that synthesizes past 40,000 cells is therefore laid
out at reduced sizes, which are parameters of its own top module. Every such
parameter defaults to the size of the block, so the block, its tests and
``make synth`` always use the full sizes. The layout sizes are set once, as
``PNR_PARAMS_<unit>`` in ``syn/config.mk``, and ``make pnr`` hands them to the
flow as top-level parameters (``VERILOG_TOP_PARAMS``). ``make synth
SYN_DESIGN=<unit> SYN_REDUCED=1`` synthesizes a unit at the same sizes.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameter
     - Block
     - Layout
   * - ``cuwb_acq``
     - ``LANES`` (correlator lanes and fold banks)
     - 64
     - 4
   * - ``cuwb_acq``
     - ``SYMBOL_MAX`` (longest symbol in samples)
     - 1,024
     - 16
   * - ``cuwb_acq``
     - ``STRONG`` (strongest lags of the estimate and the carrier loop)
     - 8
     - 2
   * - ``cuwb_sts_corr``
     - ``LANES`` (MAC lanes, eight window taps each)
     - 32
     - 4
   * - ``cuwb_fp``
     - ``SPAN`` (search span in taps)
     - 256
     - 32
   * - ``cuwb_fp``
     - ``BINS`` (noise histogram bins)
     - 64
     - 16

A reduced unit keeps every submodule and pipeline stage, and at least two
lanes. Only counts of lanes, banks, rows, taps, list entries and bins change, and the ports
keep the widths of the block. Paths whose depth follows a count, such as the
bank read multiplexer of ``cuwb_sts_corr``, are therefore shorter than in the
block. ``make pnr-lint`` runs every reduced unit and every layout piece at
its layout parameters through Verilator, slang and the elaboration checks of
``make elab``. The reduced units are not
simulated, because a configuration past their sizes (a longer symbol, for
example) is outside their range.

``cuwb_fe`` and ``cuwb_seg_comb`` take no layout parameters, because no size
moves their cell count much. Their cells are fixed-width arithmetic at two
samples or one tap per cycle. The interferer detector alone holds 20
multipliers at the sample rate, and the combiner holds four 24 x 28-bit
products, the power squares and a 15-step CORDIC. In ``cuwb_acq`` the carrier loop (alias check,
strongest-lag list, inner product and NCO update) keeps its full width, so
the unit stays above 40,000 cells even at four lanes.

Layout pieces
-------------

A unit that is past 40,000 cells even at its layout sizes, if it has any,
is laid out as pieces. A piece is one of its submodules, laid out as a top
module of its own from the same ``syn/config.mk`` and
``syn/constraint.sdc``, with the parameters that its parent passes to it (at
the parent's layout sizes where it has them). ``PNR_PIECES`` in
``syn/config.mk`` lists every piece, and ``PNR_PARAMS_<module>`` sets the
parameters of those that take any. ``make pnr PNR_UNITS=<piece>`` lays out a
piece, and ``make pnr-report`` labels each row with the parameters that its
run used.

The pieces leave out the cells of the parent's own module and the wires
between the pieces. A path from one piece to another is timed in each piece
only against the port delays of the constraints, not as one path. No layout
therefore contains such a unit as a whole, and the layouts of its pieces do
not show that the unit meets timing. ``cuwb_acq`` is laid out as its nine
submodules, which the acquisition chapter lists under Layout pieces.

Front end and combiner pieces
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cuwb_fe`` and ``cuwb_seg_comb`` have no layout sizes and are laid out as
the pieces below. The cells are those of a hierarchical synthesis of each
unit (``make synth SYN_DESIGN=<unit> SYN_HIER=1``), which keeps the
submodule boundaries and gives 70,476 cells for ``cuwb_fe`` and 89,411 for
``cuwb_seg_comb``, against 64,991 and 71,590 when flat. Synthesis merges
small submodules into their parent, so ``cuwb_fe_nbi``,
``cuwb_fe_nbi_acc``, ``cuwb_seg_comb_add`` and ``cuwb_seg_comb_acc`` are
counted with the module that instantiates them.

.. list-table::
   :header-rows: 1

   * - Piece
     - Instance
     - Parameters
     - Cells
     - Contents
   * - ``cuwb_fe_nbi_det``
     - ``u_nbi.u_det``
     - none
     - 30,375
     - interferer detector, its window sums and two angle CORDICs
   * - ``cuwb_fe_nbi_cancel``
     - ``u_nbi.u_cancel``
     - none
     - 23,338
     - notch canceller, its weight CORDIC and tone tables
   * - ``cuwb_fe_derot``
     - ``u_derot``
     - none
     - 8,132
     - offset derotation and clamp
   * - ``cuwb_fe_nco``
     - ``u_nco``
     - none
     - 3,254
     - offset NCO and its sine tables
   * - ``cuwb_fe_blank_dc``
     - ``u_blank_dc``
     - none
     - 2,483
     - blanking of saturated samples and DC removal
   * - ``cuwb_fe_align``
     - ``u_align``
     - none
     - 1,602
     - drift aligner
   * - ``cuwb_fe_delay``
     - ``u_delay``
     - none
     - 881 and six register-file macros
     - STS delay line and blanked counts
   * - ``cuwb_seg_comb_strong``
     - ``u_dp.u_strong``
     - none
     - 14,129
     - strongest-tap list
   * - ``cuwb_seg_comb_cordic``
     - ``u_dp.u_cordic``
     - ``IN_W`` 56
     - 11,892
     - phase CORDIC and derotation factor
   * - ``cuwb_seg_comb_rel``
     - ``u_dp.u_rel``
     - none
     - 7,765
     - reliability test
   * - ``cuwb_seg_comb_csa``
     - ``u_dp.u_csa_pow``
     - ``COUNT`` 18, ``W`` 54, ``STAGES`` 2
     - 3,738
     - carry-save tree of the power squares
   * - ``cuwb_seg_comb_pp_piece``
     - the eight ``u_dp.u_pp_*``
     - none
     - 32,522 in the blocks
     - partial-product blocks, in a wrapper for layout only

The front-end pieces hold all of ``cuwb_fe`` but 411 cells, which are the
input window, the AGC hold and the table delay line of ``cuwb_fe_nbi``.

The eight partial-product blocks (``cuwb_seg_comb_pp``) are combinational
and have no clock port. In the datapath each one has a whole cycle, from a
register or the bank read data to the term registers, while the port delays
of the constraints would leave it about a third of that. They are therefore
laid out together in ``cuwb_seg_comb_pp_piece`` (``syn/``), a wrapper that
exists only for layout. It connects the blocks as the datapath does and
registers their operands and their terms, so that each block has its whole
cycle. Each registered term is then folded to one parity bit, to keep the
port count placeable, so the row also counts the wrapper's flops and parity
trees.

The combiner pieces hold 70,046 of the 89,411 cells of ``cuwb_seg_comb``.
No piece holds the following:

* the other three carry-save trees (``u_csa_re``, ``u_csa_im`` and
  ``u_csa_nc``, 6,108 cells), because the configuration gives one set of
  parameters per module name.
* the cells of ``cuwb_seg_comb_dp`` itself (11,456), which are the operand
  and term registers, the read of the strongest list, and the limb adders
  and accumulators.
* the cells of ``cuwb_seg_comb`` itself (1,558) and its CIR RAM wrapper
  (243 cells and four register-file macros).

Layout runs
-----------

``make pnr`` lays out the whole block as 26 rows, each one run of the stock
flow (``make pnr-unit-<row>``). ``cuwb_sts_feed``, ``cuwb_csr`` and
``cuwb_sfd`` are laid out whole, ``cuwb_sts_corr`` and ``cuwb_fp`` at their
layout sizes, and ``cuwb_acq``, ``cuwb_fe`` and ``cuwb_seg_comb`` as the 21
pieces of ``PNR_PIECES``. ``make pnr-report`` times every routed row again
at both corners, with extracted parasitics and propagated clock trees,
against ``syn/constraint.sdc`` itself. The constraints that the flow writes
after clock-tree synthesis are not used, because that stage of this OpenROAD
marks the virtual port clock as propagated and drops its latency.

The ports of a row face flops of the neighbouring units on the same clock
tree. They are timed from a virtual clock, and the insertion delay measured
on routed units, 61 ps early and 144 ps late, is added to the port delays
instead of being set as latency of that clock, for the reason above. Every
data input is driven by the QN pin of ``DFFHQNx1_ASAP7_75t_R``, and every
output is loaded with the D pin of the same flop (0.621 fF, its larger value,
which is that of the fast corner). The minimum input delay of 32 ps is the
smallest clock-to-QN delay of that flop at the fast corner. Both clocks have
a period of 2,003 ps and an uncertainty of 20 ps.

.. list-table::
   :header-rows: 1

   * - Port delay
     - Value (ps)
     - Made of
   * - Input, maximum
     - 744
     - 600 ps after the launching edge, launched 144 ps late
   * - Input, minimum
     - 93
     - 32 ps after the launching edge, launched 61 ps early
   * - Output, maximum
     - 539
     - 600 ps before the capturing edge, captured 61 ps early
   * - Output, minimum
     - -94
     - 50 ps of hold, captured 144 ps late

At the slow corner the clock tree of a row is about twice the early port
latency, so every input bit that a flop captures directly takes a chain of
hold buffers. Hold repair in clock-tree synthesis and global routing may
therefore insert buffers up to half the instance count
(``syn/hold_buffers.tcl``), instead of the default fifth. It repairs to a
margin of 25 ps (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``). The clock tree
that global routing estimates is slower than the routed one, and an output
driven straight by a flop is captured by the ideal port clock, so such an
output loses about 11 ps of hold at BC between the repair and the check.

``make pnr`` records the revision that a row starts from, marked dirty when
``rtl/`` or ``syn/`` differed from it, and the blob of every RTL file that
the row reads, of ``syn/constraint.sdc``, of the flow settings
``syn/config.mk`` and of the hold-repair script ``syn/hold_buffers.tcl``. ``make pnr-report`` fails a row
that has no routed layout, a row whose files differ from the checked-out
ones (stale), a row whose check was not timed against
``syn/constraint.sdc``, a row where the timer's constraint check
(``check_setup``) finds an unconstrained endpoint, a port without a delay,
an unclocked flop or a combinational loop, and a row with a negative slack,
an unrouted net or a DRC violation. A change of the stock flow's own
scripts leaves a row current.

Each row runs the stock flow's steps one at a time, so ``make -j pnr`` can
lay out rows side by side. The detailed route is the step that needs most
memory: in its own process it peaked at 20.8 GB for ``cuwb_sfd`` (61,751
cells), and ``cuwb_fp`` had reached 12.9 GB when the operating system
stopped it beside that route. On a machine of
24 GB the rows are therefore laid out one at a time, as plain ``make pnr``
does.

The rows below are printed by ``make pnr-report``, each laid out on the
revision in its last column, whose RTL of the row, constraints and flow
settings are those of this revision; the report judges that from the
recorded blobs. The rows of 1805c81 and 6c42b6b were laid out from the
sources of this revision and timed with its report, which also runs the
constraint check. The other rows were laid out on earlier revisions and
were not laid out again after the last change: the rows of b878aab and
05dab07 with the flow settings of this revision, the others before the flow
settings joined the sources of a row. Their work folders are not kept, so a
``make pnr-report`` on this revision lists them as missing.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Area (um2)
     - Util
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - DRC
     - Unrouted nets
     - Revision
   * - ``cuwb_sts_feed``
     - 5,602
     - 802
     - 0.42
     - 113.4
     - 33.7
     - 434.5
     - 10.0
     - 0
     - 0
     - 6c42b6b
   * - ``cuwb_csr``
     - 12,731
     - 2,092
     - 0.46
     - 257.7
     - 44.8
     - 503.4
     - 27.7
     - 0
     - 0
     - 4c089d2
   * - ``cuwb_fe_derot``
     - 8,290
     - 1,040
     - 0.41
     - 144.0
     - 46.5
     - 745.0
     - 5.5
     - 0
     - 0
     - 1011432
   * - ``cuwb_fe_nco``
     - 2,977
     - 374
     - 0.42
     - 845.0
     - 31.6
     - 1,076.7
     - 13.1
     - 0
     - 0
     - 6c42b6b
   * - ``cuwb_fe_blank_dc``
     - 2,374
     - 309
     - 0.43
     - 723.3
     - 30.4
     - 1,089.5
     - 13.0
     - 0
     - 0
     - 6c42b6b
   * - ``cuwb_fe_align``
     - 1,709
     - 292
     - 0.47
     - 774.9
     - 31.2
     - 1,036.6
     - 15.6
     - 0
     - 0
     - 6c42b6b
   * - ``cuwb_fe_delay``
     - 997
     - 295
     - 0.22
     - 629.9
     - 55.7
     - 989.6
     - 28.5
     - 0
     - 0
     - 6c42b6b
   * - ``cuwb_seg_comb_csa`` at COUNT 18 W 54 STAGES 2
     - 3,736
     - 706
     - 0.46
     - 1,023.7
     - 37.2
     - 1,143.3
     - 12.1
     - 0
     - 0
     - 6c42b6b
   * - ``cuwb_seg_comb_pp_piece``
     - 26,095
     - 3,446
     - 0.42
     - 490.1
     - 79.3
     - 1,191.1
     - 27.7
     - 0
     - 0
     - 1011432
   * - ``cuwb_acq_dot`` at COUNT 2
     - 8,160
     - 1,081
     - 0.42
     - 450.3
     - 33.7
     - 1,028.6
     - 13.3
     - 0
     - 0
     - 1011432
   * - ``cuwb_acq_fold`` at BANKS 4 SYMBOL_MAX 16
     - 8,426
     - 1,183
     - 0.42
     - 179.0
     - 34.1
     - 750.0
     - 14.7
     - 0
     - 0
     - 1011432
   * - ``cuwb_acq_qual``
     - 6,012
     - 905
     - 0.43
     - 574.4
     - 44.4
     - 947.7
     - 9.1
     - 0
     - 0
     - 1805c81
   * - ``cuwb_acq_corr`` at LANES 4
     - 5,647
     - 801
     - 0.44
     - 163.0
     - 43.3
     - 457.5
     - 7.0
     - 0
     - 0
     - 6c42b6b
   * - ``cuwb_acq_pow``
     - 3,540
     - 660
     - 0.45
     - 616.7
     - 46.8
     - 964.3
     - 10.8
     - 0
     - 0
     - 6c42b6b
   * - ``cuwb_acq_strong`` at COUNT 2
     - 3,102
     - 471
     - 0.44
     - 307.5
     - 32.9
     - 517.9
     - 15.3
     - 0
     - 0
     - 6c42b6b
   * - ``cuwb_acq_ctl``
     - 1,579
     - 288
     - 0.49
     - 559.2
     - 28.8
     - 637.3
     - 12.5
     - 0
     - 0
     - 6c42b6b
   * - ``cuwb_sfd``
     - 62,194
     - 8,832
     - 0.43
     - **-0.1**
     - 59.5
     - 710.6
     - 18.8
     - 0
     - 0
     - 1805c81
   * - ``cuwb_acq_nco``
     - 18,637
     - 2,555
     - 0.42
     - 36.0
     - 46.7
     - 479.0
     - 20.3
     - 0
     - 0
     - 05dab07
   * - ``cuwb_acq_peak``
     - 14,468
     - 1,988
     - 0.42
     - 144.8
     - 58.3
     - 751.1
     - 25.9
     - 0
     - 0
     - 05dab07
   * - ``cuwb_seg_comb_rel``
     - 7,876
     - 1,170
     - 0.45
     - 290.6
     - 56.5
     - 812.7
     - 6.7
     - 0
     - 0
     - 05dab07
   * - ``cuwb_seg_comb_strong``
     - 14,170
     - 1,992
     - 0.42
     - 785.4
     - 75.3
     - 1,047.9
     - 26.0
     - 0
     - 0
     - 05dab07
   * - ``cuwb_seg_comb_cordic`` at IN_W 56
     - 11,607
     - 1,803
     - 0.43
     - 415.3
     - 53.2
     - 873.5
     - 22.7
     - 0
     - 0
     - 05dab07
   * - ``cuwb_fe_nbi_det``
     - 29,615
     - 3,938
     - 0.41
     - 37.6
     - 70.9
     - 545.0
     - 24.5
     - 0
     - 0
     - b878aab
   * - ``cuwb_fe_nbi_cancel``
     - 22,675
     - 2,982
     - 0.41
     - 230.1
     - 65.9
     - 796.1
     - 22.5
     - 0
     - 0
     - b878aab
   * - ``cuwb_fp`` at SPAN 32 BINS 16
     - 44,898
     - 6,001
     - 0.43
     - 95.4
     - 72.8
     - 740.9
     - 23.5
     - 0
     - 0
     - 6c42b6b
   * - ``cuwb_sts_corr`` at LANES 4
     - 34,745
     - 4,908
     - 0.42
     - 321.2
     - 71.2
     - 832.5
     - 21.8
     - 0
     - 0
     - 6c42b6b

Every row in the table routes with no DRC violation and no unrouted net.
The rows of 1011432 were repaired with the earlier hold margin of 10 ps.
``cuwb_csr`` is laid out on the RTL that ends an APB access left open by a
reset.

``cuwb_fp`` meets setup at WC by 95.4 ps. On 08ed13a it missed by 16.2 ps
from the input port ``i_cfg`` (``STS_OFFSET``) through hold buffers and a
26-bit subtract to ``ts_offset_r``; both operands of that subtract are now
registered.

``cuwb_sfd`` misses setup at WC by 0.1 ps on an internal path to
``u_match.d6_te_lo_r[19]``, and is the only row of the table that fails. On
05dab07 it missed by 35.7 ps from ``i_acq_evt`` through hold buffers into
the frequency-step subtract, whose increment is now registered first. The
run after that change (6c42b6b) missed by 31.9 ps from ``i_smp`` through
twelve hold buffers and the 24-bit carry chain of the despreader's
chip-index compare to ``u_despread.in_r``; the compare is now two 12-bit
halves side by side, equal by a SAT proof of the two expressions. The row
above is the run after that change, the second of this revision; a third
was not made.

``make pnr-report`` fails on this revision, because ``cuwb_sfd`` misses
setup and because 12 rows were laid out only on earlier revisions. The
detailed routes of ``cuwb_sfd`` and ``cuwb_fp`` were stopped by the
operating system once when they ran side by side.
