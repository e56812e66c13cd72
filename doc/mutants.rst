Mutants
=======

The mutant table in ``dv/mutants/table.csv`` holds 30 one-line faults in the
unit RTL. Each row is a deliberate test bug. It is applied to a copy of the
repository and run against the unit test named in its row, and the product
RTL is never changed. A mutant is killed when that test fails, including by
an assertion or by the testbench's cycle watchdog.

Table
-----

``scripts/mutants.py draw`` reads every unit's ``.f`` list, leaves out
packages, bound checkers (``*_chk.sv``) and ``rtl/gen/``, and keeps the lines
to which one of the operators below applies. Declarations, parameters,
generate conditions, loop headers, assertions, system tasks and reset
conditions (lines that name ``rst_n``) are not drawn. A line is control when
it is an ``if`` or ``case`` condition or assigns a valid, ready, state,
counter, pointer, enable or similar flag, and datapath otherwise. The
draw shuffles the units and each unit's lines with ``shuf
--random-source`` on a seed file that the script writes, so the same RTL
gives the same draw. It then takes one line per unit in turn until it has
15 control and 15 datapath lines.

Each line gets the first operator of this list that applies to it:

.. list-table::
   :header-rows: 1

   * - Operator
     - Change
   * - ``eq_to_ne``
     - ``==`` to ``!=``
   * - ``ne_to_eq``
     - ``!=`` to ``==``
   * - ``lt_to_le``
     - ``<`` to ``<=``
   * - ``le_to_lt``
     - ``<=`` to ``<``, never a non-blocking assignment
   * - ``gt_to_ge``
     - ``>`` to ``>=``
   * - ``ge_to_gt``
     - ``>=`` to ``>``
   * - ``and_to_or``
     - ``&&`` to ``||``
   * - ``or_to_and``
     - ``||`` to ``&&``
   * - ``add_to_sub``
     - `` + `` to `` - ``
   * - ``sub_to_add``
     - `` - `` to `` + ``
   * - ``one_to_zero``
     - ``1'b1`` to ``1'b0``
   * - ``zero_to_one``
     - ``1'b0`` to ``1'b1``
   * - ``drop_not``
     - ``!x`` to ``x``

The table columns are the id, unit, file, line, class, operator, old text,
new text and test target. The table is committed before any run. A row
leaves it only when its mutant does not build or its line is gone, and it is
then removed by hand. A later ``draw`` never rewrites a row. It only adds
rows to bring each class back to 15, with a seed that depends on the number
of rows already present.

Running
-------

Run the draw and the mutants with:

.. code-block:: sh

   make mutants-draw
   make mutants MUTANT_IDS="04 22" MUTANT_JOBS=3 MUTANT_TIMEOUT=1800

``MUTANT_IDS`` defaults to ``all``. For each row the runner copies ``rtl/``,
``dv/``, ``mk/``, ``scripts/`` and the ``Makefile`` into
``build/mutants/<id>/``, changes the one line there and runs the row's test
target with its build folder inside the copy. If the old text is no longer
on that line, the row is reported as not applied. The results are:

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
   * - killed
     - the target failed with a failing case that is not a listed known
       issue
   * - survived
     - the target passed
   * - no-result
     - a build or setup error, a wall-clock time-out, or a failure with no
       failing case recorded
   * - not applied
     - the old text is no longer on its line

Only killed counts. The runner writes ``build/mutants/report.txt`` and
``build/results/test-mutants.txt`` with ``PASS mutant_<id>`` for a killed
mutant and ``FAIL mutant_<id>`` for every other row, including rows that
have not been run yet. A survivor needs a new test or a proof of equivalence
with eqy or mcy, and at most two can be waived, each with a written reason.
The ``mutants`` target is not part of ``make test``.

Results
-------

These results were measured with ``make mutants`` on the table as drawn,
with ``MUTANT_JOBS=3``. The run had not finished every row when this was
written, so rows without a result are listed as not run.

.. list-table::
   :header-rows: 1

   * - Result
     - Rows
   * - killed
     - 01 04 06 07 08 09 10 11 13 15 16 17 18 21 22 23 24 29
   * - survived
     - 03
   * - no-result
     - 02 (does not build), 12 (see below)
   * - not applied
     - 05 14 19 20
   * - not run
     - 25 26 27 28 30

Row 02 changed the non-blocking assignment in ``if (update) state <=
MAP_COUNT;`` into a comparison, which does not compile. The draw now skips
a non-blocking assignment that follows an ``if`` on the same line, and row
02 can leave the table because it does not build. Row 12 failed its test
with a watchdog and several failing cases, but the runner of that run read
``online_no_cases`` as a setup error. The runner has since been corrected,
and row 12 must be run again to be counted. Rows 05, 14, 19 and 20 were not
applied because their files changed after the draw and the old text moved
to another line. Their lines are not gone, so they stay in the table until
they are re-anchored.

Every test target was not run on an unchanged copy first, so a kill relies
on the unit test passing in the main tree. Row 03 (``done <= 1'b1`` to
``1'b0`` in ``sx_front_multiplier``) survived ``test-front`` and needs a new
test or a proof of equivalence.
