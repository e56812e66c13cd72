Fault injection, repair and test quality
========================================

The online test and repair unit is verified at the top level by forcing
stuck-at faults into one physical lane group while the inline testbench runs
jobs. The MAC model drops the results of aborted epochs and resubmits their
jobs, so a run passes only when every job ends with the result that the
reference model gives for a fault-free block, or with the outcome that the
specification gives once the array has failed. The quality of the stored
group test itself is measured separately, on a gate netlist of one lane and
its shifter slice.

Forced lane faults
------------------

The fault injector (``dv/tb/sx_fault_inject.sv``) sits in ``sx_tb_top`` and
does nothing unless a fault plusarg is given. It forces one bit of a net
inside a physical lane group with ``force`` from the testbench, so the RTL
carries no switch for it. A fault is given as::

   +faultN=NET,GROUP,LANE,BIT,VALUE,WHEN,COUNT,DELAY

with N from 1 to 3. The fault is forced DELAY cycles after its trigger and
stays until the end of the run.

.. list-table:: Nets that can be forced
   :header-rows: 1

   * - NET
     - Net in physical group GROUP
     - LANE
     - BIT
   * - ``np_result``
     - result register of the node-processor lane
     - 0 or 9
     - 0 to 9
   * - ``shift_out``
     - output of the lane's shifter slice
     - 0 or 9
     - 0 to 9
   * - ``bank_write``
     - the lane's bits of the LLR store write data
     - 0 or 9
     - 0 to 9
   * - ``high_tap``, ``low_tap``
     - output of one level of lane 9's shifter slice
     - the level, 0 to 8 (stage = level / 3)
     - 1 or 8

.. list-table:: Triggers
   :header-rows: 1

   * - WHEN
     - The fault is armed when
   * - ``start``
     - the run starts, before any job is pushed
   * - ``cycle``
     - the testbench cycle count reaches COUNT
   * - ``commit``, ``abort``
     - the MAC has received COUNT commit or abort messages
   * - ``push``
     - the MAC has pushed COUNT jobs
   * - ``tested``
     - the group test of GROUP has completed COUNT times

Once every job is released, the injector compares the state of the repair
map with the run's expectations: ``+expect_failed`` (FAILED_GROUPS in hex),
``+expect_mode`` (STATUS.MODE) and ``+expect_aborts`` (the least number of
abort messages). It also fails a run in which a group with no forced fault
is marked failed, and it watches the result stream for three epoch rules:
no decoded result of an aborted epoch follows its abort message, a commit
message never names an aborted epoch, and the first decoded result after an
abort carries the epoch after the newest aborted one.

Cases
~~~~~

The cases are listed in ``dv/tb/fault_tests.txt`` and written by
``dv/model/gen_fault_cases.py``, which builds on the case writer of
``dv/model/gen_cases.py``. Every run uses 20 % random backpressure and a
200-cycle read latency unless the list says otherwise.

.. list-table::
   :header-rows: 1

   * - Run
     - Faults
     - Expected
   * - ``zc384/spare_np_result``, ``spare_shift_out``
     - one group before the first sweep
     - the epoch aborts, the MAC retransmits, the group is mapped onto the
       spare and decoding goes on at full width
   * - ``zc384/spare_itself``
     - the spare group
     - the spare is marked failed, full width
   * - ``zc384/spare_bank_write``
     - the lane's bits of the LLR store write data
     - as for a lane fault
   * - ``zc384_bg1/half_two_pass``
     - two groups of the low half, Zc 384 on both base graphs
     - half width on the high half, two passes per circulant
   * - ``zc192/half_one_pass``
     - two groups, Zc 192, 104, 36 and 7
     - half width, one pass per circulant
   * - ``zc192/half_second_later``
     - one group at the start, one in the other half after the first commit
     - half width
   * - ``array_failed/array_failed``
     - groups 3, 12 and 20 (group 12 lies in both halves)
     - every job ends with outcome 3 and no run hangs
   * - ``harq_chain/after_spares_retx``
     - two groups at the start, a third in the working half after the first
       commit, while a retransmission of the same HARQ process runs
     - the retransmission's epoch aborts and is replayed against the
       committed half, half width on the remaining 12 groups
   * - ``zc384/after_spares_epoch``
     - as above, on jobs of several slots
     - as above
   * - ``harq_chain/retx_fault``, ``retx_fault_late``
     - one group while a retransmission runs, at full width
     - the retransmission is replayed against the old committed half
   * - ``short_jobs/abort_queued``
     - one group after the sixth push, with jobs queued
     - queued jobs are cancelled after the abort message
   * - ``short_jobs/abort_after_commit``
     - one group right after a commit, when no decoded result awaits it
     - abort order as specified
   * - ``short_jobs/abort_two_epochs``
     - one group 2,000 cycles after the second commit
     - abort order as specified
   * - ``zc384/shift_stage0``, ``shift_stage1``, ``zc192/shift_stage2``
     - one level output of a shifter slice in each of the three stages
     - only that group is marked failed
   * - ``proto_queue/abort_cancels_queued``
     - one group after the first commit, with a retransmission queued
       behind new data of its slot
     - protocol-model case ``proto_abort_cancels_queued``
   * - ``zc384/fault_after_group_test``
     - group 0 right after its first group test
     - protocol-model case ``proto_fault_after_group_test``

Group test signature and sweep time
-----------------------------------

The sweep monitor (``dv/tb/sx_fault_sweep_mon.sv``) compacts the responses
of every group test on the core's ``lane_test`` interface with the MISR of
the stored program (``SWEEP_MISR_POLY`` in ``rtl/gen/sx_sweep_pkg.sv``) and
compares the result with the stored signature. It runs in every top-level
test that includes the injector. A group that misses the signature without a
forced fault, a group that misses it and is not marked failed, and a group
that is marked failed although it matched all fail the run. With
``+sweep_check=1`` every group, the spare included, must have reproduced the
signature at least once.

The sweep time is taken from ``sweep_active`` on the core's ``cfg``
interface, with the cycles in which ``decoder_busy`` is set counted inside
each sweep. With ``+sweep_target=1`` the run prints a ``TARGET sweep_time``
line with the longest sweep that ran while jobs were decoding and the decoder
load over those sweeps.

Invariant checker
-----------------

``dv/tb/sx_core_inv_chk.sv`` is bound to ``sx_ldpc_core`` and watches its
interfaces in every top-level test.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Invariant
     - How it is checked
   * - ``a_shift_bijection``
     - the shifter is a bijection on the first Z lanes
     - each column leaving the network on ``lanes`` must be a cyclic
       rotation of the first Z logical lanes read from the bank, in the
       logical order of the repair map (full width only)
   * - ``a_column_once``
     - every circular-buffer position takes its LLRs once per transmission
     - no column is written twice between a bank claim and its load done
       on ``load``
   * - ``a_filler_known_zero``
     - filler positions hold the known-zero value
     - every filler bit of a loaded code block arrives as +127
   * - ``a_commit_after_sweep``
     - a context flips only after a qualifying passing sweep
     - a commit on ``ctx_commit`` must follow a passing sweep that started
       after the epoch's last drain report
   * - ``a_pass_zero_syndrome``, ``a_check_zero_syndrome``
     - no decode reports success with a nonzero syndrome
     - a CB_OK bit in a result trailer needs a zero syndrome at the code
       block's last check request, and a check request that is not final
       must carry a zero syndrome

Test quality
------------

``make faultsim`` (outside CI) measures the share of collapsed stuck-at
faults of one lane and its shifter slice that the stored group test detects,
following the fault-injection method of "Ultra Low-Cost Defect Protection
for Microprocessor Pipelines" (section 3.1). The lane and the slice,
including the slice's repair source selects and its neighbour legs, are
synthesized by Yosys (``syn/faultsim/synth.ys``) to two-input gates and flip-flops
of a small library with NanGate pin names (``syn/faultsim/sx_faultsim_cells.lib``),
which kyupy reads. The ports of group 5, lane 9 are recorded in a top-level
RTL run from 48 cycles before to 48 cycles after its first group test
(``dv/tb/sx_fault_record.sv``). ``syn/faultsim/faultsim.py`` collapses the
faults by gate equivalence, simulates every collapsed fault in its own bit of
kyupy's logic simulator, cycle by cycle, and counts a fault as detected when
an output differs from the good machine during the group test. The good
machine must reproduce the recorded RTL outputs, or the run fails.

The group test drives zero on every leg that comes from outside the group, so
faults on those legs cannot be detected by it. The figure is given with and
without them, and the legs that carried no data are listed by the run.

Results
-------

Figures from ``make test-faults`` were taken with the same build and runner
called by hand on a heavily loaded machine. The targets are the
requirements' figures.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Measured
     - Target
     - Make target
   * - groups reproducing the stored signature on the real shift network and
       array, spare included
     - 25 of 25
     - 25 of 25
     - ``make test-faults`` (``zc384/sweep_signature``)
   * - sweep time at about 75 % decoder load
     - not measured at 75 %: 17,687 cycles at 83.8 % load
     - 250,000 cycles
     - ``make test-faults`` (``sweep_load/sweep_time``)
   * - collapsed stuck-at faults of one lane and its shifter slice detected
     - 61.41 % of 9,384 (63.60 % without the idle legs)
     - 95 %
     - ``make faultsim``

The one sweep that ran while jobs decoded took 17,687 cycles at 83.8 %
decoder load with 5 iterations a job, and 20,677 cycles at 86.2 % with 6
iterations a job. Neither lies in the window of 70 to 80 % that the target
line accepts, so the target reads as not measured.

The fault cases gave the outcomes below. ``dv/known_issues.txt`` lists every
run that fails, with its reason.

.. list-table:: Outcomes of the fault list
   :header-rows: 1

   * - Run
     - Outcome
   * - ``zc384/sweep_signature``
     - passed, 25 of 25 groups match
   * - ``sweep_load/sweep_time``
     - passed, sweep time not measured at 75 % load
   * - ``zc384/spare_np_result``
     - passed: one abort, group 5 failed, full width
   * - ``zc384/spare_shift_out``
     - passed: group 0 failed, full width
   * - ``zc384/spare_itself``
     - passed: group 24 failed, full width
   * - ``zc384/spare_bank_write``
     - failed: wrong bits committed
   * - ``zc384_bg1/half_two_pass``
     - passed: half width
   * - ``zc192/half_one_pass``
     - passed: half width
   * - ``zc192/half_second_later``
     - passed: half width
   * - ``array_failed/array_failed``
     - failed: STATUS.OUTSTANDING 1 at the end, every result as specified
   * - ``harq_chain/after_spares_retx``
     - passed
   * - ``zc384/after_spares_epoch``
     - passed
   * - ``harq_chain/retx_fault``
     - passed
   * - ``harq_chain/retx_fault_late``
     - passed
   * - ``short_jobs/abort_queued``
     - passed
   * - ``short_jobs/abort_after_commit``
     - passed
   * - ``short_jobs/abort_two_epochs``
     - passed
   * - ``zc384/shift_stage0``
     - passed: only group 9 failed
   * - ``zc384/shift_stage1``
     - failed: wrong bits committed
   * - ``zc192/shift_stage2``
     - failed: wrong bits committed
   * - ``proto_queue/abort_cancels_queued``
     - passed
   * - ``zc384/fault_after_group_test``
     - passed

The run gave 19 passing and 5 failing result lines (22 runs and two target
lines). The build was made before the last merge of the main branch, which changed
the layer-order ROM, and the runs were not repeated after it.

Findings
~~~~~~~~

- A stuck bit on one lane's LLR store write data is not found by any group
  test, because the stored vectors enter at the shift network and leave at
  the array. In ``zc384/spare_bank_write`` (group 11, lane 9, bit 8 stuck at
  one from the start, seed 36) epoch 0 commits and job 0's payload beat 1
  arrives as ``...3a1a87d1...`` where the reference model gives
  ``...3a1e87d1...``. The bank path of a lane is therefore a place where a
  defect reaches committed state.
- After the array fails, every job ends with outcome 3 as specified, but
  STATUS.OUTSTANDING still reads 1 at the end of ``array_failed``
  (STATUS 0x00090301, seed 40), where the specification frees a handle when
  its job reaches a final state.
- A stuck level output of a shifter slice in stage 1 or 2 (``shift_stage1``,
  level 4, seed 49, and ``shift_stage2``, level 7, seed 50) passes every group
  test and epoch 0 commits wrong decoded bits. The level outputs at those
  levels feed lanes of other groups, and the group test feeds zero on every
  leg from outside the group under test, so neither group's test sees the
  fault. A stage-0 fault (``shift_stage0``, level 1) is found and charged to
  its own group.
- A forced shifter bit fires the shift network's own bijection assertion
  until the group is mapped out. The injector holds every assertion off for
  that time (Verilator's ``$assertoff`` takes no scope), so the port checker
  and the invariant checker are also off between the fault and the repair.

Test quality
~~~~~~~~~~~~

The synthesized lane and slice have 2,860 cells, 190 of them flip-flops, and
18,872 stuck-at faults on 9,436 lines (the 191 clock lines are left out),
9,384 after equivalence collapsing. The recording covers 206 cycles, 158 of
them in the group test. Of the neighbour legs, 184 input bits carry no data
in the group test: the far legs at every level but the first three of the
high side, and the near legs from level 5 up on the high side and from
level 4 up on the low side.

.. list-table:: ``make faultsim``
   :header-rows: 1

   * - Outputs observed
     - With the idle legs
     - Without the idle legs
   * - every output of the lane and the slice
     - 5,763 of 9,384 (61.41 %)
     - 5,734 of 9,016 (63.60 %)
   * - lane result and flag only
     - 3,203 of 9,384 (34.13 %)
     - 3,203 of 9,016 (35.53 %)

The target is missed. Most undetected faults sit in flip-flops and their
fanout (786) and in the gates of the lane's state that the group test never
reads back. Note that the figure is not yet trusted: kyupy's good machine
agrees with the recorded RTL at every output of the slice, but it differs at
up to a third of the lane's output bit-cycles, while an Icarus run of the
same netlist with four-valued logic agrees with the RTL at every point where
its value is known. Two runs before the hash seed was fixed gave 60.33 % and
61.41 %.

What was not run
~~~~~~~~~~~~~~~~

- The abort-acknowledge race with a push between the abort message and
  ABORT_ACK, because the MAC model holds its pushes in that window. Jobs
  pushed between the sweep failure and the abort message are cancelled in
  ``short_jobs/abort_queued``.
- Seven of the protocol-model cases (listed in ``dv/known_issues.txt``),
  which need EPOCH_CLOSE between pushes, a held result stream or held write
  responses. ``proto_epoch_number_after_abort`` is checked by the injector's
  epoch rule in every run with an abort.
- The bijection check in half width, where the invariant checker skips the
  columns and counts them.
