#!/usr/bin/env python3
# Iteration-time blocks for every active-row set of the grid

import argparse
import sys
from pathlib import Path

import seq_cases

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "scripts"))
import schedule  # noqa: E402

MAX_ITER = 6


def build(seed):
    """One measured block per distinct set, at the lifting size of its first point."""
    writer = seq_cases.Writer(seed)
    seen = set()
    for point in schedule.grid_sets():
        key = (point["bg"], point["active"])
        if key in seen:
            continue
        seen.add(key)
        name = f"grid_bg{point['bg']}_{seq_cases.spans(point['active'])}"
        case = writer.case(name, "perf")
        writer.block(case, point["bg"], point["zc"], list(point["active"]), MAX_ITER)
    return writer


def main():
    parser = argparse.ArgumentParser(description="Write the grid's iteration-time blocks.")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    writer = build(args.seed)
    writer.write(Path(args.out))
    print(f"seq_grid_cases: {len(writer.blocks)} code blocks, one per distinct active-row set")
    return 0


if __name__ == "__main__":
    sys.exit(main())
