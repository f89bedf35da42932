Synthesis and layout
====================

``make synth`` synthesizes the whole block at full size with the OpenROAD flow
on ASAP7, from ``syn/config.mk`` and ``syn/constraint.sdc``, and times the
netlist at the slow (WC) and fast (BC) corners. It uses the flow's
hierarchical synthesis with the eight units kept as modules
(``syn/keep_units.tcl``). Everything inside a unit is flattened, and ABC maps
each unit on its own. The netlist (``1_2_yosys.v`` in the flow's results folder
under ``SYN_WORK``) contains ``cuwb_top``, which has no cells of its own, and one
module per unit named ``cuwb_<unit>$cuwb_top.u_<unit>``. The flow's default of
keeping every module above 1,000 gates makes Yosys 0.69 crash in ``opt_clean``,
and a flat run of the block did not finish technology mapping in 1 h 53 min.
The figures below come from the revision just before the fix of
``cuwb_acq_qual``, which changes only the scale search of that submodule.
They have not been measured again since the SFD decision against the
preamble reference, the registered result inputs of ``cuwb_csr``, the
registered write port of the STS delay line, the unsaturated slip count of
the aligner and the shared angle CORDIC were added. That
run of ``make synth`` took 1 h 20 min on the shared machine. Yosys
took 1 h 08 min at 3.4 GB peak, and timing took about 5 min per corner at
4.3 GB.

Slack is from the netlist before placement, with ideal clocks and no wires.
The figures of a unit are the worst over its register and macro endpoints,
whether the path starts in the unit, in another unit or at an input port of
the block. The worst hold slack at the output ports of the block is -21.6 ps
(WC) and -66.4 ps (BC), because before placement the launching flops have no
clock-tree delay, while the minimum output delay carries the late insertion
delay of the receiving flop (140 ps in the constraints of that run, 144 ps
now). Output hold
is therefore left to the layout, as is the negative hold at the inputs of the
register-file macros (``wdata_in``, ``wen_in``) at the fast corner.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Flops
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
   * - cuwb_fe
     - 64,608
     - 10,025
     - 4,961
     - 583.1
     - 40.9
     - 1,146.2
     - -15.8
   * - cuwb_acq
     - 467,773
     - 64,304
     - 74,874
     - 390.4
     - 53.8
     - 1,224.8
     - 16.7
   * - cuwb_sfd
     - 47,768
     - 8,773
     - 6,553
     - 615.7
     - 53.8
     - 1,022.4
     - -1.2
   * - cuwb_sts_feed
     - 5,512
     - 750
     - 864
     - 897.7
     - 55.0
     - 1,078.3
     - 17.2
   * - cuwb_sts_corr
     - 210,202
     - 26,106
     - 27,443
     - 1,008.2
     - 53.8
     - 1,407.4
     - 16.7
   * - cuwb_seg_comb
     - 72,677
     - 11,320
     - 8,851
     - 603.4
     - 35.0
     - 1,031.8
     - -18.5
   * - cuwb_fp
     - 210,384
     - 24,526
     - 13,173
     - 716.8
     - 53.8
     - 1,372.8
     - 16.7
   * - cuwb_csr
     - 11,838
     - 1,622
     - 1,898
     - 641.2
     - 74.8
     - 952.3
     - 26.9
   * - cuwb_top
     - 1,090,762
     - 147,426
     - 138,617
     - 390.4
     - 35.0
     - 952.3
     - -18.5


The whole block meets setup at both corners. Its worst path at WC runs
inside the ``cuwb_acq`` correlator, from ``u_corr.lane_req`` to
``u_corr.drain_r``. The paths between units are those launched by a flop or
macro that enter a unit through one of its input pins (32,201 endpoints).
For each receiving unit the table below gives the worst of them, and every
one meets setup and hold at both corners. The worst setup path at WC runs
from ``u_align.o_smp`` in ``cuwb_fe`` to ``u_nco.k_target_r`` in ``cuwb_acq``. The
worst hold path at BC runs from the CIR page register of ``cuwb_csr``
(``u_regs.cir_page_r``) to the read enable of the CIR RAM of ``cuwb_sfd``.

.. list-table::
   :header-rows: 1

   * - Receiving unit
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
   * - cuwb_fe
     - 684.9
     - 54.8
     - 1,369.3
     - 17.1
   * - cuwb_acq
     - 642.7
     - 57.2
     - 1,353.2
     - 18.1
   * - cuwb_sfd
     - 917.0
     - 57.7
     - 1,472.1
     - 14.1
   * - cuwb_sts_feed
     - 969.5
     - 96.4
     - 1,376.8
     - 37.3
   * - cuwb_sts_corr
     - 1,008.2
     - 59.9
     - 1,407.4
     - 19.3
   * - cuwb_seg_comb
     - 653.0
     - 55.0
     - 1,337.3
     - 17.2
   * - cuwb_fp
     - 952.4
     - 55.0
     - 1,497.9
     - 17.2
   * - cuwb_csr
     - 1,367.5
     - 108.3
     - 1,685.8
     - 42.5


A unit can also be synthesized alone (``make synth SYN_DESIGN=cuwb_<unit>``),
flat and with its ports constrained like ports of the block. In these runs
setup is the worst over register and output endpoints, and hold is given at
register endpoints. Every unit shows about -22 ps (WC) and -66 ps (BC) of
hold at its output ports, for the reason given above. These runs are of the
previous revision. Of the RTL changes since, only the scale search of
``cuwb_acq_qual`` reaches a netlist. ``cuwb_acq`` was also run before the unread
strongest-lag list of its peak drain and an unused port were removed and its
ratio checks were held in reset, which leaves its netlist unchanged because
synthesis had already dropped that list.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Flops
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
   * - cuwb_fe
     - 64,991
     - 10,061
     - 4,961
     - 133.2
     - 40.9
     - 690.2
     - -15.8
   * - cuwb_acq
     - 467,604
     - 64,371
     - 74,881
     - 75.6
     - 53.8
     - 678.7
     - 16.7
   * - cuwb_sfd
     - 47,973
     - 8,786
     - 6,553
     - 242.1
     - 53.8
     - 761.3
     - -1.5
   * - cuwb_sts_feed
     - 5,602
     - 761
     - 864
     - 179.9
     - 55.0
     - 453.6
     - 17.2
   * - cuwb_sts_corr
     - 206,550
     - 25,707
     - 27,443
     - 757.8
     - 53.8
     - 1,015.7
     - 16.7
   * - cuwb_seg_comb
     - 71,590
     - 11,155
     - 8,807
     - 5.4
     - 35.0
     - 648.0
     - -18.5
   * - cuwb_fp
     - 210,750
     - 24,499
     - 13,173
     - 242.8
     - 53.8
     - 758.7
     - 16.7
   * - cuwb_csr
     - 12,654
     - 1,690
     - 1,898
     - 541.6
     - 73.7
     - 623.2
     - 26.3
   * - sum of the units
     - 1,087,714
     - 147,030
     - 138,580
     -
     -
     -
     -


Every unit meets setup at both corners when synthesized alone. The tightest
are ``cuwb_seg_comb`` (5.4 ps, a term register of the combiner datapath) and
``cuwb_acq`` (75.6 ps, a split product of the candidate ratio test).

Layout (``make pnr``) runs the stock flow on one unit or piece at a time from
``syn/config.mk`` and ``syn/constraint.sdc``, and slack at each corner comes from
the routed design with extracted parasitics. The rows timed against
``syn/constraint.sdc`` itself are in section Layout runs of the architecture
chapter. The rows below come from earlier revisions and were timed against
the constraints that the flow writes after clock-tree synthesis, which lack
the port clock latency. Their runs are gone, so they have not been timed
again.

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
   * - cuwb_sts_feed
     - 5,602
     - 829
     - 0.44
     - 180.1
     - 14.3
     - 506.8
     - 13.1
     - 0
     - 0
   * - cuwb_sts_corr at LANES 4
     - 27,797
     - 3,681
     - 0.42
     - 435.4
     - 46.4
     - 943.4
     - 12.2
     - 0
     - 0
   * - cuwb_fp at SPAN 32 BINS 16
     - 39,026
     - 5,039
     - 0.42
     - 17.2
     - 44.9
     - 772.7
     - 12.9
     - 0
     - 0
   * - cuwb_acq_nco
     - 18,485
     - 2,548
     - 0.42
     - 20.9
     - 37.7
     - 540.8
     - 10.1
     - 0
     - 0
   * - cuwb_acq_peak
     - 14,468
     - 1,977
     - 0.42
     - 265.7
     - 46.9
     - 876.6
     - 23.4
     - 0
     - 0
   * - cuwb_acq_dot at COUNT 2
     - 8,140
     - 1,113
     - 0.43
     - 599.9
     - 38.1
     - 1,187.5
     - 20.2
     - 0
     - 0
   * - cuwb_acq_fold at BANKS 4 SYMBOL_MAX 16
     - 8,426
     - 1,199
     - 0.43
     - 303.8
     - 32.9
     - 863.6
     - 17.6
     - 0
     - 0
   * - cuwb_acq_qual
     - 6,255
     - 918
     - 0.42
     - 697.1
     - 12.2
     - 1,079.9
     - 10.6
     - 0
     - 0
   * - cuwb_acq_corr at LANES 4
     - 5,647
     - 814
     - 0.45
     - 193.2
     - 12.0
     - 515.4
     - 16.5
     - 0
     - 0
   * - cuwb_acq_pow
     - 3,540
     - 633
     - 0.44
     - 720.7
     - 18.3
     - 1,088.0
     - 8.9
     - 0
     - 0
   * - cuwb_acq_strong at COUNT 2
     - 3,102
     - 481
     - 0.45
     - 358.2
     - 5.4
     - 587.1
     - 12.3
     - 0
     - 0
   * - cuwb_acq_ctl
     - 1,597
     - 289
     - 0.49
     - 662.0
     - 5.5
     - 728.5
     - 11.7
     - 0
     - 0
   * - sum of the nine pieces of cuwb_acq
     - 69,660
     - 9,972
     -
     -
     -
     -
     -
     -
     -
   * - cuwb_seg_comb_strong
     - 14,170
     - 2,015
     - 0.42
     - 861.5
     - 62.6
     - 1,156.2
     - 20.6
     - 0
     - 0
   * - cuwb_fe_align
     - 1,602
     - 274
     - 0.47
     - 990.3
     - 4.3
     - 1,211.2
     - 11.8
     - 0
     - 0
   * - cuwb_fe_nco
     - 2,977
     - 374
     - 0.42
     - 995.8
     - 9.9
     - 1,221.5
     - 19.9
     - 0
     - 0
   * - cuwb_fe_blank_dc
     - 2,374
     - 307
     - 0.43
     - 725.6
     - **-0.8**
     - 1,229.0
     - 10.6
     - 0
     - 0


Every row has every net routed and no router DRC violation, and every row
but ``cuwb_fe_blank_dc`` has positive slack at both corners. ``cuwb_sts_feed`` was laid out whole, and ``cuwb_sts_corr`` and
``cuwb_fp`` at their layout sizes, all three on RTL that this revision leaves
unchanged (``cuwb_sts_feed`` and ``cuwb_sts_corr`` on earlier revisions).
``cuwb_csr`` stopped in clock-tree synthesis in both attempts, and ``cuwb_sfd``
did not finish in two attempts (see the known issues).

Units past 40,000 cells are laid out at reduced sizes, which are parameters
of each unit's top module set by ``PNR_PARAMS_<unit>`` in ``syn/config.mk``.
``make pnr`` applies them, and ``make synth SYN_DESIGN=<unit> SYN_REDUCED=1``
synthesizes a unit at the same sizes. At the slow corner, before placement,
with the size parameters (on the previous revision, whose RTL of these units
differs only in the scale search of ``cuwb_acq_qual``):

.. list-table::
   :header-rows: 1

   * - Unit
     - Layout sizes (full size)
     - Cells
     - Area (um2)
     - Flops
     - Worst setup slack (ps)
   * - cuwb_acq
     - LANES 4 (64), SYMBOL_MAX 16 (1,024), STRONG 2 (8)
     - 65,784
     - 8,880
     - 7,890
     - 63.4
   * - cuwb_sts_corr
     - LANES 4 (32)
     - 27,797
     - 3,548
     - 3,993
     - 857.8
   * - cuwb_fp
     - SPAN 32 (256), BINS 16 (64)
     - 35,713
     - 4,295
     - 2,890
     - 256.4


``cuwb_acq`` stays above the 60,000 cells that take 18 GB to route here,
because the rest of it is fixed-width arithmetic that no size reaches (the
alias products and angles, the two ratio tests, the qualification, the power
and the inner product). ``cuwb_fe`` and ``cuwb_seg_comb`` have no layout sizes
for the same reason. These three units are laid out as pieces instead, each
piece one of their submodules with the parameters that its parent passes to
it (``PNR_PIECES`` in ``syn/config.mk``, Layout pieces in ``doc/architecture.rst``
and ``doc/units/acq.rst``). The pieces leave out the wires between them, so a
path from one piece to another is timed only against the port delays of the
constraints, and no layout contains one of these units whole.

All nine pieces of ``cuwb_acq`` are laid out at the layout sizes of the unit,
on the RTL of this revision, and only the five cells of ``cuwb_acq`` itself
(the flop ``pass_qual_r`` and four gates) are in no layout. The tightest piece
is ``cuwb_acq_nco`` (20.9 ps at WC, from the port ``i_bin_step``, where the input
delay of the constraints takes most of the cycle). Of the eleven pieces of
``cuwb_fe`` and ``cuwb_seg_comb``, four were laid out on this revision.
``cuwb_seg_comb_strong``, ``cuwb_fe_align`` and ``cuwb_fe_nco`` meet every check, and
``cuwb_fe_blank_dc`` routes clean but misses hold by 0.8 ps at WC. The others
are in the known issues.
