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

The interface is specified in `doc/interface.rst`, the register map in
`doc/registers.csv` (with the generated C header `sw/include/sx_ldpc_regs.h`),
the design review in `doc/design_review.rst`, the reference model and
testbench in `doc/verification.rst` and `doc/verification_tb.rst`.

## Status

All ten units have RTL and pass their own unit tests. They are assembled in
`sx_ldpc_core` and the inline top `sx_ldpc_inline`, which lints and
elaborates clean and decodes base graph 2 and base graph 1 jobs end to end
under the top-level testbench, with results released by commit messages. Of
the top-level cases (`make test-top`, part of `make test`), 37 pass,
including the smoke suite with 20 % backpressure and 200-cycle read latency,
reset in mid-traffic, limited buffer on both base graphs, the DR-1 runs, a
HARQ mismatch, active rows with gaps and base-graph switches. The others are
listed in `dv/known_issues.txt` with their reason. The lookaside variant is
not built.

Working and tested (`make test` unless noted):
- job front end (`test-front`): the register map, the 32-entry job queue,
  the TS 38.212 parameter calculator against a Python reference on 2,400
  random descriptors, validation, dispatch, status table and interrupt;
- LLR intake and rate recovery (`test-raterec`): framing, the code-block split
  with unequal E, de-interleaving for every Qm, filler skip, wrap at a
  truncated Ncb, saturating accumulation in the specified order, compared with
  a Python model and with py3gpp where nothing saturates;
- HARQ combiner, context table and soft-buffer DMA (`test-harq`): the combine
  pass, 16 outstanding reads with out-of-order return, 24 reserved slots, the
  ping-pong halves, commit and abort, SLVERR on reads and writes;
- LLR store (`test-store`) and CRC and output (`test-out`);
- shift network (`test-shift`) and node-processor array (`test-np`) at full
  and half width, with disabled groups and the group test access;
- layer sequencer (`test-seq`), and the decode loop of sequencer, shift
  network and array decoding code blocks bit-exactly against the reference
  model (`test-seq-loop`);
- online test and repair (`test-online`) against behavioural models of its
  neighbours;
- the generated base-graph, lifting-size, CRC and layer-order tables, read
  back through the ROMs and compared with py3gpp (`test-rom`);
- the bit-exact reference model against py3gpp (`test-model`);
- the testbench's bus-functional models (`test-bfm`).

## Results

Every figure names the make target that measured it. Targets are the
requirements' figures.

Iteration time on RTL, steady state, for Zc of 384, 208 and 36 alike
(`make test-seq`; the schedule model of `make schedule` agrees):

| Rate | BG1 cycles / target | BG2 cycles / target |
|---|---|---|
| 1/3 | 345 / 363.6 | 144 / 149.1 |
| 1/2 | 227 / 247.0 | 90 / 100.7 |
| 2/3 | 158 / 174.4 | 59 / 73.2 |
| 0.9 | 83 / 102.9 | 41 / 55.6 |

Intake rate against the target of 64 LLRs a clock, 200-cycle read latency:

| Path | No write backpressure | 20 % write backpressure | Target |
|---|---|---|---|
| intake and rate recovery (`make test-raterec`) | 62.9 to 63.4 | not applicable | 64 |
| combiner, new data (`make test-harq`) | 63.3 | 50.7 | 64 |
| combiner, retransmission (`make test-harq`) | 60.9 | 48.7 | 64 |
| combiner, repetition (`make test-harq`) | 68.1 | 66.9 | 64 |

Fixed-point loss at 10 % BLER, 8 iterations, 1,000 blocks a point, model
minus py3gpp's floating-point layered decoder (`make fxloss`, outside CI):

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

Synthesis estimate at the slow corner before placement (`make synth`, outside
CI), 3,000 ps clock:

| Unit | Cells | Slack (ps) |
|---|---|---|
| sx_llr_intake | 73,082 | 1,430.7 |
| sx_rate_recovery | 63,698 | 783.6 |
| sx_layer_seq (sx_seq_top) | 56,816 | 382.2 |
| sx_shift_network (sx_shift_top) | 284,242 | 1,102.1 |
| sx_online_test | 8,250 | 1,367.3 |
| sx_llr_store | 95,540 | -6,413.6 |

The store's figure comes from an unbuffered address net that drives 252
macro pins and is not a placed result. The other units and the full top were
not synthesized in this run.

Other figures:
- sweep time: 17,498 cycles at 75.7 % decoder load against 250,000
  (`make test-online`, with behavioural models of the other units);
- code-block CRC check on the largest code block: 79 cycles
  (`make test-out`);
- decoder overhead per code block outside its iterations (`make test-seq`):
  22 cycles from taking a loaded bank to the first read, 1 cycle from the
  syndrome decision to the readout request, and a read-only pass of E + 7
  cycles for E active circulants. The bank is handed on in the cycle the
  next one is taken. The readout runs between the request and the response
  and is not overlapped with the next code block's decode;
- parameter calculator: a new job every 30 cycles, 120 cycles latency
  (`make test-front`).

## Running

```
make setup   # pinned Python packages (requirements.txt)
make lint elab test
```

`make test` ends with a line `N passed, N failed`. Test cases listed in
`dv/known_issues.txt` are reported but do not fail the run. CI runs
`.ci/run`, which installs what it needs and calls `make lint elab test`.
Outside CI: `make schedule` (layer orders and their stall report),
`make fxloss`, `make model` (protocol models with rumur).

## Known issues

- Top-level cases that fail (`make test-top`, listed in
  `dv/known_issues.txt`): in 11 cases a code block that the model decodes
  (zero syndrome, passing CRC) is reported failed, among them the review case
  of a block that becomes a codeword in its last allowed iteration; in 8 the
  trailer lacks the length or soft-buffer error flags, because the output
  unit has no source for them; in 5 STATUS still counts outstanding jobs at
  the end, because some handles are not freed after rejected jobs; in 2 the
  iteration count differs from the model. The top-level intake rate is below
  64 LLRs a clock in all 9 measured runs (52.5 to 63.7).
- Top-level per-job iteration time misses the target in 56 of 75 measured
  jobs. The figure counts each code block's start-up, readout and read-only
  pass, and the RTL unit measurement (`test-seq`) meets the target at every
  measured point.
- Intake rate misses the target of 64 LLRs a clock (table above). The intake
  loses a cycle per row at the filler start and the wrap and Qm cycles on a
  code block's partial last chunk. The combiner idles about 4 cycles a code
  block in the bank hand-over. With 20 % of write cycles refused the write
  channel carries at most 0.8 beats a cycle.
- Active-row sets with gaps (rv 2 and rv 3 retransmissions) miss the
  iteration-time target in the scheduling model on many sets, because they
  walk the order of the gapless set and skip rows (`make schedule`: BG1 rows
  0-6 and 36-45 take 173 cycles against 172.2).
- The readout of a finished code block does not overlap the next code
  block's decode. After a zero syndrome the decoder waits for the CRC answer,
  because a failing CRC continues the same code block, so each code block
  pays its start-up (22 cycles) and its readout in series.
- The layer-order ROM is large (about 148 kbit).
- The lookaside variant is not built.
- Test quality is not measured (no kyupy run). The group test cannot exercise
  the shifter wires that enter a group from other groups, so the 95 % target
  for one lane and its shifter slice is likely missed.
- The stored sweep signature comes from a Python model of the group test and
  has not been run through the real shift network and array.
- The output unit has no source for the trailer's error flags other than the
  array-failed outcome, so short, long and soft-buffer error flags appear only
  in the status table.
- A job cancelled by an abort can leave the output ahead of the abort message
  when no decoded result awaits its commit.
- The epoch manager cannot see a job start still waiting at the context table
  and relies on the front end answering within 8 cycles.
- The behaviour of a job that reads in place a pending half with a write
  error is not specified.
- The reference model applies one coverage per transmission and refuses jobs
  whose two E values cover different columns, while the RTL takes each code
  block's active rows from its own transmission, as specified.
- Synthesis (`make synth`) has run on six units only. The job front end, the
  node-processor array and the full top stopped in elaboration on a RAM
  wrapper address bug that is now fixed but not rerun. The front end keeps a
  5,120-bit status array in flops, which the flow refuses. The HARQ combiner
  synthesized to 178,628 cells at -421.9 ps, with a path from the context
  request to its ready through the unit. No layout has completed (`make pnr`):
  rate recovery stopped in detailed placement next to its macros, and most
  units are well above the size that routes in an hour. No gate-level
  simulation was run. Coverage and formal proofs are not built yet.
- The mutant table (`dv/mutants/table.csv`, deliberate test bugs applied to
  copies by `make mutants`) is drawn but not in CI. Of its 30 rows, 18 were
  killed and 1 survived (row 03 in the front end's multiplier) in a partial
  run; rows 05, 14, 19 and 20 no longer apply because their lines moved, row
  02 does not build, and the rest were not run. No run on an unchanged copy
  was made first.
- `make lint elab test` takes about 35 minutes on a loaded 8-core machine
  against the ten-minute aim.
- Several unit tests compare against a Python reference written by the same
  designer as the RTL. The reference model and the testbench were written from
  the specification alone.

## Packages

Python packages pinned in `requirements.txt`: numpy, scipy, py3gpp (tables,
encoding, rate matching and the floating-point decoder) and kyupy (stuck-at
fault simulation). Tools: Verilator, slang, Yosys, Icarus Verilog, Verible and
rumur. py3gpp 0.6.0 needed workarounds, listed in `doc/verification.rst`.
