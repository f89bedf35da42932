Mutation check
==============

The mutation check plants one deliberate bug at a time in the RTL and runs
the one test that should catch it. Each bug is a one-line change listed in
``dv/mutants.csv``, whose rows are shown at the end of this chapter. A row is
applied to a copy of ``rtl/`` under ``build/mutants/<id>/`` for a single run.
The product files are never edited, and no product file carries a switch that
enables a bug.

Each row gives the line as it stands in the product (old text), the line with
the bug (new text) and the test that must fail. The test is one of these:

* the name of one top-level case in ``dv/tests/cases/`` (for example
  ``los_l31_d4_registers``), for the units checked at the top level
  (``cuwb_fe``, ``cuwb_sfd``, ``cuwb_sts_feed``, ``cuwb_seg_comb`` and
  ``cuwb_csr``);
* ``test-unit-acq``, ``test-unit-sts_corr`` or ``test-unit-fp``, for the three
  units with their own testbench;
* ``test-top``, the whole top-level suite, for a row whose case has not been
  chosen yet.

A case is entered in a row only after the row's bug was run against it and
killed. Running one case instead of the suite keeps the check within the CI
time budget.

Running
-------

``make mutants`` runs ``scripts/mutants.py run``, which takes every selected
row through these steps:

#. ``rtl/`` is copied to ``build/mutants/<id>/rtl/``.
#. The old text is looked up at its line in the copy. If the line has moved,
   the one identical line in the same file is used. If there is none, or more
   than one, the row is reported as gone and is not run.
#. The line is replaced by the new text with its indentation kept.
#. A flat file list is written to ``build/mutants/<id>/rtl.f``. It names the
   mutated file in the copy and every other file at its path in ``rtl/``, so
   that Verilator writes the same C++ for the unchanged modules as in the
   baseline build and ccache compiles only the files that the change
   touches. For a unit testbench the list holds only ``rtl/pkg``,
   ``rtl/common``, the packages of every unit and the unit's own folder.
#. The test is built against the copy. The Verilator dependency file must
   name the mutated file of the copy, or the row is an error.
#. The test is run.

The make targets are pointed at the copy through variables on the make
command line.

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - Test
     - Make targets
     - Variables
   * - case
     - ``tb-build`` and ``<TB_BUILD>/run/<case>/result`` of ``dv/tb/tb.mk``
     - ``TB_RTL_F``, ``TB_BUILD``
   * - ``test-top``
     - ``test-top``
     - ``TB_RTL_F``, ``TB_BUILD``
   * - ``test-unit-<unit>``
     - ``test-unit-<unit>``
     - ``UNIT_COMMON`` (empty), ``UNIT_RTL_<unit>``, ``UNIT_BUILD``

Before the rows, every test in use is built and run once on an unmutated
copy. The top-level cases share one build there. If a test fails without a
bug, every row of that test is an error, because a failure could not be
credited to the bug. A row is built only after the baseline build of its
test has finished, so that the objects of that build are in the ccache, and
the unit rows run ahead of the top-level ones.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Variable
     - Use
   * - ``MUT_UNITS``
     - Units whose rows run. CI lists the units whose own tests pass. The default is all eight.
   * - ``MUT_IDS``
     - Row ids to run, when only some are wanted.
   * - ``MUT_TIMEOUT``
     - Wall-clock limit in seconds for each build, test or proof step of a row (1,800).
   * - ``MUT_JOBS``
     - Rows run in parallel (1).
   * - ``MUT_BUILD_JOBS``
     - Jobs of each build (2).
   * - ``MUT_SEED``, ``MUT_COUNT``
     - Seed and row count of ``make mutants-draw``.

Verdicts
--------

A row is killed only when its test fails for a reason the testbench gives.
The make output and every ``sim.log`` under the row's folder are searched for
a line that starts with ``MISMATCH`` (a failed check, which includes the cycle
watchdog of the testbenches) or ``WATCHDOG``, and for the Verilator message
``Assertion failed``. Case is ignored. A case fails when its ``result`` file
does not start with ``PASS``.

.. list-table::
   :header-rows: 1
   :widths: 15 60 25

   * - Verdict
     - Condition
     - Counted as
   * - killed
     - The test fails with one of the lines above.
     - passed
   * - survived
     - The test passes.
     - failed
   * - equivalent
     - The test passes and the proof named by the row passes.
     - neither
   * - waived
     - The test passes and the row carries a waiver.
     - neither
   * - not built
     - The build fails.
     - failed
   * - timed out
     - A step runs past ``MUT_TIMEOUT``.
     - failed
   * - gone
     - The old text is not found exactly once in its file.
     - failed
   * - error
     - The test fails without one of the lines above, the build did not compile the copy, or the test fails without the bug.
     - failed

One complete run of ``make mutants MUT_JOBS=4`` took 21 minutes on a shared,
heavily loaded 8-core machine, with the objects of an earlier top-level
baseline build in the ccache: 27 rows killed, m17 equivalent, m13 and m14
waived.

The script writes one line per row to ``build/mutants/results.txt`` and
prints ``N passed, N failed``. It exits non-zero when any row failed or none
passed. It refuses to start while ``dv/mutants.csv`` differs from the
committed copy, or when more than two rows carry a waiver.

A survivor gets a case that kills it, or a proof that it is equivalent. The
proof is an ``eqy`` configuration in the repository, named by its path in the
``proof`` column. It is run in ``build/mutants/<id>/``, where ``gold.f`` lists
the product files and ``gate.f`` the mutated copy, both with absolute paths.
Wrapper modules named ``<id>_*.sv`` beside the proof are copied into that
folder, so the proof can read them by name. A waiver is a sentence that gives
the reason.

A reset row is killed only by a stimulus in which the register holds another
value when the reset or flush should clear it. The testbench starts every flop
at a value drawn from the case seed, so a single packet after reset shows such
a bug only by chance. Row m11 keeps the imaginary part of the SFD reference
at a flush, and its case ``los_l31_d4_decoy_noise_search`` gives that part a
defined value first. A decoy preamble of 88 symbols is confirmed, and its
search settles the reference and ends at the ``SFD_TIMEOUT`` of 44 symbols
while the decoy is still on air. The next confirmation falls on the last
blocks of the decoy, so the second search builds its reference from the noise
that follows. The product ends that search at the timeout. The mutant starts
it from the imaginary part of the decoy's reference, which still dominates
after the settling symbols, so most noise symbols fall below the loss level
and the search ends by preamble loss. ``CNT_SFD_TO`` and ``CNT_PRE_LOSS``
then differ from the model. The packet follows 9,000 chips after the decoy
at an ADC level of 2 LSB, and the product matches its SFD.

The mutant built by ``make mutants MUT_IDS=m11 MUT_UNITS=sfd`` fails this
case with every flop started at zero (``+verilator+rand+reset+0``) and with
``+verilator+rand+reset+2`` at the start seeds 7001 to 7008, and the product
passes the same nine runs. The earlier cases
``los_l31_d4_sfd_timeout_weak_ref`` and ``los_l31_d4_abort_weak_ref`` stay in
the suite, but they fail on the mutant only from a random start value. The
row was moved from the running total of the earlier matcher, which the
reference replaced.

Drawing rows
------------

``make mutants-draw`` runs ``scripts/mutants.py draw`` over the files of
``rtl/<unit>/`` that ``rtl/cuwb.f`` compiles. Generated files, comments,
declarations, instance connections, lines holding only ``begin``, ``end`` or a
label, assertions and code inside ```ifndef SYNTHESIS`` are never candidates.
A candidate is a branch condition written as ``if (...) begin`` or a single
assignment, and at least one operator must apply to it.

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - Operator
     - Change
     - Example
   * - ``invert``
     - A branch condition made of one signal is negated, or its ``!`` is removed.
     - ``if (i_start)`` becomes ``if (!i_start)``
   * - ``stuck``
     - A branch condition made of one signal is tied to ``1'b1``.
     - ``if (parity)`` becomes ``if (1'b1)``
   * - ``constant``
     - A sized literal is made one lower, or one higher when it is zero.
     - ``1'b1`` becomes ``1'b0``
   * - ``select``
     - An index or part select on the right-hand side moves down by one (up from zero). A part select ending at bit 0 loses its top bit. Bare loop indices and indexed part selects are left alone.
     - ``base_r[SIDX_W-1:1]`` becomes ``base_r[SIDX_W-2:0]``
   * - ``operator``
     - A binary operator with a space on each side is replaced: ``+`` and ``-``, ``&`` and ``|``, ``&&`` and ``||``, ``<`` and ``<=``, ``>`` and ``>=``, ``==`` and ``!=``, ``<<`` and ``>>`` are exchanged, ``^`` becomes ``|`` and ``>>>`` becomes ``>>``.
     - ``words_left_r - 1'b1`` becomes ``words_left_r + 1'b1``
   * - ``reset``
     - A register in a reset branch keeps its value instead of taking the reset value.
     - ``state_r <= IDLE`` becomes ``state_r <= state_r``

A candidate is a control line when it is a branch condition, when its target
is named for its role (``state``, ``count``, ``valid``, ``done``, ``en`` and
similar), or when its value is a one-bit constant, a compare or a logical
expression. Every other candidate is a datapath line.

The draw calls GNU ``shuf`` with ``--random-source`` set to a byte stream
expanded from the seed by SHA-256, so the same seed on the same RTL always
gives the same rows. The seed is kept in every row. The units are shuffled
once, and rows are dealt to them in that order, control rows first, one per
unit in each round. Within each unit and class the candidate lines are
shuffled and taken in order. For each line the applicable changes are
shuffled and the first is used. A new row of a unit without its own testbench
names ``test-top`` until a case is measured to kill it.

The table is only ever extended. ``make mutants-draw`` appends rows with new
ids, on lines that are not yet in the table, and refuses a seed that was used
before (set ``MUT_SEED`` and ``MUT_COUNT``). The first 30 rows were drawn with
seed ``cuwb-mutants-1`` by an earlier version of the script, which knew more
forms of each operator, so not every one of them would be drawn again by the
rules above. Rows m31 and m32 were chosen by hand for the pulse energy and
the coherence test, m33 and m34 for the blanked-sample count and the
blanking test, and m35 and m36 for the reduction of that test over every
pulse phase (m35 leaves phase 15 out, m36 sets the flag only when every
phase is over the limit). They carry no seed. A row is removed only when its
bug does not build or its line is gone, and the commit that removes it says
which.

Table
-----

Every row is a deliberate bug for the test run and is never part of the
design.

.. csv-table::
   :file: ../dv/mutants.csv
   :header-rows: 1
   :widths: 4 6 14 4 6 6 20 20 8 6 3 3
