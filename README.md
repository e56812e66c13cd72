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
check. The eight target lines that miss are listed below and in
`dv/known_issues.txt`.

The lookaside top lints and elaborates clean and passes the test of its DMA
edge (`make test-lookaside`) against a behavioural core. Its one case with the
real core (`make test-lookaside-top`) is a rejected job, which passes, so no
job has yet been decoded through the descriptor ring, and the top-level
suites of the lookaside variant are not written.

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
  retransmission, and the order of aborted and cancelled results;
- the generated base-graph, lifting-size, CRC and layer-order tables, read
  back through the ROMs and compared with py3gpp (`test-rom`);
- the bit-exact reference model against py3gpp (`test-model`);
- the testbench's bus-functional models (`test-bfm`), and its negative
  checks fired against the real top by faults made in the testbench
  (`test-top`);
- the mutant table of deliberate test bugs, applied to copies
  (`test-mutants`).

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
| rate 1/3 | 339 / 359.2 | 140 / 144.7 (Zc 36: 119 / 126.0) |
| rate 1/2 | 227 / 247.0 | 90 / 100.7 (Zc 36: 79 / 89.7) |
| rate 2/3 | 158 / 174.4 | 59 / 73.2 (Zc 36: 53 / 66.6) |
| rate 0.9 | 83 / 102.9 | 41 / 55.6 |
| rv 1, Zc 384 and 36 | 217 / 236.0 | 109 / 116.1 (Zc 36: 92 / 100.7) |
| rv 2, Zc 384 and 36 | 237 / 247.0 | **105 / 102.9** (Zc 36: **98 / 90.8**) |
| rv 3, Zc 384 and 36 | 149 / 153.5 | **98 / 85.3** (Zc 36: **98 / 85.3**) |

32 of the 36 points meet the target. The four BG2 retransmissions in bold,
whose active rows have gaps, miss. Outside the iterations each code block
pays a start-up of 22 cycles after the bank hand-over, the read-only pass
when its last allowed iteration ends undecided, and a readout of 76 cycles
on BG1 at Zc 384, reported under their own names in the same run.

Iteration time on the sequencer alone, steady state, for Zc of 384, 208 and
36 alike (`make test-seq`):

| Rate | BG1 cycles / target | BG2 cycles / target |
|---|---|---|
| 1/3 | 345 / 363.6 | 144 / 149.1 |
| 1/2 | 227 / 247.0 | 90 / 100.7 |
| 2/3 | 158 / 174.4 | 59 / 73.2 |
| 0.9 | 83 / 102.9 | 41 / 55.6 |

Of the 112 active-row sets that rv 0 to 3 produce at the grid's points, 66
meet the target on the RTL and 46, all on BG2 with gaps, miss
(`make test-seq-grid`; the worst, rows 0-3 and 17-41, takes 184 cycles
against 162.3). The layer orders were searched for the gapless sets only.

Decoder overhead per code block outside its iterations (`make test-seq`): 22
cycles from taking a loaded bank to the first read, 1 cycle from the syndrome
decision to the readout request, and a read-only pass of E + 7 cycles for E
active circulants.

Intake rate against the target of 64 LLRs a clock, with a source that never
idles, 200-cycle read latency and stalls on the soft-buffer write channel
only:

| Path | No write backpressure | 20 % write backpressure |
|---|---|---|
| top level, new data, E = 2 Ncb' (`make test-top`, suite `intake`) | 63.28 | 63.28 |
| top level, rv 2 retransmissions, E = 2 Ncb' (`make test-top`) | 60.60 | 60.52 |
| intake and rate recovery (`make test-raterec`) | 62.9 to 63.4 | not applicable |
| combiner, new data, E = Ncb (`make test-harq`) | 63.28 | 50.69 |
| combiner, retransmission, E = Ncb (`make test-harq`) | 61.14 | 51.01 |
| combiner, repetition (`make test-harq`) | 68.09 | 66.88 |

The top-level streams hold 453,144 LLRs of low-rate code blocks with
repetition, for which the decode loop is not the bottleneck.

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
| sweep time, real units | not measured at 75 %: 17,200 cycles at 83.4 % load, 2,852 cycles idle | 250,000 cycles at 75 % load | `test-faults` |
| sweep time, behavioural neighbours | 19,570 cycles at 77.2 % load | 250,000 cycles at 75 % load | `test-online` |
| collapsed stuck-at faults detected in one lane and its shifter slice | 61.4 % of 9,384 (63.6 % without the 184 cross-group leg bits) | 95 % | `faultsim`, outside CI |

Synthesis estimate at the slow corner before placement, 3,000 ps clock
(`make synth`, outside CI; each unit on its own, details in
`doc/implementation.rst`):

| Unit | Cells | Macros | Worst slack (ps) | Run |
|---|---|---|---|---|
| sx_job_front | 66,490 | 9 | 365.4 | `make synth UNITS=sx_job_front` |
| sx_llr_intake | 72,971 | 0 | 1,430.7 | `make synth UNITS=sx_llr_intake` |
| sx_rate_recovery | 63,698 | 64 | 783.6 | earlier `make synth` |
| sx_harq_combiner | 177,421 | 36 | -578.0 | `make synth UNITS=sx_harq_combiner`, before the context lookup was registered |
| sx_llr_store | 87,283 | 252 | -8,874.8 | `make synth UNITS=sx_llr_store` |
| sx_layer_seq (sx_seq_top) | 56,816 | 0 | 382.2 | earlier `make synth` |
| sx_shift_network (sx_shift_top) | 284,242 | 0 | 1,102.1 | earlier `make synth` |
| sx_crc_output | 64,512 | 4 | 932.3 | `make synth UNITS=sx_crc_output` |
| sx_online_test | 8,250 | 0 | 1,367.3 | earlier `make synth` |
| sx_np_top | not finished | | | `make synth UNITS=sx_np_top`, stopped in technology mapping after more than an hour |
| sx_ldpc_core under sx_ldpc_inline | not finished | | | `make synth` |

Other figures:
- code-block CRC check on the largest code block: 79 cycles
  (`make test-out`);
- parameter calculator: a new job every 30 cycles, 120 cycles latency
  (`make test-front`);
- lookaside LLR reader: 1.0 beats a cycle over 1,024 beats at 200-cycle host
  read latency (`make test-lookaside`, against a behavioural core).

## Running

```
make setup   # pinned Python packages (requirements.txt)
make -j3 lint elab test
```

`make test` ends with a line `N passed, N failed`. Test cases listed in
`dv/known_issues.txt` are reported but do not fail the run. CI runs
`.ci/run`, which installs what it needs and calls `make -j3 lint elab test`,
so that lint and elab run beside the tests, and prints the run time of each
target. Outside CI: `make test-top-long`
(longer random runs and the largest transport blocks), `make schedule`
(layer orders and their stall report), `make tables`, `make fxloss`,
`make faultsim`, `make synth`, `make pnr` and `make model` (protocol models
with rumur).

## Known issues

Every failing case is listed in `dv/known_issues.txt` with its reason. In
summary:

- Forced faults that the group test does not see (`test-faults`): a stuck
  bit on one lane's LLR store write data, and stuck shifter taps at levels
  that feed lanes of other groups, pass every group test, so an epoch
  commits wrong decoded bits. The stored vectors enter at the shift network
  and every source from outside the group under test is driven with zero,
  so the bank path and the cross-group legs are never exercised. This is
  known data corruption after a lane defect, and the extension of the test
  access it needs changes the architecture and has not been reviewed or
  built.
- Test quality is 61.4 % against 95 % (`make faultsim`). kyupy's fault-free
  simulation also differs from the recorded RTL at some lane outputs where
  a four-valued Icarus run of the same netlist agrees with the RTL, so the
  figure is not yet trusted.
- The sweep time with the real units has not been measured at 75 % load.
  The load case gives one sweep at 83.4 % load (17,200 cycles) and the
  others with the decoder idle (2,852 cycles), and its job mix has not been
  tuned into the 70 to 80 % window.
- Seven protocol-model counterexamples and the abort-acknowledge race are
  not top-level tests yet, because the MAC and memory models cannot hold
  the result stream or write responses, or push between an abort message
  and its acknowledge.
- Four BG2 retransmission points of the top-level iteration grid miss the
  target: rv 2 at Zc 384 (105 against 102.9) and at Zc 36 (98 against
  90.8), and rv 3 at Zc 384 and 36 (98 against 85.3).
- 46 BG2 active-row sets with gaps miss the iteration target
  (`test-seq-grid`). The joint search over the gapless and gapped sets is in
  `scripts/schedule.py` but has not finished a full run, so the committed
  orders still come from the search of the gapless sets alone.
- The readout of a finished code block does not overlap the next code
  block's decode. After a zero syndrome the decoder waits for the CRC
  answer, because a failing CRC continues the same code block, so each code
  block pays its start-up (22 cycles) and its readout in series.
- Intake rate misses 64 LLRs a clock. At the top level new data reaches
  63.28 and rv 2 retransmissions 60.52 to 60.60 LLRs a clock. A
  retransmission loses rate because the memory returns bursts in random
  order while the combine pass takes them in position order, and 16 reads in
  flight leave little margin over 200 cycles of latency. Rate recovery
  accumulates one piece a cycle, so a run that crosses the filler start or
  the Ncb wrap takes a second cycle and a code block's partial last chunk
  takes Qm runs. A code block with E = Ncb = 25,344 writes 400 beats for 396
  beats of LLRs, which bounds the combine at 63.36 LLRs a clock, and with
  20 % of write cycles refused at 0.8 of that (50.7).
- The layer-order ROM still holds 120,774 bits in gates, down from 150,374
  (`make tables`).
- Synthesis: the LLR store fails at -8,874.8 ps because one gate drives the
  read address of 252 macro pins (and -3,618.5 ps on the write address); the
  fix, per-group address registers fed a cycle early by the sequencer,
  readout and array, changes three units and is not made. The HARQ
  combiner's failing path was registered in the RTL but not synthesized
  again. The node-processor lane builds 7 adders and 141 flops where the
  update needs 2 and about 90. The full core has not finished synthesis on
  this machine. No layout has completed (`make pnr`) and no gate-level
  simulation was run. Coverage and formal proofs are not built yet.
- Mutants (`test-mutants`): rows 14 and 19 (reset values in the LLR store
  that no test observes) and 30 (a reset value in the context table that
  cannot be seen) survive and are listed. Rows 28 and 31 are waived as equivalent by
  argument, because eqy did not finish on them.
- Lookaside variant: the ring registers sit in a block at the top that
  forwards other register accesses to the core, so those take 5 cycles
  instead of 2 (up to 7 while a descriptor is queued). An LLR read error
  ends the job's packet, so every later LLR of that job is zero, and an
  error on the packet's last beat sets no short-packet flag. The testbench
  memory model cannot serve the host port, which uses one ID for all
  traffic, so the lookaside top-level suites still need an in-order host
  memory model.
- Several unit tests compare against a Python reference written by the same
  designer as the RTL. The reference model, the top-level testbench and the
  fault tests were written from the specification.
- `make lint elab test` took 42 minutes on an idle 8-core machine
  (`.ci/run`: lint 256 s, elab 611 s, mutants 601 s), against the
  half-hour aim.

## Packages

Python packages pinned in `requirements.txt`: numpy, scipy, py3gpp (tables,
encoding, rate matching and the floating-point decoder) and kyupy (stuck-at
fault simulation). Tools: Verilator, slang, Yosys, Icarus Verilog, Verible and
rumur. py3gpp 0.6.0 needed workarounds, listed in `doc/verification.rst`.
