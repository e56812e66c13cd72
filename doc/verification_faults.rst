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

The fault injector (``dv/tb/sx_fault_inject.sv``) sits in the inline
testbench ``sx_tb_top`` and in the lookaside testbench ``sx_la_tb_top``, and
it does nothing unless a fault plusarg is given. The lookaside build defines
``SX_TB_LOOKASIDE``, which points the injector, its sweep monitor and its
hold module at the lookaside bench and its host model. It forces one bit of a net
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
     - the lane's bits of the LLR store write data from the array
     - 0 or 9
     - 0 to 9
   * - ``bank_load``
     - the lane's bits of the LLR store write data from the column scatter
       (load leg of the lane mux)
     - 0 or 9
     - 0 to 9
   * - ``bank_ram1``
     - the lane's bits of the RAM write data of bank 1 only
     - 0 or 9
     - 0 to 9
   * - ``np_slot``
     - the group's registered check-state slot select (``store_slot_q``),
       which its 16 node-processor lanes share
     - any (not used)
     - 0 or 1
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
     - the MAC has received COUNT commit or abort messages (the lookaside
       host: taken COUNT commit or abort entries)
   * - ``push``
     - the MAC has pushed COUNT jobs (the lookaside host: written COUNT
       descriptors)
   * - ``llr``
     - COUNT LLR beats have been taken on ``s_llr`` (the lookaside host: read
       on ``m_host``)
   * - ``result``
     - the MAC has received COUNT result packets (the lookaside host: taken
       COUNT result entries)
   * - ``tested``
     - the group test of GROUP has completed COUNT times
   * - ``passed``
     - COUNT sweeps have passed

Once every job is released, the injector compares the state of the repair
map with the run's expectations: ``+expect_failed`` (FAILED_GROUPS in hex),
``+expect_mode`` (STATUS.MODE) and ``+expect_aborts`` (the least number of
abort messages). It also fails a run in which a group with no forced fault
is marked failed, and it watches the result stream for three epoch rules:
no decoded result of an aborted epoch follows its abort message, a commit
message never names an aborted epoch, and the first decoded result after an
abort carries the epoch after the newest aborted one. In the lookaside
testbench the host model checks the same three rules on the completion
ring, and the ``res`` hold and ``+hold_sweep_now`` are not available.

Held handshakes and the MAC's epoch script
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The hold module (``dv/tb/sx_fault_hold.sv``, inside the injector) stops one
channel for a window by forcing both its valid and its ready net low
together, so that neither side completes a transfer and neither side sees a
valid taken back. A hold starts and ends between clock edges, and it starts
only in a cycle in which the channel offers nothing. A hold is given as::

   +holdN=CHANNEL,AFTER,COUNT,DELAY,LENGTH

with N from 1 to 3. CHANNEL is ``b`` or ``w`` of the soft-buffer port, or
``res`` for the result stream. AFTER is ``start``, ``cycle``, ``commit``,
``abort``, ``push``, ``result`` (result packets received), ``aw`` (write
addresses accepted), ``rlast`` (read bursts returned) or ``passed`` (passing
sweeps), counted to COUNT. The hold begins DELAY cycles later and lasts
LENGTH cycles, or until a sweep fails when LENGTH is 0. A hold that never
began or never ended fails the run.

The same module checks two soft-buffer rules on every run: every write uses
AWID 0, and no read is issued for a burst whose write still awaits its B
response. With ``+hold_sweep_now=D`` it asks the MAC for CTRL.SWEEP_NOW D
cycles into the first hold, and with ``+hold_qualify=1`` it fails the run if
the first commit message after the first hold does not follow a sweep that
started after the hold ended.

The MAC model takes these options in addition to its normal behaviour.

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Behaviour
   * - ``+push_limit=N``
     - push at most N jobs until the first abort message
   * - ``+abort_race=N``, ``+race_gap=D``
     - after each abort message and before ABORT_ACK, push 1 to N further
       jobs with random gaps of up to D cycles. Each must come back
       cancelled, after the abort message, and is resubmitted in its
       original order
   * - ``+close_after=I,J``
     - write CTRL.EPOCH_CLOSE after pushes I and J, once that job has left
       the queue
   * - ``+wait_push=I``, ``+wait_commits=C``
     - poll the status of push I and fail if it leaves STATE 1 (queued)
       before C commit messages have arrived
   * - ``+same_epoch_first=I``, ``+same_epoch_second=J``
     - fail if pushes I and J ran in different epochs

In every run with an abort the MAC also checks that STATUS[10] is set before
its ABORT_ACK and clear after it, and that every decoded job pushed after
ABORT_ACK ran in an epoch after the newest aborted one.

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
   * - ``zc384/spare_np_slot``
     - bit 0 of the check-state slot select of group 11, held at 1 before
       the first sweep
     - as for a lane fault. The select can name slot 3, which does not
       exist, so the run expects only the repair and the fault-free results.
   * - ``zc384/spare_itself``
     - the spare group
     - the spare is marked failed, full width
   * - ``zc384/spare_bank_write``
     - the lane's bits of the LLR store write data from the array
     - as for a lane fault
   * - ``zc384/spare_bank_load``
     - the lane's bits of the store's load-leg write data
     - as for a lane fault
   * - ``zc384/spare_bank_ram1``
     - the lane's RAM write data of bank 1 only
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
   * - ``proto_race/abort_ack_race``
     - group 8 after the first commit; two jobs pushed, then the
       retransmission of the failing block and up to two more pushed between
       the abort message and ABORT_ACK
     - protocol-model case ``proto_abort_ack_race``
   * - ``short_jobs/abort_ack_race_random``
     - group 11 after the third commit; six jobs pushed, then one to five
       pushed before ABORT_ACK with gaps of up to 500 cycles
     - the window pushes are cancelled, resubmitted and decoded
   * - ``proto_slot/same_slot_back_to_back``
     - none; write responses 300 cycles late
     - protocol-model case ``proto_same_slot_back_to_back``, first run
   * - ``proto_slot/wait_older_epoch``
     - none; EPOCH_CLOSE after the first push
     - ``proto_wait_older_epoch`` and the second run of
       ``proto_same_slot_back_to_back``
   * - ``proto_drain/drain_counts_buffered_writes``
     - none; W held for 150 cycles after the first read burst returns
     - protocol-model case ``proto_drain_counts_buffered_writes``
   * - ``proto_order/write_order_same_slot``
     - none; reads reordered and interleaved across IDs
     - protocol-model case ``proto_write_order_same_slot``
   * - ``proto_epochs/commit_before_abort``
     - result stream held after the first result until a sweep fails,
       group 6 after the first passing sweep
     - protocol-model case ``proto_commit_before_abort``
   * - ``proto_epochs/qualify_after_drain``,
       ``qualify_after_drain_short``
     - B held for 2,000 (or 300) cycles from the first write, SWEEP_NOW
       during the hold
     - protocol-model case ``proto_qualify_after_drain``
   * - ``proto_write_error/write_error_new_data``
     - SLVERR on one write of new data to a slot holding another block
     - protocol-model case ``proto_write_error_new_data``

``make test-lookaside-top`` forces faults through the same injector on the
jobs of the ``zc384``, ``zc192``, ``array_failed``, ``proto_race`` and
``short_jobs`` cases, written into the descriptor ring by
``dv/tb/gen_la_cases.py``, and ``make test-lookaside-top-long`` on the
``harq_chain`` jobs. The nets, groups and bits are those of the inline cases
of the same names in ``dv/tb/fault_tests.txt``, triggered at the first LLR
beat read instead of at the start, because an idle-time sweep would
otherwise find the fault before any job has started and repair the group
with no abort.

.. list-table::
   :header-rows: 1

   * - Run (``dv/tb/lookaside_tests.txt``)
     - Faults
     - Expected
   * - ``lane_fault/spare``, ``lane_fault_cancel/reuse``
     - group 5 from the first LLR beat read
     - the started epochs abort, the queued jobs are cancelled, and the
       group is mapped onto the spare
   * - ``fault_zc192/half_high``
     - groups 2 and 10 from the first LLR beat read
     - half width on the high groups
   * - ``fault_zc192/half_low_after_spare``
     - group 15 from the first LLR beat read, then group 20 once the host
       has taken the first decoded result after the resubmission
     - the spare, then a second rollback of an uncommitted epoch and half
       width on the low groups
   * - ``fault_array_failed/array_failed``
     - groups 3, 12 and 20 from the first LLR beat read
     - array failed, every job with outcome 3
   * - ``lane_fault_retx/retx_fault`` (long list)
     - group 6, 300 cycles after the first commit
     - the epoch of the retransmission aborts and is resubmitted
   * - ``lane_fault/spare_np_slot``
     - check-state slot select bit 0 of lane 9 of group 11 from the first LLR
       beat read
     - group 11 mapped onto the spare
   * - ``lane_fault/spare_bank_write``, ``spare_bank_load``,
       ``spare_bank_ram1``
     - bit 8 of lane 9 of group 11 on the bank write, bank load and second
       RAM nets of the LLR store, from the first LLR beat read
     - group 11 mapped onto the spare by the bank step
   * - ``lane_fault/shift_stage0``, ``shift_stage1``,
       ``fault_zc192/shift_stage2``
     - a high tap at level 1, a low tap at level 4 and a high tap at level 7
       of group 9, from the first LLR beat read
     - group 9 mapped onto the spare
   * - ``proto_race/abort_ack_race``, ``short_jobs/abort_ack_race_random``
     - group 8 or 11 at the first or third commit, with 2 or 6 descriptors
       written until the abort and up to 3 or 5 more between the abort
       entry and ABORT_ACK (``+push_limit``, ``+abort_race``,
       ``+race_gap``)
     - the descriptors written before ABORT_ACK come back cancelled and
       decode after their resubmission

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

The ``lane_test`` interface carries the leg sub-tests of the group test
(``start``, ``leg``, ``leg_self``, ``leg_source``, ``leg_level``, ``leg_low``
and ``leg_far``), so the monitor opens a window at every ``start`` pulse.
A column window is compared with ``SWEEP_SIGNATURE``, a leg or partner
window with ``SWEEP_LEG_SIGNATURE`` at index
``4 x level + 2 x low + far``, and a self window with
``SWEEP_LEG_SELF_SIGNATURE``. A failing leg window of the grant's own group
is arbitrated by the next window: when that also fails, the source group is
charged, otherwise the receiving group. Every charged group must carry a
forced fault and be marked failed.

A window opened while ``bank`` is set is a bank step. The monitor compacts
the store's read-back of the test row (``bank_read_valid`` and
``bank_read_data`` on the core's ``sweep`` interface) instead of the array's
responses, and compares it with ``SWEEP_BANK_SIGNATURE`` after
``SWEEP_BANK_READS`` read-backs. A failing bank step charges the group under
test.

The sweep time is taken from ``sweep_active`` on the core's ``cfg``
interface. The decoder load of a sweep is the share of its cycles in which
``decoder_busy`` is set. With ``+sweep_target=1`` the run prints a
``MEASURE sweep`` line for every sweep and a ``TARGET sweep_time`` line with
the longest sweep whose load lies from 70 to 80 %, and that sweep's load.
The test list gives ``sweep_load/sweep_time`` the option
``load_range=74,76``, with which ``dv/tb/run_cases.py`` fails the run when
the load on that line lies outside 74 to 76 % or no such line is printed, so
the figure is taken at 75 % load within one percentage point.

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
faults of a lane and its shifter slice that the stored group test detects,
following the fault-injection method of "Ultra Low-Cost Defect Protection
for Microprocessor Pipelines" (section 3.1), for two lanes: lane 9 of group
5 and lane 3 of group 17. The lane and the slice, including the slice's
repair source selects and the neighbour legs that the array builds at that
position, are synthesized by Yosys (``syn/faultsim/synth.ys``) to two-input gates and flip-flops
of a small library with NanGate pin names (``syn/faultsim/sx_faultsim_cells.lib``),
which kyupy reads. The flip-flop of that library has no QN pin, because
nothing in the netlist reads one and each unread QN pin would add two faults
that no vector can detect.

The ports of both lanes are recorded in one top-level RTL run of the zc192
case (``dv/tb/sx_fault_record.sv``), each from the first cycle of the grant
of its group's first group test until 48 cycles after the sweep engine has
moved on to the next group, so each recording holds the whole group test.
The recording names the slice's legs as the array elaborates them at the
position, and the taps of the lane that a lane of the array reads (a near or
far leg of another position), both taken from the elaborated slices.
The lane holds no state from before that first cycle that the test reads,
because the program starts every slot, ``old_q`` and the Q RAM entry before
reading them. Each recorded cycle carries three flags:

.. list-table::
   :header-rows: 1

   * - Flag
     - Set when
     - Outputs compared
   * - ``observe``
     - the group is under test
     - the slice's taps and output, the lane's ``q_word`` and ``q_sign``
   * - ``capture``
     - the array samples the group's results into the response
     - ``result`` and ``flag``
   * - ``view``
     - ``capture``, and the array folds the check state into the response
     - ``store_state`` and ``parity``

``syn/faultsim/faultsim.py`` reads the field order from the header of the
recording, collapses the faults by gate equivalence, simulates every
collapsed fault in its own bit of kyupy's logic simulator, cycle by cycle,
and counts a fault as detected when an output differs from the good machine
in a cycle that its flag marks. An input bit that the slice does not build at
the position reads nothing and is left out of the fault list, as is a tap
that no lane reads, with the branch of its net that only the tap port takes.
Neither such a tap nor ``q_sign``, which only the sign store reads, is
compared. A tap that a lane reads is compared in every cycle of the test,
whether or not that lane takes the leg in that cycle, which credits some
faults that no response of the recorded grant shows. Output points that depend on the flip-flop
state from before the recording (64 good machines from random states
disagree there) take no part, and the run reports how many there are. The
good machine must reproduce the recorded RTL outputs, or the run fails. The
undetected faults are listed by the register or port that drives them, and
logic faults by the registers and outputs they feed.

The target is the share of all collapsed faults of the netlist, and each
lane's figure is given on its own. The run also lists built leg inputs that
carried no data, and gives the figure without them.

Results
-------

The signature, sweep-time and outcome figures below come from ``make
test-faults`` on a loaded machine (35 runs on three workers, 37 to 392 s a
run, on the top-level build that ``make test-top`` shares). The sweep-time
case failed its load window with eleven iterations, and was then run alone
with twelve, the count it runs. The test-quality figures come from ``make
faultsim`` on the same RTL. The targets are the requirements' figures.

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
   * - sweep time at 75 % decoder load
     - 46,185 cycles at 75.7 % decoder load
     - 250,000 cycles
     - ``make test-faults`` (``sweep_load/sweep_time``)
   * - collapsed stuck-at faults of lane 9 of group 5 and its shifter slice
       detected
     - 93.56 % of 6,802
     - 95 %
     - ``make faultsim``
   * - collapsed stuck-at faults of lane 3 of group 17 and its shifter slice
       detected
     - 93.53 % of 6,848
     - 95 %
     - ``make faultsim``

The load is set by the job mix of ``sweep_load``: 24 BG2 jobs at Zc 384 with
G = 116,000, four to an epoch, each running twelve iterations. In a sweep under
load the decoder waits only while a group test holds the array, so the
decode time of a job against the group tests sets the load, and the intake
does not. With the column test of 96 beats and the leg test and bank step,
five iterations gave 71.5 % (19,690 cycles) and six, seven and eight
iterations gave 75.2 %, 78.2 % and 80.4 % (seed 32). With the column test of
288 beats a sweep of the idle decoder takes 10,369 cycles, and with five
iterations the two loaded sweeps ran at 57.5 % and 52.0 %. The decoder was
busy about 14,100 cycles in the first loaded sweep in both builds, because
the case offers no more work while its epochs wait for commit. G of 96,000
and 104,000 gave the same load. A longer group test lengthens every sweep
and lowers the load, which the load range then reports as a failing run.
With the 288-beat column test, ten, eleven, twelve and thirteen iterations
gave 73.5 %, 75.4 %, 77.0 % and 78.4 % (seed 32), and the case ran eleven:
the measured sweep took 42,085 cycles at 75.4 % decoder load (``make
test-faults``). The column test of 322 beats with its store step
makes every grant longer: with eleven iterations the measured sweep took
42,935 cycles at 73.9 %, outside the window, and with twelve, which the case
runs, 45,873 cycles at 75.5 %. On the RTL with the registered Q RAM
writes and sign store slices and the present layer orders the same case
takes 46,185 cycles at 75.7 %. The measurements between them were not
repeated, so the share of each change in the 312 cycles is not known. A
sweep of the idle decoder takes 11,219 cycles.
The case with six iterations has not been run with the column test of 288
beats, so its iteration count has not been set for the 74 to 76 % range.

.. list-table:: Outcomes of the fault list
   :header-rows: 1

   * - Run
     - Outcome
   * - ``zc384/sweep_signature``
     - passed, 25 of 25 groups match the signature of the 322-beat program
   * - ``sweep_load/sweep_time``
     - passed with twelve iterations (75.5 %), failed with eleven (73.9 %)
   * - ``zc384/spare_np_result``, ``spare_shift_out``, ``spare_itself``
     - passed
   * - ``zc384/spare_np_slot``
     - passed: group 11 misses its column signature in the first sweep and
       is mapped onto the spare
   * - ``zc384/spare_bank_write``, ``spare_bank_load``, ``spare_bank_ram1``
     - passed: the bank step of group 11 misses its signature in the first
       sweep and group 11 is mapped onto the spare
   * - ``zc384_bg1/half_two_pass``, ``zc192/half_one_pass``,
       ``zc192/half_second_later``
     - passed: half width
   * - ``array_failed/array_failed``
     - passed
   * - ``harq_chain/after_spares_retx``, ``zc384/after_spares_epoch``,
       ``harq_chain/retx_fault``, ``retx_fault_late``
     - passed
   * - ``short_jobs/abort_queued``, ``abort_after_commit``,
       ``abort_two_epochs``
     - passed
   * - ``zc384/shift_stage0``
     - passed: only group 9 failed
   * - ``zc384/shift_stage1``, ``zc192/shift_stage2``
     - passed
   * - ``proto_queue/abort_cancels_queued``, ``zc384/fault_after_group_test``
     - passed
   * - ``proto_race/abort_ack_race``
     - passed: one push before ABORT_ACK, cancelled and resubmitted
   * - ``short_jobs/abort_ack_race_random``
     - passed: three pushes before ABORT_ACK, cancelled and resubmitted
   * - ``proto_slot/same_slot_back_to_back``, ``wait_older_epoch``
     - passed
   * - ``proto_drain/drain_counts_buffered_writes``
     - passed
   * - ``proto_order/write_order_same_slot``
     - passed
   * - ``proto_epochs/commit_before_abort``
     - passed: the held commit message of epoch 0 left before the abort of
       epochs 1 to 3
   * - ``proto_epochs/qualify_after_drain``
     - passed
   * - ``proto_epochs/qualify_after_drain_short``
     - passed: the sweep started during the hold did not commit, the next one
       did
   * - ``proto_write_error/write_error_new_data``
     - passed

``make test-faults`` gave 36 passing result lines and one failing, the
sweep-time run with eleven iterations, and the run alone with twelve passed
with its target line. ``dv/known_issues.txt`` lists every run that fails, with its reason.

Findings
~~~~~~~~

- Before the bank step was built, a stuck bit on one lane's LLR store write
  data was found by no group test, because the stored vectors enter at the
  shift network and leave at the array. In ``zc384/spare_bank_write``
  (group 11, lane 9, bit 8 stuck at one from the start, seed 36) epoch 0
  committed wrong decoded bits. With the bank step, the first sweep charges
  group 11 and epoch 0 aborts.
- Write responses held for 400 cycles or more and then returned one a cycle
  make the soft-buffer DMA's own checker fire (``a_b_owner``, a B response
  while no job has writes in flight), in ``proto_epochs/qualify_after_drain``
  (seed 60, first failure at cycle 9,010 with a 2,000-cycle hold, at 3,414
  with 600 and 2,590 with 400). At the port every response answers an
  outstanding write of ID 0, so the DMA's job tracking, its checker or the
  way the hold returns the responses is wrong. Responses delayed by the
  memory model's own latency (2,000 cycles, spaced as the writes were) pass,
  and the cause has not been found from the ports. The case passed in the
  run above, and the earlier failure has not been looked at again.
- A stuck level output of a shifter slice in stage 1 or 2 (``shift_stage1``,
  level 4, seed 49, and ``shift_stage2``, level 7, seed 50) passes every group
  test and epoch 0 commits wrong decoded bits. The level outputs at those
  levels feed lanes of other groups, and the group test feeds zero on every
  leg from outside the group under test, so neither group's test sees the
  fault. A stage-0 fault (``shift_stage0``, level 1) is found and charged to
  its own group. Both cases passed in the run above, with the leg test.
- A forced shifter bit fires the shift network's own bijection assertion
  until the group is mapped out. The injector holds every assertion off for
  that time (Verilator's ``$assertoff`` takes no scope), so the port checker
  and the invariant checker are also off between the fault and the repair.

Test quality
~~~~~~~~~~~~

``make faultsim`` gave 93.56 % of 6,802 collapsed faults for lane 9 of group
5 and 93.53 % of 6,848 for lane 3 of group 17, against 95 %. The netlists
have 2,238 and 2,230 cells, 173 of them flip-flops in each. The classes of the
undetected faults and the figures of the first attempt are given in
``doc/implementation.rst`` under "Fault simulation". Only one grant of each
group is recorded, so faults of a slice that only the leg sub-tests of other
receivers exercise, where the lane's group is a leg source and unused, are
not credited.

What was not run
~~~~~~~~~~~~~~~~

- The leg sub-test checks of the sweep monitor. They are compiled only when
  the design defines ``SX_LANE_TEST_LEG``, which no design on this branch
  does. They were elaborated against a stub of the extended ``lane_test``
  interface with slang and Verilator's lint, but have never run against a
  design.
- A fault on a shifter net upstream of a tap's fork. The injector forces
  only the tap outputs, so a source-path fault that the column test misses
  cannot be placed at the top level.
- The bijection check in half width, where the invariant checker skips the
  columns and counts them.
