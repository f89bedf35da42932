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

Layout
------

``make pnr`` lays out every unit or piece of the block as one row, from
``syn/config.mk`` and ``syn/constraint.sdc``, and ``make pnr-report`` times
each routed row against ``syn/constraint.sdc`` at both corners with
extracted parasitics. The rows, the revision of each, the port timing of the
constraints and the hold repair are in section Layout runs of the
architecture chapter.

Units past 40,000 cells are laid out at reduced sizes, which are parameters
of each unit's top module set by ``PNR_PARAMS_<unit>`` in ``syn/config.mk``.
``make pnr`` applies them, and ``make synth SYN_DESIGN=<unit> SYN_REDUCED=1``
synthesizes a unit at the same sizes. ``cuwb_acq`` stays above the 60,000
cells that take 18 GB to route here even at its layout sizes (65,784 cells
on an earlier revision), because the rest of it is fixed-width arithmetic
that no size reaches (the alias products and angles, the two ratio tests,
the qualification, the power and the inner product). ``cuwb_fe`` and
``cuwb_seg_comb`` have no layout sizes for the same reason. These three
units are laid out as pieces instead, each piece one of their submodules
with the parameters that its parent passes to it (``PNR_PIECES`` in
``syn/config.mk``, section Layout pieces of the architecture chapter and of
the acquisition chapter). The pieces leave out the wires between them, so a
path from one piece to another is timed only against the port delays of the
constraints, and no layout contains one of these units whole. Only the five
cells of ``cuwb_acq`` itself (the flop ``pass_qual_r`` and four gates) are in
no piece of that unit.
