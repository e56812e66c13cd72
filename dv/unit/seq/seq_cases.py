#!/usr/bin/env python3
# Code blocks for the layer sequencer testbench

import argparse
import json
import random
import sys
from pathlib import Path

import seq_spec as spec

FIELDS = (
    "id", "case", "bg", "zc", "ils", "zc_exp", "active", "max_iter", "offset", "mode",
    "layers", "done_latency", "zero", "ro_zero", "crc", "load_gap", "req_delay",
    "resp_delay", "finish_delay", "sweep_at", "sweep_len", "reset_at", "seed",
)


class Writer:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.blocks = []
        self.cases = []

    def case(self, name, kind, **extra):
        self.cases.append(dict(name=name, kind=kind, **extra))
        return len(self.cases) - 1

    def block(self, case, bg, zc, active, max_iter, zero=(), ro_zero=0, crc=(), mode=spec.MODE_FULL,
              done_latency=3, load_gap=2, req_delay=1, resp_delay=4, finish_delay=1, sweep_at=0,
              sweep_len=0, reset_at=0, offset=None):
        ils, zc_exp = spec.lifting()[zc]
        active = sorted(set(active))
        assert all(r in active for r in range(4)) and max(active) < spec.ROWS[bg]
        split = mode == spec.MODE_HALF and zc > spec.ZC_HALF_MAX
        record = dict(
            id=len(self.blocks), case=case, bg=bg, zc=zc, ils=ils, zc_exp=zc_exp,
            active=sum(1 << r for r in active), max_iter=max_iter,
            offset=self.rng.randrange(16) if offset is None else offset, mode=mode,
            layers=len(active) * (2 if split else 1), done_latency=done_latency,
            zero=sum(1 << (i - 1) for i in zero), ro_zero=ro_zero,
            crc=sum(1 << k for k in crc), load_gap=load_gap, req_delay=req_delay,
            resp_delay=resp_delay, finish_delay=finish_delay, sweep_at=sweep_at,
            sweep_len=sweep_len, reset_at=reset_at, seed=self.rng.randrange(1 << 30),
        )
        self.blocks.append(record)
        return record

    def write(self, folder):
        folder.mkdir(parents=True, exist_ok=True)
        lines = []
        for b in self.blocks:
            values = []
            for name in FIELDS:
                if name == "active":
                    values.append(f"{b[name]:012x}")
                elif name == "zero":
                    values.append(f"{b[name]:016x}")
                elif name == "crc":
                    values.append(f"{b[name]:08x}")
                else:
                    values.append(str(b[name]))
            lines.append(" ".join(values))
        (folder / "blocks.txt").write_text("\n".join(lines) + "\n")
        (folder / "count.txt").write_text(f"{len(self.blocks)}\n")
        (folder / "cases.json").write_text(json.dumps(
            {"fields": FIELDS, "cases": self.cases, "blocks": self.blocks}, indent=1))


def spans(rows):
    """Rows as runs of consecutive numbers, for case names."""
    runs = []
    for row in sorted(rows):
        if runs and row == runs[-1][1] + 1:
            runs[-1][1] = row
        else:
            runs.append([row, row])
    return "_".join(f"{a}-{b}" if a != b else f"{a}" for a, b in runs)


def rows_upto(n):
    return list(range(n))


def random_active(rng, bg):
    rows = spec.ROWS[bg]
    pick = rng.random()
    if pick < 0.5:
        return rows_upto(rng.randint(4, rows))
    if pick < 0.8:
        a = rng.randint(3, rows - 3)
        b = rng.randint(a + 2, rows - 1)
        c = rng.randint(b, rows - 1)
        return rows_upto(a + 1) + list(range(b, c + 1))
    return rows_upto(4) + [r for r in range(4, rows) if rng.random() < 0.4]


def build(seed):
    w = Writer(seed)
    rng = w.rng
    sizes = sorted(spec.lifting())

    # Iteration time at the measured points
    for bg in (1, 2):
        for rate in spec.RATES:
            n = spec.rate_rows(bg, rate)
            for zc in (384, 208, 36):
                name = f"perf_bg{bg}_r{rate.numerator}-{rate.denominator}_z{zc}"
                case = w.case(name, "perf", rate=str(rate))
                w.block(case, bg, zc, rows_upto(n), 6)

    # Syndrome, CRC and the read-only pass
    c = w.case("stop_crc_pass", "function")
    w.block(c, 2, 52, rows_upto(12), 8, zero=[3], crc=[0])
    c = w.case("stop_crc_fail_then_pass", "function")
    w.block(c, 1, 96, rows_upto(10), 8, zero=[2, 5], crc=[1])
    c = w.case("stop_first_iteration", "function")
    w.block(c, 1, 384, rows_upto(46), 8, zero=[1], crc=[0])
    c = w.case("final_zero_syndrome", "function")
    w.block(c, 2, 120, rows_upto(20), 4, zero=[4])
    c = w.case("final_zero_after_crc_fail", "function")
    w.block(c, 1, 15, rows_upto(8), 5, zero=[2, 5])
    c = w.case("read_only_pass_clean", "function")
    w.block(c, 1, 176, rows_upto(30), 3, ro_zero=1)
    c = w.case("read_only_pass_fail", "function")
    w.block(c, 2, 30, rows_upto(42), 3)
    c = w.case("single_iteration", "function")
    w.block(c, 2, 2, rows_upto(4), 1)
    c = w.case("single_iteration_zero", "function")
    w.block(c, 1, 3, rows_upto(5), 1, zero=[1], crc=[0])
    for latency in (1, 2, 4, 6):
        c = w.case(f"done_latency_{latency}", "function")
        w.block(c, 2, 384, rows_upto(22), 5, zero=[3], crc=[1], done_latency=latency)
    c = w.case("slow_check", "function")
    w.block(c, 1, 256, rows_upto(13), 6, zero=[2, 4], crc=[1], req_delay=20, resp_delay=40,
            finish_delay=15)

    # Active rows with gaps
    for bg, active in ((1, rows_upto(7) + list(range(36, 46))),
                       (2, rows_upto(6) + list(range(25, 42))),
                       (1, rows_upto(4) + list(range(20, 31))),
                       (2, rows_upto(4) + [41]),
                       (1, rows_upto(4) + [45])):
        c = w.case(f"gap_bg{bg}_{spans(active)}", "function")
        w.block(c, bg, rng.choice(sizes), active, 3)
    for k in range(4):
        bg = 1 + k % 2
        c = w.case(f"gap_scattered_{k}", "function")
        active = rows_upto(4) + [r for r in range(4, spec.ROWS[bg]) if rng.random() < 0.3]
        w.block(c, bg, rng.choice(sizes), active, 2 + k, zero=[2] if k == 1 else [])

    # Half width, split into two passes above Zc 192
    c = w.case("half_split_bg1_z384", "function")
    w.block(c, 1, 384, rows_upto(46), 3, mode=spec.MODE_HALF)
    c = w.case("half_split_bg2_z208", "function")
    w.block(c, 2, 208, rows_upto(12), 3, mode=spec.MODE_HALF)
    c = w.case("half_split_bg1_z240_gap", "function")
    w.block(c, 1, 240, rows_upto(5) + list(range(30, 40)), 2, mode=spec.MODE_HALF)
    c = w.case("half_split_stop", "function")
    w.block(c, 2, 384, rows_upto(22), 6, zero=[2, 3], crc=[1], mode=spec.MODE_HALF)
    c = w.case("half_one_pass_z192", "function")
    w.block(c, 2, 192, rows_upto(22), 3, mode=spec.MODE_HALF)
    c = w.case("half_one_pass_z104", "function")
    w.block(c, 1, 104, rows_upto(13), 3, mode=spec.MODE_HALF)

    # Short code blocks back to back, switching base graph and Zc
    c = w.case("back_to_back_short", "idle")
    for k in range(8):
        if k % 2:
            w.block(c, 1, 9, rows_upto(5), 2, zero=[1], crc=[0], load_gap=0, req_delay=0,
                    resp_delay=1, finish_delay=0)
        else:
            w.block(c, 2, 7, rows_upto(4), 2, zero=[1], crc=[0], load_gap=0, req_delay=0,
                    resp_delay=1, finish_delay=0)

    # Test engine hand-over
    c = w.case("sweep_mid_decode", "function")
    w.block(c, 1, 64, rows_upto(20), 4, sweep_at=60, sweep_len=25)
    w.block(c, 2, 44, rows_upto(9), 2, load_gap=0)
    c = w.case("sweep_while_idle", "function")
    w.block(c, 2, 5, rows_upto(4), 1, zero=[1], crc=[0], sweep_at=400, sweep_len=10)
    w.block(c, 1, 11, rows_upto(6), 2, load_gap=200)

    # Reset in mid-decode and while the CRC is checked, then a block at once
    c = w.case("reset_mid_decode", "function")
    w.block(c, 1, 384, rows_upto(46), 6, reset_at=300)
    w.block(c, 2, 208, rows_upto(12), 2, load_gap=0)
    c = w.case("reset_in_check", "function")
    w.block(c, 2, 36, rows_upto(10), 4, zero=[2], resp_delay=60, reset_at=-20)
    w.block(c, 1, 36, rows_upto(10), 2, load_gap=0)

    # Random code blocks
    for k in range(30):
        bg = rng.choice((1, 2))
        zc = rng.choice(sizes)
        max_iter = rng.randint(1, 8)
        zero = [i for i in range(1, max_iter + 1) if rng.random() < 0.25]
        crc = [k2 for k2 in range(8) if rng.random() < 0.4]
        mode = spec.MODE_HALF if rng.random() < 0.25 else spec.MODE_FULL
        c = w.case(f"random_{k}", "function")
        w.block(c, bg, zc, random_active(rng, bg), max_iter, zero=zero,
                ro_zero=int(rng.random() < 0.5), crc=crc, mode=mode,
                done_latency=rng.randint(1, 6), load_gap=rng.randint(0, 6),
                req_delay=rng.randint(0, 6), resp_delay=rng.randint(1, 12),
                finish_delay=rng.randint(0, 5))
    return w


def main():
    parser = argparse.ArgumentParser(description="Write the sequencer test blocks.")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    writer = build(args.seed)
    writer.write(Path(args.out))
    print(f"seq_cases: {len(writer.blocks)} code blocks in {len(writer.cases)} cases")
    return 0


if __name__ == "__main__":
    sys.exit(main())
