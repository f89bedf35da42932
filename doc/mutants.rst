Mutation check
==============

The mutation check plants one deliberate bug at a time in the RTL and runs the
test that should catch it. Each planted bug is a one-line change listed in the
table at the end of this chapter. It is applied to a copy of ``rtl/`` under
``build/mutants/<id>/`` for a single run. The product files are never edited,
and no product file carries a switch that enables a bug.

The table starts with 30 rows spread over the eight units, half of them in
control logic. Each row gives the line as it stands in the product (old text),
the line with the bug (new text) and the make target of the test that must
fail. The three units with their own testbench (``cuwb_acq``,
``cuwb_sts_corr`` and ``cuwb_fp``) use it. The other five use ``test-top``.

Drawing rows
------------

``make mutants-draw`` runs ``scripts/mutants.py draw`` over every file in
``rtl/<unit>/`` that ``rtl/cuwb.f`` compiles. A line is a candidate when one
of the operators below applies to it. Comments, declarations, port lists,
instance connections, imports, loop headers, lines holding only ``begin`` or
``end``, assertions and other code inside ```ifndef SYNTHESIS``, and generated
tables are never candidates.

A candidate is a control line when it is a branch condition or case item, or
when it assigns state, a counter, a handshake, an enable or a flag. The script
recognises these by a one-bit target, a target named for its role (``state``,
``count``, ``valid``, ``ready``, ``done`` and similar), a register stepped by a
constant, or a value that is itself a compare or a logical expression. Every
other candidate is a datapath line.

The draw calls GNU ``shuf`` with ``--random-source`` set to a byte stream
expanded from the seed by SHA-256, so the same seed on the same RTL always
gives the same rows. The seed is kept in every row. The units are shuffled
once and rows are dealt to them in that order, control rows first, which gives
every unit three or four rows. Within each unit and class the candidate lines
are shuffled and the first ones are taken. For each line the operators that
apply are shuffled and the first is used, at a site on the line that is also
chosen by ``shuf``.

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - Operator
     - Change
     - Example
   * - ``invert``
     - A branch or ternary condition is negated, or a ``!`` is removed.
     - ``if (push)`` becomes ``if (!push)``
   * - ``swap``
     - The operands of ``-``, ``<``, ``<=``, ``>``, ``>=``, ``<<``, ``>>`` or ``>>>`` are exchanged. Both must hold a signal.
     - ``prev_chip_r - due_r`` becomes ``due_r - prev_chip_r``
   * - ``constant``
     - A literal is made one lower, or one higher when it is zero.
     - ``2'd2`` becomes ``2'd1``
   * - ``stuck``
     - A branch condition, or the value of a one-bit assignment, is tied to ``1'b0`` or ``1'b1``.
     - ``assign accept = i_tvalid && o_tready`` becomes ``assign accept = 1'b0``
   * - ``select``
     - An index moves down by one (up from zero). A part select moves down by one, or loses its top bit when it ends at bit 0. Bare loop indices are left alone.
     - ``base_r[SIDX_W-1:1]`` becomes ``base_r[SIDX_W-2:0]``
   * - ``operator``
     - A binary operator is replaced: ``+`` and ``-``, ``&`` and ``|``, ``&&`` and ``||``, ``<`` and ``<=``, ``>`` and ``>=``, ``==`` and ``!=``, ``<<`` and ``>>`` are exchanged, ``^`` becomes ``|`` and ``>>>`` becomes ``>>``.
     - ``words_left_r - 1'b1`` becomes ``words_left_r + 1'b1``
   * - ``reset``
     - A register in a reset branch keeps its value instead of taking the reset value.
     - ``state_r <= IDLE`` becomes ``state_r <= state_r``

The table is written once. When ``dv/mutants.csv`` exists, ``make
mutants-draw`` only appends rows with new ids, on lines that are not yet in
the table, and refuses a seed that was used before (set ``MUT_SEED`` and
``MUT_COUNT``). The table must be committed before any run, and
``make mutants`` refuses to start while it differs from the committed copy.
A row is removed only when its bug does not build or its line is gone, and the
commit that removes it says which.

Running
-------

``make mutants`` takes every selected row through these steps:

1. ``rtl/`` is copied to ``build/mutants/<id>/rtl/``.
2. The old text is looked up at its line in the copy. If the line has moved,
   the one identical line in the same file is used. If there is none, or more
   than one, the row is reported as gone and is not run.
3. The line is replaced by the new text with its indentation kept.
4. A flat file list of the copy is written to ``build/mutants/<id>/rtl.f``.
5. The test is built against the copy, and the build must show that the
   mutated file of the copy was compiled.
6. The test is run.

Before the rows, each test in use is built and run once on an unmutated copy.
If it fails there, every row of that test fails, because a failure could not
be credited to the bug. The test fragments are pointed at the copy through
the variables below, given on the make command line.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Units
     - Test
     - Variables
   * - ``acq``, ``sts_corr``, ``fp``
     - ``test-unit-<unit>``
     - ``UNIT_COMMON`` (empty), ``UNIT_RTL_<unit>`` (``-f`` and the list of ``rtl/pkg``, ``rtl/common`` and ``rtl/<unit>`` in the copy), ``UNIT_BUILD``
   * - ``fe``, ``sfd``, ``sts_feed``, ``seg_comb``, ``csr``
     - ``test-top``
     - ``TB_RTL_F`` (the list of the whole copy), ``TB_BUILD``

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Variable
     - Use
   * - ``MUT_UNITS``
     - Units whose rows run. CI lists the units whose own tests pass, so a unit's rows join CI when its tests first pass. The default is all eight.
   * - ``MUT_IDS``
     - Row ids to run, when only some are wanted.
   * - ``MUT_TIMEOUT``
     - Wall-clock limit in seconds for each build, test or proof step of a row (1,800).
   * - ``MUT_JOBS``
     - Rows run in parallel (1). Every row builds with two jobs of its own.
   * - ``MUT_SEED``, ``MUT_COUNT``
     - Seed and row count of ``make mutants-draw``.

Verdicts
--------

A row is killed only when its test fails for a reason the testbench gives.
The make output and every ``sim.log`` under the row's build folder are
searched for a line that starts with ``MISMATCH`` (a failed check, which
includes the cycle watchdog in both current testbenches) or ``WATCHDOG``, and
for the Verilator message ``Assertion failed``. Case is ignored.

.. list-table::
   :header-rows: 1
   :widths: 15 60 25

   * - Verdict
     - Condition
     - Counted as
   * - killed
     - The test exits non-zero with one of the lines above.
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
     - The build step fails.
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

The script writes one line per row to ``build/mutants/results.txt`` and
prints ``N passed, N failed``. It exits non-zero when any row failed or none
passed.

A survivor gets a new test that kills it, or a proof that it is equivalent.
The proof is an ``eqy`` configuration in the repository, named by its path in
the ``proof`` column. It is run in ``build/mutants/<id>/``, where ``gold.f``
lists the product files and ``gate.f`` the mutated copy, both with absolute
paths. Wrapper modules named ``<id>_*.sv`` beside the proof are copied into
that folder, so the proof can read them by name. At most two rows may carry a waiver, and each waiver is a sentence that
gives the reason. The script refuses a table with more.

Table
-----

Every row is a deliberate bug for the test run and is never part of the
design.

.. csv-table::
   :file: ../dv/mutants.csv
   :header-rows: 1
   :widths: 4 6 14 4 6 6 20 20 8 6 3 3
