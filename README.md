# Sussex-LDPC

Sussex-LDPC is a 3GPP NR PUSCH LDPC decoding subsystem written in
SystemVerilog. It recovers each code block's circular buffer from the
demapper's LLRs, combines it with the HARQ soft buffer in DDR, decodes it with
layered offset min-sum on 384 lanes plus 16 spares, checks the CRCs and sends
the hard bits to the MAC. An online test engine checks the lane array while it
works, and results become final only after a passing test sweep.

```
 APB ──► job front end ── job records ─────────────────────────────────┐
 LLRs ─► LLR intake ─► rate recovery ─► intake buffers A/B              │
                                            │                           │
 DDR ◄─► HARQ combiner and soft-buffer DMA ◄┘                           │
                 │ initial posteriors                                   │
                 ▼                                                      │
          LLR store (bank 0 / bank 1, 400 physical lanes)               │
              │ read                      ▲ write                       │
              ▼                           │                             │
 layer sequencer ─► shift network ─► node-processor array               │
              │                                                         │
 CRC and output ◄─ hard decisions ──────────────────────────► MAC ◄─────┘
 online test and repair: epochs, sweeps, commit and abort, repair map
```

Two tops share the core `sx_ldpc_core`. The inline top `sx_ldpc_inline`
takes LLRs on a 512-bit AXI4-Stream and sends results on a 256-bit
AXI4-Stream. The lookaside top `sx_ldpc_lookaside` reads a descriptor ring and
the LLRs from host memory and writes result packets and a completion ring
through a 512-bit AXI4 host manager. Both keep the soft buffer in DDR through
a 512-bit AXI4 manager and take registers over APB.

The interface is specified in `doc/interface.rst`, the register map in
`doc/registers.csv` (with the generated C header `sw/include/sx_ldpc_regs.h`),
the design review in `doc/design_review.rst`, the reference model and
testbench in `doc/verification.rst` and `doc/verification_tb.rst`, the
fault tests in `doc/verification_faults.rst`, the mutant table in
`doc/mutants.rst` and synthesis in `doc/implementation.rst`.

## Status

All ten units have RTL and pass their own unit tests. The inline top lints
and elaborates clean and decodes both base graphs end to end under the
top-level testbench, with results released by commit messages. Of the
top-level runs (`make test-top`, part of `make test`), every functional case
passes: the smoke, base graph 1 and 2, HARQ error, review,
coverage, iteration-limit and full-range random suites, reset in
mid-traffic, and seven negative runs whose testbench faults each fire their
check, and the cases of jobs held while CTRL.ENABLE is clear, length errors
of packets of jobs that are not decoded, and the closing of epochs. The four
intake-rate target lines and the four iteration-time lines of three-run sets
that miss are listed below and in `dv/known_issues.txt`.

The lookaside top lints and elaborates clean and decodes jobs through its
descriptor and completion rings with the real core. Its top-level
testbench (`make test-lookaside-top`, `dv/tb/sx_la_tb_top.sv`) runs the
smoke suite and the first case of the base graph 1, base graph 2 and HARQ
error suites against the reference model, ring wrap, a full descriptor ring,
a full completion ring, result buffers too small for their packets, SLVERR on
a descriptor, an LLR, a result and a completion access, reset in
mid-traffic, an access on each port in the first cycle after reset, a
soft-buffer read error in mid-job, and a lane fault forced from the
testbench that a sweep finds, with the abort, cancellation, resubmission and
spare repair through the rings. The repair runs through its other modes at
the lookaside top too, with faults forced by the inline testbench's fault
injector: half width on the high groups, a second failure while a decoded
result waits for its commit (rollback and half width on the low groups after
the spare is taken) and the array-failed state. A rejected-job case checks
that the completion entries of jobs rejected for QM, G_MULTIPLE and
HARQ_MISMATCH wait for their LLR packets and stay in order with the jobs
around them. A second lane-fault case cancels twelve
queued jobs whose completion entries wait for their LLR packets, and writes
new descriptors for their handles while the old packets are still read; each
waits until its old packet, which has an LLR read error that must not mark
the new job, has passed into the core. Faults on a shifter
tap at each stage, on the three LLR-store bank nets and on a check-state slot
select are forced there as on the inline top, and the abort-acknowledge race
runs with descriptors written between the abort entry and ABORT_ACK. Further
cases take an abort entry from a full completion ring while descriptors wait
for handles, and write descriptors into the handles of cancelled jobs whose
packets are still read, which the block queues only after those packets
have passed into the core (`abort_reuse`). After an abort entry the host model
keeps taking completion entries while it waits for RING_TAIL, as the
interface asks, and every run ends with every queued job final, every
result compared with the model, every handle free and the block idle. Three
short soak runs with aborts, spare repair and half width are part of the
target.
`make test-lookaside-top-long` runs the whole base graph 1, base graph 2 and
HARQ error suites on it, outside CI, with the held-abort, ENABLE and epoch
cases: its 56 runs pass on the present RTL, and its two intake-stream target
lines fail (listed). The test of its DMA edge
(`make test-lookaside`) runs against a behavioural core.

Working and tested (`make test` unless noted):
- job front end (`test-front`, `test-front-multiplier`): the register map,
  the 32-entry job queue with handles freed as their jobs become final and
  the LLR intake has taken their whole packets (a push into the handle of a
  cancelled or rejected job whose packet still streams in fails with
  PSLVERR, at the unit and on both tops), the
  TS 38.212 parameter calculator against a Python reference, validation,
  dispatch (jobs leave the queue, to start or to complete without decoding,
  only while CTRL.ENABLE is set, at the unit and on both tops), the status
  table with its code-block bitmap in RAM, the start pending and start
  refused signals to the epoch manager, and the interrupt;
- LLR intake and rate recovery (`test-raterec`): framing, the code-block split
  with unequal E, de-interleaving for every Qm, filler skip, wrap at a
  truncated Ncb, saturating accumulation in the specified order, compared with
  a Python model and with py3gpp where nothing saturates. A code block's
  partial last chunk is accumulated on a second port while the next code
  block fills the other intake buffer, and a beat that ends one code block and
  starts the next is written in one cycle. A code block of exactly one run
  followed by a code block with only a partial chunk, which deadlocked the
  two, is a directed case (`single_run_then_tail`). The packet of a rejected,
  cancelled or array-failed job is counted against its length like any
  other and sets the short- and long-packet flags (`undecoded_length`, and
  `late_errors`, `late_errors_cancel` and `late_errors_status` in
  `make test-top`);
- HARQ combiner, context table and soft-buffer DMA (`test-harq`): the combine
  pass, 16 outstanding reads with out-of-order return, 24 reserved slots, the
  ping-pong halves, commit and abort, SLVERR on reads and writes, a job
  that reads in place a pending half with a write error, and a code block's
  last burst ending at the beat that holds position Ncb - 1;
- LLR store (`test-store`) and CRC and output (`test-out`), with the trailer
  error flags and the order of cancelled results after their abort message;
- shift network (`test-shift`) and node-processor array (`test-np`) at full
  and half width, with disabled groups, read-only layers and the group test
  access, and an input that the array's checker must flag (a read-only
  layer's single operation in the cycle of its last read);
- layer sequencer (`test-seq`) with the iteration probe, the decode loop
  decoding code blocks bit-exactly against the reference model
  (`test-seq-loop`), including blocks that become a codeword only in their
  last allowed iteration, and every active-row set of the iteration grid
  (`test-seq-grid`);
- online test and repair (`test-online`) against behavioural models of its
  neighbours, with the epoch closing at EPOCH_JOBS, at the limit of four
  uncommitted epochs, behind a head job that waits for an older epoch and
  after EPOCH_JOBS is lowered (also at the top level of both tops:
  `epoch_limit`, `epoch_wait`, `epoch_lowered` and `epoch_enable_wait` in
  `make test-top`, `epoch_close` in `make test-lookaside-top`), and at the top level with stuck-at faults forced by the
  testbench (`test-faults`): a failed group mapped onto the spare, half width
  at Zc above and below 192, the array-failed state, failures during a
  retransmission, the order of aborted and cancelled results, stuck shifter
  taps at every level including those that feed other groups, the
  abort-acknowledge race, and the seven protocol-model counterexamples
  (EPOCH_CLOSE between pushes, a held result stream, held write responses).
  Each group test drives the group's own columns (322 beats that write and
  read every in-flight check-state slot under every phase-2 Q source, with
  each lane's check state and parity folded into the response of two other
  lanes, and write check states into the check store and read them back
  into the lanes) and then the shift network's cross-group legs into it, and a second sub-test charges a failing
  leg to its source group or to its receiver. A bank step writes a reserved
  row of one LLR store bank through the load and decode legs and reads it
  back, with the two banks tested in turn (`test-faults` zc384/spare_bank_write,
  spare_bank_load and spare_bank_ram1);
- the generated base-graph, lifting-size, CRC and layer-order tables, read
  back through the ROMs and compared with py3gpp (`test-rom`), and every
  generated file regenerated into the build folder and compared byte for
  byte with the committed copy (`test-tables`);
- the bit-exact reference model against py3gpp (`test-model`);
- the testbench's bus-functional models (`test-bfm`), and its negative
  checks fired against the real top by faults made in the testbench
  (`test-top`);
- recovery after an abort at the inline top: 32 jobs holding every handle
  when an epoch aborts, with the pushes into the handles of cancelled jobs
  refused and retried, and the same abort with the result stream held
  (`test-top` suite `abort`), and three short random soak runs with lane
  faults, spare repair and half width (`test-soak-short`);
- the mutant table of deliberate test bugs, applied to copies
  (`test-mutants`);
- the lookaside variant (`test-lookaside`, `test-lookaside-top`): ring
  reader, LLR reader, result and completion writer and host arbiter, with
  the host memory modelled by the AXI memory BFM (random latency, reads of
  one ID in order, SLVERR on chosen beats), IRQ_STATUS RESULT, COMMIT and
  ABORT raised only after the completion entry's OKAY write response, and
  the LLR read error in JOB_STATUS word 0 bit 21 (`test-lookaside`);
- coverage (`make coverage`, in CI after `make test`): line, branch and the
  test plan's cover points over the instrumented runs of `make test`;
- proofs (`make formal`, in CI): SymbiYosys proofs of the shifter bijection,
  the zero-syndrome rule, the sequencer's write-after-read order on the
  array port, the context flip and epoch commit, the soft-buffer
  slot reservation, job handle ownership, FIFO order and the abort order of
  the output unit, each with a concurrent-assertion twin in its unit's bound
  checker. The rate-recovery invariant is proved for listed jobs plus
  simulated exhaustively at small Zc, which is not a proof for every job:
  the saturated sum at every position and the count at every rank, bounded,
  for five listed jobs at Zc 2 and 3, and the count for a sixth, which
  together take every branch of the setup and the row walk and every Qm, on
  a schedule that takes every offer at once; the count alone with every
  handshake free for two of them; and the zero read of fillers and
  positions past Ncb, unbounded, for any rank map that the setup forms (see
  the known issues);
- every job that the job arithmetic forms at Zc 2 and 3 through the intake
  and rate recovery against the Python model and py3gpp, with the
  scoreboard twins on (`test-raterec-sweep`): 570,000 jobs, every code
  block handed over and compared equal, none stalled;
- random soak runs of both tops on seeds of their own (`make test-soak`,
  outside CI). On 0d2ece6, whose RTL is the present RTL, all 60 inline runs
  of `make test-soak-inline` pass, with 3,909 jobs and 4,154 code blocks in
  their cases, 48 aborts and 134 refused pushes that the MAC model retried.
  No result was compared wrong, no run hung and no push waited past its
  limit. All 40 lookaside runs of `make test-soak-lookaside` pass on the
  same commit, with 2,532 jobs and 2,778 code blocks, 16 aborts and the
  wait for RING_TAIL included. No result was compared wrong and no run hung.
  The inline target took 3,187 s of wall time and the lookaside target
  2,559 s, each on three workers, builds and case generation included (see
  `doc/verification.rst`).
  The short inline list of
  `make test` has 3 runs with 120 jobs and 174 code blocks
  (`test-soak-short`), and three short lookaside soak runs with aborts,
  spare repair and half width, 14 jobs each, are part of
  `make test-lookaside-top`.

## Results

Every figure names the make target that measured it. Targets are the
requirements' figures. "The present RTL" and "the RTL of this README" mean
the synthesized RTL of 7da1c2f, in which two pieces of glue logic have since
been moved, line for line, into modules of their own: the combiner's job
intake (`sx_harq_intake`) and the core's count of open soft-buffer writes
(`sx_sb_write_count`), so that layouts can hold them. The move changes the
module hierarchy and no logic. After it, `make lint`, `make elab`, `make
test-harq`, `make test-top` and `make test-lookaside-top` were run, with
every failing case a listed one, and the CI run below. Every other run named
on an earlier commit ran before the move. Since 7da1c2f one bound checker
has also gained an assertion (`a_last_write_after_read` in
`sx_np_array_chk`), so the simulation runs named on earlier commits ran
without it. `make test` (the CI run below) and `make test-top-long` ran with
it on 3d31a57: `test-top-long` gives 21 of its 22 runs passing and the listed
`abort_twice/second_abort` failing, as on 0d2ece6.

Iteration time at the top level, per iteration, from the sequencer's
iteration probe, on the requirement's grid at 200-cycle read latency and
20 % write backpressure (`make test-top`, suite `iteration`; worst cycles
per iteration against the target of 1.1 x active circulants + 16; the rate
points are the same at Zc 384, 208 and 36 except BG2 at Zc 36, shown
separately):

| Point | BG1 worst / target | BG2 worst / target |
|---|---|---|
| rate 1/3 | 348 / 359.2 | 142 / 144.7 (Zc 36: 121 / 126.0) |
| rate 1/2 | 232 / 247.0 | 92 / 100.7 (Zc 36: 78 / 89.7) |
| rate 2/3 | 158 / 174.4 | 59 / 73.2 (Zc 36: 53 / 66.6) |
| rate 0.9 | 83 / 102.9 | 41 / 55.6 |
| rv 1, Zc 384 and 36 | 219 / 236.0 | 113 / 116.1 (Zc 36: 91 / 100.7) |
| rv 2, Zc 384 and 36 | 244 / 247.0 | 94 / 102.9 (Zc 36: 82 / 90.8) |
| rv 3, Zc 384 and 36 | 148 / 153.5 | 77 / 85.3 (Zc 36: 77 / 85.3) |

All 36 points meet the target. Outside the iterations each code block
pays a start-up of 22 cycles after the bank hand-over (23 and 24 cycles on
the three code blocks that abandoned an iteration start), the read-only
pass when its last allowed iteration ends undecided, and a readout of 76
cycles on BG1 at Zc 384, reported under their own names in the same run.

Iteration time on the sequencer alone, steady state, for Zc of 384, 208 and
36 alike (`make test-seq`):

| Rate | BG1 cycles / target | BG2 cycles / target |
|---|---|---|
| 1/3 | 350 / 363.6 | 146 / 149.1 |
| 1/2 | 232 / 247.0 | 92 / 100.7 |
| 2/3 | 158 / 174.4 | 59 / 73.2 |
| 0.9 | 83 / 102.9 | 41 / 55.6 |

The grid of `make test-seq-grid` holds every active-row set that a soft
buffer holding rv 0 can reach at the grid's points, in every order of later
rvs: 156 sets. All 156 meet the target on the RTL, the closest by 0.4 cycles
(BG2 rows 0-3, 5-13, 17-25 and 35-41, 174 against 174.4), and the schedule
model of `scripts/schedule.py` gives the same cycle count as the RTL on
every set. The committed layer orders (`rtl/gen/sx_layer_order.json`) of
both base graphs are the output of `make schedule` (seed 38212, 200 moves
per row). A gapped set walks one of up to four gapped orders of its row
count, chosen by its first gap (see `doc/tables.rst`). The schedule report
(`doc/schedule_report.txt`) gives each set's lower bound over every layer
order beside its figure.

Outside the grid the target is missed on many sets. The schedule report
enumerates every active-row set that rv sequences reach (rv 0 new data
followed by transmissions of any rv with any E, full and limited buffer) and
evaluates it in the schedule model: 11,269 of 27,389 sets on BG1 and 26,023
of 28,775 on BG2 miss, by up to 42.7 and 85.1 cycles (`make schedule`,
`doc/schedule_report.txt`). Four three-run sets of rv 0, 2 and 3 at Zc 36
run on the RTL in `make test-seq-grid` and at the top level in `make
test-top` (suite `iteration_runs`, measured from DECODE_CYCLES at MAX_ITER 1
and 4), and all four miss (see the known issues):

| Base graph, A | Active rows | Circulants | Cycles an iteration | Target |
|---|---|---|---|---|
| BG1, 776 | 0-5, 13-16, 36-39 | 132 | 170.0 | 161.2 |
| BG1, 776 | 0-3, 13-18, 36-38 | 128 | 171.0 | 156.8 |
| BG2, 272 | 0-4, 17-20, 35-39 | 76 | 108.0 | 99.6 |
| BG2, 272 | 0-4, 17-20, 35-37 | 68 | 101.0 | 90.8 |

Decoder overhead per code block outside its iterations (`make test-seq`): 22
cycles from taking a loaded bank to the first read, 1 cycle from the syndrome
decision to the readout request, and a read-only pass of E + 7 cycles for E
active circulants (E + 8 on BG2 at rate 2/3).

Intake rate against the target of 64 LLRs a clock, with a source that never
idles, 200-cycle read latency and stalls on the soft-buffer write channel
only:

| Path | No write backpressure | 20 % write backpressure |
|---|---|---|
| top level, six new-data jobs of one code block, G = E = 2 Ncb' = 50,688 (`make test-top`, suite `intake_boundary`) | not run | 64.00 |
| top level, new data, E = 2 Ncb', G = 151,048 (`make test-top`, suite `intake`) | 63.98 | 63.98 |
| top level, rv 2 retransmissions, E = 2 Ncb', G = 151,048 (`make test-top`) | 63.98 | 63.98 |
| lookaside, new data, at the core's LLR input, host reads after 200 cycles (`make test-lookaside-top`) | 63.92 | 63.94 |
| lookaside, rv 2 retransmissions (`make test-lookaside-top`) | 63.98 | 63.98 |
| intake and rate recovery, Qm 4 and 6 streams (`make test-raterec`) | 64.00 | not applicable |
| intake and rate recovery, Qm 1 and 2 streams (`make test-raterec`) | 64.00 and 63.82 | not applicable |
| combiner, new data, E = Ncb (`make test-harq`) | 63.72 | 51.89 |
| combiner, retransmission, E = Ncb (`make test-harq`) | 60.67 | 49.66 |

The inline top-level streams time six jobs, 906,288 LLRs, of low-rate code
blocks with E = 2 Ncb', for which the decode loop is not the bottleneck. The
block takes one beat a cycle there (14,166 beats in 14,166 cycles), but G is
not a multiple of 64, so the last beat of each packet carries 56 unused
lanes and the stream itself holds 63.98 LLRs a beat. The `intake_boundary`
case, whose G is a multiple of 64, times six one-code-block jobs with
MAX_ITER 1 from the first beat's handshake to the last and reaches 64.00
(4,752 cycles for 304,128 LLRs), so no cycle is lost at a job boundary. An
eight-beat FIFO ahead of the intake's splitter holds the stream while the
first runs of a job wait for the row starts of the job setup. The
first transmissions ahead of the timed retransmissions have the same E, and
that case runs all its jobs in one epoch. The lookaside streams run the same
cases with the LLRs read from host memory after 200 cycles, every job
queued before CTRL.ENABLE is set, timed at the core's LLR input as on the
inline top. A code block's last soft-buffer burst ends at the beat that
holds position Ncb - 1, so E = Ncb = 25,344 writes 396 beats, and with 20 %
of write cycles refused the combine is bounded at 0.8 x 64 = 51.2 LLRs a
clock (review finding DR-3). The retransmission figures of `test-harq`
depend on the order in which the memory model returns the first 16 reads:
seeds 1 to 4 of the same bench gave 59.81 to 63.72.

Fixed-point loss at 10 % BLER, 8 iterations, 1,000 blocks a point, model
minus py3gpp's floating-point layered decoder (`make fxloss`, outside CI):

| Configuration | Loss (dB) | Target (dB) |
|---|---|---|
| BG1 Zc 104, rate 1/3 | -1.20 | 0.25 |
| BG1 Zc 64, rate 1/2 | -0.92 | 0.25 |
| BG1 Zc 36, rate 8/9 | -0.21 | 0.25 |
| BG2 Zc 104, rate 1/5 | -1.07 | 0.25 |
| BG2 Zc 52, rate 1/2 | -0.50 | 0.25 |
| BG2 Zc 20, rate 2/3 | -0.21 | 0.25 |

py3gpp's default algorithm is min-sum without correction. Against its
normalized min-sum (0.75) the model is within +0.04 dB on the same six
configurations
(`make fxloss FXLOSS_ARGS='--algorithm "Normalized min-sum"'`). The LLR
scale and the offset were chosen on five of these configurations, so the
figures are not independent of that choice.

Online test and repair:

| Quantity | Measured | Target | Make target |
|---|---|---|---|
| groups whose real shift network and array reproduce the stored signature, spare included | 25 of 25 | 25 | `test-faults` |
| sweep time, real units | 46,185 cycles at 75.7 % decoder load | 250,000 cycles at 75 % load | `test-faults` |
| collapsed stuck-at faults detected in lane 9 of group 5 and its shifter slice | 93.56 % of 6,802 | 95 % | `faultsim`, outside CI |
| collapsed stuck-at faults detected in lane 3 of group 17 and its shifter slice | 93.53 % of 6,848 | 95 % | `faultsim`, outside CI |

The column test of each group is 322 beats long, 34 of them added by a
check-store write and read-back, and a sweep of the 25 groups with the
decoder idle takes 11,219 cycles (`test-faults`). The sweep-time case runs
twelve decode iterations a job, which puts the decoder load of the measured
sweep inside 74 to 76 %, and the case fails outside that range. Each shifter
slice is built with only the legs that some repair mode takes at its
position, and `make faultsim` simulates each recorded lane with the slice as
the array builds it there, so its fault list differs from that of the
earlier 88.10 % of 7,532. Of the 438 undetected faults of lane 9 of group 5,
236 lie in the lane and 202 in the shifter slice (`dv/known_issues.txt`
gives the classes).

Plain `make synth` (outside CI) synthesizes and times every block at the
slow corner with the 3,000 ps clock: each unit top of the inline file list,
and both tops whole. The node-processor array and both tops are synthesized
hierarchically, each unique module once, and OpenSTA times the stitched
netlist, because Yosys stops with a segmentation fault (exit 139) in its FSM
extraction on the flattened array and the flattened inline top. The other
units run flattened. The lookaside units (`sx_front_ring_regs`,
`sx_front_ring`, `sx_intake_dma`, `sx_out_dma`, `sx_host_arbiter`) get their
rows from their instances in the stitched lookaside netlist. Two jobs run at
a time (`SYN_JOBS`), and the two tops run one after the other in one job,
because OpenSTA takes about 7 GB on each. Plain `make synth` passed on
f92c328, whose synthesized RTL is that of 7da1c2f, with every one of its 17
rows meeting the clock, in 87 minutes on the shared 8-core machine. It has
not been run again since two small pieces of glue logic were moved into
modules of their own (`sx_harq_intake` in the combiner and
`sx_sb_write_count` in the core), so that layouts can hold them.

| Block | Run | Cells | Flops | Macros | Area (µm²) | Worst slack (ps) | Register to register (ps) |
|---|---|---|---|---|---|---|---|
| sx_job_front | flat | 66,586 | 11,831 | 9 | 11,705 | 376.0 | 1,838.4 |
| sx_llr_intake | flat | 120,193 | 17,134 | 0 | 15,853 | 513.5 | 1,802.1 |
| sx_rate_recovery | flat | 165,725 | 13,692 | 64 | 36,846 | 710.2 | 1,687.6 |
| sx_harq_combiner | flat | 176,076 | 27,553 | 36 | 33,253 | 417.8 | 1,828.2 |
| sx_llr_store | flat | 95,161 | 9,029 | 252 | 80,793 | 405.2 | 2,341.8 |
| sx_seq_top | flat | 62,213 | 5,686 | 0 | 7,360 | 177.9 | 2,123.1 |
| sx_shift_top | flat | 252,272 | 22,576 | 0 | 32,020 | 1,267.7 | 2,384.2 |
| sx_np_top | hierarchical | 709,747 | 52,274 | 162 | 202,509 | 986.2 | 1,541.1 |
| sx_crc_output | flat | 64,573 | 8,808 | 4 | 9,522 | 914.5 | 1,956.9 |
| sx_online_test | flat | 15,201 | 1,491 | 0 | 1,862 | 719.1 | 1,965.5 |
| sx_ldpc_inline | hierarchical | 1,696,964 | 171,519 | 527 | 428,224 | 514.8 | 799.9 |
| sx_ldpc_lookaside | hierarchical | 1,814,746 | 185,758 | 551 | 450,475 | 19.9 | 721.2 |
| sx_front_ring_regs | in the lookaside top | 2,082 | 338 | 0 | 288 | 938.2 | |
| sx_front_ring | in the lookaside top | 11,607 | 1,916 | 0 | 1,531 | 732.7 | |
| sx_intake_dma | in the lookaside top | 22,579 | 3,790 | 16 | 7,471 | 793.3 | |
| sx_out_dma | in the lookaside top | 44,429 | 8,092 | 8 | 8,416 | 779.4 | |
| sx_host_arbiter | in the lookaside top | 2,765 | 103 | 0 | 245 | 1,423.1 | |

Synthesis estimate at the slow corner before placement, 3,000 ps clock
(`make synth`, outside CI; details in `doc/implementation.rst`). The full
core is synthesized hierarchically: each unique module is mapped once (the
400 lanes are one `sx_np_lane`) and OpenSTA times the stitched netlist, so
paths that cross unit boundaries are timed too. Both tops were synthesized
on 50045a3, whose RTL is that of this README, and earlier on 1ad0e25,
9e349be and fa0d56a. The intake's beat FIFO is split into two slices of 256
and 257 bits, because one array of 4,104 bits in flops is refused by `make
synth`, and the intake alone (`make synth UNITS=sx_llr_intake`) maps to
120,193 cells with 17,134 flops and meets the clock by 513.5 ps, 1,802.1 ps
register to register. Every run meets the clock with no failing endpoint,
and no net of either top drives more than eight macro input pins
(`macro_fanout.rpt`):

| Top, commit | Cells | Flops | Macros | Area (µm²) | Worst slack (ps) | Register to register (ps) | Make target, run time |
|---|---|---|---|---|---|---|---|
| `sx_ldpc_inline`, 50045a3 | 1,696,964 | 171,519 | 527 | 428,224 | 514.8 | 799.9 | `make synth UNIT=sx_ldpc_inline`; Yosys 21 min at 2,367 MB, OpenSTA 210 s at 6,469 MB |
| `sx_ldpc_inline`, 1ad0e25 | 1,678,710 | 168,364 | 527 | 425,870 | 514.8 | 606.0 | `make synth UNIT=sx_ldpc_inline`; Yosys 24 min at 2.4 GB, OpenSTA 211 s at 6.4 GB |
| `sx_ldpc_inline`, 9e349be | 1,783,927 | 168,113 | 527 | 435,372 | 493.1 | 493.1 | `make synth UNIT=sx_ldpc_inline`; Yosys 20 min at 2.3 GB, OpenSTA 215 s at 6.7 GB |
| `sx_ldpc_inline`, fa0d56a | 1,782,707 | 167,633 | 527 | 435,020 | 493.1 | 493.1 | `make synth UNIT=sx_ldpc_inline`; Yosys 28 min at 2.3 GB, OpenSTA 234 s at 6.6 GB |
| `sx_ldpc_lookaside`, 50045a3 | 1,814,746 | 185,758 | 551 | 450,475 | 19.9 | 721.2 | `make synth UNIT=sx_ldpc_lookaside`; Yosys 28 min at 2,454 MB, OpenSTA 274 s at 6,898 MB |
| `sx_ldpc_lookaside`, 1ad0e25 | 1,794,245 | 182,603 | 551 | 447,823 | 19.9 | 736.9 | `make synth UNIT=sx_ldpc_lookaside`; Yosys 25 min at 2.5 GB, OpenSTA 218 s at 6.8 GB |
| `sx_ldpc_lookaside`, 9e349be | 1,897,765 | 182,352 | 551 | 456,812 | 19.9 | 490.0 | `make synth UNIT=sx_ldpc_lookaside`; Yosys 25 min at 2.4 GB, OpenSTA 233 s at 7.1 GB |
| `sx_ldpc_lookaside`, fa0d56a | 1,899,238 | 181,782 | 552 | 456,965 | 19.9 | 493.1 | `make synth UNIT=sx_ldpc_lookaside`; Yosys 30 min at 2.4 GB, OpenSTA 242 s at 7.0 GB |

On 50045a3 the worst register-to-register path of both tops runs from a
rate-recovery register (`wait_valid` in the inline top, `tail_busy` in the
lookaside top) through the intake's chunk-store write test into its chunk
store, as on 1ad0e25. The path that limited the runs of fa0d56a and
9e349be, from the array's group-test beat register to the read enable of
all 69 Q RAM macros, does not occur on 50045a3, because each of the twelve
Q RAM slices registers its own enables and addresses a cycle early. The
worst path of the lookaside top runs from `apb_paddr[0]` through the ring registers' address
decode and the core's register decode to `apb_pslverr`, port to port within
the 1,200 ps input and output budgets of `syn/constraint.sdc`. The inline
top's worst path is its port path from `apb_penable` to `apb_pslverr`
(514.8 ps). The combine pass adds the intake-buffer word and the slot RAM
beat as they leave their macros, and the combiner's worst endpoint in the
inline top, a port path from `m_sb_bvalid` into the write-event FIFO, has
1,228.0 ps of slack. Unchanged units map differently from run to run: the
rate recovery has 169,928 cells and 1,119.0 ps in the inline run of 50045a3
and 170,350 cells and 1,347.2 ps in the lookaside run, at the same endpoint.

The units in the stitched netlists of 50045a3 (cells, flops, macros and area
from the inline run for the core, from the lookaside run for the lookaside
units; a unit's slack includes the instances below it):

| Unit | Cells | Flops | Macros | Area (µm²) | Slack, inline top (ps) | Slack, lookaside top (ps) |
|---|---|---|---|---|---|---|
| sx_job_front | 71,358 | 12,900 | 9 | 12,555 | 1,013.9 | 676.8 |
| sx_llr_intake | 124,364 | 17,134 | 0 | 16,358 | 799.9 | 721.2 |
| sx_rate_recovery | 169,928 | 13,696 | 64 | 37,357 | 1,119.0 | 1,347.2 |
| sx_harq_combiner | 183,257 | 27,638 | 36 | 34,309 | 1,228.0 | 1,226.3 |
| sx_llr_store | 95,823 | 9,048 | 252 | 80,901 | 1,952.5 | 1,952.5 |
| sx_layer_seq | 63,067 | 5,736 | 0 | 7,550 | 1,914.9 | 1,891.4 |
| sx_shift_network | 255,193 | 22,760 | 0 | 31,963 | 2,103.9 | 2,103.9 |
| sx_np_array | 657,304 | 52,274 | 162 | 195,888 | 1,508.1 | 1,621.7 |
| sx_crc_output | 60,767 | 8,820 | 4 | 9,403 | 1,571.7 | 1,757.3 |
| sx_online_test | 15,833 | 1,505 | 0 | 1,931 | 1,975.4 | 1,932.6 |
| sx_front_ring_regs | 2,082 | 338 | 0 | 288 | not in this top | 938.2 |
| sx_front_ring | 11,607 | 1,916 | 0 | 1,531 | not in this top | 732.7 |
| sx_intake_dma | 22,579 | 3,790 | 16 | 7,471 | not in this top | 793.3 |
| sx_out_dma | 44,429 | 8,092 | 8 | 8,416 | not in this top | 779.4 |
| sx_host_arbiter | 2,765 | 103 | 0 | 245 | not in this top | 1,423.1 |

In the lookaside run the array maps to 691,240 cells against 657,304 in the
inline run; the difference was not traced. The check-store, Q RAM and sign-store enables and addresses of the
node-processor array are registered beside each slice of macros, formed a
cycle early from fields that the sequencer gives ahead of time, and each
group registers its column index and slot (see the macro fan-out paragraph
below).

Every synthesis run lists the drivers of more than eight macro input pins
(`macro_fanout.rpt`). The store splits each macro group into parts of at
most three columns with their own address and enable registers, the lookaside
LLR reader keeps a copy of its buffer pointers for each macro row, the
result writer keeps the two half flags of a beat out of its macros, and the
combiner's soft-buffer DMA registers the slot RAM's enables and addresses
beside each row of eight macros, so none of these units has such a net
(`make synth UNIT=sx_llr_store`, `make synth UNIT=sx_intake_dma_part
RTL_F=rtl/sx_ldpc_lookaside.f` and the same for `sx_out_dma_part`, `make
synth UNIT=sx_harq_combiner`). The rate recovery splits each intake-buffer
RAM into two slices of eight macros, each with its own enable and address
registers fed a cycle ahead, and has none either (`make synth
UNIT=sx_rate_recovery` on b424b89, worst slack 589.9 ps). The node-processor
array has none (`make synth UNIT=sx_np_top`, 709,747 cells, worst slack
986.2 ps, register to register 1,541.1 ps): each of the twelve Q RAM slices
registers its read and write enables and addresses a cycle ahead, and the
sign store is split into seven slices of five macros, each with its own
enable and edge registers fed from the sequencer's phase 1 edge two cycles
ahead and from a flop copy of the Q RAM entries' edges. The early Q RAM read
enable forms a one-cycle path from the array's layer report through the
sequencer into the twelve read enable registers, which arrives at 586.4 ps
at worst (2,383.7 ps of slack) in the inline top with the other units left
out as black boxes (`make synth UNIT=sx_ldpc_inline SYN_BLACKBOX=...`, the
list in `doc/implementation.rst`).

Layout (`make pnr`, outside CI, stock OpenROAD flow on ASAP7, WC and BC
corners, 3,000 ps). Plain `make pnr` lays out every layout listed in
`syn/pnr_plan.txt`, from one config (`syn/config.mk`, with a commented block
for each layout that needs its own floorplan) and one SDC
(`syn/constraint.sdc`), and passes only if every layout passes its check
and the plan holds every module of every unit. A unit of up to 40,000 cells
is laid out whole. A larger unit is laid out unit by unit through layouts
that together hold every one of its modules: a sub-module laid out whole, a
repeated module laid out once for its copies, a module at a reduced size
through a parameter or one bit plane of a datapath that only moves and
selects bits, and the unit's own logic in a part in which its sub-modules
are register stand-ins or black boxes brought out to ports. Each line of
the plan names a layout, its file list, its peak memory, the unit it stands
for and the RTL modules it holds. `make pnr-plan-check` walks each unit's
instance tree in the RTL and fails on any module that no layout of the unit
holds, on a line whose layout does not contain a module it names (a
stand-in or a black box does not count), and on logic in a module above the
units. The core and both tops hold only connections. The layouts run in
their own work folders, largest first, as many at a time as `PNR_JOBS`
allows while their peaks add up to no more than `PNR_MEMORY_GB` (the
machine's memory less 2 GB), and a failed layout does not stop the others.
The closing table, which `make pnr-summary` prints again without a run,
fails a layout that has no work folder or report, or whose copied sources
or settings differ from the present ones. One layout is laid out alone with
`make pnr PNR_UNIT=<layout>`. The run times below add up to about 30 hours
one layout at a time.

Every port delay of `syn/constraint.sdc`, maximum and minimum, input and
output, is counted from the clock pin of a register of the design, so that
after clock tree synthesis it carries the insertion delay of the design's
own tree, as the register on the far side of the port would, and a path
from a port to a register has exactly its 1,800 ps. A path at a port of a
part is timed against that budget, not against the register it meets in
the unit, and paths between layouts are not timed by a layout.

Plain `make pnr` has not been run whole. Every row below comes from a
layout run alone with `make pnr PNR_UNIT=<layout>`, most of them beside
other layouts on the shared machine. "Current SDC" marks a run with the
present SDC. The synthesized RTL of every row that names 7da1c2f is that of
a61e3e9 too. Since then the combiner's job intake and the core's count of
open soft-buffer writes were moved into modules of their own, and the
sections of `syn/config.mk` of other layouts were added. Only the planner
part ran with the present sources and settings (`make pnr-summary` compares
each work folder's copies with them), so plain `make pnr` would lay every
other row out again. Rows that name an older SDC or older RTL have not been laid out
again with the present ones.

| Unit | Layout | Holds | Cells | Macros | Setup WC / BC (ps) | Hold WC / BC (ps) | Router DRC | Run time, peak memory | Result |
|---|---|---|---|---|---|---|---|---|---|
| `sx_job_front` | `sx_front_deliver_part` | the job delivery and its job table | 11,048 | 6 | 1,174.3 / 1,494.6 | 104.2 / 40.6 | 0 | 46.3 min, 6.45 GB | passes (current SDC, RTL of 7da1c2f) |
| | `sx_front_calc` | the whole job calculator | 12,274 | 0 | 1,186.4 / 1,521.3 | 91.7 / 43.0 | 0 | 24.1 min, 5.20 GB | passes (current SDC, RTL of 7da1c2f) |
| | `sx_front_queue_part` | the APB registers, the job queue and the dispatch | 24,587 | 0 | 247.2 / 443.2 | 97.2 / 47.0 | 0 | 85.9 min over two runs, 9.30 GB | passes (current SDC, RTL of 7da1c2f; detailed routing resumed once after the shared machine ran short of memory) |
| | `sx_front_status_part` | the unit's own logic, registers, dispatch and status table, with stand-ins for the queue, calculator and delivery | 26,752 after synthesis | 3 | not run | not run | not run | | not laid out |
| `sx_llr_intake` | `sx_llr_intake_part` | the whole unit at one of its eight LLR bit planes | 23,071 | 0 | 412.6 / 517.0 | 91.7 / 42.7 | 0 | 24.8 min, 10.82 GB | passes (current SDC, RTL of 7da1c2f, 25 % utilization) |
| `sx_rate_recovery` | `sx_raterec_setup` | the job setup | 5,023 | 0 | 1,292.4 / 1,582.3 | 55.1 / 26.6 | 0 | 11.7 min, 4.73 GB | passes (current SDC, RTL of 7da1c2f) |
| | `sx_raterec_accum_part` | the accumulation at 16 lanes a word (`WORD_LANES`, 64 in the product), with four of the six mux stages of its rotates | 42,792 | 16 | 166.0 / 1,018.1 | 74.5 / 4.0 | 0 | 125.4 min, 17.04 GB | passes (current SDC, RTL of 7da1c2f) |
| | `sx_raterec_walk_part` | the whole unit with a registered stand-in for the accumulation | 16,666 | 0 | 226.8 / 1,051.2 | 55.9 / 25.0 | 0 | 42.5 min, 6.55 GB | passes (current SDC, RTL of 7da1c2f) |
| `sx_harq_combiner` | `sx_harq_plan_part` | the planner and the job intake | 14,694 | 0 | 278.5 / 449.1 | 99.0 / 46.5 | 0 | 69.4 min, 5.90 GB | passes (current SDC, present RTL) |
| | `sx_harq_stage_part` | the column staging at one of eight bit planes | 21,522 | 0 | 292.4 / 459.1 | 45.1 / 50.9 | 0 | 61 min, 6.7 GB | passed under the SDC of 59ba27d, not laid out again |
| | `sx_harq_ctx_part` | the context table, the lower 128 of its 256 slots | 17,703 | 6 | 33.5 / 317.9 | 35.2 / 13.8 | 0 | 50 min, 6.8 GB | passed under the SDC of 59ba27d, not laid out again |
| | `sx_harq_pass_part` | the combine pass, 16 of its 64 LLR lanes | 14,430 | 0 | 40.6 / 339.0 | 67.2 / 33.9 | 0 | 14.7 min, 5.54 GB | passes (current SDC, RTL of 7da1c2f) |
| | `sx_sb_dma_part` | the whole soft-buffer DMA | 22,281 | 24 | 265.6 / 443.9 | 80.7 / 18.6 | 0 | 170.8 min over two runs, 18.25 GB | passes (current SDC, RTL of eda011e, the present soft-buffer DMA) |
| `sx_llr_store` | `sx_store_group_part` | 1 of the 13 macro groups of a bank, with its share of the scatter | 8,509 | 10 | 816.5 / 1,266.1 | 30.1 / 5.7 | 0 | 68.5 min over two runs, 5.75 GB | passed under the SDC of dc4e149 on the RTL of 6d023b3, not laid out again |
| | `sx_store_plane_part` | the whole store, scatter, read select and forward path at one bit plane, with a stand-in for the RAM wrapper | 15,899 | 0 | 327.1 / 478.1 | 76.0 / 32.8 | 0 | 61.8 min for the resumed run, 7.78 GB | routed and timed, but fails make pnr-check: the first run left an empty time log (current SDC, RTL of 7da1c2f) |
| `sx_layer_seq` | `sx_seq_walk_part` | the layer walk and the base-graph ROM | 8,610 | 0 | 56.7 / 352.9 | 95.3 / 47.6 | 0 | 45.3 min, 6.39 GB | passes (current SDC, RTL of 7da1c2f) |
| | `sx_layer_rom` | the layer-order ROM, whole | 24,918 | 0 | 442.4 / 1,084.9 | 103.6 / 49.1 | 0 | 71.5 min, 11.01 GB | passes (current SDC, RTL of 7da1c2f, 25 % utilization) |
| | `sx_seq_edges` | the column read stream, whole | 15,653 | 0 | 228.0 / 427.3 | 99.6 / 46.1 | 0 | 48.7 min, 6.36 GB | passes (current SDC, RTL of 7da1c2f) |
| | `sx_seq_stream_part` | the unit's own logic, its done queue and the read and write issue, with the ROMs, the walk and the column read stream at ports | 10,661 | 0 | 242.7 / 440.4 | 89.3 / 41.7 | 0 | 27.8 min, 4.66 GB | passes (current SDC, RTL of 7da1c2f) |
| `sx_shift_network` | `sx_shift_group_part` | 1 of the 25 groups of 16 slices | 9,302 | 0 | 969.3 / 1,349.5 | 149.7 / 70.9 | 0 | 13.4 min, 5.11 GB | passes (current SDC, RTL of 7da1c2f) |
| | `sx_shift_plane_part` | the whole network, repair decode, select registers and all 400 slices, at one of ten bit planes | 36,767 after synthesis | 0 | 948.4 at WC after global routing | 22.9 after global routing | not reached | 12.5 min of detailed routing, 10.06 GB | killed in detailed routing when the shared machine ran short of memory, with 0 violations at 20 % of the first iteration, not resumed |
| `sx_np_array` | `sx_np_lane` | 1 of the 400 lanes | 1,702 | 0 | 254.1 / 444.9 | 70.6 / 34.9 | 0 | 5.1 min, 1.61 GB | passes (current SDC, RTL of 7da1c2f) |
| | `sx_np_group_part` | 1 of the 25 groups, with its share of the check store | 25,861 | 4 | 52.0 / 348.5 | 73.2 / 33.5 | 0 | 156 min, 13.1 GB | passed under the SDC of 59ba27d, not laid out again |
| | `sx_np_ctrl_part` | the array's own control and test logic, with stand-ins for the groups and RAM slices | 16,134 | 0 | 1,077.2 / 1,469.1 | 50.5 / 16.2 | 0 | 42.7 min, 7.13 GB | passes (current SDC, RTL of 7da1c2f) |
| | `sx_np_qram_part` | a Q RAM slice and a sign-store slice with their enable and address registers | 9,613 | 16 | 817.4 / 1,353.1 | 66.8 / 13.4 | 0 | 45.9 min, 6.45 GB | passes (current SDC, RTL of 7da1c2f, macros placed by hand, 30 ps hold margin) |
| | `sx_np_check_part` | a check-store slice with its address select | 8,725 after synthesis | 6 | not reached | not reached | not reached | | fails: OpenSTA stops with signal 11 in the floorplan's timing setup, twice |
| `sx_crc_output` | `sx_out_sender_part` | the sender and the payload buffer | 8,725 | 4 | 133.5 / 388.8 | 74.9 / 5.7 | 0 | 38.6 min, 4.64 GB | passes (current SDC, RTL of 7da1c2f) |
| | `sx_out_gather` | the gather, whole | 22,075 | 0 | 1,427.6 / 1,601.9 | 97.3 / 41.7 | 0 | 129.5 min over two runs, 9.44 GB | passed under the SDC of dc4e149 on the RTL of 6d023b3, not laid out again |
| | `sx_out_queue_part` | the packer and the send, check, message and done queues | 18,203 | 0 | 680.3 / 1,223.7 | 100.9 / 50.0 | 0 | 59.0 min, 7.18 GB | passes (current SDC, RTL of 7da1c2f) |
| | `sx_out_check_part` | the unit's own logic, the code-block check, the readout issue and the sender, with the gather, payload buffer, packer and queues at ports | 13,341 | 0 | 39.3 / 329.5 | 57.9 / 28.4 | 0 | 52.3 min, 6.48 GB | passes (current SDC, RTL of 7da1c2f, 25 % utilization) |
| `sx_online_test` | `sx_online_test` | the whole unit | 14,536 | 0 | 1,070.2 / 1,450.4 | 95.6 / 45.7 | 0 | 14.9 min, 7.09 GB | passes (current SDC, RTL of 7da1c2f) |
| `sx_sb_write_count` | `sx_sb_write_count` | the core's count of open soft-buffer writes, whole | 76 | 0 | 413.0 / 515.0 | 123.4 / 56.9 | 0 | 26.1 min, 0.93 GB | passes (current SDC, present RTL) |
| `sx_front_ring_regs`, `sx_front_ring`, `sx_host_arbiter` | `sx_lookaside_front_part` | the three units, whole, connected as in the lookaside top | 13,665 | 0 | 15.4 / 321.9 | 102.4 / 48.5 | 0 | 47.7 min, 5.73 GB | passes (current SDC, RTL of 7da1c2f, 30 % utilization, 50 ps repair margin) |
| `sx_intake_dma` | `sx_intake_dma` | the whole unit | 21,609 after synthesis | 16 | not reached | not reached | not reached | 30.1 min, 13.05 GB | first attempt stopped in clock tree synthesis (DPL-0036); second, with macros placed by hand, killed in detailed routing when the shared machine ran short of memory, not resumed |
| `sx_out_dma` | `sx_out_dma_part` | the unit with 4 queued jobs, completion slots and bursts instead of 32, 8 and 8 | 24,849 | 8 | 220.6 / 428.8 | 62.5 / 0.3 | 0 | 108.3 min over two runs, 9.52 GB | passed under the SDC of 59ba27d on the RTL of 6d023b3, not laid out again |

Cells are those of the routed design without fill, decap and tap cells.
Parts with macros in rows have their macros placed by hand
(`syn/pnr_macro_rows.tcl`). The store bank part (one whole bank on 126
macros) was stopped twice in detailed placement and is no longer in the
plan. The whole rate recovery (165,725 cells) is not in the plan; laid out
whole it stopped in clock tree synthesis, where detailed placement found no
site for the clock buffers next to its 64 macros (DPL-0036).

Gate-level simulation (`make gls`, outside CI, hierarchical netlists of the
full core with behavioural models of the two RAM macros): a BG1 and a BG2
case at Zc 36, two jobs each, decode on the netlist of 50045a3 (1,696,964
cells, the RTL of this README before the two glue modules were split out) through the top-level testbench and match
the model (`make gls-decode`, 42 s and 28 s on a loaded machine), as they
did on the netlists of fa0d56a, 9e349be and 1ad0e25. Verilator builds the
netlist as 13 blocks, each verilated and compiled on its own
(`dv/gls/split_blocks.py`, 935 s for the blocks two at a time, at most
3,285 MB a step for the intake's chunk store, then 127 s for the top). The
shift network is one block, because its slices are one module per
position. Started from X in Icarus, the same netlist leaves reset with
every control output known and reads back the ID register (`make
gls-reset`, 14 of 14 checks, compile 135 s at 8,773 MB, the two runs 106 s
and 104 s at 3,167 MB). The two targets were run one by one, not through
`make gls`. The macro models match the RAM wrappers' flop versions over
20,000 random cycles (`make gls-models`, on 9e349be; the wrappers have not
changed since). The runs are zero-delay and check the netlist at its ports
only.

Coverage and proofs (in CI):

| Quantity | Measured | Target | Make target |
|---|---|---|---|
| lines of the shipped RTL | 98.9 % (5,402 of 5,463) | 90 % | `make coverage` |
| branches of the shipped RTL | 98.4 % (19,864 of 20,185) | 90 % | `make coverage` |
| cover points of the test plan hit | 67 of 67 | every point | `make coverage` |
| proofs | 21 of 21 pass: 6 unbounded (k-induction), 4 FIFO depths (PDR), 11 bounded (the shifter at 7 cycles, the output order at 11, the epoch commit at 16, the rate-recovery count at 29 and 36 for two listed jobs with free handshakes, the rate-recovery sums and counts at 28 to 37 for five listed jobs and the count at 57 for a sixth, every offer taken at once); rate recovery outside the listed jobs is simulated, not proved | every property of the test plan | `make formal`, 822 s in the CI run below, on six cores beside a second CI run; 600 s with two proofs at a time on a machine at a load average of about 28 |
| mutants | 30 rows: 26 killed, 2 proved equivalent (rows 19 and 30), 2 waived (rows 28 and 31) | 30, at most two waivers | `make test` (`test-mutants`) |

The top-level testbenches are built with line coverage and the cover
points, except the shift network, its slices and the node-processor lane,
whose lines are measured in `test-shift` and `test-np`
(`dv/coverage/top_coverage_off.vlt`). Instrumented runs took 1.30 times the
CPU time of plain ones in five `make test-top` and `make test-faults` runs
of each, side by side, on d4200e7. Exclusions are listed with their reasons in
`dv/coverage/exclusions.txt`, and the proofs with their sizes and depths in
`doc/verification.rst`.

Other figures:
- code-block CRC check on the largest code block: 79 cycles
  (`make test-out`);
- parameter calculator: a new job every 30 cycles, 120 cycles latency
  (`make test-front`);
- lookaside LLR reader: 1.0 beats a cycle over 1,024 beats at 200-cycle host
  read latency (`make test-lookaside`, against a behavioural core);
- `make test-top-long` (outside CI): three long random runs of 400 jobs
  each (every lifting size of both base graphs, up to 40 code blocks a job,
  in the first run the largest transport blocks with 152 code blocks), the
  base graph 1 and 2 suites one job at a time and the held-abort cases. On
  0d2ece6, whose RTL is the present RTL, 21 of its 22 runs pass, and `abort_twice/second_abort`
  fails (a listed known issue); 17 min 56 s with `TB_JOBS=3` and the
  testbench already built, at a load average of 10 to 19.

## Running

```
make setup          # pinned Python packages (requirements.txt), and ccache
make -j3 lint elab test
make coverage formal
```

`make lint` runs the Verible format check (`make format` rewrites every
SystemVerilog file with the options in `rtl/lint/verible_format.flags`),
Verilator -Wall and slang. `make test` ends with a line `N passed, N failed`.
Test cases listed in `dv/known_issues.txt` are reported but do not fail the
run. `make coverage` merges the coverage files that the runs of `make test`
wrote and fails under 90 % of lines or branches or on a cover point never
hit, and `make formal` runs the proofs. CI runs `.ci/run`, which installs
what it needs (make and ccache from Debian's packages where missing, the
pinned Python packages) and runs the three commands above, printing the run
time of each step and target.

`make test` runs its targets side by side (`scripts/run_targets.py`,
`TEST_JOBS`), starts none while less than `TEST_MIN_FREE_MB` of memory is
available, and builds the inline top-level testbench once for `test-top` and
`test-faults`. `TEST_SLOW` names targets that `make test` leaves to
`make test-slow` (empty, so every target runs in CI). Every Verilator build
compiles through ccache with its cache in `build/ccache`, so the mutant
copies reuse the objects of the source tree: a cold `make test-np test-store`
took 42.8 s and a warm one 21.9 s. `.ci/run` on a clean clone of 5f7c57e,
whose code is that of this README (later commits change documents, the
layout plan and the layout settings only), with an empty HOME, took 49.5
minutes on six of the eight cores of this machine (`taskset -c 2-7`, with
layouts running beside it; `make -j3 lint elab test` 2,281 s, `make
coverage` 12 s, `make formal` 677 s), and passed: 1,107 lines pass, the 21
failing lines are all listed known issues, 30 mutant rows give 26 killed,
2 proved and 2 waived, coverage is 98.9 % of lines and 98.4 % of branches
with 67 of 67 cover points, and 21 of 21 proofs pass. An earlier run, on
3d31a57, took 58.2 minutes beside a second CI run on the other two cores.
That second run, on a clean clone of 5682bef (the tree of 3d31a57 with its
CI figures) under `taskset -c 0,1` with `TEST_JOBS=2` and an
empty HOME, passed with the same results in 104.4 minutes (`make -j3 lint
elab test` 5,540 s, `make coverage` 14 s, `make formal` 700 s), within the
120-minute limit of CI but with only 15.6 minutes to spare. `make
test-top-long` ran on the other six cores for its first 55 minutes. Both
cores were busy throughout (218.7 minutes of user CPU time), and
`test-mutants` (5,173 s, 2,123 s of CPU) was the longest target.

Outside CI: `make test-top-long` (longer random runs and the largest
transport blocks), `make test-lookaside-top-long`, `make schedule` (the
layer-order search; its output becomes the committed input
`rtl/gen/sx_layer_order.json`), `make tables` (writes every generated table
in place), `make fxloss`, `make faultsim`, `make synth`, `make pnr`,
`make gls` and `make model` (protocol models with rumur).

## Known issues

Every failing case is listed in `dv/known_issues.txt` with its reason. In
summary:

- Test quality is 93.56 % (lane 9 of group 5) and 93.53 % (lane 3 of
  group 17) against 95 % (`make faultsim`), after two attempts of the
  redesigned test (slices built per position, then a check-store write and
  read-back in the column test). The undetected faults are lane logic that
  322 beats do not sensitize, slice level, merge and stage logic that levels
  4 to 8 reach only through the leg sub-tests, and the group-used and zero
  selects, which the recorded grant cannot change.
- Iteration time misses its target on many active-row sets outside the
  grid, after two attempts to meet it with more gapped orders. Of the sets
  that rv sequences reach, 11,269 of 27,389 on BG1 and 26,023 of 28,775 on
  BG2 miss in the schedule model with the committed orders, by up to 42.7
  and 85.1 cycles (`make schedule`, `doc/schedule_report.txt`). Sets of
  three runs miss on 9,826 of 21,113 (BG1) and 20,995 of 22,376 (BG2), and
  the four three-run cases of `make test-seq-grid` and `make test-top` take
  170, 171, 108 and 101 cycles an iteration against 161.2, 156.8, 99.6 and
  90.8. Orders keyed by the first and second gap left 10,215 and 22,904 sets
  missing with a ROM of 273,321 bits, and a search on a few row counts fixed
  about 20 sets an added order, so the committed orders, searched against
  the 156 grid sets, stay.
- The readout of a finished code block does not overlap the next code
  block's decode. After a zero syndrome the decoder waits for the CRC
  answer, because a failing CRC continues the same code block, so each code
  block pays its start-up (22 cycles) and its readout in series.
- Intake rate at the top level is 64.00 LLRs a clock on jobs whose G is a
  multiple of 64 (`intake_boundary` in `make test-top`). The `intake` cases
  of `make test-top` reach 63.98, one beat a cycle, because each packet's
  last beat carries 56 unused lanes, and their target lines stay listed. The
  Qm 2 stream of the rate-recovery bench reaches 63.82, because its code
  blocks wait for intake buffers that the bench's combiner model releases
  late. The combiner (`make test-harq`) reaches 63.72 on new data, and its
  retransmission figure depends on the return order of the first 16 reads
  (59.81 to 63.72 over four seeds). The lookaside intake cases reach 63.92
  to 63.98 at the core's LLR input (`make test-lookaside-top`), because the
  LLR reader does not offer a beat in every cycle.
- With CTRL.ENABLE set before a stream's descriptors are written, the
  lookaside block reads eight descriptors ahead and then one at a time at
  the host read latency, so the core closes the epoch after nine of the
  twelve jobs of the retransmission intake case, and the first
  retransmission of the next epoch waits for a commit, which needs a sweep
  started after the epoch drained (25.28 LLRs a clock, `make
  test-lookaside-top-long`, intake/stream; 63.92 on new data). The spec
  allows the early close, and the wait follows its commit rule. The wait
  grew when the column test of every group test was lengthened from 96 to
  288 beats (9c1e5ea) and then to 322 beats (61beabe), which makes each
  sweep longer.
- The layer-order ROM holds 150,366 bits in gates with the gapped orders.
- The worst path of the lookaside top (an APB input to `apb_pslverr`, port
  to port) has 19.9 ps of margin within the port budgets (`make synth
  UNIT=sx_ldpc_lookaside` on 50045a3, before placement). The worst
  register-to-register paths of both tops (799.9 ps inline, `make synth
  UNIT=sx_ldpc_inline`, and 721.2 ps lookaside) run from the rate recovery into the intake's chunk store, and
  no net of either top drives more than eight macro pins. The combine pass
  adds the intake-buffer word and the slot RAM beat as they leave their
  macros, a path across two units that only a layout of both would time
  with wires.
- Every first-stage select and load of the shift network leaves a register
  of its own group in both modes, and the sweep engine gives the group
  test's steering fields a cycle ahead from registers. The lane keeps 123
  flops where about 90 would do.
- Yosys's slang front end sign-extends a one-bit select of a signed word
  when it is cast to a wider signed type, where Verilator and Icarus
  zero-extend it as the language requires. The combiner's read address in
  `sx_raterec_accum` had this pattern, so a synthesized netlist read the
  wrong intake-buffer word for odd rank words while every simulation of the
  RTL passed. In the present RTL the line widens the bit through a
  concatenation. The rest of the RTL was searched only for casts of a one-bit select, and the
  gate-level decode is the check that would find another such difference.
- Layout (`make pnr`): plain `make pnr` has not been run whole, so it is
  not shown to pass. `make pnr-plan-check` passes, so every module of every
  unit is held by a layout of the plan. Of the layouts of the plan, those
  marked "passes" in the layout table pass `make pnr-check` when run alone,
  only the planner part with the present `syn/config.mk`. Six passed only under an
  older SDC or on older RTL and have not been laid out again (the HARQ
  staging and context parts, the node-processor group part, the result
  writer part, the store group part and the gather). Not passed: the
  node-processor check-store part (OpenSTA stops with signal 11 in the
  floorplan), the whole LLR reader (killed in detailed routing when
  the shared machine ran short of memory), the job status part (not
  run), and the store bit-plane part, which routes and meets timing but
  fails its check on the empty time log of its first run. The shift network's bit-plane part met
  setup and hold after global routing and was killed the same way in
  detailed routing. The
  whole rate recovery is laid out unit by unit; laid out whole it stopped in
  clock tree synthesis (DPL-0036). Each is listed in `dv/known_issues.txt`.
  The lookaside front part passes with 15.4 ps of setup slack at WC, and the
  output check part with 39.3 ps, both on port-to-port paths timed against
  the 600 ps pass-through budget. At BC the flow warns that three arcs of the
  fast library are missing from the slow one.
- Gate-level simulation (`make gls`): the decode and the reset-from-X
  check pass on the netlist of 50045a3, whose RTL is the present RTL before
  the two glue modules were split out. They have not been run on a netlist
  of the present module hierarchy. The runs are zero-delay and check the
  netlist at its ports only.
- Formal (`make formal`): the rate-recovery invariant is proved for listed
  jobs plus simulated exhaustively at small Zc, not proved for every job.
  The saturated sum at every position and the count at every rank hold for
  five listed jobs at Zc 2 and 3 up to 28 to 37 cycles, and the count for a
  sixth up to 57, on a schedule that takes every offer at once. The count
  alone holds with every handshake free for two of them (29 and 36 cycles),
  and the zero read of fillers and positions past Ncb is proved for every
  rank map. The sums under stalls,
  jobs outside the list, two jobs in a row, a released buffer taken again
  and a reset mid-transmission have no proof: the searches over free jobs
  and free handshakes do not finish in the time `make formal` allows.
  `make test-raterec-sweep` runs every job that the job arithmetic forms at
  Zc 2 and 3 with the scoreboard twins (`a_position_once`, `a_rank_count`,
  `a_filler_zero`) on, which is simulation, not proof. The shifter
  bijection, the epoch commit rule and the abort order of the output unit
  are bounded proofs (7, 16 and 11 cycles).
- Soak (`make test-soak`, outside CI): all 100 runs of both lists pass on
  0d2ece6, whose RTL is the present RTL. A push limit holds only until the
  first abort, so the runs with one still have refused pushes (up to 8 a
  run). Each goes to the handle of a job cancelled by an abort while the
  block still takes its LLR packet, and the interface requires the refusal.
  The nine lookaside `reset` soak runs also pass on 3d31a57, with the
  register and host-region checks that every reset run makes, and their
  mid-traffic reset comes before the first completion entry. The `reset_*`
  runs of `make test-lookaside-top` reset the block with a completion entry or a result burst in flight, at
  points taken from the host port (after the address, after the data,
  around the write response), and check the register reset values, the
  host regions of every burst and a full decode after the reset.
- Coverage: the cover point of a lane failing inside an epoch after the
  spare is taken is hit by one lookaside run only, and cover points stop
  counting while a shifter fault has the assertions turned off.
- Mutants (`test-mutants`): every row is killed or proved, except the two
  waivers. Row 14 is killed by a store checker assertion on the first cycle
  after reset. Rows 19 and 30 are proved equivalent by SymbiYosys miters
  under k-induction (`make proof-store-read-bank`, `make proof-harq-ctx`),
  which the runner runs on the mutated copy. Rows 28 and 31 are waived as
  equivalent by argument, because eqy did not finish on them.
- Abort with the result side held: the interface states that the block
  drains the packets of cancelled and rejected jobs whatever its output does,
  on which the deadlock argument for the lookaside rings rests, and the
  held-output cases of both tops show it (`reject_held` in `make test-top`
  and `make test-lookaside-top`, `abort_held` in the long targets). A second
  failing sweep while cancelled results wait is reached on the lookaside top
  (`abort_twice`, `make test-lookaside-top-long`). On the inline top the same
  case fails (`make test-top-long`), because the block ran no sweep while its
  result stream was held after an abort.
- Several unit tests compare against a Python reference written by the same
  designer as the RTL. The reference model, the top-level testbenches and
  the fault tests were written from the specification.

## Packages

Python packages pinned in `requirements.txt`: numpy, scipy, py3gpp (tables,
encoding, rate matching and the floating-point decoder) and kyupy (stuck-at
fault simulation). Tools: Verilator (with verilator_coverage), slang, Yosys,
SymbiYosys, Icarus Verilog, Verible, ccache and rumur. py3gpp 0.6.0 needed
workarounds, listed in `doc/verification.rst`.
