Protocol models
===============

The epochs, the two-phase commit, the abort and the HARQ ping-pong halves are
the replay protocol of the block. Two Murphi models check them before the RTL
of the test unit and the context table exists. The message model
(``dv/protocol/sx_epoch_msg.m``) follows jobs, results, commit and abort
messages between the MAC, the front end, the core and the test engine. The
pipeline model (``dv/protocol/sx_combiner_pipe.m``) follows the HARQ combiner
cycle by cycle, with the context table, the slot drain counters, the slot
buffer and the AXI channels of the soft-buffer port. Both are checked
exhaustively by rumur at small sizes where requests collide.

Running the models
------------------

You need the Debian package ``rumur`` and a C compiler. Run::

   make model

or, without the top-level Makefile, ``make -f mk/model.mk model``. For each
model the target generates C with rumur, compiles it with
``cc -std=c11 -O2 -mcx16 ... -lpthread``, and runs it with a limit of five
minutes. Logs and binaries go to ``$(BUILD)/model/`` (``build/model/`` by
default). A model passes only when its checker exits with status 0 within the
limit and its log holds ``No error found.`` and a state count. A missing tool,
a rejected model, a compile error, an error trace, a deadlock, a time-out or a
log that does not parse fails the target. The last line reads
``model: N passed, N failed``.

The target generates with ``--deadlock-detection stuck`` and
``--pack-state off``. Each model has a rule that holds its finished state, so
a stuck state is a deadlock, and a ``liveness`` property that requires the
finished state to stay reachable from every state, which also catches a
livelock.

.. list-table:: Results of ``make model`` (8 cores, shared with other builds)
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Run time
     - Result
   * - ``sx_epoch_msg``
     - 919,904
     - 2,952,157
     - 54 s
     - passed
   * - ``sx_combiner_pipe``
     - 341,482
     - 1,651,332
     - 62 s
     - passed
   * - ``sx_la_rings``
     - 108,264
     - 348,059
     - 4 s
     - passed

Most of each run time is the liveness proof, which rumur runs on one
thread. Generation and compilation add about 25 s per model.

Message model
-------------

The MAC makes up three transmissions on two HARQ slots. Each is new data of a
new transport block or a retransmission of the slot's current block, chosen
freely, and it pushes them over APB into the job queue. The front end starts
the head job, reading the slot's context and setting the pending entry and
its epoch in the same step. It opens and closes epochs, stops at the
uncommitted-epoch limit, and holds a job whose slot is pending in an older
epoch at the head of the queue. A started job is combined (a read of the
half it owns, the combine, the write issue), decoded, read out as a result in
job order, and freed once its result is out and its write has a response.
The memory returns write responses in issue order and may return one read or
write error. Two lane groups are tested by sweeps that start, test each
group and pass or fail, and a group may break at any step. A failing sweep
aborts, cancels the queued jobs and every job pushed before ABORT_ACK, clears
the pending entries once the array is idle, repairs the group and sends the
abort message. Commit and abort messages share the output stream with the
results. The MAC keeps its jobs in push order, drops aborted results on the
abort message, writes ABORT_ACK and resubmits every unresolved job in its
first order.

The MAC checks every message against its own state, so a message it does not
expect is an error: a result out of job order or for a job that must be
cancelled, a cancel for a job pushed after the acknowledge, a commit for an
epoch with no result, a second abort before the acknowledge, and an
ABORT_ACK that the front end does not expect.

.. list-table:: Sizes of the message model
   :header-rows: 1

   * - Constant
     - Value
     - Meaning
   * - ``SLOT_COUNT``
     - 2
     - HARQ slots, a scalarset so that symmetric states are merged
   * - ``TX_COUNT``
     - 3
     - transmissions the MAC makes up, resubmissions not counted
   * - ``QUEUE_DEPTH``
     - 2
     - job queue entries
   * - ``JOB_SLOTS``
     - 2
     - jobs between start and free
   * - ``EPOCH_LIMIT``
     - 2
     - uncommitted epochs (four in the specification)
   * - ``EPOCH_JOBS``
     - 2
     - jobs per epoch
   * - ``EPOCH_IDS``
     - 4
     - epoch numbers, renumbered so that the oldest live epoch is 0
   * - ``OUT_DEPTH``
     - 2
     - messages in the output stream
   * - ``GROUP_COUNT``
     - 2
     - lane groups, tested in order by each sweep
   * - ``BREAK_LIMIT``
     - 1
     - lane breaks per run
   * - ``ERROR_LIMIT``
     - 1
     - soft-buffer read or write errors per run

Each soft-buffer half holds the set of transmissions that were added into it,
counted so that a double add shows, with a flag for data left by a write
error and a flag for data computed while a group was broken. The model keeps
the reference contents of every committed buffer: at commit it applies the
jobs of the epoch to the previous reference in job order, with the read-error
and write-error rules. Idle fields are undefined, so a read of a half that
holds no data is an error.

Pipeline model
--------------

The pipeline model steps one clock at a time. In every cycle the memory and
the test engine choose their inputs: which outstanding read returns and
whether with an error, whether W is ready, whether a B response comes and
whether with an error, whether a sweep starts, tests its group or passes, and
whether the lane group breaks. All stages then update from the state at the
clock edge:

- start: the next job reads its slot's context and sets the pending entry and
  its epoch in the same cycle, or waits for an older epoch or the epoch
  limit;
- issue: the oldest job with bursts left reserves a slot-buffer entry and,
  for a retransmission, issues the read of the burst, with at most two reads
  outstanding; the first read of a job waits until the drain counter of its
  slot is zero;
- read return: the data is merged into its reserved entry, in any order;
- write: the oldest entry sends its W beats when it is ready and frees the
  entry after its last beat;
- write response: B responses return in issue order, the soft buffer is
  updated and the drain counter decremented;
- commit, abort and cleanup: as in the message model, at the clock edge.

The drain counter of a slot counts each burst from its reservation to its B
response. The job script (slot and new-data flag of three jobs, and an
EPOCH_CLOSE after the first job or not) is chosen in the start state, with
the first job on slot 0 because the slots are alike. Jobs are queued from
reset, so their arrival times are not varied.

.. list-table:: Sizes of the pipeline model
   :header-rows: 1

   * - Constant
     - Value
     - Meaning
   * - ``SLOT_COUNT``
     - 2
     - HARQ slots
   * - ``JOB_COUNT``
     - 3
     - jobs in the script
   * - ``BURSTS``
     - 2
     - bursts per job, each with its own read and write
   * - ``BEATS``
     - 2
     - W beats per burst
   * - ``BUFFER_SLOTS``
     - 3
     - slot-buffer entries (24 in the specification)
   * - ``READ_LIMIT``
     - 2
     - outstanding reads (16 in the specification)
   * - ``WRITE_LIMIT``
     - 2
     - writes waiting for B
   * - ``JOB_LIMIT``
     - 2
     - jobs between start and retire
   * - ``EPOCH_LIMIT``
     - 2
     - uncommitted epochs
   * - ``EPOCH_JOBS``
     - 2
     - jobs per epoch
   * - ``ERROR_LIMIT``
     - 1
     - soft-buffer errors per run

The buffer size exceeds the read limit, so both limits stall the issue stage.
Contents are kept per burst, so a read error erases only its own burst.

Ring model
----------

The ring model (``dv/protocol/sx_la_rings.m``) follows the lookaside variant's
jobs from the host's descriptor ring through the handles, the LLR reader and
the core to the completion ring, with aborts in the middle. It checks the host
rule of "Aborts" in ``doc/interface.rst``: that a host which keeps taking
completion entries while it waits for RING_TAIL after an abort entry never
waits forever, and nor does the block.

The host writes jobs into the descriptor ring while it has room, takes the
entry at CPL_TAIL at any time, drops the aborted results on an abort entry and
expects every ring entry without a result entry to come back cancelled. It
may write one more descriptor before ABORT_ACK, which must come back
cancelled too, writes ABORT_ACK once RING_TAIL has reached RING_HEAD and then
writes the dropped and cancelled jobs again in their first order. The block
queues the descriptor at RING_TAIL into the next handle once that handle is
free, cancelling it while an abort awaits its acknowledge. The reader reads
the packets of the queued jobs in queue order while its buffer has room, and
the core takes a beat for a started job or drains it for a cancelled one.
One job decodes at a time, and the next starts only once the result of the
last has left the core, so a held output stalls the decoder. Results leave in
job order into the writer's waiting slots, and the core's output is held while
they are full. An entry is written at CPL_HEAD only while the ring has room,
and a result entry only once its job's packet has passed into the core. A
passing sweep commits the oldest decoded job, and a failing sweep, at any point
while a started job is uncommitted, aborts it and cancels the queued jobs. A
handle frees once its job is final and its packet has passed into the core.

The host asserts that result and commit entries arrive in ring order, that no
job queued before ABORT_ACK is decoded, that no job is cancelled without an
abort entry ahead of it and that no job is released twice. Stuck-state
detection and the ``liveness`` property require that the state with every job
released and the block idle stays reachable from every state.

.. list-table:: Sizes of the ring model
   :header-rows: 1

   * - Constant
     - Value
     - Meaning
   * - ``JOB_COUNT``
     - 6
     - jobs the host must see committed
   * - ``HANDLES``
     - 2
     - job handles (32 in the specification)
   * - ``RING_SIZE``
     - 4
     - descriptor ring entries
   * - ``CPL_SIZE``
     - 1
     - completion ring entries
   * - ``WAIT_SLOTS``
     - 1
     - packets that can wait for their entries (8 in the specification)
   * - ``PACKET_BEATS``
     - 2
     - LLR beats per packet
   * - ``BUFFER_BEATS``
     - 1
     - beats in the reader's buffer (256 in the specification)
   * - ``FAULTS``
     - 2
     - failing sweeps per run
   * - ``RACE_LIMIT``
     - 1
     - descriptors written between an abort entry and ABORT_ACK

These are the smallest sizes at which the host rule matters. A deadlock needs
more descriptors waiting for handles than the handles that free after the
abort, which are those of the aborted jobs and of as many cancelled jobs as
the completion ring and the waiting slots take: with two handles, one ring
entry and one waiting slot, four descriptors. With ``HOST_TAKES_WHILE_WAITING``
set to false (the host model of the soak run that hung), rumur finds that
deadlock in 3,445 states. The model also settled one rule. A job cancelled by
one abort whose result has not left the core when a later sweep fails sends
its result ahead of the later abort message, because results leave in job
order and the later message follows the aborted result behind it. The first
version of the model held every cancelled result until the next abort
message, and rumur found the deadlock that this gives. The rule is
written in ``doc/interface.rst``.

Properties
----------

The message and pipeline models check the same properties.

.. list-table::
   :header-rows: 1

   * - Property
     - Check
   * - No committed soft buffer or result depends on a lane that broke before
       the qualifying sweep
     - invariant ``committed buffer used no broken lane``; the MAC, or the
       commit in the pipeline model, asserts that no committed result was
       computed while a group was broken
   * - A context flips only after a sweep that started after its epoch drained
     - the commit asserts that no job of the epoch took a step after the
       qualifying sweep started
   * - Nothing is lost or applied twice
     - invariants ``committed buffer matches the reference``,
       ``empty slot matches the reference`` and ``no transmission applied
       twice``; the MAC asserts that no result commits twice, and the
       finished state requires every transmission committed
   * - No transport blocks are mixed
     - invariants ``committed buffer holds one transport block`` (reference)
       and ``soft buffer holds one transport block`` (the committed half)
   * - Ownership of each half
     - a read must be of the committed half, or in place of the half pending
       in the job's own epoch; a write response must land in the half pending
       in the writer's epoch; a half with no data must not be read
   * - Tables
     - the drain counter equals the bursts of the slot between reservation
       and B, and the outstanding reads stay within the limit
   * - No deadlock
     - stuck-state detection and the ``liveness`` property

Rules the models settled
------------------------

The models follow the interface specification and these rules. The ones
marked *new* are not yet written in ``doc/interface.rst``.

#. A job reads its slot's context and sets the pending entry and epoch in the
   cycle it starts. Which half it reads, the committed half or the pending
   half in place, is fixed then and is not looked at again.
#. The drain counter of a slot counts every burst from its slot-buffer
   reservation to its B response. A job's first read of the slot waits until
   the counter is zero. Counting from AW is not enough, because merged bursts
   of an earlier job can still wait in the slot buffer (*new*: the
   specification says "every earlier write", which must include writes not
   yet issued).
#. Soft-buffer writes complete in issue order. The RTL must use one AWID for
   all soft-buffer writes, or make a job's first write to a slot wait for the
   B responses of earlier writes to it, because a new-data job right behind a
   retransmission on the same slot writes the same bursts (*new*).
#. An epoch qualifies at the start of a sweep when it is closed, drained, and
   every older uncommitted epoch qualifies too, so epochs commit in order and
   their commit messages leave in order. Aborted epochs never qualify.
#. The open epoch closes after EPOCH_JOBS jobs, on EPOCH_CLOSE, or at the
   start of a job after which no queued job could join it: the queue is
   empty, the head job waits for an older epoch, or the limit is reached.
   The open epoch counts toward the limit of four, and at the limit no job
   starts, not even into the open epoch.
#. A commit message that has not left when a sweep fails leaves before the
   abort message (*new*). Otherwise the MAC drops and resubmits jobs whose
   buffers were already flipped, and their LLRs are added twice.
#. The abort message follows the last result of the aborted epochs, after
   every soft-buffer write has a response. Results of cancelled jobs follow
   the abort message in job order.
#. From the failing sweep until the ABORT_ACK write, every queued or newly
   pushed job is cancelled. The front end accepts ABORT_ACK only while an
   abort message waits for it, and a write at any other time has no effect
   (*new*).
#. A failing sweep that finds no started job in an uncommitted epoch aborts
   nothing, cancels nothing and sends no abort message. The group is repaired
   at once because the array is idle (*new*).
#. A sweep that fails while an abort is in progress joins that abort, with no
   second abort message (*new*; checked only in the two-break run below).
#. Epoch numbers keep counting through an abort. The new epoch after an abort
   takes the next number, never the number of an aborted epoch (*new*: the
   specification says numbers count up, and this makes explicit that an
   abort does not rewind them).
#. A job that reads in place from a pending half whose entry saw a write
   error reports the write error too, reads nothing of that half and takes
   every stored value as zero (*new*).
#. At commit, a pending entry with a write error keeps the old committed half
   when only retransmissions wrote into it, and empties the slot when a
   new-data job did. A read error turns that burst's stored values into
   erasures and the slot flips as usual.
#. A retransmission that finds no committed half and no pending half reads
   nothing and decodes its own LLRs.
#. In the pipeline, a job step in the same cycle as a sweep start counts as
   after the start, and a job start in the same cycle as a commit sees the
   context before the flip and waits one more cycle.

Counterexamples
---------------

The finished models found no counterexample. On the way, the message model
reported two traces that were faults of the model, and a copy of it reported
one trace that settled a rule:

- A job's combined data was discarded at decode before its write response
  stored it, so a later read found no data. The model was fixed.
- The finished state had no rule, so rumur reported it as a deadlock. The
  ``run complete`` rule holds it.
- In the copy without the abort acknowledge (below), the model restarted
  epoch numbers after an abort, and the number of an aborted epoch came back
  while the MAC still held its results. This settled rule 11 and gives test
  case ``proto_epoch_number_after_abort``.

The first pipeline model tested its lane group only at the end of a sweep, so
a break after the test but before the pass could not occur. In the finished
model the test is a step of its own. With two slot-buffer entries and two
outstanding reads the
read limit never stalled the issue stage, so the buffer has three entries.

Single rules, from the list above and from the specification, were then
removed in copies of the models, one at a time, to see that the checks catch
their absence. These copies are deliberate test bugs, not kept
in the repository. Every copy failed, with the check and the test case below.

.. list-table:: Deliberate test bugs, one rule removed per copy
   :header-rows: 1

   * - Copy
     - Rule removed
     - Check that failed
     - Test case
   * - message, no acknowledge
     - jobs pushed after the abort start at once in the new epoch
     - MAC: result for a job not in flight
     - ``proto_abort_ack_race``
   * - message, no cancel
     - queued jobs are not cancelled at abort
     - MAC: result for a job that must be cancelled
     - ``proto_abort_cancels_queued``
   * - message, stale context
     - a job in the pending epoch reads the committed half
     - committed buffer matches the reference
     - ``proto_same_slot_back_to_back``
   * - message, no drain
     - a read in place does not wait for earlier writes
     - read of a half with no data
     - ``proto_same_slot_back_to_back``
   * - message, abort first
     - the abort message may pass a waiting commit message
     - no transmission applied twice
     - ``proto_commit_before_abort``
   * - message, undrained
     - a sweep qualifies an epoch whose writes lack responses
     - read of undefined data in the committed half
     - ``proto_qualify_after_drain``
   * - message, keep on error
     - a write error keeps the old half even after new data
     - soft buffer holds one transport block
     - ``proto_write_error_new_data``
   * - message, no wait
     - a job starts although an older epoch holds its slot
     - in-place read of a half the epoch does not own
     - ``proto_wait_older_epoch``
   * - message, late qualification
     - a sweep qualifies at its pass instead of its start
     - committed buffer used no broken lane
     - ``proto_fault_after_group_test``
   * - pipeline, drain from AW
     - the drain counter counts from the write issue, not from the
       reservation
     - read of a burst with no data
     - ``proto_drain_counts_buffered_writes``
   * - pipeline, no drain
     - the first read does not wait for the drain counter
     - read of a burst with no data
     - ``proto_same_slot_back_to_back``
   * - pipeline, late pending
     - the pending entry is set at the first write response
     - write to a half the job does not own
     - ``proto_same_slot_back_to_back``
   * - pipeline, late qualification
     - a sweep qualifies at its pass instead of its start
     - committed result used a broken lane
     - ``proto_fault_after_group_test``
   * - pipeline, write reorder
     - two writes may complete out of issue order
     - committed buffer matches the reference
     - ``proto_write_order_same_slot``

Top-level test cases
--------------------

Each counterexample becomes one test of the top-level testbench. A lane fault
is forced from the testbench. Unless a case says otherwise, EPOCH_JOBS is 4,
the memory model answers with a latency of 200 cycles, and the checks compare
the committed soft buffer and every result with the reference model.

``proto_same_slot_back_to_back``
   Settings: slot 7 empty after reset, write responses delayed by 300 cycles.
   Events: push J1 (new data of block Y, slot 7, rv0) and at once J2 (Y, slot
   7, rv2), stream both packets, let a sweep pass. Repeat with EPOCH_CLOSE
   written between the two pushes.
   Expected: in the first run J1 and J2 carry the same epoch. J2 issues no
   read of slot 7 before the B response of J1's last write to slot 7, reads
   the half J1 wrote and writes the same half. In the second run J2 stays
   queued until J1's epoch commits and then reads the half J1 wrote as the
   committed half. After the commit message, slot 7 holds Y rv0 plus rv2.

``proto_drain_counts_buffered_writes``
   Settings: W ready held low for 150 cycles after J1's reads return, so J1's
   merged bursts wait in the slot buffer with no AW issued.
   Events: push J1 (retransmission, slot 2, committed half present) and J2
   (retransmission, slot 2) back to back.
   Expected: J2 issues no read of slot 2 until every write of J1 to slot 2
   has its B response. The committed buffer matches the reference.

``proto_write_order_same_slot``
   Settings: the memory model reorders responses across IDs.
   Events: push J1 (retransmission, slot 3) and J2 (new data, slot 3) in one
   epoch.
   Expected: all soft-buffer writes use one AWID, or J2's first write to slot
   3 follows the B responses of J1's writes. After commit slot 3 holds J2's
   LLRs only.

``proto_abort_cancels_queued``
   Settings: slot 9 holds committed block X.
   Events: push J1 (new data of Y, slot 9) and write EPOCH_CLOSE, push J2 (Y
   rv2, slot 9), which waits at the head. Force a fault into a lane group
   before the next sweep.
   Expected: the sweep fails. J1's result carries its epoch and is followed by
   the abort message. J2 completes as cancelled after the abort message, with
   no soft-buffer access and its packet drained. After ABORT_ACK and the
   resubmission of J1 and J2, slot 9 holds Y rv0 plus rv2, and X is never
   read by J2.

``proto_abort_ack_race``
   Settings: slot 5 holds committed block X, J1's LLRs fail the CRC.
   Events: push J1 (new data of Y, slot 5) in epoch 3. Force a fault so the
   next sweep fails. After the abort message leaves and before ABORT_ACK,
   push J2 (Y rv2, slot 5). Write ABORT_ACK, then resubmit J1 and J2.
   Expected: J2 completes as cancelled after the abort message and touches no
   soft buffer. The resubmitted jobs start in the new epoch, and slot 5 ends
   with Y rv0 plus rv2 and never X plus Y.

``proto_commit_before_abort``
   Settings: ``m_res_tready`` held low after epoch E1's last result.
   Events: let a sweep pass that commits E1 while the stream is held, start
   jobs of E2, force a fault, release ``m_res_tready`` after the next sweep
   fails.
   Expected: the commit message of E1 leaves before the abort message, E1's
   jobs end committed, and only E2's jobs are aborted and resubmitted.

``proto_qualify_after_drain``
   Settings: the B response of E1's last write delayed by 2,000 cycles.
   Events: write SWEEP_NOW while that response is outstanding, then let a
   later sweep run.
   Expected: the first sweep commits nothing of E1. E1 commits only after a
   sweep that started after its last B response.

``proto_fault_after_group_test``
   Settings: a group g that the sweep tests early.
   Events: E1 drained, a sweep starts and tests g, force a fault into g, run
   E2's jobs to drain before the sweep passes.
   Expected: the sweep commits E1 only. The next sweep fails at g, E2 is
   aborted, and E2's resubmitted jobs decode on the spare with results equal
   to the fault-free run.

``proto_wait_older_epoch``
   Events: push J1 (slot 2), write EPOCH_CLOSE, push J2 (slot 2).
   Expected: J2 stays queued (STATE 1) until J1's epoch commits, runs in the
   next epoch and reads the half J1 wrote.

``proto_write_error_new_data``
   Settings: slot 4 holds committed block X, SLVERR on one write of J1.
   Events: push J1 (new data of Y, slot 4), let its epoch commit, push J2 (Y
   rv2, slot 4).
   Expected: J1 reports the write error. At commit slot 4 is emptied, J2
   issues no read and decodes its own LLRs, and no buffer holds X plus Y.

``proto_epoch_number_after_abort``
   Events: run jobs in epochs 4 and 5, fail a sweep, write ABORT_ACK, push a
   job.
   Expected: the abort message names epochs 4 and 5 and the new job runs in
   epoch 6.

Where each case runs
~~~~~~~~~~~~~~~~~~~~

Every case runs in ``make test-faults`` (``dv/tb/fault_tests.txt``) unless
the table says otherwise. The settings above are followed with the
differences listed under the table.

.. list-table::
   :header-rows: 1

   * - Case
     - Run
     - Result
   * - ``proto_same_slot_back_to_back``
     - ``proto_slot/same_slot_back_to_back`` (one epoch), and
       ``proto_slot/wait_older_epoch`` (EPOCH_CLOSE between the pushes)
     - passed
   * - ``proto_drain_counts_buffered_writes``
     - ``proto_drain/drain_counts_buffered_writes``
     - passed
   * - ``proto_write_order_same_slot``
     - ``proto_order/write_order_same_slot``
     - passed
   * - ``proto_abort_cancels_queued``
     - ``proto_queue/abort_cancels_queued``
     - passed
   * - ``proto_abort_ack_race``
     - ``proto_race/abort_ack_race``, and
       ``short_jobs/abort_ack_race_random`` with up to five pushes
     - passed
   * - ``proto_commit_before_abort``
     - ``proto_epochs/commit_before_abort``
     - passed
   * - ``proto_qualify_after_drain``
     - ``proto_epochs/qualify_after_drain`` (B held 2,000 cycles) and
       ``proto_epochs/qualify_after_drain_short`` (B held 300 cycles)
     - the 2,000-cycle run fails in the soft-buffer DMA's own checker
       (``a_b_owner``) after the held responses return, and is a listed
       known issue. The 300-cycle run passes.
   * - ``proto_fault_after_group_test``
     - ``zc384/fault_after_group_test``
     - passed
   * - ``proto_wait_older_epoch``
     - ``proto_slot/wait_older_epoch``
     - passed
   * - ``proto_write_error_new_data``
     - ``proto_write_error/write_error_new_data``, and
       ``harq_errors/write_error_new_data`` in ``make test-top``
     - passed
   * - ``proto_epoch_number_after_abort``
     - every run with an abort: the injector checks the first decoded epoch
       after an abort, and the MAC checks every job pushed after ABORT_ACK
     - passed

Differences from the settings above:

- Write responses of ``proto_same_slot_back_to_back`` are delayed by the
  memory model's write latency (300 cycles), not by a hold.
- The W hold of ``proto_drain_counts_buffered_writes`` starts when the first
  read burst returns, which is J1's first burst, not its last.
- The rule that J2 issues no read of the slot before the B response of J1's
  last write is checked per burst: no read is issued for a burst whose write
  awaits its response. A read of another burst of the slot in that window is
  not flagged at the port, and the data check against the model catches it
  only where it changes a result.
- In ``proto_qualify_after_drain`` SWEEP_NOW is written 100 cycles into the
  hold (20 cycles in the short run), and the run fails if no sweep ran during
  the hold.
- J2 of ``proto_abort_ack_race`` is pushed only after the abort message
  because the MAC pushes two jobs and then waits for the first abort. Its
  lack of soft-buffer access is checked through the resubmitted J2's
  result, not at the port.

Reachability
------------

A model that passes may still never reach the case it was written for. Each
case below was checked once by hand, by adding an invariant that forbids it
to a copy of the model and seeing rumur report a trace that reaches it. All
of them were reached.

.. list-table::
   :header-rows: 1

   * - Model
     - Cases reached
   * - message
     - a cancelled result and an abort message in the stream; a job held at
       the head for an older epoch; a start stopped by the epoch limit; two
       commit messages waiting; a push cancelled while ABORT_ACK is awaited;
       a result computed on a broken group sent; an in-place read after a
       write error; write errors with and without new data in the pending
       entry; a read error; a committed buffer holding two transmissions;
       every transmission committed
   * - pipeline
     - a first read held by the drain counter; a full slot buffer; the read
       limit stalling the issue stage; a read returning before an older one;
       a write held by the write limit; an in-place read; an abort waiting for
       B responses; a start stopped by the epoch limit; a write error and a
       read error; a sweep qualifying an epoch while a job of a later epoch
       runs; both slots pending

What the models leave out
-------------------------

- The message model allows one lane break per run. A copy with two breaks
  (3,832,843 states, 239 s) passed once by hand and is not in ``make model``
  because it comes close to the time limit. The array-failed state is not
  modelled.
- The message model has no EPOCH_CLOSE, no register-driven sweep and no
  rejected jobs (HARQ_MISMATCH). Its MAC writes ABORT_ACK only after the
  abort message and pushes nothing new between them. The top-level MAC model
  does push in that window (``proto_abort_ack_race``).
- Each job of the message model is one burst with one read and one write.
  Coverage, spans and per-half parameters are not modelled in either model.
- The pipeline model has one lane group, one EPOCH_CLOSE choice, jobs queued
  from reset, and no resubmission after an abort (the remaining jobs are
  cancelled and the run ends). The intake buffers, the LLR store banks and
  the decoder are not modelled, and a job retires at its last B response.
- A copy of the pipeline model whose scripts may also write EPOCH_CLOSE after
  the second job (three single-job epochs) passed once by hand (689,182
  states, 118 s) and is not in ``make model``.
- The memory always accepts R, because every read has a reserved entry. A
  memory that holds W while R data waits, with reads issued before their
  reservation, was not modelled, so the deadlock that the reservation
  prevents is argued, not shown.
- Liveness is checked as reachability of the finished state. No fairness is
  assumed, so a schedule that starves a sweep forever is not reported.
- Reset is not modelled. Of the lookaside variant only the rings, the handles
  and the order of results and entries are modelled: an epoch holds one job,
  the limit of four uncommitted epochs, rejected jobs, descriptor read-ahead,
  the soft-buffer port and host errors are left out, and an entry write and
  its response are one step. The ring model frees a handle only after the
  packet of its job has passed into the core, the strictest reading of the
  specification; a handle that frees earlier only adds progress.
