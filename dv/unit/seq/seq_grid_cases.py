#!/usr/bin/env python3
# Iteration-time blocks for every active-row set of the grid and the three-run examples

import argparse
import sys
from pathlib import Path

import seq_cases

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "scripts"))
import schedule  # noqa: E402

MAX_ITER = 6
EXAMPLE_ZC = 36


def model_cycles(orders, bg, active):
    """Cycles per iteration of the schedule model on the committed orders."""
    return schedule.set_result(orders, schedule.load_rows(bg), bg, tuple(active))[1]


def build(seed):
    """One measured block per distinct set, at the lifting size of its first point.

    The grid's sets come first, then the three-run examples of the schedule
    report at Zc 36. Each case carries the schedule model's figure, which the
    check compares with the measured cycles.
    """
    writer = seq_cases.Writer(seed)
    orders = schedule.load_json(ROOT / "rtl" / "gen" / "sx_layer_order.json")
    seen = set()
    for point in schedule.grid_sets():
        key = (point["bg"], point["active"])
        if key in seen:
            continue
        seen.add(key)
        name = f"grid_bg{point['bg']}_{seq_cases.spans(point['active'])}"
        case = writer.case(name, "perf", schedule_cycles=model_cycles(orders, *key))
        writer.block(case, point["bg"], point["zc"], list(point["active"]), MAX_ITER)

    # Add the three-run examples
    for bg, a, lengths in schedule.RV_EXAMPLES:
        active = schedule.example_rows(bg, a, zip((0, 2, 3), lengths))
        if (bg, active) in seen:
            continue
        seen.add((bg, active))
        name = f"rv023_bg{bg}_{seq_cases.spans(active)}"
        case = writer.case(name, "perf", schedule_cycles=model_cycles(orders, bg, active))
        writer.block(case, bg, EXAMPLE_ZC, list(active), MAX_ITER)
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
