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
  constants, kept current by `make lint`.

## Running

```
make setup   # pinned Python packages (requirements.txt)
make lint elab test
```

`make test` ends with a line `N passed, N failed`. Test cases listed in
`dv/known_issues.txt` are reported but do not fail the run. CI runs
`.ci/run`, which installs what it needs and calls `make lint elab test`.

## Known issues

- Not built yet: every unit of the decoder (job front end, LLR intake, rate
  recovery, HARQ combiner, LLR store, shift network, node-processor array,
  layer sequencer, CRC and output, online test and repair), the inline and
  lookaside tops, and the top-level testbench.
- The lookaside variant's descriptor ring and completion formats are not
  specified yet.
- No target of the requirements has been measured yet (iteration time, intake
  rate, fixed-point loss, test quality, clock).

## Packages

Python packages pinned in `requirements.txt`: numpy, scipy, py3gpp (tables,
encoding, rate matching and the floating-point decoder) and kyupy (stuck-at
fault simulation). Tools: Verilator, slang, Yosys, Icarus Verilog, Verible and
rumur.
