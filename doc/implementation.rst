Synthesis and layout
====================

Synthesis
---------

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

The tables below are from ``make synth`` on this revision's RTL, in a run
of 57 min on the shared machine, with a layout and a CI run beside it. Only
``cuwb_fp`` changed since the run before. The cell counts of ``cuwb_acq``
and ``cuwb_sts_corr``, whose RTL did not change, differ from that run by
0.1% and 0.6%, and ``cuwb_acq`` has one flop more; the cause was not looked
into.

Slack is from the netlist before placement, with ideal clocks and no wires,
against the port timing of section Layout runs of the architecture chapter.
The figures of a unit are the worst over its register and macro endpoints,
whether the path starts in the unit, in another unit or at an input port of
the block. The worst hold slack at the output ports of the block is -24.2 ps
(WC) and -69.8 ps (BC), at ``o_prdata``, because before placement the
launching flops have no clock-tree delay, while the minimum output delay
carries the late insertion delay of the receiving flop (144 ps). Output hold
is therefore left to the layout, as is the negative hold at BC at the inputs
of the register-file macros (``wdata_in`` in ``cuwb_fe`` and
``cuwb_seg_comb``, ``wen_in`` in ``cuwb_sfd``).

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
     - 64,796
     - 10,046
     - 5,052
     - 561.0
     - 40.9
     - 1,108.3
     - **-15.8**
   * - cuwb_acq
     - 467,553
     - 64,378
     - 74,878
     - 370.8
     - 53.8
     - 1,215.4
     - 16.7
   * - cuwb_sfd
     - 62,138
     - 10,344
     - 6,732
     - 525.4
     - 53.8
     - 1,009.5
     - **-1.2**
   * - cuwb_sts_feed
     - 5,512
     - 750
     - 864
     - 846.1
     - 55.0
     - 1,053.2
     - 17.2
   * - cuwb_sts_corr
     - 210,031
     - 26,462
     - 28,826
     - 951.0
     - 55.0
     - 1,407.4
     - 17.2
   * - cuwb_seg_comb
     - 72,941
     - 11,360
     - 8,851
     - 675.9
     - 35.0
     - 1,028.4
     - **-18.5**
   * - cuwb_fp
     - 215,601
     - 25,202
     - 13,904
     - 688.2
     - 53.8
     - 1,360.1
     - 16.7
   * - cuwb_csr
     - 12,793
     - 1,813
     - 2,326
     - 581.6
     - 55.0
     - 927.4
     - 17.2
   * - cuwb_top
     - 1,111,365
     - 150,355
     - 141,433
     - 370.8
     - 35.0
     - 927.4
     - **-18.5**

The whole block meets setup at both corners. Its worst path at WC runs from
the shift register of the ``cuwb_acq`` correlator (``u_corr.shift_r``) to a
fold buffer of the same unit (``u_fold``). The paths between units are those
launched by a flop or macro that enter a unit through one of its input pins
(34,310 endpoints). For each receiving unit the table below gives the worst
of them, and every one meets setup and hold at both corners. The worst setup
path at WC runs from a sample of the ``cuwb_fe`` aligner (``u_align.o_smp``)
to the NCO command of ``cuwb_acq`` (``u_nco.cmd_inc_r``). The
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
     - 710.6
     - 54.9
     - 1,374.1
     - 17.1
   * - cuwb_acq
     - 619.5
     - 55.0
     - 1,338.3
     - 17.2
   * - cuwb_sfd
     - 620.0
     - 57.7
     - 1,334.7
     - 14.3
   * - cuwb_sts_feed
     - 969.5
     - 98.5
     - 1,376.8
     - 38.4
   * - cuwb_sts_corr
     - 1,008.2
     - 59.9
     - 1,407.4
     - 19.3
   * - cuwb_seg_comb
     - 731.8
     - 57.1
     - 1,382.1
     - 18.0
   * - cuwb_fp
     - 850.1
     - 55.0
     - 1,447.5
     - 17.2
   * - cuwb_csr
     - 1,408.1
     - 55.0
     - 1,710.0
     - 17.2

A unit can also be synthesized alone (``make synth SYN_DESIGN=cuwb_<unit>``),
flat and with its ports constrained like ports of the block. No unit has been
synthesized alone on this revision.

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
synthesizes a unit at the same sizes. ``cuwb_acq`` stays at 66,011 cells
even at its layout sizes, because the rest of it is fixed-width arithmetic
that no size reaches (the alias products and angles, the two ratio tests,
the qualification, the power and the inner product). ``cuwb_fe`` and
``cuwb_seg_comb`` have no layout sizes for the same reason. The three are
larger than ``cuwb_sfd`` (61,751 cells), whose detailed route alone peaked
at 20.8 GB on this machine of 24 GB, so they are laid out as pieces instead, each piece one of their submodules
with the parameters that its parent passes to it (``PNR_PIECES`` in
``syn/config.mk``, section Layout pieces of the architecture chapter and of
the acquisition chapter). The pieces leave out the wires between them, so a
path from one piece to another is timed only against the port delays of the
constraints, and no layout contains one of these units whole. Only the five
cells of ``cuwb_acq`` itself (the flop ``pass_qual_r`` and four gates) are in
no piece of that unit.

Gate-level simulation
---------------------

``make gls-reset`` and ``make gls-top`` simulate the netlist of ``make
synth`` (section Gate-level simulation of the verification plan). Both pass
on the netlist above.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Wall time
     - Peak memory
   * - ``make gls-reset``
     - pass, 425 checks
     - 2 min (Icarus compile 46 s, run 33 s)
     - 6.3 GB, in the Icarus compile
   * - ``make gls-top``
     - pass, ``los_l31_d4_seg1`` with seed 1, 1,063 words equal to the
       model
     - 15 min (simulation 120 s)
     - 3.3 GB, in the Verilator build of ``cuwb_acq``
