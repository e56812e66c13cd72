Mutants
=======

The mutant table in ``dv/mutants/table.csv`` holds 30 one-line faults in the
unit RTL. Every row is a deliberate test bug. The runner applies it to a copy
of the repository and runs the unit test named in its row, and the product
RTL is never changed. Nothing in the RTL selects or enables a mutant. A
mutant is killed when a case of that test fails that passes on an unchanged
copy, whether by a wrong result, an assertion or the testbench's cycle
watchdog.

Table
-----

The table is a CSV file with one row per mutant. Its comment lines say what
the rows are and list the rows that have left the table, each with its
reason.

.. list-table::
   :header-rows: 1

   * - Column
     - Contents
   * - ``id``
     - two-digit number, never reused
   * - ``unit``
     - the unit whose file list holds the file
   * - ``file``, ``line``
     - the file and the line the row was drawn on
   * - ``class``
     - ``control`` or ``datapath``
   * - ``operator``
     - the operator that made the new text
   * - ``old_text``, ``new_text``
     - the line before and after the change, without indentation
   * - ``test_target``
     - the make target that must kill the mutant
   * - ``context``
     - the code line above the drawn line, used only when the old text occurs
       more than once in the file
   * - ``waiver``
     - empty, or the reason why a surviving row is accepted

``scripts/mutants.py draw`` reads every unit's ``.f`` list, leaves out
packages, bound checkers (``*_chk.sv``) and ``rtl/gen/``, and keeps the lines
to which one of the operators below applies. Declarations, parameters,
generate conditions, loop headers, assertions, system tasks, reset conditions
(lines that name ``rst_n``) and a non-blocking assignment behind an ``if`` on
the same line are not drawn. A line is control when it is an ``if`` or
``case`` condition or assigns a valid, ready, state, counter, pointer, enable
or similar flag, and datapath otherwise. The draw shuffles the units and each
unit's lines with ``shuf --random-source`` on a seed file that the script
writes from the number of rows already present, so the same RTL gives the
same draw. It then takes one line per unit in turn until each class has 15
rows.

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

The table is committed before any run. A row leaves it only when its mutant
does not build or its line is gone, and it then moves to the comment list
with its reason:

.. code-block:: sh

   python3 scripts/mutants.py retire --id 02 --reason "does not build: ..."

A later draw never rewrites a row. It only adds rows to bring each class back
to 15, and it never reuses an id.

Running
-------

Run the table with:

.. code-block:: sh

   make mutants
   make mutants MUTANT_IDS="04 22" MUTANT_JOBS=4 MUTANT_TIMEOUT=900

``MUTANT_IDS`` defaults to ``all``, ``MUTANT_JOBS`` to 4 and
``MUTANT_TIMEOUT`` (seconds of wall-clock time for one run) to 900. The
runner first finds every row's line in the source tree by its old text, so a
line that has moved since the draw is still found. The old text must occur
exactly once in the named file, or once among the lines below the row's
context line. Otherwise the row is reported as ``line gone`` or
``ambiguous`` and is not run.

It then copies ``rtl/``, ``dv/``, ``mk/``, ``scripts/`` and the ``Makefile``
once for each test target named by the chosen rows and runs that target on
the unchanged copy (the baseline). For each row it makes another copy in
``build/mutants/<id>/``, changes the one line there and runs the row's test
target with its build folder inside the copy. The runs share the machine in
``MUTANT_JOBS`` slices of cores (pinned with ``taskset``), so that each
Verilator build uses only its own slice. The baseline is submitted first
and the rows queue behind it.

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
   * - killed
     - a case fails that passes in the baseline, including a watchdog case
   * - survived
     - the target passed
   * - waived
     - the target passed and the row carries a waiver
   * - no-result
     - a build or setup error, a wall-clock time-out, or a failure with no
       new failing case; none of these is a kill
   * - line gone
     - the old text is not in the file, so the row must leave the table
   * - ambiguous
     - the old text is on more than one line and the context does not pick one

The runner prints the baseline result of every target, then every row with
its result and run time, and the total time. It writes
``build/mutants/report.txt`` and ``build/results/test-mutants.txt`` with a
``PASS`` or ``FAIL`` line for each baseline target and each row. ``make
mutants`` exits non-zero when a baseline target fails, a row survives
without a waiver, or a row is ``no-result``, ``line gone`` or ``ambiguous``.
At most two rows may carry a waiver, and the runner refuses a table with
more. ``make test`` runs the table as its target ``test-mutants``, whose
``FAIL`` lines count like those of any other target, so a surviving row fails
the run unless ``dv/known_issues.txt`` lists it.

Under ``make test`` the baseline of a unit target is not run again on a
copy. It is read from that target's own result in the same run, because
the target has just run on the same RTL. ``make mutants`` on its own still
runs every baseline on a copy.

A row named in ``MUTANT_PROOFS`` (``mk/mutants.mk``) that survives its test
is then given a proof on the same mutated copy. When the proof passes, the
row is reported as ``proved``, a pass. A failed or unfinished proof leaves
the row a survivor.

Rows that needed work
---------------------

Row 02 changed ``if (update) state <= MAP_COUNT;`` into ``if (update) state <
MAP_COUNT;``, a comparison where a statement must stand. It does not build,
so it has left the table with that reason. The draw skips such a line
(see Table), and a top-up draw added row 31 to bring the control class
back to 15.

Row 03 (``done <= 1'b1`` to ``1'b0`` in ``sx_front_multiplier``) survived
``test-front`` because the parameter calculator uses the multiplier's
``busy`` and never its ``done``. Its killing test is
``test-front-multiplier`` (``dv/unit/front/sx_front_multiplier_tb.sv``), which
checks the product, the one-cycle ``done`` pulse six cycles after ``busy``
rises, and a watchdog on every product.

Rows 05, 14, 19, 20 and 29 were drawn on lines that have since moved by one
line. The runner finds them by their old text. Rows 12 and 15 have their old
text on two lines of the file (the reset branch holds the same assignment),
and their context line picks the drawn one.

Results
-------

``make test`` ran the table (target ``test-mutants``) on an otherwise idle
8-core machine in 600 s, the baseline included, with every baseline target
passing. That run found the old text of rows 01 and 27 gone, because the
output sender and the epoch manager were rewritten, so both rows left the
table and a top-up draw added rows 32 and 33, which ``make mutants
MUTANT_IDS="32 33"`` then killed (``test-out``, 44 s). That gave
25 killed rows, 2 waived and 3 survivors. Row 14 was killed later by a
store checker assertion (see below), so 26 rows are killed and 2 survive.
The first full run is described below.

The first full run of ``make mutants`` (``MUTANT_JOBS=4``, 900 s limit) took
3,027 s in total while the machine ran other sessions' synthesis, layout and
simulation jobs at a load average of 40 to 73 on its 8 cores, so the times
below are not those of an idle machine. Every baseline target passed except
``test-shift``, whose build and run did not finish within 900 s, and row 06
timed out. Both were run again with a 2,700 s limit: the ``test-shift``
baseline then passed all 191 cases (about 27 minutes), and row 06 failed 30
``test-raterec`` cases that pass in the baseline. Rows 07 and 22 were judged
again against that baseline.

.. list-table::
   :header-rows: 1

   * - Baseline target
     - Result
     - Time (s)
   * - ``test-front``
     - pass (35 cases)
     - 199
   * - ``test-front-multiplier``
     - pass (5 cases)
     - 50
   * - ``test-harq``
     - pass (23 cases, 4 listed known issues fail)
     - 190
   * - ``test-np``
     - pass (35 cases)
     - 372
   * - ``test-online``
     - pass (10 cases)
     - 125
   * - ``test-out``
     - pass (13 cases)
     - 107
   * - ``test-raterec``
     - pass (34 cases)
     - 139
   * - ``test-seq``
     - pass (89 cases)
     - 70
   * - ``test-shift``
     - pass (191 cases), second run
     - about 1,620
   * - ``test-store``
     - pass (9 cases)
     - 117

.. list-table::
   :header-rows: 1

   * - Result
     - Rows
   * - killed
     - 03 04 05 06 07 08 09 10 11 12 13 15 16 17 18 20 21 22 23 24 25 26 29
       32 33
   * - left the table, line gone
     - 01 27
   * - waived, equivalent
     - 28 31
   * - survived
     - 14 19 30

Since that run, row 14 is killed by a store checker assertion and rows 19
and 30 are proved, as described below.

The run time of each row is in ``build/mutants/report.txt``. Under the load
above, rows took 48 s (row 03) to 903 s, and 30 minutes for row 06 in the
second run.

Rows 28 and 31 are equivalent and carry the two waivers, with the argument
in their ``waiver`` column. In row 28, ``x > y ? x - y : 0`` and ``x >= y ?
x - y : 0`` agree when x equals y. In row 31, the constant function
``high_class`` returns 1 at ``level == LANE_BITS`` on both branches. Neither
was proved with eqy: the run on ``sx_front_calc_cover`` finished its
partition step but not its proofs within 15 minutes, and the run on
``sx_shift_top`` did not finish reading and preparing the design.

Rows 14, 19 and 30 change a reset value. Row 14 is killed, and rows 19
and 30 are proved:

- Row 14 resets ``sweep.bank_waiting`` in ``sx_llr_store`` to 1, so the store
  reports a waiting bank for one cycle after reset. Both banks are free after
  reset, so the store's checker asserts that no bank waits in the first
  cycle after reset (``a_bank_waiting_after_reset``). ``make mutants
  MUTANT_IDS="14 19"`` killed row 14 on that assertion in ``test-store``
  (120 s) and row 19 survived (403 s).
- Row 19 resets ``read_bank_q`` in ``sx_llr_store`` to 1. The register only
  picks which bank's written flag and data form the read data, both banks'
  flags reset to zero, and a flag is set only by a read of its bank, which
  sets ``read_bank_q`` in the same cycle, so the row changes no output.
  ``make proof-store-read-bank`` proves this with a miter
  (``dv/formal/store/sx_llr_store_miter.sv``): the original store and the
  changed one run side by side on the same inputs, and k-induction (depth 1,
  SymbiYosys with bitwuzla) shows that every output and every RAM input of
  the two stay equal. The register itself may differ only while no read has
  happened since reset, when both written flags and the forward flag are
  zero. The RAM wrapper is replaced by one with free read data, and the read
  data of the two copies is assumed equal, which holds for any RAM because
  the RAM inputs are proved equal. ``scripts/mutants.py pair`` writes the
  original and the changed file from whichever version the tree holds, so
  the target runs on the source tree and on the mutant's copy alike. The
  runner runs it on the copy of row 19 after its test passes (about 3
  minutes, 144 s of CPU time).
- Row 30 resets ``pend_new`` in ``sx_harq_ctx`` to 1. The flag is read only
  while its slot is pending, and it is written whenever the slot becomes
  pending, so the reset value cannot be seen. ``make proof-harq-ctx``
  proves by k-induction (depth 3, SymbiYosys) that no pending slot still
  holds its flag from reset, and the same property is a concurrent assertion
  in the context table's checker (``a_pend_new_written``). The runner runs
  the proof on the copy of row 30 after its test passes.

``make test-mutants MUTANT_IDS="19 30"`` reports both rows as ``proved``
(221 s on an 8-core machine shared with other jobs, baselines
``test-store`` and ``test-harq`` included). Rows 28 and 31 keep the two
waivers.
