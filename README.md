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
check. The four intake-rate target lines that miss are listed below and in
`dv/known_issues.txt`.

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
spare repair through the rings.
`make test-lookaside-top-long` runs the whole base graph 1, base graph 2 and
HARQ error suites on it, outside CI. The test of its DMA edge
(`make test-lookaside`) runs against a behavioural core.

Working and tested (`make test` unless noted):
- job front end (`test-front`, `test-front-multiplier`): the register map,
  the 32-entry job queue with handles freed as their jobs become final, the
  TS 38.212 parameter calculator against a Python reference, validation,
  dispatch, the status table with its code-block bitmap in RAM, the start
  pending signal to the epoch manager, and the interrupt;
- LLR intake and rate recovery (`test-raterec`): framing, the code-block split
  with unequal E, de-interleaving for every Qm, filler skip, wrap at a
  truncated Ncb, saturating accumulation in the specified order, compared with
  a Python model and with py3gpp where nothing saturates;
- HARQ combiner, context table and soft-buffer DMA (`test-harq`): the combine
  pass, 16 outstanding reads with out-of-order return, 24 reserved slots, the
  ping-pong halves, commit and abort, SLVERR on reads and writes, and a job
  that reads in place a pending half with a write error;
- LLR store (`test-store`) and CRC and output (`test-out`), with the trailer
  error flags and the order of cancelled results after their abort message;
- shift network (`test-shift`) and node-processor array (`test-np`) at full
  and half width, with disabled groups and the group test access;
- layer sequencer (`test-seq`) with the iteration probe, the decode loop
  decoding code blocks bit-exactly against the reference model
  (`test-seq-loop`), including blocks that become a codeword only in their
  last allowed iteration, and every active-row set of the iteration grid
  (`test-seq-grid`);
- online test and repair (`test-online`) against behavioural models of its
  neighbours, and at the top level with stuck-at faults forced by the
  testbench (`test-faults`): a failed group mapped onto the spare, half width
  at Zc above and below 192, the array-failed state, failures during a
  retransmission, the order of aborted and cancelled results, stuck shifter
  taps at every level including those that feed other groups, the
  abort-acknowledge race, and the seven protocol-model counterexamples
  (EPOCH_CLOSE between pushes, a held result stream, held write responses).
  Each group test drives the group's own columns and then the shift
  network's cross-group legs into it, and a second sub-test charges a failing
  leg to its source group or to its receiver. A bank step writes a reserved
  row of one LLR store bank through the load and decode legs and reads it
  back, with the two banks tested in turn (`test-faults` zc384/spare_bank_write,
  spare_bank_load and spare_bank_ram1);
- the generated base-graph, lifting-size, CRC and layer-order tables, read
  back through the ROMs and compared with py3gpp (`test-rom`);
- the bit-exact reference model against py3gpp (`test-model`);
- the testbench's bus-functional models (`test-bfm`), and its negative
  checks fired against the real top by faults made in the testbench
  (`test-top`);
- the mutant table of deliberate test bugs, applied to copies
  (`test-mutants`);
- the lookaside variant (`test-lookaside`, `test-lookaside-top`): ring
  reader, LLR reader, result and completion writer and host arbiter, with
  the host memory modelled by the AXI memory BFM (random latency, reads of
  one ID in order, SLVERR on chosen beats), IRQ_STATUS RESULT, COMMIT and
  ABORT raised only after the completion entry's OKAY write response, and
  the LLR read error in JOB_STATUS word 0 bit 21 (`test-lookaside`).

## Results

Every figure names the make target that measured it. Targets are the
requirements' figures.

Iteration time at the top level, per iteration, from the sequencer's
iteration probe, on the requirement's grid at 200-cycle read latency and
20 % write backpressure (`make test-top`, suite `iteration`; worst cycles
per iteration against the target of 1.1 x active circulants + 16; the rate
points are the same at Zc 384, 208 and 36 except BG2 at Zc 36, shown
separately):

| Point | BG1 worst / target | BG2 worst / target |
|---|---|---|
| rate 1/3 | 339 / 359.2 | 140 / 144.7 (Zc 36: 118 / 126.0) |
| rate 1/2 | 227 / 247.0 | 90 / 100.7 (Zc 36: 78 / 89.7) |
| rate 2/3 | 158 / 174.4 | 59 / 73.2 (Zc 36: 53 / 66.6) |
| rate 0.9 | 83 / 102.9 | 41 / 55.6 |
| rv 1, Zc 384 and 36 | 217 / 236.0 | 109 / 116.1 (Zc 36: 91 / 100.7) |
| rv 2, Zc 384 and 36 | 237 / 247.0 | 96 / 102.9 (Zc 36: 85 / 90.8) |
| rv 3, Zc 384 and 36 | 149 / 153.5 | 81 / 85.3 (Zc 36: 81 / 85.3) |

All 36 points meet the target. Outside the iterations each code block
pays a start-up of 22 cycles after the bank hand-over, the read-only pass
when its last allowed iteration ends undecided, and a readout of 76 cycles
on BG1 at Zc 384, reported under their own names in the same run.

Iteration time on the sequencer alone, steady state, for Zc of 384, 208 and
36 alike (`make test-seq`):

| Rate | BG1 cycles / target | BG2 cycles / target |
|---|---|---|
| 1/3 | 345 / 363.6 | 142 / 149.1 |
| 1/2 | 227 / 247.0 | 90 / 100.7 |
| 2/3 | 158 / 174.4 | 59 / 73.2 |
| 0.9 | 83 / 102.9 | 41 / 55.6 |

Of the 112 active-row sets that rv 0 to 3 produce at the grid's points, 95
meet the target on the RTL and 17, all on BG2 with gaps and all walking the
gapped order of 42 rows, miss by 0.5 to 4.1 cycles (`make test-seq-grid`).
The BG2 layer orders come from `make schedule` (seed 38212, a 75-minute
budget), which searches a gapless order for every row count and, where a
gapped set still misses, a gapped order that the sequencer walks instead.
BG1 keeps its earlier orders, because the searched ones slowed the BG1 rv 3
points at the top level (167 against 153.5) where the model met the target. The schedule
report (`doc/schedule_report.txt`) gives each set's lower bound over every
layer order beside its figure.

Decoder overhead per code block outside its iterations (`make test-seq`): 22
cycles from taking a loaded bank to the first read, 1 cycle from the syndrome
decision to the readout request, and a read-only pass of E + 7 cycles for E
active circulants.

Intake rate against the target of 64 LLRs a clock, with a source that never
idles, 200-cycle read latency and stalls on the soft-buffer write channel
only:

| Path | No write backpressure | 20 % write backpressure |
|---|---|---|
| top level, new data, E = 2 Ncb' (`make test-top`, suite `intake`) | 63.73 | 63.73 |
| top level, rv 2 retransmissions, E = 2 Ncb' (`make test-top`) | 63.79 | 63.79 |
| lookaside, new data, at the core's LLR input, host reads after 200 cycles (`make test-lookaside-top`) | 63.74 | 63.76 |
| lookaside, rv 2 retransmissions (`make test-lookaside-top`) | 63.79 | 63.79 |
| intake and rate recovery (`make test-raterec`) | 63.02 to 63.54 | not applicable |
| combiner, new data, E = Ncb (`make test-harq`) | 63.28 | 50.69 |
| combiner, retransmission, E = Ncb (`make test-harq`) | 61.14 | 51.01 |
| combiner, repetition (`make test-harq`) | 68.09 | 66.88 |

The inline top-level streams time six jobs, 906,288 LLRs, of low-rate code
blocks with E = 2 Ncb', for which the decode loop is not the bottleneck. The
first transmissions ahead of the timed retransmissions have the same E, and
that case runs all its jobs in one epoch. The lookaside streams run the same
cases with the LLRs read from host memory after 200 cycles, every job
queued before CTRL.ENABLE is set, timed at the core's LLR input as on the
inline top.

Fixed-point loss at 10 % BLER, 8 iterations, 1,000 blocks a point, model
minus py3gpp's floating-point layered decoder (`make fxloss`, outside CI, not
rerun this time):

| Configuration | Loss (dB) | Target (dB) |
|---|---|---|
| BG1 Zc 104, rate 1/3 | -1.21 | 0.25 |
| BG1 Zc 64, rate 1/2 | -0.96 | 0.25 |
| BG1 Zc 36, rate 8/9 | -0.22 | 0.25 |
| BG2 Zc 104, rate 1/5 | -1.08 | 0.25 |
| BG2 Zc 52, rate 1/2 | -0.50 | 0.25 |
| BG2 Zc 20, rate 2/3 | -0.21 | 0.25 |

py3gpp's default algorithm is min-sum without correction. Against its
normalized min-sum (0.75) the model is within +0.03 dB on the same six
configurations. The LLR scale and the offset were chosen on five of these
configurations, so the figures are not independent of that choice.

Online test and repair:

| Quantity | Measured | Target | Make target |
|---|---|---|---|
| groups whose real shift network and array reproduce the stored signature, spare included | 25 of 25 | 25 | `test-faults` |
| sweep time, real units | 19,690 cycles at 71.5 % decoder load | 250,000 cycles at 75 % load | `test-faults` |
| sweep time, behavioural neighbours | 38,879 cycles at 79.2 % load | 250,000 cycles at 75 % load | `test-online` |
| collapsed stuck-at faults detected in one lane and its shifter slice | 69.40 % of 7,788 (70.12 % without 40 leg bits that have no source in the array) | 95 % | `faultsim`, outside CI |

The bank step adds 17 cycles to each group test, during which the store
takes no column, and a sweep of the 25 groups with the decoder idle takes
5,569 cycles (`test-faults`). The sweep case of `test-faults` reached
71.5 % decoder load, below the stated 75 %, so its figure is not yet
measured as the requirement states it.

Synthesis estimate at the slow corner before placement, 3,000 ps clock
(`make synth`, outside CI; details in `doc/implementation.rst`). The full
core is synthesized hierarchically: each unique module is mapped once (the
400 lanes are one `sx_np_lane`) and OpenSTA times the stitched netlist, so
paths that cross unit boundaries are timed too. The full-core run used main
after the array, shift network, store and sequencer timing changes and the
bank step; the lane and the lookaside units were run on their own.

| Unit | Cells | Macros | Area (µm²) | Worst slack (ps) | Run |
|---|---|---|---|---|---|
| sx_job_front | 71,406 | 9 | 12,555 | 947.1 | in the full core |
| sx_llr_intake | 61,145 | 0 | 8,997 | 1,140.5 | in the full core |
| sx_rate_recovery | 77,857 | 64 | 27,100 | 1,036.7 | in the full core |
| sx_harq_combiner | 183,269 | 36 | 34,414 | 1,216.9 | in the full core |
| sx_llr_store | 95,137 | 252 | 80,608 | 1,770.8 | in the full core |
| sx_layer_seq | 61,007 | 0 | 7,357 | 1,780.3 | in the full core |
| sx_shift_network | 369,709 | 0 | 42,159 | 1,754.8 | in the full core |
| sx_np_array | 625,904 | 162 | 194,164 | -1,554.4 | in the full core, 813 failing endpoints on the check-store address |
| sx_np_lane | 1,561 (123 flops) | 0 | 191.6 | 351.8 | `make synth UNITS=sx_np_lane` |
| sx_crc_output | 60,659 | 4 | 9,400 | 1,576.8 | in the full core |
| sx_online_test | 14,151 | 0 | 1,760 | 1,944.7 | in the full core |
| sx_ldpc_core under sx_ldpc_inline | 1,620,314 (156,500 flops) | 527 | 418,522 | -1,554.4 | `make synth UNIT=sx_ldpc_inline`; Yosys 46 min at 1.8 GB peak, OpenSTA 7 min at 6.1 GB peak |
| lookaside units without the core | 83,367 | 25 | 18,181 | 529.8 | `make synth UNIT=sx_ldpc_lookaside SYN_BLACKBOX=sx_ldpc_core`, before the interrupt and status changes |

The one failing path of the full core runs from the sequencer's state
through `p1_next_valid` to the select of the node-processor array's
check-store address (`check_read ? np.p1_next_row : row_q[store_slot]`),
whose two gates each drive 58 to 66 macro address pins. The earlier full-core
run, before the per-group registers of the array and the shift network, gave
-10,888.9 ps.

"In the full core" means `make synth UNIT=sx_ldpc_inline`, slack timed in
the whole netlist. The LLR intake is dominated by its chunk store (8,192
flops holding two chunks of eight 64-LLR slots, each with a hold multiplexer
because the library has no enable flop) and then by the row gather that
de-interleaves one row for every Qm. Rate recovery is dominated by its
512-bit datapath: the rotator that places a run on its rank lanes, the window
rotator that maps the combiner's position words onto rank words, and the
forwarding select ahead of the 128 saturating adders. The shift network is
two merged 9-level networks (up by s and down by Z - s) of 10-bit lanes with
four inputs a level (pass, near, past a skipped group, zero), registered at
two stage cuts, and the library's don't-use list leaves no 2:1 mux, so a
four-input select maps to about three cells.

Other figures:
- code-block CRC check on the largest code block: 79 cycles
  (`make test-out`);
- parameter calculator: a new job every 30 cycles, 120 cycles latency
  (`make test-front`);
- lookaside LLR reader: 1.0 beats a cycle over 1,024 beats at 200-cycle host
  read latency (`make test-lookaside`, against a behavioural core);
- `make test-top-long` (outside CI): 20 of 20 runs pass, three long random
  runs of 400 jobs each (every lifting size of both base graphs, up to 40
  code blocks a job, in the first run the largest transport blocks with 152
  code blocks) and the base graph 1 and 2 suites one job at a time; about
  1 h 30 min on a loaded machine, 13 minutes of it the build.

## Running

```
make setup   # pinned Python packages (requirements.txt)
make -j3 lint elab test
```

`make test` ends with a line `N passed, N failed`. Test cases listed in
`dv/known_issues.txt` are reported but do not fail the run. CI runs
`.ci/run`, which installs what it needs and calls `make -j3 lint elab test`,
so that lint and elab run beside the tests, and prints the run time of each
step and target. `make test` runs its targets side by side
(`scripts/run_targets.py`, `TEST_JOBS`), starts none while less than
`TEST_MIN_FREE_MB` of memory is available, and builds the inline top-level
testbench once for `test-top` and `test-faults`. Every Verilator build
compiles through an object cache in `build/objcache`
(`scripts/objcache.py`), so an unchanged C++ file compiles once per run,
the mutant copies included, and under `make test` the mutant baseline of a
unit target is that target's own result. `.ci/run` on a clean clone took
29.2 minutes on this 8-core machine (`make -j3 lint elab test` 1,747 s,
with a full-core synthesis running beside it), against the half-hour
aim. Outside CI: `make test-top-long`
(longer random runs and the largest transport blocks),
`make test-lookaside-top-long`, `make schedule`
(layer orders and their stall report), `make tables`, `make fxloss`,
`make faultsim`, `make synth`, `make pnr` and `make model` (protocol models
with rumur).

## Known issues

Every failing case is listed in `dv/known_issues.txt` with its reason. In
summary:

- Test quality is 69.40 % against 95 % (`make faultsim`). Most undetected
  faults lie in the lane's check-state flops, their slot selects and the
  logic behind them, which the stored program never observes from a known
  state. The recording of the group test (`dv/tb/sx_fault_record.sv`) also
  starts only 48 cycles before the test.
- 17 BG2 active-row sets with gaps miss the iteration target by 0.5 to 4.1
  cycles (`test-seq-grid`), all on the gapped order of 42 rows. The order
  search was tried twice; the report gives each set's lower bound, which is
  well below the target, so a better order may exist.
- The readout of a finished code block does not overlap the next code
  block's decode. After a zero syndrome the decoder waits for the CRC
  answer, because a failing CRC continues the same code block, so each code
  block pays its start-up (22 cycles) and its readout in series.
- Intake rate misses 64 LLRs a clock. At the top level new data reaches
  63.73 and rv 2 retransmissions 63.79 LLRs a clock, because rate recovery
  takes one run a cycle and a code block's partial last chunk still takes
  Qm runs. A run that crosses the wrap at Ncb' takes two cycles, and the
  first job of a stream waits for its setup. A code block with
  E = Ncb = 25,344 writes 400 beats for 396 beats of LLRs, which bounds the
  combine at 63.36 LLRs a clock, and with 20 % of write cycles refused at
  50.7; new data reaches 50.69 there. The intake was reworked twice.
- With CTRL.ENABLE set before a stream's descriptors are written, the
  lookaside block reads eight descriptors ahead and then one at a time at
  the host read latency, so the core closes the epoch after nine of the
  twelve jobs of the retransmission intake case, and the first
  retransmission of the next epoch waits for a commit (38.51 LLRs a clock,
  `make test-lookaside-top-long`, intake/stream). The spec allows the early
  close.
- The layer-order ROM holds 135,706 bits in gates with the gapped orders,
  up from 120,774.
- Synthesis of the full core (`make synth UNIT=sx_ldpc_inline`, before
  placement) misses the clock in one place after two attempts: the
  check-store address select of `sx_np_array` drives 58 to 66 macro address
  pins from the sequencer's `p1_next_valid` (-1,554.4 ps, 813 failing
  endpoints; -10,888.9 ps before the per-group registers). Registering that
  address beside each macro group, fed a cycle early as in the LLR store,
  would remove it. `np.p1_index` and `np.p1_slot` still reach the 25 groups
  unregistered, and in a group test the shift network's first-stage selects
  come from the test engine without a group register. The lane keeps 123
  flops where about 90 would do. No layout has completed (`make pnr`) and
  no gate-level simulation was run. Coverage and formal proofs are not
  built yet, apart from the proof of mutant row 30.
- Mutants (`test-mutants`): row 19 (a reset value in the LLR store that
  changes no output) survives and is listed, without an eqy proof. Row 14 is
  killed by a store checker assertion on the first cycle after reset. Row 30
  is proved equivalent by `make proof-harq-ctx` (SymbiYosys, k-induction),
  which the runner runs on the mutated copy. Rows 28 and 31 are waived as
  equivalent by argument, because eqy did not finish on them.
- Lookaside variant: only a stuck node-processor result bit is forced at
  its top level (lane_fault/spare in `make test-lookaside-top`,
  lane_fault_retx in `make test-lookaside-top-long`). The LLR read error in
  JOB_STATUS is kept per handle with a push sequence bit, and no test
  reaches the case of a cancelled job's packet ending after its handle was
  pushed again.
- Several unit tests compare against a Python reference written by the same
  designer as the RTL. The reference model, the top-level testbenches and
  the fault tests were written from the specification.
- The object cache of the Verilator builds (`scripts/objcache.py`) is a
  script of the project's own, where the standard tool (ccache) is not
  installed on this machine.

## Packages

Python packages pinned in `requirements.txt`: numpy, scipy, py3gpp (tables,
encoding, rate matching and the floating-point decoder) and kyupy (stuck-at
fault simulation). Tools: Verilator, slang, Yosys, Icarus Verilog, Verible and
rumur. py3gpp 0.6.0 needed workarounds, listed in `doc/verification.rst`.
