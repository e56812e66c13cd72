#!/usr/bin/env python3
# Layer scheduling for the decode pipeline

import argparse
import json
import math
import multiprocessing
import random
import sys
from fractions import Fraction
from pathlib import Path

import numpy as np
from py3gpp.nrLDPCEncode import _load_basegraph

# Pipeline contract, as in sx_pkg
READ_TO_WRITE = 6
LAYERS_IN_FLIGHT = 3

ROWS_MIN = 4
GRAPHS = (1, 2)
SEED = 38212

# Steady state is measured over the iterations after the first.
ITERATIONS = 5
SEARCH_ITERATIONS = 3
SEARCH_ROUNDS = 1
FINAL_ROUNDS = 6
MOVES_PER_ROW = 30

RATES = (Fraction(1, 3), Fraction(1, 2), Fraction(2, 3), Fraction(9, 10))
GAPPED_CASES = (
    (1, tuple(range(0, 7)) + tuple(range(36, 46))),
    (2, tuple(range(0, 6)) + tuple(range(25, 42))),
    (1, tuple(range(0, 4)) + tuple(range(20, 31))),
)

FAR = -(10**9)
COLUMNS_MAX = 68
ROOT = Path(__file__).resolve().parent.parent


def load_rows(bg):
    """Columns of every base-graph row in increasing order, from py3gpp."""
    matrix = _load_basegraph(0, bg)
    return [[int(c) for c in np.nonzero(row >= 0)[0]] for row in matrix]


def simulate(layers, iterations, record=False):
    """Run the read and write streams of a looped layer sequence.

    layers holds (row, reads, writes) in issue order. Returns the first-read
    cycle of every iteration, the gap from each iteration's last write to the
    next iteration's first write, and, if asked, the ready cycle that every
    read of the final iteration saw.
    """
    ready = [FAR] * COLUMNS_MAX
    last_read = -1
    write_end = FAR
    write_ends = [FAR] * LAYERS_IN_FLIGHT
    starts = []
    gaps = []
    seen = []
    for iteration in range(iterations):
        final = record and iteration == iterations - 1
        previous_end = write_end
        for index, (row, reads, writes) in enumerate(layers):
            cycle = last_read
            oldest = write_ends[-LAYERS_IN_FLIGHT]
            if oldest > cycle:
                cycle = oldest
            if final:
                seen.append({c: ready[c] for c in reads})
            first_read = None
            for column in reads:
                cycle += 1
                if ready[column] > cycle:
                    cycle = ready[column]
                if first_read is None:
                    first_read = cycle
            last_read = cycle
            first_write = last_read + READ_TO_WRITE
            if write_end >= first_write:
                first_write = write_end + 1
            if index == 0:
                starts.append(first_read)
                gaps.append(first_write - previous_end)
            for column in writes:
                ready[column] = first_write
                first_write += 1
            write_end = first_write - 1
            write_ends.append(write_end)
    return starts, gaps, seen


def measure(layers, iterations=ITERATIONS):
    """Steady-state cycles per iteration and the smallest decision gap."""
    starts, gaps, _ = simulate(layers, iterations)
    periods = [b - a for a, b in zip(starts[1:], starts[2:])]
    return max(periods), min(gaps[1:])


def neighbours(rows, order):
    """Distance from every layer and column to the next and previous user."""
    count = len(order)
    users = {}
    for index, row in enumerate(order):
        for column in rows[row]:
            users.setdefault(column, []).append(index)
    following = [{} for _ in order]
    preceding = [{} for _ in order]
    for column, places in users.items():
        last = len(places) - 1
        for k, index in enumerate(places):
            ahead = places[k + 1] if k < last else places[0] + count
            behind = places[k - 1] if k else places[-1] - count
            following[index][column] = ahead - index
            preceding[index][column] = index - behind
    return following, preceding


def write_orders(rows, order, reads, following):
    """Write first the columns that the following layers read soonest."""
    count = len(order)
    position = [{c: p for p, c in enumerate(reads[row])} for row in order]
    writes = {}
    for index, row in enumerate(order):
        steps = following[index]
        keys = {c: (steps[c], position[(index + steps[c]) % count][c], c) for c in rows[row]}
        writes[row] = sorted(rows[row], key=keys.__getitem__)
    return writes


def derive_orders(rows, order, rounds, iterations):
    """Alternate read and write orders from the simulated ready cycles."""
    following, preceding = neighbours(rows, order)

    # Start with the columns of the nearest earlier writer read last
    reads = {
        row: sorted(rows[row], key=lambda c, b=preceding[i]: (-b[c], c))
        for i, row in enumerate(order)
    }
    best = None
    for round_index in range(rounds):
        writes = write_orders(rows, order, reads, following)
        layers = [(row, reads[row], writes[row]) for row in order]
        starts, gaps, seen = simulate(layers, iterations, record=round_index < rounds - 1)
        period = max(b - a for a, b in zip(starts[1:], starts[2:]))
        if best is None or period < best[0]:
            best = (period, dict(reads), writes)
        if round_index == rounds - 1:
            break

        # Read late-ready columns last, keeping the previous order among ties
        for index, row in enumerate(order):
            rank = {c: (seen[index][c], p) for p, c in enumerate(reads[row])}
            reads[row] = sorted(reads[row], key=rank.__getitem__)
    return best


def initial_order(rows, count):
    """Greedy start: long layer first, short layer last, neighbours disjoint."""
    active = list(range(count))
    degree = {r: len(rows[r]) for r in active}
    first = max(active, key=lambda r: (degree[r], -r))
    last = min(active, key=lambda r: (degree[r], -r))
    if first == last:
        last = max(r for r in active if r != first)
    order = [first]
    left = [r for r in active if r not in (first, last)]
    while left:
        tail = set(rows[order[-1]])
        before = set(rows[order[-2]]) if len(order) > 1 else set()
        pick = min(
            left,
            key=lambda r: (
                len(tail.intersection(rows[r])),
                len(before.intersection(rows[r])),
                -degree[r],
                r,
            ),
        )
        order.append(pick)
        left.remove(pick)
    order.append(last)
    return order


def search(rows, count, seed):
    """Local search on the layer order, ends held to the degree rule."""
    degree = [len(rows[r]) for r in range(count)]
    longest = max(degree)
    shortest = min(degree)
    generator = random.Random(seed)

    def allowed(order):
        return degree[order[0]] == longest and degree[order[-1]] == shortest

    def cost(order):
        return derive_orders(rows, order, SEARCH_ROUNDS, SEARCH_ITERATIONS)[0]

    order = initial_order(rows, count)
    best = cost(order)
    target = sum(degree)
    for _ in range(MOVES_PER_ROW * count):
        if best <= target:
            break
        trial = list(order)
        i, j = sorted(generator.sample(range(count), 2))
        if generator.random() < 0.5:
            trial[i], trial[j] = trial[j], trial[i]
        else:
            trial.insert(j, trial.pop(i))
        if not allowed(trial):
            continue
        value = cost(trial)
        if value <= best:
            order, best = trial, value
    _, reads, writes = derive_orders(rows, order, FINAL_ROUNDS, ITERATIONS)
    return order, reads, writes


def schedule_point(point):
    bg, count = point
    rows = load_rows(bg)
    order, reads, writes = search(rows, count, SEED + 100 * bg + count)
    return bg, count, {
        "order": order,
        "read": [reads[r] for r in order],
        "write": [writes[r] for r in order],
    }


def check_contract():
    """Stop if the shared package no longer states the modelled pipeline."""
    import gen_tables

    package = gen_tables.shared_constants()
    stated = (package.get("READ_TO_WRITE"), package.get("LAYERS_IN_FLIGHT"))
    if stated != (READ_TO_WRITE, LAYERS_IN_FLIGHT):
        raise SystemExit(f"schedule: sx_pkg states {stated}, the model assumes "
                         f"{(READ_TO_WRITE, LAYERS_IN_FLIGHT)}")


def build_schedules():
    """Layer, read and write orders for every graph and gapless row count."""
    check_contract()
    points = [(bg, n) for bg in GRAPHS for n in range(ROWS_MIN, len(load_rows(bg)) + 1)]
    points.sort(key=lambda p: -p[1])
    schedules = {bg: {} for bg in GRAPHS}
    print(f"schedule: searching {len(points)} layer orders", flush=True)
    with multiprocessing.Pool() as pool:
        for done, (bg, count, entry) in enumerate(pool.imap_unordered(schedule_point, points), 1):
            schedules[bg][count] = entry
            if done % 10 == 0 or done == len(points):
                print(f"schedule: {done} of {len(points)} searched", flush=True)
    return schedules


def layers_for(schedule, active):
    """Walk order_n for the highest active row and skip the inactive rows."""
    entry = schedule[max(active) + 1]
    return [
        (row, reads, writes)
        for row, reads, writes in zip(entry["order"], entry["read"], entry["write"])
        if row in active
    ]


def rate_rows(bg, rate, row_count):
    """Active rows for a code rate: ceil(22/R) - 20 on BG1, ceil(10/R) - 8 on BG2."""
    systematic, core = (22, 20) if bg == 1 else (10, 8)
    return min(math.ceil(Fraction(systematic) / rate) - core, row_count)


def evaluate(layers, rows, active):
    """Stalls, cycles, target and decision gap of one active-row set."""
    edges = sum(len(rows[r]) for r in active)
    period, gap = measure(layers)
    return edges, period - edges, period, Fraction(11, 10) * edges + 16, gap


def table_line(label, bg, active, result, extra=""):
    edges, stalls, period, target, gap = result
    verdict = "pass" if period <= target else "miss"
    return (
        f"{label:<16} BG{bg} {len(active):>6} {edges:>4} {stalls:>6} {period:>6}"
        f" {float(target):>7.1f} {gap:>4}  {verdict}{extra}"
    )


def two_run_chunk(task):
    """Every set of rows 0 to a and b to c for one graph and one c."""
    bg, last, entry = task
    rows = load_rows(bg)
    schedule = {last + 1: entry}
    count = misses = 0
    worst = (Fraction(0), None)
    for a in range(ROWS_MIN - 1, last - 1):
        for b in range(a + 2, last + 1):
            active = tuple(range(a + 1)) + tuple(range(b, last + 1))
            edges, stalls, period, target, gap = evaluate(layers_for(schedule, active), rows, active)
            count += 1
            if period > target:
                misses += 1
                if period - target > worst[0]:
                    worst = (period - target, active)
    return bg, count, misses, worst


def own_order_stalls(bg, active):
    """Stalls when the set gets an order searched for it alone."""
    rows = load_rows(bg)
    subset = [rows[r] for r in active]
    order, reads, writes = search(subset, len(subset), SEED + 7 * bg + len(subset))
    period, _ = measure([(r, reads[r], writes[r]) for r in order])
    return period - sum(len(c) for c in subset)


def worst_key(worst):
    """Largest excess first, then the lowest rows, so the pick is repeatable."""
    excess, active = worst
    return (excess, [-r for r in active] if active else [])


HEADING = f"{'':<16} BG  layers    E stalls cycles  target  gap  result"


def make_report(schedules):
    lines = [
        "Layer schedule report",
        "",
        "Generated by scripts/schedule.py from py3gpp 0.6.0 base graphs. Do not edit by hand.",
        "",
        "The model issues one read and one write per cycle. A layer's first write comes at",
        f"least {READ_TO_WRITE} cycles after its last read, and its writes follow those of the "
        "previous layer",
        "through the one write port. A read waits until every earlier write to its column has",
        "issued, with a same-cycle bypass, and the reads behind it wait too. At most "
        f"{LAYERS_IN_FLIGHT} layers are",
        "in flight between their first read and last write, and the next iteration's reads",
        "follow the last layer's reads directly.",
        "",
        "Cycles per iteration are the largest distance between the first reads of consecutive",
        f"iterations over iterations 2 to {ITERATIONS - 1}, which is the steady state. "
        "Stalls are cycles less E,",
        "where E counts the non-null circulants of the active rows. The target is 1.1 * E + 16.",
        "The count does not depend on Zc, so it holds for every lifting size (384, 208 and 36",
        "included). Gap is the smallest distance in cycles from an iteration's last write to",
        "the next iteration's first write, the time that the syndrome decision has. The model",
        "does not hold writes for that decision.",
        "",
        "Measured points",
        "",
        "A rate R maps to n = ceil(22/R) - 20 active rows on BG1 and n = ceil(10/R) - 8 on BG2,",
        "clipped to the row count, with rows 0 to n-1 active.",
        "",
        HEADING.replace(" " * 16, f"{'rate':<16}", 1),
    ]
    for bg in GRAPHS:
        rows = load_rows(bg)
        for rate in RATES:
            active = tuple(range(rate_rows(bg, rate, len(rows))))
            result = evaluate(layers_for(schedules[bg], active), rows, active)
            lines.append(table_line(str(rate), bg, active, result))

    lines += [
        "",
        "Active rows with gaps",
        "",
        "A set with gaps walks the order of n = highest active row + 1 and skips the inactive",
        "rows, and every remaining layer keeps its read and write orders. Own is the stall count",
        "that the same search reaches when it orders the set alone, for comparison only.",
        "",
        HEADING.replace(" " * 16, f"{'rows':<16}", 1) + "   own",
    ]
    for bg, active in GAPPED_CASES:
        rows = load_rows(bg)
        label = ",".join(span_text(s) for s in spans(active))
        result = evaluate(layers_for(schedules[bg], active), rows, active)
        lines.append(table_line(label, bg, active, result, f"  {own_order_stalls(bg, active):>4}"))

    # Evaluate every two-run set
    tasks = [
        (bg, last, schedules[bg][last + 1])
        for bg in GRAPHS
        for last in range(ROWS_MIN + 1, max(schedules[bg]))
    ]
    totals = {bg: [0, 0, (Fraction(0), None)] for bg in GRAPHS}
    with multiprocessing.Pool() as pool:
        for bg, count, misses, worst in pool.imap_unordered(two_run_chunk, tasks):
            totals[bg][0] += count
            totals[bg][1] += misses
            totals[bg][2] = max(totals[bg][2], worst, key=worst_key)
    lines += [
        "",
        "Every set of the form rows 0 to a and b to c, with a >= 3 and b >= a + 2, was also",
        "evaluated with the skip rule.",
        "",
        f"{'':<4} {'sets':>6} {'miss':>6}  {'worst excess':>12}  worst rows",
    ]
    for bg in GRAPHS:
        count, misses, (excess, active) = totals[bg]
        where = ",".join(span_text(s) for s in spans(active)) if active else "none"
        lines.append(f"BG{bg} {count:>6} {misses:>6}  {float(excess):>12.1f}  {where}")

    lines += ["", "Every gapless row count", "", HEADING.replace(" " * 16, f"{'rows 0 to n-1':<16}", 1)]
    for bg in GRAPHS:
        rows = load_rows(bg)
        for count in sorted(schedules[bg]):
            active = tuple(range(count))
            result = evaluate(layers_for(schedules[bg], active), rows, active)
            lines.append(table_line(f"n = {count}", bg, active, result))
    return "\n".join(lines) + "\n"


def spans(active):
    """Group sorted rows into runs of consecutive values."""
    runs = []
    for row in sorted(active):
        if runs and row == runs[-1][1] + 1:
            runs[-1][1] = row
        else:
            runs.append([row, row])
    return runs


def span_text(run):
    return f"{run[0]}" if run[0] == run[1] else f"{run[0]}-{run[1]}"


def order_json(schedules):
    """The orders as JSON, one active-row count per line."""
    lines = [
        "{",
        '"generated": "scripts/schedule.py from py3gpp 0.6.0 base graphs, do not edit by hand",',
        '"format": "order lists the rows in issue order, read and write list the columns '
        'of each of those layers in issue order",',
        f'"read_to_write": {READ_TO_WRITE},',
        f'"layers_in_flight": {LAYERS_IN_FLIGHT},',
    ]
    for position, bg in enumerate(GRAPHS):
        lines.append(f'"bg{bg}": {{')
        counts = sorted(schedules[bg])
        for count in counts:
            entry = json.dumps(schedules[bg][count], separators=(",", ":"))
            lines.append(f'"{count}": {entry}' + ("," if count != counts[-1] else ""))
        lines.append("}" + ("," if position < len(GRAPHS) - 1 else ""))
    lines.append("}")
    return "\n".join(lines) + "\n"


def write_outputs(schedules, gen_dir, report_path, show=False):
    """Write the order package, its JSON copy and the report."""
    import gen_tables

    gen_dir.mkdir(parents=True, exist_ok=True)
    for name, text in (
        ("sx_layer_order_pkg.sv", gen_tables.layer_order_package(schedules)),
        ("sx_layer_order.json", order_json(schedules)),
    ):
        (gen_dir / name).write_text(text)
        print(f"schedule: wrote {gen_dir / name}", flush=True)
    report = make_report(schedules)
    report_path.parent.mkdir(parents=True, exist_ok=True)
    report_path.write_text(report)
    print(f"schedule: wrote {report_path}", flush=True)
    if show:
        print(report, end="")


def main():
    parser = argparse.ArgumentParser(description="Search the layer orders and report the stalls.")
    parser.add_argument("--gen", type=Path, default=ROOT / "rtl" / "gen")
    parser.add_argument("--report", type=Path, default=ROOT / "doc" / "schedule_report.txt")
    args = parser.parse_args()
    write_outputs(build_schedules(), args.gen, args.report, show=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
