Top-level testbench
===================

The top-level testbench drives ``sx_ldpc_inline`` through its flat ports only,
the way a MAC, a host and a DDR controller would. It is module-based
SystemVerilog with tasks: every port group has a bus-functional model, a MAC
model pushes jobs and checks results, and a checker bound to the top watches
every handshake. The stimulus and the expected results come from the case
files that the reference model writes, so the testbench itself knows nothing of
LDPC decoding.

.. list-table::
   :header-rows: 1

   * - Module
     - File
     - Role
   * - ``sx_tb_top``
     - ``dv/tb/sx_tb_top.sv``
     - Clock, reset, the models, the watchdog, the reset test passes, the
       measurements and the closing ``PASS`` or ``FAIL`` line
   * - ``sx_mac_model``
     - ``dv/tb/sx_mac_model.sv``
     - Loads a case, writes the configuration, pushes jobs, streams their LLR
       packets, holds results until their epoch commits and compares them
   * - ``sx_apb_bfm``
     - ``dv/tb/sx_apb_bfm.sv``
     - APB requester with ``read`` and ``write`` tasks that return PSLVERR
   * - ``sx_axis_src_bfm``
     - ``dv/tb/sx_axis_src_bfm.sv``
     - Stream source (512-bit LLR beats) with random valid gaps
   * - ``sx_axis_sink_bfm``
     - ``dv/tb/sx_axis_sink_bfm.sv``
     - Stream sink (256-bit result beats) with random backpressure
   * - ``sx_axi_mem_bfm``
     - ``dv/tb/sx_axi_mem_bfm.sv``
     - AXI4 subordinate memory for the soft buffer
   * - ``sx_port_chk``
     - ``dv/tb/sx_port_chk.sv``
     - Concurrent assertions on every port, bound to the top by
       ``dv/tb/sx_port_chk_bind.sv``
   * - ``sx_iter_mon``
     - ``dv/tb/sx_iter_mon.sv``
     - Iteration monitor, bound to ``sx_layer_seq`` by
       ``dv/tb/sx_iter_mon_bind.sv``. It times every iteration and the
       overhead of every code block from the sequencer's iteration probe.
   * - ``sx_tb_pkg``
     - ``dv/tb/sx_tb_pkg.sv``
     - Register offsets, field positions, the error log, the seeded
       generators and the monitor's records

The MAC model contains the APB, source and sink models. The memory model sits
beside it in ``sx_tb_top``. The models enter and leave reset one cycle ahead of
the block (the top delays ``rst_n`` by a register), so that nothing is offered
while the block is in reset and every port can be driven in the block's first
cycle out of reset.

Running the tests
-----------------

Four make targets run the testbench.

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
     - Result file
   * - ``make test-bfm``
     - The model self-tests (``sx_bfm_tb``). It is part of ``make test``.
     - ``$(BUILD)/results/test-bfm.txt``
   * - ``make test-top``
     - ``sx_tb_top`` on the RTL (``rtl/sx_ldpc_inline.f`` and every
       ``rtl/*/*_chk.f``) over the runs of ``dv/tb/top_tests.txt``. It is
       part of ``make test``.
     - ``$(BUILD)/results/test-top.txt``
   * - ``make test-top-long``
     - The same build over ``dv/tb/top_long_tests.txt``: the long random
       suite with the largest transport blocks, the bg1 and bg2 suites one
       job at a time, and the held-abort cases ``abort_held/held_drain``
       and ``abort_twice/second_abort``. It runs outside CI.
     - ``$(BUILD)/results/test-top-long.txt``
   * - ``make test-soak-short``
     - The same build over ``dv/tb/soak_short_tests.txt``: three random soak
       runs with lane faults and aborts (see the soak runs in
       ``doc/verification.rst``). It is part of ``make test``.
     - ``$(BUILD)/results/test-soak-short.txt``

The bg1 and bg2 suites run a second time one job at a time (``+measure=1``)
in ``make test-top-long`` only, to keep ``make test-top`` near its budget of
ten minutes. ``make test-top`` has not been timed as a whole on an idle
machine. At a load average of 60 to 70 with two runs at a time, the random
cases took 89 to 270 s each, the iteration cases 106 and 137 s, the intake
cases 28 to 44 s, and two bg1 random cases passed the 900 s wall-clock limit,
so the budget is not shown to hold.

Both top-level targets build the testbench once (``make tb-top-build``). The
build includes the iteration monitor only when ``rtl/seq/sx_layer_seq.sv``
declares ``iteration_start``. Without the probe every point of the
iteration-time grid prints a ``TARGET`` line marked ``MISSED`` with the
reason, so the measurement fails instead of passing.

``make test-top`` calls ``dv/model/gen_cases.py --out DIR --suite NAME`` once
for every suite named in ``dv/tb/top_tests.txt``, which writes one folder per
case under ``DIR/NAME``, and then runs each case with the plusargs of its line,
four runs at a time (``TB_JOBS``). Because the build takes every
``rtl/*/*_chk.f``, every unit with a checker list must be in
``rtl/sx_ldpc_inline.f``.
``dv/tb/run_cases.py`` turns every run into one ``PASS`` or ``FAIL`` line. A run
that prints no closing line, exits with an error after ``PASS``, or passes its
wall-clock limit (900 s) fails. Every ``TARGET`` line of a measurement run
becomes a further ``PASS`` or ``FAIL`` line named ``target-intake/LABEL``
or ``target-iteration/POINT``.

To run one case by hand, build with ``make test-top`` and call the binary:

.. code-block:: sh

   build/tb/top/obj/sim +case=build/tb/top/cases/smoke/CASE +seed=1 \
       +backpressure=20 +latency=200 +verilator+rand+reset+2

.. list-table:: Plusargs of ``sx_tb_top``
   :header-rows: 1

   * - Plusarg
     - Default
     - Meaning
   * - ``+case=DIR``
     - none
     - Case folder. Without it the run fails.
   * - ``+label=NAME``
     - DIR
     - Name printed in the closing line
   * - ``+seed=N``
     - 1
     - Seed of every model's generator
   * - ``+backpressure=P``
     - 0
     - Percent of cycles in which each model stalls: source gaps, sink ready
       low, AW, W and AR ready low, B and R valid gaps
   * - ``+latency=L``
     - 200
     - Read latency in cycles from the AR handshake to the first R beat. Each
       burst adds a random 0 to L/4 cycles.
   * - ``+write_latency=N``
     - 16
     - Cycles from the last W beat to the B response
   * - ``+interleave=P``
     - 0
     - Percent chance of switching to another ready burst between R beats
   * - ``+measure=1``
     - off
     - Iteration-time run (see below)
   * - ``+intake=1``
     - off
     - Intake-rate run (see below)
   * - ``+break=NAME``
     - none
     - Negative run with a testbench fault (see below)
   * - ``+reset_test=1``
     - off
     - Reset test passes (see below)
   * - ``+timeout=N``
     - 2,000,000
     - Watchdog limit in cycles. Reaching it fails the run.
   * - ``+sweep_kick=N``
     - 0
     - When non-zero, the MAC writes CTRL.SWEEP_NOW after N cycles with
       results waiting for a commit and no job in flight

Case files
----------

A case is a folder. The MAC model reads the files below through the readers
of ``dv/tb/sx_tb_case_pkg.sv``, which the lookaside host model shares, and
fails the run on any line it cannot parse. Blank lines and lines starting
with ``#`` are skipped.

.. list-table::
   :header-rows: 1

   * - File
     - Line format
     - Use
   * - ``config.txt``
     - ``<addr hex> <data hex>``
     - Register writes, in order, before the first push. If no line writes
       CTRL, the MAC writes CTRL.ENABLE afterwards.
   * - ``jobs.txt``
     - ``<desc0> <desc1> <desc2> <desc3>`` in hex
     - One job per line. TAG (``desc3[31:16]``) is the job index.
   * - ``llr.hex``
     - ``<tlast> <128 hex digits>``
     - 512-bit LLR beats, bit 511 first. Packet n (ending at ``tlast`` 1)
       belongs to job n.
   * - ``expected.hex``
     - ``<tlast> <64 hex digits>``
     - 256-bit result beats. Packet n is the result packet of job n, with the
       epoch fields zero. Commit and abort messages are not listed.
   * - ``faults.txt`` (optional)
     - ``read <addr hex> slverr`` or ``write <addr hex> slverr``
     - Every access to the 1 KiB burst at that address answers SLVERR
   * - ``meta.txt`` (optional)
     - free text
     - Only the ``job J KEY VALUE`` lines are read: ``circulants``,
       ``iterations``, ``cb R circulants N`` and ``point`` for the
       iteration-time target, and ``intake`` for the intake rate

The MAC model
-------------

After reset the MAC writes the configuration and then pushes jobs in order:
JOB_DESC0 to JOB_DESC3, then JOB_PUSH, then a read of JOB_HANDLE, which must
name the next handle (0, 1, ... from reset). The job's LLR packet is queued on
``s_llr`` when it is pushed, so packets follow the push order. The MAC keeps at
most 32 jobs between push and final state. It counts a job as final when its
commit, abort, cancelled, rejected or array-failed message arrives.

A cancelled job can keep its handle after its result until the LLR intake
has taken it, so a push into that handle can be refused. The MAC then writes
JOB_PUSH again every 16 cycles (``+push_retry_gap``), as a driver would,
because the descriptor registers keep the job. After the first refusal it
checks that the push changed nothing: JOB_HANDLE still names the last queued
job, and the handle's status entry still carries the tag of the job that holds
it, in state cancelled if that job came back cancelled. Once the push is
taken, the entry must carry the new job's tag and slot. A push that is still
refused 200,000 cycles after its first refusal (``+push_retry_limit``) fails
the run as a hang, with the job that holds the handle and whether its packet
was taken. A push that the block takes while the job that held the handle
before still has its packet on ``s_llr`` is counted and reported in the
closing statistics, but not failed, because the interface frees a handle once
every unit has taken the job, which the LLR intake can do before the packet
ends.

Result packets are taken in push order. A result with outcome 0 (decoded)
waits for the commit message of its epoch. Outcomes 1 (rejected) and 3 (array
failed) are final at once. On a commit message the MAC releases every waiting
result of that epoch and compares it, beat by beat, with the job's expected
packet. The epoch fields (header word 0 bits 23:16, trailer word 7 bits 7:0)
and the handle (header word 0 bits 12:8) are masked. The handle is checked
separately against the push, because a resubmitted job gets a new handle. The
tag must name the job. The first difference fails the run with the job, the
beat, and the masked expected and received values.

On an abort message the MAC first checks that no job cancelled by an earlier
abort is still without its result, because such a result leaves ahead of a
later abort message. It then stops pushing, lets a push in progress finish,
drops every waiting result (each must lie in the message's epoch range),
expects every job still in flight to come back cancelled, checks STATUS[10]
and writes CTRL.ABORT_ACK with ENABLE kept. It then resubmits the aborted and
cancelled jobs in their original order, ahead of any job not yet pushed, by
pushing the descriptor again and streaming the packet again.

The run ends when every job has one released result. The closing checks then
require the following:

- every push ended in a final state: released, or cancelled or aborted and
  resubmitted;
- every job has one released result that was compared with the model, every
  push had one result packet, and every LLR packet was taken whole. The
  block can drain the packet of a cancelled, rejected or array-failed job
  after its result, so the MAC waits for the stream for up to 2,000 cycles
  plus 20 cycles a beat left;
- STATUS shows no handle in use, QUEUE_FULL and ABORT_PENDING clear and no
  uncommitted epoch;
- the status-table entry of each of the last 32 pushes agrees with the
  trailer (state, reject code, errors, C, tag, slot, iteration count, CB_OK
  and TB_OK), and every entry not pushed since reset reads free;
- IRQ_STATUS matches what was seen (RESULT, COMMIT, ABORT, SB_ERROR and
  REJECT), the ``irq`` line equals the OR of the enabled status bits, and it
  falls when IRQ_STATUS is cleared;
- the block then stays idle for 1,000 cycles: no soft-buffer transfer is
  outstanding or offered, no result beat is offered, DECODE_CYCLES does not
  move and IRQ_STATUS stays clear.

The MAC also takes the directed options below. The lane faults that cause
the aborts are described in ``doc/verification_faults.rst``.

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Behaviour
   * - ``+sink_hold=EVENT,COUNT,LENGTH``
     - hold ``m_res_tready`` low for LENGTH cycles once COUNT pushes
       (EVENT ``push``) or abort messages (``abort``) have been made or seen
   * - ``+expect_held_failure=1``
     - fail unless SWEEP_COUNT.FAILED rose during the hold and an abort
       message arrived after the hold began
   * - ``+expect_refused=N``
     - fail unless at least N pushes were refused while the cancelled job in
       their handle still had its packet on ``s_llr``, and then taken
   * - ``+sink_hold_until=I``
     - end the hold of ``+sink_hold`` once the LLR packet of push I has been
       taken whole, and fail the run as a hang if that has not happened
       within LENGTH cycles. Push I must come back cancelled or rejected, its
       last beat must fall inside the hold, and for a cancelled job after a
       failing sweep seen in the hold. SWEEP_COUNT is polled every 32 cycles
       while the hold lasts.
   * - ``+llr_pause=I,LENGTH``
     - offer no LLR beat for LENGTH cycles once the first beat of push I has
       been taken, so that the job has started and the decoder waits for its
       LLRs
   * - ``+expect_held_window=1``
     - poll SWEEP_COUNT during the hold, end the hold 4,000 cycles after the
       first failing sweep seen in it, and fail unless at that sweep at
       least one job cancelled by an earlier abort still had its result in
       the block. Results in flight count less the whole packets that the
       sink holds unread.

Memory model
------------

``sx_axi_mem_bfm`` keeps the soft buffer sparsely, one 64-byte beat per entry
of an associative array. A beat that was never written reads as a fixed
pattern of its address, and the top fails the run if any such beat is read,
unless the case has write faults. Write data may arrive before its address.
Strobes are honoured, and a write to a faulted burst is answered SLVERR and not
stored. Write data reaches the contents only when its B response is taken, so
a read issued before the write response returns the old data, which AXI
allows. A block that reads a slot before the responses of its earlier writes
therefore decodes stale values and fails the comparison. Reads are answered
in any order across IDs, picked at random among the bursts whose latency has
passed, and with ``+interleave`` their beats may interleave. The model reports a burst that crosses 4 KiB, a burst type other
than INCR, a size other than 64 bytes, WLAST on the wrong beat and an ARID
reused while outstanding. Reset drops every outstanding transfer and keeps the
contents. Because write data is stored only when its B response is taken, a
write cut by reset leaves no byte in memory, also one whose B response the
block takes at the edge where the model enters reset.

Port checks
-----------

``sx_port_chk`` is bound into ``sx_ldpc_inline`` and sees every port. Every
failing property logs its name through ``sx_tb_pkg::note_error``, and the top
stops the run on the first logged error.

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - ``a_reset_*``
     - While ``rst_n`` is low, ``s_llr_tready``, ``m_res_tvalid``, AW, W and
       AR valid, B and R ready, ``apb_pready`` and ``irq`` are low. The
       testbench side keeps its valids, readies and PSEL low too.
   * - ``a_s_llr_hold``, ``a_m_res_hold``, ``a_aw_hold``, ``a_w_hold``,
       ``a_ar_hold``, ``a_b_hold``, ``a_r_hold``
     - A valid stays high with a stable payload until ready
   * - ``a_apb_enable_select``, ``a_apb_setup_access``, ``a_apb_stable``,
       ``a_apb_access_end``
     - APB phases and stable address and control within a transfer
   * - ``a_aw_page``, ``a_ar_page``
     - No burst crosses 4 KiB
   * - ``a_ar_id_unique``, ``a_r_id_known``
     - No ARID is reused while outstanding, and R beats answer outstanding
       reads
   * - ``a_b_after_write``, ``a_wlast``
     - B follows a complete write, and WLAST marks exactly the last beat
   * - ``a_aw_form``, ``a_ar_form``, ``a_w_strobe``
     - Soft-buffer bursts are at most 16 beats of 64 bytes, INCR,
       AxCACHE 0011, AxPROT 000, 1 KiB aligned, writes on ID 0 with every
       strobe set
   * - ``a_apb_no_wait``
     - PREADY is high in every access phase

The last two rows are the block's own interface rules and are switched off by
``SPEC_RULES = 0`` in the self-test. The top also fails a run if ``s_llr``
accepts a beat, or ``m_sb`` offers a request, before any job was pushed.

Reset tests
-----------

With ``+reset_test=1`` the top runs three passes, each starting in the first
cycle after a reset. In that cycle PSEL is high for a read of ID (which must
complete with 0x53580100), the first LLR beat is offered on ``s_llr``, and
``m_res_tready`` and the AW, W and AR readies are high. The B and R channels
carry nothing, because no request can be outstanding.

1. Register limits. A write to ID and a read of offset 0x100 must return
   PSLVERR, and a read of JOB_PUSH must return zero. With CTRL.ENABLE clear,
   32 pushes of the case's first decodable job must succeed, STATUS must show
   32 jobs and the queue full, the 33rd push must return PSLVERR and
   JOB_HANDLE must still name handle 31. No soft-buffer or result traffic may
   appear within 200 cycles.
2. Reset in mid-traffic. The case runs until the first LLR beat is taken and
   soft-buffer traffic is outstanding (or 500 cycles have passed), plus 0 to 15
   cycles, and then ``rst_n`` is held low for 4 to 8 cycles.
3. The whole case runs from the start and must pass.

Measurements
------------

Both targets of the requirements are measured at the top, the way the
requirements state them, and every measured point prints a ``TARGET`` line.

Iteration time
~~~~~~~~~~~~~~

The ``iteration`` suite runs with ``+measure=1``. The MAC pushes a job only
after the previous result arrived, the source offers a beat every cycle, the
sink is always ready, the read latency is exactly 200 cycles, and only AW and
W stall (20 %). The iteration monitor watches the probe of ``sx_layer_seq``
and times every iteration of every code block.

.. list-table::
   :header-rows: 1

   * - Figure
     - How it is taken
   * - Iteration time
     - Cycles from one ``iteration_start`` to the next ``iteration_start`` of
       the same code block, or to that iteration's ``iteration_decision`` for
       the last one. A start with no decision of its own (a speculative start
       after a zero syndrome) is counted as abandoned and not timed.
   * - Start-up
     - Cycles from the bank hand-over (``loaded_valid`` and ``loaded_ready``)
       to the first ``iteration_start``
   * - Read-only pass
     - Cycles from the read-only ``iteration_start`` to the decision after it
   * - Readout
     - Cycles from each check request (``check.req_valid``) to its response,
       summed over the code block

Every code block prints a ``MEASURE iteration`` line (iterations, worst and
mean cycles, circulants and target) and a ``MEASURE overhead`` line with the
three overheads. The target of a code block is 1.1 times the non-null
circulants of its own active rows plus 16, with the count taken from the
``job J cb R circulants N`` lines of ``meta.txt``. Each grid point prints one
line, ``TARGET iteration POINT MET|MISSED worst W mean M ...``, which is met
when no iteration of the point exceeds its target. Point names are
``bgB_zcZ_rateR`` for the 24 grid points and ``bgB_zcZ_rvN`` for the
retransmissions.

The ``iteration_runs`` suite also runs with ``+measure=1``. Its ``meta.txt``
names the two rv3 jobs of each case as a pair (``job N pair NAME``), which
differ only in their iteration limit. The run prints ``TARGET iteration
NAME`` with the difference of the two jobs' DECODE_CYCLES divided by the
difference of their iterations, against 1.1 times the circulants of their
active rows plus 16. A pair whose jobs did not run one at a time, or whose
circulants differ, prints its target line as missed and not measured.

Intake rate
~~~~~~~~~~~

The ``intake`` suite runs with ``+intake=1``, twice: with no backpressure and
with 20 % of W cycles refused (``+backpressure`` then applies to the W channel
alone). The MAC pushes jobs as fast as handles allow, so the packets follow
each other with no gap, the source offers a beat in every cycle, the sink is
always ready, and the read latency is exactly 200 cycles. The cases are
chosen so that the decode loop is not the bottleneck: six BG2 jobs of four
Zc 384 code blocks with E = 2 Ncb' (G 151,048 a job), noise free, with an
iteration limit of 4. The figure is the LLR count of the timed jobs over the
cycles from the first accepted beat of the first timed job to the last
accepted beat of the last, and the target is 64 LLRs a clock. The run prints
``TARGET intake LABEL`` and fails the target if the source idled at any
cycle of that window. In the ``retransmission`` case only the six rv2 jobs
are timed, which read and combine the halves that the six new-data jobs
before them wrote in the same epoch. The ``intake_boundary`` suite is timed
the same way, with 20 % of W cycles refused, on six BG1 jobs of one code
block whose G is a multiple of 64, so that every beat of its packets is
full.

The bg1 and bg2 suites also run with ``+measure=1`` in ``make
test-top-long``. They print the same ``MEASURE`` lines for information and no
``TARGET`` line.

Measured figures
~~~~~~~~~~~~~~~~

The intake rates and iteration times that ``make test-top`` measures are
given under Results in the README, and the ``TARGET`` lines that miss are
listed in ``dv/known_issues.txt``.

Negative runs
-------------

Each check of the testbench is shown to fire against the real top. A
negative run makes one fault in the testbench, and it passes only when the
run fails with the message of the check that the fault must trip. A run
whose fault never found its moment (no waiting request, for example) fails
with its own message, so it cannot pass by accident.

.. list-table::
   :header-rows: 1

   * - Run
     - Fault
     - Check that must fire
   * - ``smoke/neg_llr_hold``
     - ``s_llr_tvalid`` is forced low for one cycle while a beat waits for
       ``tready``
     - ``a_s_llr_hold``
   * - ``smoke/neg_res_hold``
     - The top's ``m_res_tvalid`` is forced low for one cycle while its beat
       waits for ``tready``
     - ``a_m_res_hold``
   * - ``smoke/neg_aw_hold``
     - The top's ``m_sb_awvalid`` is forced low for one cycle while its
       request waits for ``awready`` (60 % backpressure, so that one waits)
     - ``a_aw_hold``
   * - ``smoke/neg_apb_enable``
     - ``apb_penable`` is forced high for one cycle without ``apb_psel``
     - ``a_apb_enable_select``
   * - ``smoke/neg_watchdog``
     - ``m_sb_bvalid`` is forced low for the whole run, so no write completes
     - the cycle watchdog (20,000 cycles)
   * - ``smoke/neg_tag``
     - The MAC writes job 0's descriptor with another tag and expects the
       case's tag
     - the MAC model's tag comparison
   * - ``smoke/neg_payload``
     - The MAC streams job 0's LLRs with their signs inverted and expects
       the case's results
     - the MAC model's comparison of result beats

Self-tests
----------

``make test-bfm`` builds ``sx_bfm_tb``, which tests the models against each
other with the port checker watching.

.. list-table::
   :header-rows: 1

   * - Result lines
     - What they show
   * - ``axis_512``, ``axis_256``
     - 25 packets pass from source to sink unchanged with 30 % gaps and
       30 % backpressure
   * - ``apb_registers``
     - 242 accesses from two concurrent callers against a register model with
       0 to 3 wait states, including PSLVERR and W1C
   * - ``axi_mem_data``, ``axi_mem_reorder``, ``axi_mem_slverr``,
       ``axi_mem_latency``, ``axi_mem_backpressure``
     - Random writes (some with their data first, some with partial strobes)
       and reads with up to 16 outstanding, checked against a reference copy.
       Out-of-order and interleaved responses, SLVERR on every access to the
       faulted bursts, the latency floor and stalls on every channel must all
       be seen.
   * - ``axi_mem_flags_page``, ``axi_mem_flags_wlast``, ``axi_mem_flags_arid``
     - The memory model and the checker both flag a burst across 4 KiB, an
       early WLAST and a reused ARID
   * - ``port_chk_*``
     - 15 deliberate violations, one per property group, each caught by name

Readings of the specification
-----------------------------

Where ``doc/interface.rst`` leaves a point open, the testbench takes the
reading below.

- Reset: every listed output is sampled low at every rising edge at which
  ``rst_n`` is sampled low, including the first, so the outputs must be
  cleared without waiting for a clock edge.
- Cancelled results follow the abort message (as in the epoch protocol model
  ``dv/protocol/sx_epoch_msg.m``). A cancelled result without an abort message
  fails the run.
- Rejected and array-failed results are final when they arrive and take no
  part in commit or abort. A commit must only name an epoch that some result
  carried.
- The result trailer may be sent before the job's last write response, so the
  status table's error field must hold every error of the trailer and may hold
  more. IRQ_STATUS.SB_ERROR must be set exactly when the memory model answered
  any access with SLVERR.
- Handles restart at 0 after reset.
- Read data may interleave beats of different IDs, which "any order across
  IDs" allows.
- ``m_sb`` stays quiet while jobs are queued with CTRL.ENABLE clear.
- The epoch that holds the last jobs of a case commits without further
  traffic, because the decoder is idle between code blocks. ``+sweep_kick``
  exists for a design that needs a request, and it is off in every listed run.

Tool workarounds
----------------

Verilator 5.052 behaves as follows, and the testbench is written around it.

- A seed passed to ``$urandom`` does not reseed. Each model keeps its own
  xorshift state, seeded from ``+seed`` and a constant of the model.
- The write-back of an ``inout`` function argument bound to a module variable
  is lost in an ``always`` block, so each model steps its state by assignment.
- Two nonblocking assignments to one variable in the same time step from a
  process with timing controls keep the first. The models assign each output
  once per clocked activation, and the self-test manager changes its
  outputs on the falling edge with blocking assignments.
- A variable's declaration initializer is not applied before an ``initial``
  block of the same module reads it, so every variable is set in an
  ``initial`` block.
- The properties use no ``or``, ``within`` or ``[->N]``, which Verilator
  accepts without checking.

Open points
-----------

- ``make test-top`` forces a lane fault only in the ``abort`` suite. The
  abort, cancel and resubmission path of the MAC model also runs in ``make
  test-faults`` and in the soak runs.
- The iteration monitor matches code blocks to jobs by handle in push order.
  That holds in the measurement runs, which neither abort nor resubmit.
- The testbench collects no functional coverage itself. The cover points
  are bound into the core by ``make coverage`` (see the coverage section of
  ``doc/verification.rst``).

Gate-level simulation
---------------------

``make gls`` runs the synthesized inline top. It takes the netlist of ``make
synth UNIT=sx_ldpc_inline``, which is hierarchical (each unique module is
mapped once, so the 400 lanes share one ``sx_np_lane``), and runs three
checks, each with its own result file. The target is outside CI and needs
``FLOW_HOME`` for the ASAP7 platform.

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
     - Result file
   * - ``make gls-models``
     - ``dv/gls/sx_gls_ram_tb.sv`` in Verilator: ``sx_ram_1r1w`` and
       ``sx_ram_1rw`` built with ``SX_ASAP7_MACROS`` on the macro models,
       against a reference memory with the timing of the wrappers' flop
       version, for 20,000 random cycles
     - ``$(BUILD)/results/gls-models.txt``
   * - ``make gls-reset``
     - ``dv/gls/sx_gls_reset_tb.sv`` in Icarus on the netlist, from X
     - ``$(BUILD)/results/gls-reset.txt``
   * - ``make gls-decode``
     - ``sx_tb_top`` in Verilator on the netlist over ``dv/gls/gls_tests.txt``
     - ``$(BUILD)/results/gls-decode.txt``

``make gls`` prints every result line and closes with a pass and fail count,
taking the known issues into account as ``make test`` does. To run it on a
netlist other than the one in your build folder, name it:

.. code-block:: sh

   make synth UNIT=sx_ldpc_inline
   make gls GLS_NETLIST=path/to/netlist.v

A file ``COMMIT`` beside the netlist, if present, names the commit it came
from, and ``make gls`` prints it. ``GLS_BLOCK_WRAP`` prefixes the Verilator
builds of the blocks (described below), ``GLS_BUILD_WRAP`` the build of the
top step, ``GLS_RUN_WRAP`` the decode runs and ``GLS_RESET_WRAP`` the Icarus
compile and runs, so that you can add a lock, ``nice`` or a memory limit on a
shared machine.

Cell and macro models
~~~~~~~~~~~~~~~~~~~~~

Both simulators take the platform's RVT cell models from
``$FLOW_HOME/platforms/asap7/verilog/stdcell``, where they lie. Icarus needs
about 10 KB for every module instance and Verilator about 25 KB, which puts
1.6 million cells past the memory of a shared machine, so
``dv/gls/inline_cells.py`` first copies the primitives of each cell model into
the netlist in place of the cell. The gates and UDPs are the models' own.
Timing checks are dropped, each ``delayed_*`` signal of a timing check becomes
its pin, and the notifier input of a flop UDP is a constant X. The flops stay
UDPs for Icarus, which start X. Verilator takes no UDPs, so for its build the
flop becomes a clocked assignment, which is exact in two-state simulation. On
the flattened ``sx_crc_output`` netlist, 3,000 cycles of random inputs gave
the same outputs with the cells inlined and as modules, X included in Icarus.

Verilator copies a module's logic for every instance before it writes any C++,
so a build of the whole netlist in one step needs more memory than a shared
machine has. Its own hierarchical mode does not help, because it parses every
source file again for each block, and a lint run of the whole inlined netlist
stopped after 65 seconds at 7.8 GB under an 8 GB limit. The Verilator build is
therefore split by ``dv/gls/split_blocks.py``. Each module named in
``GLS_BLOCKS`` is written to its own source with only the modules below it,
and is verilated and compiled on its own with ``--lib-create`` into a library.
Its sub-blocks enter its build as the DPI wrappers that Verilator writes for
them, with the same name and ports as the module. This is how Verilator's
hierarchical mode builds a block, without the repeated parse. The top step
holds the modules outside every block and the testbench, and links the
libraries. Its modules are kept out of Verilator's inlining (a generated
``no_inline`` configuration), because Verilator otherwise merges the
single-instance units into one module.

The blocks are chosen so that every step stays small. The repeated modules
``sx_np_group`` (25 instances) and ``sx_store_bank`` (2) each become one
library, and so do the largest units. The shift network is one library as a
whole, because its slices are one module per position. The block rules run
``GLS_BLOCK_JOBS`` (3) at a time, and a library is kept while its source is
unchanged. Every step prints its wall time and peak memory.

The runs are zero-delay. No delays are annotated, so they check function and
reset behaviour, not timing.

The RAM macros have models of their own in ``dv/gls/``
(``fakeregfile_128x64.sv`` and ``fakeram7_64x256.sv``). Both read on the
rising clock edge, as the Liberty files time the read data from the clock.
The output holds between reads, as in the wrappers' flop version, which the
Liberty files do not describe. A write takes the register file's bit mask. A
read of the address being written returns the old data. An enable or address
that is X at the clock edge makes every word it could have written X, and a
read with either X returns X. Note that the macro version of ``sx_ram_1rw``
selects its output tile on every access, so after a write to the other tile
its read data differs from the flop version. ``make gls-models`` therefore
compares that wrapper only in the cycle after a read.

Reset from X
~~~~~~~~~~~~

Every flop and RAM word of the netlist starts X, and nothing is initialized.
``rst_n`` is held low for four cycles, the minimum that ``doc/interface.rst``
gives, with every input idle (no select, no valid, every ready of the
testbench high). The checks sample the ports on the falling edge.

.. list-table::
   :header-rows: 1

   * - Result line
     - What it checks
   * - ``in_reset``
     - Every control output is 0 in each cycle after the first reset edge
   * - ``idle``
     - Every control output is known (not X or Z) in each of 500 cycles after
       reset
   * - ``apb_read/ID``, ``apb_read/CTRL``, ``apb_read/STATUS``,
       ``apb_read/IRQ_STATUS``
     - A read completes within 64 cycles with known PRDATA and PSLVERR low,
       and ID reads 0x53580100
   * - ``apb_controls``
     - Every control output stays known during the reads

The control outputs are ``irq``, ``apb_pready``, ``apb_pslverr``,
``s_llr_tready``, ``m_res_tvalid``, ``m_sb_awvalid``, ``m_sb_wvalid``,
``m_sb_bready``, ``m_sb_arvalid`` and ``m_sb_rready``. Data buses are not
checked. The run is made twice from one compile. The second run
(``+x_payload``, result lines prefixed ``x_payload/``) drives X on every
payload input that its valid or select does not qualify, as the protocols
allow.

Decode runs
~~~~~~~~~~~

``dv/gls/gls_cases.py`` writes one case on each base graph from the
reference model (``bg1_zc36`` and ``bg2_zc36``), each with a noiseless job and
a noisy job of Zc 36 that takes several iterations. The testbench runs them
as ``make test-top`` runs its cases, with the MAC model comparing every
result beat with the model.

The gate-level build reads no RTL and only the port names of the netlist.
It defines ``SX_TB_DUT``, which leaves out the lane fault injector and the
core invariant checker, because both reach into the RTL hierarchy. It also
leaves out every ``rtl/*/*_chk.f`` and the iteration monitor, which bind to
RTL modules. The port checker (``sx_port_chk``) stays, so every handshake
rule is still checked at the ports.

The decode runs therefore check the following, and nothing more:

- The netlist, driven by the testbench's own models (not a replayed
  recording), completes every job of both cases, and every result beat,
  tag and status matches the reference model, as in ``make test-top``.
- Every handshake rule of ``sx_port_chk`` holds at the top's ports.

They do not check timing (the runs are zero-delay), internal invariants,
lane faults or iteration time. Verilator is two-state and starts every flop
and RAM word at a random value (``--x-initial unique``), so X propagation is
checked only by ``make gls-reset``. Signals between blocks pass through the
DPI wrappers of ``--lib-create``, which evaluate a block's combinational
paths when its inputs change and its flops on each clock edge, as in
Verilator's hierarchical mode.

Gate-level results
~~~~~~~~~~~~~~~~~~

The reset check was first run on two netlists of ``make synth
UNIT=sx_ldpc_inline``: b7d409a (1,620,314 cells, Yosys 31 minutes at
1.9 GB) and 90d716f (1,622,793 cells, 156,774 flops, 527 macros), which
registers the check-store address beside the macros. On both, 3 of the 10
control outputs read X before the first clock edge, every reset line passed,
and so did every ``x_payload/`` line.

.. list-table::
   :header-rows: 1

   * - Step (``make gls-reset``, netlist 90d716f)
     - Wall time
     - Peak memory
   * - Cell inlining (631,232 cell instances in the unique modules)
     - 7 s
     - 0.9 GB
   * - Icarus compile
     - 1 minute 54 seconds
     - 8.1 GB
   * - Run without and with ``+x_payload``, about 530 cycles each
     - 2 minutes 1 second and 2 minutes 7 seconds
     - 3.1 GB each

On the netlist of 920d701 the Verilator build of ``make gls-decode`` split
the netlist at ``sx_shift_slice`` in place of the whole shift network, and
the blocks below ran three at a time, each under a 12 GB limit. The times
are wall times on the shared machine, with routing jobs running beside them.

.. list-table::
   :header-rows: 1

   * - Block (``make gls-decode``, netlist 920d701)
     - Gates and flops, instances expanded
     - Verilator time and peak
     - C++ time and peak
   * - ``sx_raterec_accum``
     - 331,526
     - 2 minutes 22 seconds, 1.9 GB
     - 2 minutes 58 seconds, 0.3 GB
   * - ``sx_intake_chunks``
     - 208,703
     - 6 minutes 0 seconds, 1.2 GB
     - 9 minutes 34 seconds, 1.7 GB
   * - ``sx_harq_stage``
     - 161,859
     - 2 minutes 31 seconds, 0.9 GB
     - 1 minute 47 seconds, 0.3 GB
   * - ``sx_job_front``
     - 138,640
     - 2 minutes 0 seconds, 0.8 GB
     - 2 minutes 21 seconds, 0.4 GB
   * - ``sx_crc_output``
     - 136,305
     - 1 minute 45 seconds, 0.8 GB
     - 1 minute 33 seconds, 0.3 GB
   * - ``sx_layer_seq``
     - 129,393
     - 2 minutes 16 seconds, 0.8 GB
     - 1 minute 31 seconds, 0.4 GB
   * - ``sx_llr_store`` (without its two ``sx_store_bank``)
     - 113,252
     - 2 minutes 50 seconds, 0.8 GB
     - 2 minutes 12 seconds, 0.9 GB
   * - ``sx_np_array`` (without its 25 ``sx_np_group``)
     - 97,637
     - 3 minutes 37 seconds, 0.8 GB
     - 1 minute 21 seconds, 0.3 GB
   * - ``sx_harq_pass``
     - 97,882
     - 2 minutes 16 seconds, 0.6 GB
     - 1 minute 1 second, 0.3 GB
   * - ``sx_harq_ctx``
     - 68,577
     - 1 minute 10 seconds, 0.4 GB
     - 1 minute 7 seconds, 0.3 GB
   * - ``sx_np_group``
     - 57,367
     - 49 seconds, 0.2 GB
     - 57 seconds, 0.3 GB
   * - ``sx_store_bank``
     - 27,690
     - 50 seconds, 0.2 GB
     - 1 minute 26 seconds, 0.5 GB
   * - ``sx_shift_slice``
     - 1,795
     - 1 second, 30 MB
     - 7 seconds, 0.3 GB
   * - Top step (``sx_tb_top``)
     - 179,123
     - 1 minute 55 seconds, 1.9 GB
     - 1 minute 15 seconds, 0.7 GB

The top step followed in 3 minutes 9 seconds. Both decode runs on the
920d701 netlist then completed every job and failed the comparison with the
model, at about 150 cycles a second (two runs side by side on the shared
machine).

.. list-table::
   :header-rows: 1

   * - Case (``make gls-decode``, netlist 920d701)
     - Cycles
     - Wall time
     - First wrong output
   * - ``gls/decode/bg1_zc36``
     - 14,455
     - 1 minute 42 seconds
     - Job 0 (noiseless) beat 4, the status beat, carries 7 iterations where
       the model gives 2. Its four data beats match. Job 1 beat 1 differs in
       the decoded bits.
   * - ``gls/decode/bg2_zc36``
     - 12,139
     - 1 minute 15 seconds
     - Job 0 (noiseless) beat 1 differs in the decoded bits, and so does job
       1 beat 1.

The cause was in the netlist. Yosys's slang front end sign-extends a
one-bit select of a signed word when it is cast to a wider signed type, and
the combiner's read address of ``sx_raterec_accum`` added such a bit, so
the netlist read the wrong intake-buffer word for every odd rank word.
Verilator and Icarus zero-extend the bit, so every RTL test passed. The
rate-recovery harness of ``dv/formal/raterec/`` found the difference first.
In the present RTL the line widens the bit through a
concatenation. On the netlist of the
fixed RTL (aa88944, 1,780,632 cells, Yosys 28 minutes) the same build took
20 minutes for the blocks (two at a time, the largest Verilator step
1.9 GB and the largest C++ step 3.1 GB for ``sx_intake_chunks``) and
3 minutes 21 seconds for the top step, and both cases pass.

.. list-table::
   :header-rows: 1

   * - Case (``make gls-decode``, netlist aa88944)
     - Cycles
     - Wall time
     - Result
   * - ``gls/decode/bg1_zc36``
     - 12,669
     - 6 minutes 3 seconds
     - passes, both jobs match the model
   * - ``gls/decode/bg2_zc36``
     - 11,236
     - 4 minutes 48 seconds
     - passes, both jobs match the model

The wall times are longer than on the first netlist because the runs shared
the machine with a clean-clone CI run. On the same netlist ``make gls-reset``
passes its 14 checks (Icarus compile 2 minutes 21 seconds at 8.8 GB, each run
about 2 minutes at 3.3 GB). The macro version of the RAM
wrappers, which no RTL test of ``make test-top`` simulates, is therefore
exercised by these two cases only (see the note on ``sx_ram_1rw`` above).

The netlist of fa0d56a (``make synth UNIT=sx_ldpc_inline``, 1,782,707
cells, 167,633 flops and 527 macros) differs from aa88944 only in the load
decode of the shift network. On it ``make gls-models`` passes (no difference
in 20,000 cycles of ``sx_ram_1r1w`` and in 6,680 reads of ``sx_ram_1rw``,
12 seconds with the build), ``make gls-decode`` passes both cases (blocks in
15 minutes two at a time, at most 1.9 GB a step, the top in 7.3 minutes, the
runs 61 s and 51 s beside a CI run), and ``make gls-reset`` passes its 14
checks (compile 124 s at 8.8 GB, each run about 2 minutes at 3.3 GB).

The later gate-level runs are given in the README. ``make gls-decode``
passes on the netlists of 9e349be, 1ad0e25 and 50045a3, ``make gls-reset``
on those of 1ad0e25 and 50045a3, and ``make gls-models`` on that of 9e349be.
The RTL of 50045a3 is the present RTL.

Lookaside testbench
-------------------

The lookaside testbench (``sx_la_tb_top``) drives ``sx_ldpc_lookaside``
through its flat ports as a host driver and a DDR controller would. It reuses
the case files of the inline suites, so the expected results come from the
same reference model, and adds one file with the ring settings of each case.

.. list-table::
   :header-rows: 1

   * - Module
     - File
     - Role
   * - ``sx_la_tb_top``
     - ``dv/tb/sx_la_tb_top.sv``
     - Clock, reset, the models, the watchdog, the register checks, the reset
       passes, the forced lane fault, the intake measurement and the closing
       line
   * - ``sx_la_host_model``
     - ``dv/tb/sx_la_host_model.sv``
     - Host driver and host memory. It loads a case, places the LLR packets
       and result buffers, writes descriptors and RING_HEAD, takes completion
       entries, compares every result buffer and entry, and watches the
       order of the host traffic.
   * - ``sx_tb_case_pkg``
     - ``dv/tb/sx_tb_case_pkg.sv``
     - Readers of the case files, shared with the inline MAC model, and the
       comparisons both models make: the result beat mask and the status
       words against a trailer
   * - ``sx_axi_mem_bfm``
     - ``dv/tb/sx_axi_mem_bfm.sv``
     - Two instances: the soft buffer, as in the inline testbench, and the
       host memory inside the host model, built with ``ID_REUSE`` set
   * - ``sx_la_host_chk``
     - ``dv/tb/sx_la_host_chk.sv``
     - Concurrent assertions on ``m_host``, bound by
       ``dv/tb/sx_la_chk_bind.sv``
   * - ``sx_port_chk``
     - ``dv/tb/sx_port_chk.sv``
     - The inline port checker, bound to the lookaside top with the stream
       ports idle and ``SPEC_RULES = 0``
   * - ``gen_la_cases.py``
     - ``dv/tb/gen_la_cases.py``
     - Case generator. It imports ``dv/model/gen_cases.py`` and writes the
       inline cases with the lookaside settings, and the ring and host error
       cases of its own.

Run ``make test-lookaside-top``. It builds the testbench in
``$(BUILD)/la_tb`` and runs ``dv/tb/lookaside_tests.txt`` through
``dv/tb/run_cases.py``, two runs at a time (``LA_TB_JOBS``, which defaults to
``TB_JOBS``). The results are in ``$(BUILD)/results/test-lookaside-top.txt``.
The plusargs are those of ``sx_tb_top`` except ``+measure`` and
``+sweep_kick``. ``+break`` takes ``host_aw_drop`` or ``result_data`` (see
below), and ``+junk=0`` writes zeros instead of random values into the
ignored descriptor fields. ``+ring_log2=N`` and ``+cpl_log2=N`` replace the
ring sizes of every case of the run, ``+status_every=N`` prints STATUS
and RING_TAIL every N cycles, and ``+reset_at`` places the reset of the reset
passes (see below).

Host memory
~~~~~~~~~~~

The host memory holds four regions, and any beat read or written outside
them, or written into a read-only region, fails the run.

.. list-table::
   :header-rows: 1

   * - Region
     - Base
     - Access
   * - descriptor ring
     - 0x01_0000_0F00
     - read
   * - completion ring
     - 0x01_0010_0F80
     - write
   * - LLR packets
     - 0x02_0000_0000
     - read
   * - result buffers
     - 0x03_0000_0000
     - write

Both ring bases sit four entries below a 4 KiB boundary, so every ring of
more than four entries is split by the block at that boundary. Each LLR
packet starts a random number of beats after the previous one, and every
other result buffer starts in the upper half of a 64-byte beat. The bytes
ignored by the block (the reserved descriptor bytes, address bits 63:40 and
the low address bits) hold random values.

The memory returns the reads of one ID in issue order and never interleaves
them, which is the AXI rule that lets the host port use ID 0 for every
transfer. Reads of different IDs are still reordered on the soft-buffer port.
For the host port the model is built with ``ID_REUSE`` set, so an ID may have
several reads outstanding. SLVERR can be placed on one 64-byte beat (a read
beat answers SLVERR, and a write burst that contains the beat answers SLVERR
and does not store it), and ``set_fixed_latency`` removes the latency jitter
and the R gaps.

Host model
~~~~~~~~~~

After reset the host writes the case's registers, the ring registers,
IRQ_ENABLE with COMPLETION set, and CTRL.ENABLE. It then writes descriptors
into the ring as far as RING_TAIL allows, a random number at a time, and
advances RING_HEAD. It polls CPL_HEAD, takes every new entry in order and
writes CPL_TAIL.

A result entry names the job of the next ring entry. Its tag must match, it
must equal the expected trailer with the truncation and write-error flags,
the tag and kind 1 in word 7, and the result buffer must hold the expected
packet beat for beat up to floor(size / 32) beats. The handle and epoch
fields are masked as in the inline comparison, and the handle is checked
against the job's queue position. No byte around the written beats may
change. A decoded result waits for the commit entry of its epoch. Other
outcomes are final at once.

An abort entry fails the run unless the run forces a lane fault. With a lane
fault, decoded results are compared only at their commit. On an abort entry
the host checks its reserved bits and that every ring entry cancelled by an
earlier abort has had its result entry, drops the waiting results of the aborted
epochs (a waiting result of any other epoch fails the run), stops writing
descriptors and expects every ring entry written so far without a result to
come back cancelled (outcome 2, with C, the iteration count, CB_OK and TB_OK
zero). It then reads JOB_STATUS of each dropped job (STATE 5, aborted),
STATUS (ABORT_PENDING set) and SWEEP_COUNT (a failing sweep counted), waits
until RING_TAIL reaches RING_HEAD, writes CTRL.ABORT_ACK, checks that
ABORT_PENDING clears, and writes the dropped and cancelled jobs again in
their original order ahead of the jobs not yet written. While it waits for
RING_TAIL it goes on taking completion entries every 16 cycles, as the
interface asks of a host, and a second abort entry before ABORT_ACK fails the
run. With ``+abort_race=N`` it first writes up to N more descriptors, at
most ``+race_gap`` cycles apart, taking entries in the gaps. These are queued
before the acknowledge, so they must come back cancelled, and they are
written again with the others. ``+push_limit=N`` limits the descriptors
written before the first abort entry, as the case file's ``push_limit``
does. The first decoded
result after the abort must run in the epoch after the newest aborted one.

At the end the testbench reads FAILED_GROUPS and STATUS.MODE and compares
them with ``+expect_failed`` and ``+expect_mode``, and counts the abort
entries against ``+expect_aborts``.

Two settings of ``lookaside.txt`` hold the result side back. With
``cpl_hold_until I`` the host takes no completion entry until the packet of
ring entry I has passed into the core, as the bench sees it at the core's LLR
input. The run fails as a hang if that takes more than ``cpl_hold_limit``
cycles (50,000 by default), and it fails unless the completion ring is full
when the packet has passed and ring entry I comes back cancelled or
rejected. With ``cpl_pause N`` the host takes no entry for N cycles after the
first ABORT_ACK, or until 4,000 cycles after the first failing sweep that it
sees by polling SWEEP_COUNT every 32 cycles. At that sweep it counts the jobs
cancelled by the first abort whose result entries have not been written, and
how many of those have been written to their result buffers.
Because at most eight packets wait for their entries outside the core, a
count of nine or more shows a cancelled result still in the core when the
sweep failed, and ``expect_window 1`` fails the run with a smaller count.

A case whose ``lookaside.txt`` holds ``step`` lines is scripted. The host then
writes no descriptor and no CTRL.ENABLE on its own, and runs the steps in
order while it takes completion entries as usual:

.. list-table::
   :header-rows: 1

   * - Step
     - Action
   * - ``push N``
     - Write the next N descriptors and advance RING_HEAD over them.
   * - ``queued``
     - Wait until RING_TAIL reaches RING_HEAD.
   * - ``state I S``
     - Poll JOB_STATUS of ring entry I until its STATE reads S or more.
   * - ``final I``
     - Wait until the host has taken the entry that makes ring entry I final
       (its commit for a decoded job).
   * - ``enable V``
     - Write CTRL.ENABLE = V. While it is clear, a result entry of a ring
       entry written since it was cleared fails the run.
   * - ``quiet N``
     - Keep CTRL.ENABLE clear for N cycles. STATUS.OUTSTANDING must read
       the number of ring entries written since it was cleared, polled every
       32 cycles. At the end each of them must read QUEUED, CPL_HEAD must not
       have moved, and IRQ_STATUS.REJECT must be clear.
   * - ``epoch_jobs I N``
     - Once ring entry I reads RUNNING, write EPOCH_JOBS = N. The jobs seen
       started before the write and after it bound the jobs of the open
       epoch. At the end that epoch must hold the first ring entries within
       these bounds, and every later epoch, in ring order, at most N jobs.
   * - ``limit I``
     - Once ring entry I reads RUNNING, STATUS.UNCOMMITTED must read 4.
   * - ``uncommitted I J``
     - Once ring entry I reads RUNNING, ring entry J must read RUNNING or
       DONE.
   * - ``later I J``
     - At the end, ring entry J must have run in a later epoch than ring
       entry I, by the epochs of their result entries.

The ``limit`` and ``uncommitted`` steps check that the case reached the state
that it needs, and the run fails when it did not.

Lane faults are forced by the injector of the inline fault tests
(``dv/tb/sx_fault_inject.sv``, described in ``doc/verification_faults.rst``)
with the same ``+faultN`` plusargs and expectations. The lookaside runs
trigger a fault at the first LLR beat read (``llr,1``) or later. A fault
forced from the start would let an idle-time sweep find it before any job
has started, which repairs the group with no abort. The injector's own
closing check reads the repair map inside the core, and the testbench also
reads FAILED_GROUPS and STATUS.MODE over APB. After each ABORT_ACK the host
reads STATUS and FAILED_GROUPS, which the cover point
``c_lane_fail_after_spare`` uses. On an abort entry the host also marks the
aborted epochs, and a later commit entry that names one, or a later decoded
result entry of one, fails the run.

A rejected job's entry is checked like any other result entry against the
model's trailer (outcome 1, the reject code, no payload, with the epoch
masked because it carries the open epoch for information only). The host
also notes the first write into each result buffer. A rejected result whose
buffer is written before its packet has been read whole has left the core
while the packet was still read, and its entry must then wait until the
packet has passed into the core. The run fails unless at least
``expect_reject_waits`` rejected results did so.

The host model also checks the traffic: descriptors are read in ring order
and never past RING_HEAD, LLR packets are read in queue order, each burst
continuing its packet, the packet of every queued job is read whole, also
after a read error, and every completion entry goes to the next slot and
never into a full ring. It pairs each write burst with its address, in
order, and a result entry whose address or data appears before the last LLR
beat of its job's packet has returned fails the run. The closing checks read RING_TAIL, CPL_HEAD, STATUS
and IRQ_STATUS, including ABORT, DESC_ERROR and COMPLETION, and after a
descriptor error JOB_HANDLE, which must name the job before the failing
descriptor. They then read JOB_STATUS of the last ring entry of every handle.
The state must be the one its entries gave (committed, aborted, cancelled or
rejected), bit 21 must be set exactly for a decoded job whose packet met a
read error, and for a committed or rejected job the fields must agree with
its completion entry as in the inline check. In the LLR error cases the host reads JOB_STATUS word 0 of each
job after taking its result entry. A decoded job whose packet met a read
error must show the LLR read error (bit 21) and the short packet (bit 16),
and no other job may show bit 21.

A run ends only once every expected job is released, and the closing checks
then require that every ring entry the block queued reached a final state
(committed, aborted, cancelled or rejected, or any final state for an
array-failed job or a lost entry), that every released job had its final
result compared with the model once, unless its entry was lost to a write
error, that STATUS shows no handle in use, no full queue, no uncommitted
epoch and no abort awaiting its acknowledge, and that JOB_STATUS of every
handle reads a final state, or free for a handle never pushed. The testbench
then waits 2,000 cycles and fails the run if either memory has a transfer
outstanding, if the block issued any request on ``m_host`` or ``m_sb`` in
that window, or if RING_TAIL or CPL_HEAD moved.

Suites
~~~~~~

.. list-table::
   :header-rows: 1

   * - Suite
     - Cases
   * - ``smoke``, ``bg1``, ``bg2``, ``harq_errors``
     - The inline cases, with every LLR packet exactly max(1, ceil(G / 64))
       beats long, as the block reads it. The length checks of the
       ``packet_length`` cases do not apply and are dropped.
   * - ``rings``
     - ``ring_wrap`` (rings of four entries, 24 jobs), ``ring_full`` (40 jobs
       with CTRL.ENABLE clear until 32 are queued and the ring of four is
       full), ``completion_full`` (a completion ring of two entries that the
       host drains when full and 3,000 cycles late, or when not full after
       12,000 cycles, so that the last entry is taken too), ``ring_single``
       (rings of one entry), ``ring_largest`` (rings of 1,024 entries) and
       ``result_small`` (buffers of the exact size, one byte short, two beats
       short, one beat, 16 bytes, and 100 bytes spare)
   * - ``host_errors``
     - ``desc_error`` (SLVERR on descriptor 3 of 6), ``llr_error`` (SLVERR on
       beat 5 of job 1 and on the last beat of job 3), ``llr_error_first``
       (SLVERR on beat 0 of job 0 and beat 1 of job 2), ``sb_read_error``
       (SLVERR on a soft-buffer read of burst 4 of code block 1 of a
       retransmission), ``result_error`` (SLVERR on result beat 2 of job 1)
       and ``completion_error`` (SLVERR on completion slots 2 and 3, which
       share a 64-byte beat)
   * - ``intake``
     - The inline intake cases
   * - ``lane_fault``, ``lane_fault_retx``, ``fault_zc192``,
       ``fault_array_failed``
     - The jobs of the inline fault cases ``zc384``, ``harq_chain``,
       ``zc192`` and ``array_failed``, for lane faults given by the plusargs
   * - ``reject_wait``
     - ``reject_wait``: a decoded job (BG2, Zc 36), a job rejected for QM
       with a packet of 3,000 beats and SLVERR on its last beat, a job
       rejected for G_MULTIPLE with a packet of 10 beats, a retransmission
       on the first job's slot at Zc 40 rejected for HARQ_MISMATCH with a
       packet of 3,000 beats, and a decoded job. All three rejected results
       must leave the core while their packets are read
       (``expect_reject_waits`` 3).
   * - ``lane_fault_cancel``
     - ``cancel_reuse``: 36 jobs (BG2, Zc 36, one code block, G = 32,000,
       500 beats), EPOCH_JOBS 1, of which the host writes only the first 16
       until the abort. Each of the first 16 has SLVERR on the last beat of
       its packet.
   * - ``abort_reuse``
     - ``abort_reuse``: 32 jobs (BG2, Zc 36), EPOCH_JOBS 1, of which the host
       writes the first eight until the abort. Jobs 1 to 7 have packets of
       1,500 beats, the 24 later jobs short ones. After ABORT_ACK the eight
       are written again and then the 24, so ring entries 34 to 39 fall on
       the handles of cancelled ring entries 2 to 7.
   * - ``abort_cpl_full``
     - ``abort_cpl_full``: 60 short jobs written into a ring of 64 entries,
       so up to 28 wait for handles, with a completion ring of two entries
       that the host drains only when it is full and 400 cycles late, or
       when not full after 1,600 cycles. The abort entry must be taken from a full ring
       (``expect_full_abort``), and entries must be taken while ABORT_ACK
       waits for RING_TAIL (``expect_wait_entries``).
   * - ``abort_held``, ``reject_held``, ``abort_twice``
     - The inline cases of the same names (``doc/verification.rst``). In
       ``abort_held`` the host writes the 12 jobs until the abort and takes
       no completion entry until the packet of job 11 has passed into the
       core (``cpl_hold_until 11``), and in ``reject_held`` none until the
       packet of the long rejected job has (``cpl_hold_until 13``), both with
       a completion ring of two entries. In ``abort_twice`` the host writes
       the 20 jobs until the first abort, takes no entry for up to 20,000
       cycles after ABORT_ACK (``cpl_pause``, ``expect_window 1``), and the
       second lane fault is forced 300 cycles after the first LLR beat of the
       resubmitted job 0 is read.
   * - ``enable_reject``
     - A rejected job and a valid one (BG2, A 300, G 1,200, Qm 2) written
       with CTRL.ENABLE clear and held for 3,000 cycles, for codes 1 (Qm 3),
       2 (Nl 0), 3 (G 1,201), 8 (A 0) and 9 (G 0). In ``harq_mismatch`` a
       job is decoded and committed first, and the held jobs are a
       retransmission on its slot at another Zc, rejected for HARQ_MISMATCH,
       and a valid job.
   * - ``epoch_close``
     - ``limit``: a slow BG1 job (A 8,000, G 30,000, 12 iterations, LLRs
       that never decode) and two small ones, each written once the one
       before reads RUNNING, then two more written with CTRL.ENABLE clear.
       The fourth starts at the limit of four uncommitted epochs, so the
       fifth must run in a later epoch. ``head_wait``: the slow job A, then
       a small job C and an rv 2 retransmission B of A written with
       CTRL.ENABLE clear, so B must run in a later epoch than C.
       ``lowered``: 12 small jobs written with CTRL.ENABLE clear, and
       EPOCH_JOBS lowered from 8 to 2 once the fourth reads RUNNING.
   * - ``proto_race``, ``short_jobs``
     - The inline fault cases of the same names, for descriptors written
       between the abort entry and ABORT_ACK
   * - ``shortN``
     - One case of ``dv/tb/gen_soak_cases.py --suite shortN --lookaside``
       with 14 random jobs drawn from seed N, 8 of them at lifting sizes
       drawn from both base graphs, C of 1 or 2, one soft-buffer read
       fault, EPOCH_JOBS 1 to 4, a descriptor ring of 2 to 32 entries and a
       completion ring of 2 to 16

The expected results of the host error cases come from the model run on what
the block is specified to pass on: a failing LLR beat ends the packet as
zeros, and no job from a failing descriptor on is queued. A completion entry
whose write failed is not in memory. The host model then takes the next
result entry by its tag, counts the jobs it skipped as completed, lets a
later commit release older waiting epochs, and accepts the write-error flag
once on a later result entry. It does not require the flag, because the
entry written next after the failed entry's response cannot be told from the
host side.

In ``lane_fault_cancel`` the lane fault fails the first sweep, which aborts
the epochs of the started jobs. With one job an epoch and at most four
uncommitted epochs, at most four jobs have started, so at least 12 are
cancelled. Their packets are longer than the block's 256-beat LLR buffer, so
each cancelled result leaves the core while its packet is still read, and
more than eight entries wait at once. The host resubmits the 16 jobs after
ABORT_ACK and then writes the other 20, so that ring entry j + 32 falls on
the handle of cancelled ring entry j while its packet is still read. A
RING_TAIL watch, read every 8 cycles, gives an upper bound on the cycle each
ring entry was queued. The run fails unless at least 8 cancelled entries are
written within 64 cycles of their packet's last beat (``expect_waits``). A
new descriptor into such a handle must be queued only after the old packet,
which has a read error, has passed into the core, and at least one must have
been written before then and waited (``expect_handle_waits``). The new job's
JOB_STATUS is read when its result entry is taken and again at the end, and
bit 21 must be clear.

Besides the suites above, ``dv/tb/lookaside_tests.txt`` runs the ``rings``
suite with 60 % stalls and a read latency of 50 (``stress``), the ``smoke``
suite with a latency of one cycle (``fast``), the reset passes on the first
case of ``smoke``, ``rings`` and ``host_errors``, the reset passes cut at
points of the host writes (``reset_*``, below), a stuck bit on lane 9 of
group 5 from the first LLR beat on (``lane_fault/spare``, which the first
sweep finds and the spare replaces), the first case of ``lane_fault_cancel``
with the same fault, the repair modes on the inline fault cases' jobs
(``fault_zc192/half_high`` with groups 2 and 10 failing, so half width on
the high groups, ``fault_zc192/half_low_after_spare`` with group 15 taking
the spare and group 20 failing once the host holds the first decoded result
after the resubmission, so half width on the low groups after a second
rollback, and ``fault_array_failed/array_failed`` with groups 3, 12 and 20),
``reject_wait/wait``, and two negative runs. In
``neg_aw_hold`` the testbench drops ``m_host_awvalid`` for one cycle, which
``a_host_aw_hold`` must catch, and in ``neg_result_data`` it changes one bit
of the first result buffer in host memory, which the comparison must catch.

With ``+reset_test=1`` the run has three passes. The first checks the
register rules of the variant (refused job registers, read-only RING_TAIL
and CPL_HEAD, LOG2 stored as at most 10, CPL_TAIL kept to LOG2 + 1 bits) and
that no host or soft-buffer traffic starts. The second is cut by reset once
LLRs are read and both memories have transfers outstanding. The third runs
the whole case. Every pass begins with an APB read in the block's first
cycle, with the readies of both memories high. The host then reads every
register of ``doc/registers.csv`` and all 256 status words, which must hold
their reset values (the job registers complete with PSLVERR), with ``irq``
low and no request on either port. In these runs every host burst must lie
in regions that the host gave for its direction, checked at its address
handshake, so that a burst cut by reset before its data is checked too.

``+reset_at=KIND,COUNT,DELAY`` cuts the second pass at a point of the host
write traffic instead, and implies ``+reset_test=1``. The testbench judges
each cycle at the falling clock edge, where the handshakes of the next rising
edge are settled, and finds the COUNT-th event of KIND. DELAY cycles later it
lowers the models' reset at once. The memories and the host then enter reset
at the next rising edge and drop what that edge transfers, while the block
still takes it and is held in reset from the edge after. The run fails when
the case ends before the event or when the point no longer holds at the
reset.

.. list-table::
   :header-rows: 1

   * - KIND
     - Event
     - The point holds when, at the block's last edge
   * - ``cpl_aw``
     - AW of a completion entry taken while its W beat is not
     - its W beat is not taken
   * - ``cpl_w``
     - W beat of a completion entry taken after its AW
     - its B response is not taken
   * - ``cpl_b``
     - B response of a completion entry taken
     - always
   * - ``result_w``
     - W beat of a result burst taken after its AW, with beats to come
     - its last W beat is not taken
   * - ``result_wlast``
     - last W beat of a result burst taken after its AW
     - its B response is not taken
   * - ``result_b``
     - B response of a result burst taken
     - always

The ``reset_*`` runs of ``dv/tb/lookaside_tests.txt`` place the reset as
follows, as their logs show.

.. list-table::
   :header-rows: 1

   * - Run
     - Case
     - ``+reset_at``
     - Host write in flight at the reset
   * - ``reset_cpl_aw``
     - ``smoke/bg2_zc36``
     - ``cpl_aw,1,0``
     - the first completion entry whose W beat lagged its AW (host write
       burst 3), AW taken, no W beat
   * - ``reset_cpl_aw``
     - ``rings/completion_full``
     - ``cpl_aw,3,0``
     - a completion entry with AW taken and no W beat, after 8 entries
       taken from a ring of two
   * - ``reset_cpl_w``
     - ``smoke/bg2_zc36``
     - ``cpl_w,1,0``
     - the first completion entry, W beat taken, no B
   * - ``reset_cpl_w_late``
     - ``smoke/bg2_zc36``
     - ``cpl_w,2,8``
     - the second completion entry, 8 cycles after its W beat, no B
   * - ``reset_cpl_commit``
     - ``smoke/bg2_zc36``
     - ``cpl_w,5,0``
     - the commit entry, W beat taken, no B
   * - ``reset_cpl_b``, ``reset_cpl_b1`` to ``reset_cpl_b3``
     - ``smoke/bg2_zc36``
     - ``cpl_b,1,0`` to ``cpl_b,1,3``
     - the first completion entry, 0 to 3 cycles after its B was taken
       (``irq`` is high in the block's last cycle from a delay of 2)
   * - ``reset_result_w``
     - ``bg2/back_to_back``
     - ``result_w,1,0``
     - a result burst of 2 beats, 1 W beat taken
   * - ``reset_result_wlast``
     - ``smoke/bg2_zc36``
     - ``result_wlast,1,0``
     - a result burst of 2 beats, both W beats taken, no B
   * - ``reset_result_b``
     - ``smoke/bg2_zc36``
     - ``result_b,1,0``
     - a result burst whose B was taken, before its completion entry

No run resets the block with an abort entry in flight, and the resets come at
the first to fifth completion entry of a case, never deep into a long run.

The intake runs (``+intake=1``) set the host memory to exactly 200 cycles of
latency with no stalls and no R gaps and stall only the soft-buffer W channel
(0 % and 20 %). As in the inline testbench, they time the intake jobs from
their first to their last LLR beat taken at the core's LLR input, which the
LLR reader drives in place of ``s_llr``, and count the cycles in that window
in which the reader offered no beat. The same LLRs' span on the host R
channel is reported beside it. The host writes every descriptor of the case
and waits until all jobs are queued before it sets CTRL.ENABLE, so the jobs
start back to back as the inline MAC pushes them. With CTRL.ENABLE set from
the start, the block reads eight descriptors ahead and then one at a time,
each at the host read latency, so the core finds its queue empty after the
ninth job and closes the epoch, and the first retransmission of the next
epoch waits at the head of the queue for the commit of its first
transmission. A run whose jobs were queued before CTRL.ENABLE was set and
span several epochs reports its intake as not measured as stated. ``+enable_when_queued=0`` sets CTRL.ENABLE from the
start, which ``make test-lookaside-top-long`` runs.

Of the ``bg1``, ``bg2`` and ``harq_errors`` suites, ``make
test-lookaside-top`` runs only the first case (``back_to_back`` and
``harq_mismatch``), to keep the target near six minutes.
``make test-lookaside-top-long`` runs all 23 cases of these suites, outside
CI, from ``dv/tb/lookaside_long_tests.txt``, and again the ``smoke``,
``bg2`` and ``bg1`` suites with small rings (two entries each, eight and
four, and 16 and eight), the intake cases with CTRL.ENABLE set from the
start, and a lane fault forced 300 cycles after the first commit of the
``harq_chain`` jobs.

Lookaside results
~~~~~~~~~~~~~~~~~

On a machine at a load average of 25 to 80 the build took 12 minutes, and
with the build kept ``make test-lookaside-top`` took 3 minutes 32 seconds
to 4 minutes 38 seconds for its 35 runs on two workers at a load average of
20 to 30, case generation included. With ``lane_fault_cancel`` added, the
build with a warm object cache and the 36 runs on four workers took 3
minutes 5 seconds. The target's time on an idle machine, build included, has not been
measured, so the budget of about six minutes is not shown to hold. Every
functional run passed, the two negative runs failed as intended, and the
four intake points failed. The table gives the figures of the CI run of
0d2ece6, whose RTL is the present RTL.

.. list-table:: Intake rate at the core's LLR input (``make test-lookaside-top``)
   :header-rows: 1

   * - Case
     - Soft-buffer W stalls
     - LLRs a clock
     - Reader idle cycles
     - Target
   * - ``intake/new_data``
     - 0 %
     - 63.92
     - not recorded
     - 64
   * - ``intake/new_data``
     - 20 %
     - 63.94
     - not recorded
     - 64
   * - ``intake/retransmission``
     - 0 %
     - 63.98
     - not recorded
     - 64
   * - ``intake/retransmission``
     - 20 %
     - 63.98
     - not recorded
     - 64

Every point misses the target and is listed in ``dv/known_issues.txt``. The
retransmission case reaches the inline top's 63.98, the limit of a stream
whose G is not a multiple of 64, and new data is within 0.06 of it. The
reader's idle cycles were not recorded in these runs, so the shortfall of
new data is not broken down. With CTRL.ENABLE set from the start
(``make test-lookaside-top-long``, ``intake/stream``), the block read
descriptors 0 to 7 in two bursts at cycle 61 and descriptors 8 to 11 one at
a time from cycle 279, 15 cycles apart. Jobs 0 to 8 ran in epoch 0 although
EPOCH_JOBS is 12, because the core found its queue empty after job 8, and
job 9, the rv 2 retransmission on slot 3, ran in epoch 1 and reached the
core only after epoch 0 committed. Epoch 0 drained at about cycle 22,700
while the sweep started after SWEEP_FORCE busy cycles still ran, so the
commit waited for the idle sweep that followed it (cycle 43,463), and the
six retransmissions took 35,850 cycles (25.28). New data runs in one epoch
and reaches 63.92, the reader offering no beat in 12 cycles of job 0's
packet.

The lane-fault and rejected-entry figures below come from ``make
test-lookaside-top`` on the build with the shared injector, at a load
average of about 25. Its 40 runs took 640 s of CPU time on four workers,
and every functional run passed. ``fault_zc192/half_low_after_spare`` was
then run again alone with a result-bit fault in place of a shifter-output
fault for group 20, as the test list gives it, because the shifter fault
had turned the cover points off.
In ``lane_fault/spare`` the fault was forced at cycle 547, a sweep failed,
and the abort entry at cycle 7,287 named epochs 0 to 2. The five decoded
results were dropped, JOB_STATUS showed them aborted, job 5 came back
cancelled, and after ABORT_ACK all six jobs decoded to the expected results
with group 5 in FAILED_GROUPS and the array at full width.

In ``lane_fault_cancel/reuse`` the fault was forced at cycle 532 and the
abort entry at cycle 5,763 named epochs 0 to 3, one started job each. The
host wrote ABORT_ACK at cycle 5,800, and ring entries 4 to 15 came back
cancelled, the last entry written at cycle 13,286. Every cancelled entry was
written 4 cycles after its packet's last beat entered the core, so all 12
waited for their packets. Ring entries 37 onwards took the handles of
cancelled ring entries while the old packets, each with a read error on its
last beat, were still read. None of the new jobs showed the LLR read error
in JOB_STATUS or in its entry, and all 36 jobs decoded to the expected
results with group 5 in FAILED_GROUPS. The run took 103 s of CPU time.

In ``fault_zc192/half_high`` groups 2 and 10 were forced at cycles 534 and
535. Two sweeps failed, each aborting the started epochs (0 to 1 at cycle
4,655 and 2 to 3 at cycle 12,187, with job 4 cancelled each time), and the
five jobs then decoded to the expected results at half width with
FAILED_GROUPS 0x404 (19.6 s of CPU time).

In ``fault_zc192/half_low_after_spare`` group 15 was forced at cycle 503 and
the abort entry at cycle 9,662 named epochs 0 and 1. After ABORT_ACK the host
read FAILED_GROUPS 0x8000 at full width. Group 20 was forced at cycle 10,911,
in the cycle the host took the first decoded result after the resubmission
(job 0, epoch 2). Epochs 2 and 3 were aborted at cycle 20,952, job 4 came
back cancelled both times, and epochs 4 to 6 committed with every job
decoding to the expected results, with FAILED_GROUPS 0x108000 and the array
at half width (28.9 s of CPU time in the run alone).

In ``fault_array_failed/array_failed`` groups 3, 20 and 12 were forced at
cycles 521 to 523. Three sweeps failed, with aborts of epochs 0 to 2, 3 to 5
and 6 to 8, and after the third repair the array failed and all five
resubmitted jobs completed with outcome 3 and the array-failed flag, with
FAILED_GROUPS 0x101008 (12.1 s of CPU time).

In ``reject_wait/wait`` the three rejected results were written to their
result buffers from cycles 1,061, 1,062 and 1,063, right after the first
job started. Their packets were read whole at cycles 4,342, 4,353 and 8,144,
and their entries were written at cycles 4,362, 4,372 and 8,165, 4 cycles
after each packet had passed into the core, between the entries of the
decoded jobs around them. The read error on the last beat of the first long
packet set neither the short-packet flag nor JOB_STATUS bit 21 (9.2 s of CPU
time).

In ``lane_fault_retx/retx_fault`` (``make test-lookaside-top-long``) the
fault was forced 300 cycles after the first commit, epoch 1 was aborted with
the retransmission it held, the three queued jobs came back cancelled, and
after ABORT_ACK the four jobs decoded to the expected results with group 6
in FAILED_GROUPS. On 0d2ece6, whose RTL is the present RTL, ``make
test-lookaside-top-long TB_JOBS=3`` took 6 minutes 21 seconds for its 56 runs
with the build kept, at a load average of 15 to 19. Every functional run
passed, and both ``intake/stream`` points failed as listed.

After the host model was changed to take entries while it waits for
RING_TAIL, and the closing checks were added, ``make test-lookaside-top``
ran its 55 runs and four target lines on two workers in 22 minutes 30
seconds at a load average of about 40, case generation included and the build
kept. The build itself took 12 to 20 minutes on two or three cores at that
load. 52 lines passed. Every run that passed before still passed, and the
two negative runs failed as intended. The four intake points failed as
before, and ``abort_reuse`` failed (below). The first ``abort_cpl_full``
case, with 40 jobs, failed its own expectation, because the abort freed
enough handles for all 40 descriptors before the host saw the abort entry.
The case writes 60 jobs. With it the target ran again in 14 minutes 18
seconds on two workers at a load average of about 20: 53 lines passed, and
only the four intake points and ``abort_reuse`` failed, all five listed in
``dv/known_issues.txt``. The 54 runs took 1,609 s of wall time between them.

In ``abort_cpl_full/full`` (60 jobs, 109 s) epochs 0 to 3 aborted, the
abort entry was taken from a full completion ring at cycle 6,491, the host
took 27 entries before RING_TAIL reached RING_HEAD, wrote ABORT_ACK at cycle
6,893, and after 53 cancelled results all 60 jobs
decoded to the model's results with group 8 on the spare.

The tap, bank and slot faults all ended at full width with the faulted group
on the spare (FAILED_GROUPS 0x800 for group 11, 0x200 for group 9), one
abort each (epochs 0 to 2, or 0 to 1 at Zc 192) and every job decoding to the
model's result, in 44 to 55 s each. In ``proto_race/abort_ack_race`` epoch 1
aborted at cycle 16,138, the host wrote job 2 before ABORT_ACK, and it came
back cancelled and decoded after its resubmission. In
``short_jobs/abort_ack_race_random`` epochs 4 and 5 aborted at cycle 28,093,
the host wrote five jobs before ABORT_ACK, took five entries while it
waited, and all five came back cancelled.

In ``abort_reuse/reuse`` epochs 0 to 3 aborted at cycle 6,901 and ring
entries 4 to 7 were cancelled. Ring entries 36 to 39, written at cycles
7,039 to 7,098, were queued into handles 4 to 7 by cycles 8,290, 8,474, 10,382
and 12,284, while the packets of the cancelled jobs in those handles passed
into the core only at cycles 8,797, 10,674, 12,555 and 14,421. The run fails
on that. All 32 jobs decoded to the model's results, and the status entries
of handles 4 to 7 showed the new jobs at the end. The interface keeps a
handle in use until the LLR intake has taken its job's whole packet, and
with that rule ``abort_reuse`` passes in ``make test`` (the CI run of the
README), where ``lane_fault_cancel/reuse`` expects the same wait.

The held result side was run on both tops, two or three runs at a time beside
other builds at a load average of 20 to 30. In ``reject_held/held_drain``
(``make test-top``, 9 to 33 s) the stream was held from cycle 46, and the
packet of 1,500 beats of the last rejected job was taken whole at cycle 2,441,
with 13 rejected packets ending in the hold. In ``reject_held/drain`` (``make
test-lookaside-top``, 12 to 27 s) that packet passed into the core at cycle
2,747 with both completion entries untaken. In ``abort_held/held_drain``
(``make test-top-long``, 38 to 109 s) a failing sweep was seen at cycle 3,145,
and the 11 cancelled packets were taken whole by cycle 7,004 while the
stream was held from cycle 46 to 7,019. In ``abort_held/drain`` (``make
test-lookaside-top-long``, 77 to 152 s) the packet of job 11 passed into
the core at cycle 7,268 with both completion entries untaken, and the host
then took the abort entry of epoch 0 at cycle 7,271. Every job of these runs then decoded to the
model's result. ``abort_twice/window`` (``make test-lookaside-top-long``, 89
to 164 s) is described under the progress of the lookaside rings in
``doc/verification.rst``, and the inline ``abort_twice/second_abort`` fails
as listed in ``dv/known_issues.txt`` (56 s of CPU time).

The three short soak runs took 48, 80 and 67 s in the first run and 31, 53
and 58 s in the second, so side by side on the target's four workers they add
about a minute of wall time to ``make test``. ``short2201/spare`` aborted
epoch 0 and cancelled ten jobs, ``short2202/half_high`` aborted twice and
ended at half width with FAILED_GROUPS 0x802, and ``short2203/retx`` aborted
epoch 4 after the second commit and cancelled nine jobs. All 14 jobs of each
decoded to the model's results.

The lookaside top runs the repair through the spare, half width on both
halves and the array-failed state with faults on the node-processor result,
the shifter output, a shifter tap at each stage, the three bank nets and a
check-state slot select, and runs the abort-acknowledge race. A RING_HEAD
more than the ring size ahead, a ring resized while not empty, and DECERR
responses are not tested.
The ``SPEC_RULES`` parameter of ``sx_port_chk`` turns off the burst-form
checks of ``m_sb`` together with the inline APB timing rule, so the form of
soft-buffer bursts is not checked in this testbench.

