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
and the design review in `doc/design_review.rst`.

## Status

This repository holds the shared definitions of the block and the units that
pass their own tests. The inline top `sx_ldpc_inline` is not assembled yet, so
nothing decodes end to end.

Working and tested:
- the shared package, the interfaces between units and the RAM wrappers with
  their mapping to the ASAP7 register-file and RAM macros;
- the synchronous FIFO (`make test`, case `test-common/fifo_random`);
- the register map source, the C header and the SystemVerilog register
  constants, kept current by `make lint`;
- the base-graph, lifting-size, CRC and layer-order tables, generated from
  py3gpp by `scripts/gen_tables.py` and `scripts/schedule.py`, and their ROM
  wrappers, read back entry by entry and compared with py3gpp (`make test`,
  target `test-rom`);
- the LLR intake (`sx_llr_intake`: stream framing, code-block split with
  unequal E, chunked de-interleaving for every Qm, short and long packets) and
  rate recovery (`sx_rate_recovery`: filler skip, wrap at a truncated Ncb,
  saturating accumulation in the specified order with forwarding, double
  intake buffers), tested together against a Python model of the
  specification and against py3gpp where nothing saturates (`make test`,
  target `test-raterec`).

## Results

Iteration time predicted by the layer scheduling model (`make schedule`,
report in `doc/schedule_report.txt`). The model counts one circulant a cycle,
6 cycles from a layer's last read to its first write and strict hazard stalls.
It does not depend on Zc, so it holds for Zc of 384, 208 and 36. These are
model figures, not yet measured on RTL.

| Rate | BG1 cycles / target | BG2 cycles / target |
|---|---|---|
| 1/3 | 344 / 363.6 | 144 / 149.1 |
| 1/2 | 227 / 247.0 | 90 / 100.7 |
| 2/3 | 158 / 174.4 | 59 / 73.2 |
| 0.9 | 83 / 102.9 | 40 / 55.6 |

Intake rate of the LLR intake and rate recovery alone, from the first to the
last accepted beat of a long job (`make test`, target `test-raterec`): 62.9
to 63.4 LLRs a clock against the target of 64, depending on Qm. The combine
pass is not included yet.

## Running

```
make setup   # pinned Python packages (requirements.txt)
make lint elab test
```

`make test` ends with a line `N passed, N failed`. Test cases listed in
`dv/known_issues.txt` are reported but do not fail the run. CI runs
`.ci/run`, which installs what it needs and calls `make lint elab test`.

## Known issues

- Intake rate: the intake and rate recovery sustain 62.9 to 63.4 LLRs a clock
  against 64 (`test-raterec`). A code block's partial last chunk costs Qm
  cycles, a run across the filler start or the wrap costs one more cycle, and
  the first job waits about 40 cycles for its row start positions.
- Not built yet: the units of the decoder other than the intake and rate
  recovery (job front end, HARQ combiner, LLR store, shift network, node-processor array,
  layer sequencer, CRC and output, online test and repair), the inline and
  lookaside tops, and the top-level testbench.
- The lookaside variant's descriptor ring and completion formats are not
  specified yet.
- Active-row sets with gaps (rv 2 and rv 3 retransmissions) miss the
  iteration-time target in the scheduling model on many sets, because they
  walk the order of the gapless set and skip rows (`make schedule`: BG1 rows
  0-6 and 36-45 take 173 cycles against 172.2, BG2 rows 0-5 and 25-41 take 156
  against 138.1).
- The scheduling model does not hold the next iteration's writes for the
  syndrome decision, and the time available for it is as short as one cycle
  on BG1 with four active rows, so RTL stalls there are not yet counted.
- The layer-order ROM is large (about 148 kbit, about 24,000 generic cells).
- No target of the requirements has been measured on RTL yet (iteration time, intake
  rate, fixed-point loss, test quality, clock).

## Packages

Python packages pinned in `requirements.txt`: numpy, scipy, py3gpp (tables,
encoding, rate matching and the floating-point decoder) and kyupy (stuck-at
fault simulation). Tools: Verilator, slang, Yosys, Icarus Verilog, Verible and
rumur.
