#!/usr/bin/env python3
# Layer scheduling for the decode pipeline

import argparse
import heapq
import json
import math
import multiprocessing
import random
import re
import sys
import textwrap
import time
from fractions import Fraction
from pathlib import Path

import numpy as np
from scipy.optimize import linear_sum_assignment
from py3gpp.nrDLSCHInfo import getBGNInfo, getCBSInfo
from py3gpp.nrLDPCEncode import _load_basegraph
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC

ROOT = Path(__file__).resolve().parent.parent

# Pipeline of sx_layer_seq; check_contract stops the script when the RTL differs
READ_TO_WRITE = 6
LAYERS_IN_FLIGHT = 3
DONE_LATENCY = 3
DECISION_HOLD = DONE_LATENCY + 1
WALK_QUEUE = 6
WALK_TO_ROW = 3
WALK_TO_CLOSE = 4
READ_QUEUE = 16
RADIX_STAGES = 4
EDGE_TO_QUEUE = 7 + RADIX_STAGES

ROWS_MIN = 4
CORE_ROWS = 4
GRAPHS = (1, 2)
COLUMNS = {1: 68, 2: 52}
SYSTEMATIC = {1: 22, 2: 10}
SEED = 38212
GAPPED_SEED_STEP = 10000
JOBS_MAX = 3

# Steady state is measured over the iterations after the first
ITERATIONS = 5
SEARCH_ITERATIONS = 3
SEARCH_ROUNDS = 1
FINAL_ROUNDS = 6
MOVES_PER_ROW = 200
TIE_WEIGHT = 0.01
ERASURE_WEIGHT = 1
PUNCTURED = (0, 1)
GAPPED_ORDERS_MAX = 4
PROGRESS_MOVES = 5000
ANNEAL_START = 2.0
ANNEAL_END = 0.02

# Sets that rv sequences reach, evaluated in chunks of RV_CHUNK, and the three-run examples
RV_CHUNK = 500
RV_EXAMPLES = ((1, 776, (930, 134, 132)), (1, 776, (840, 190, 106)),
               (2, 272, (386, 124, 172)), (2, 272, (392, 136, 84)))

# Grid of the iteration-time requirement
GRID_ZC = (384, 208, 36)
RATES = (Fraction(1, 3), Fraction(1, 2), Fraction(2, 3), Fraction(9, 10))
QM = 2
RV_SEQUENCE = (0, 2, 3, 1)

FAR = -(10**9)
COLUMNS_MAX = 68


def log(message):
    print(f"schedule: {message}", flush=True)


def load_rows(bg):
    """Columns of every base-graph row in increasing order, from py3gpp."""
    matrix = _load_basegraph(0, bg)
    return [[int(c) for c in np.nonzero(row >= 0)[0]] for row in matrix]


def parity_columns(bg):
    """Degree-one column of every extension row, None for the core rows."""
    mask = _load_basegraph(0, bg) >= 0
    degree = mask.sum(axis=0)
    result = []
    for r in range(mask.shape[0]):
        single = [int(c) for c in np.nonzero(mask[r])[0] if degree[c] == 1]
        result.append(single[0] if r >= CORE_ROWS and len(single) == 1 else None)
    return result


# Active-row sets of the grid


def k0_numerator(bg, rv):
    """x of k0 = floor(x Ncb / N) Zc, read from the first bit py3gpp selects at Ncb = N."""
    zc = 2
    positions = (COLUMNS[bg] - 2) * zc
    first = int(nrRateMatchLDPC(np.arange(positions).reshape(-1, 1), 1, rv, "BPSK", 1)[0])
    return first // zc


def grid_blocks(bg, zc):
    """The largest and the smallest one-block transport blocks that use lifting size zc."""
    found = []
    for a in range(24, 8448):
        length = getBGNInfo(a, 0.5)["L"]
        info = getCBSInfo(a + length, bg)
        if info["Zc"] == zc and info["C"] == 1:
            found.append((a, a + length, int(info["K"])))
    return [found[-1], found[0]]


def arc_rows(bg, zc, k_prime, k, e, rv, ncb, parity):
    """Active rows of one transmission: the arc from k0 over e positions less fillers."""
    n = (COLUMNS[bg] - 2) * zc
    k0 = (k0_numerator(bg, rv) * ncb // n) * zc
    filler_start, filler_end = k_prime - 2 * zc, k - 2 * zc
    fillers_below = max(0, min(ncb, filler_end) - filler_start)
    if e >= ncb - fillers_below:
        covered = range(ncb)
    else:
        covered = []
        taken = 0
        position = k0
        while taken < e:
            covered.append(position)
            if not filler_start <= position < filler_end:
                taken += 1
            position = position + 1 if position + 1 < ncb else 0
    columns = {2 + p // zc for p in covered}
    return frozenset(r for r, c in enumerate(parity) if r < CORE_ROWS or c in columns)


def rv_combinations():
    """Soft buffers as (kind, rvs): each rv alone and the buffer combined so far in the
    usual order, then every other buffer that holds rv 0."""
    usual = []
    for count, rv in enumerate(RV_SEQUENCE, 1):
        usual += [("arc", (rv,)), ("union", RV_SEQUENCE[:count])]
    prefixes = [set(RV_SEQUENCE[:count]) for count in range(1, len(RV_SEQUENCE) + 1)]
    other = [("union", tuple(rv for rv in range(4) if mask >> rv & 1))
             for mask in range(1, 16) if mask & 1]
    return usual, [(kind, rvs) for kind, rvs in other if set(rvs) not in prefixes]


def grid_sets():
    """Every active-row set of the grid, with the points that produce it.

    Each point is a base graph, Zc, transport block, rate and limited-buffer
    setting. A transmission with rv 0 to 3 alone gives an arc, and a soft
    buffer that holds rv 0 and any other rvs gives the union of their arcs.
    The buffers combined in the usual order come first for every point, so
    that the first point of each of their sets stays the same.
    """
    grid = []
    for bg in GRAPHS:
        parity = parity_columns(bg)
        for zc in GRID_ZC:
            for a, k_prime, k in grid_blocks(bg, zc):
                n = (COLUMNS[bg] - 2) * zc
                for rate in RATES:
                    e = QM * math.ceil(k_prime / (rate * QM))
                    for limited in (False, True):
                        ncb = min(n, (3 * a) // 2) if limited else n
                        arcs = {rv: arc_rows(bg, zc, k_prime, k, e, rv, ncb, parity) for rv in range(4)}
                        point = dict(bg=bg, zc=zc, a=a, k_prime=k_prime, rate=rate, e=e,
                                     limited=limited, ncb=ncb)
                        grid.append((point, arcs))
    points = []
    for combinations in rv_combinations():
        for point, arcs in grid:
            for kind, rvs in combinations:
                union = frozenset().union(*(arcs[rv] for rv in rvs))
                points.append(dict(point, rvs=rvs, kind=kind, active=tuple(sorted(union))))
    return points


# Active-row sets that rv sequences reach


def smallest_limits(bg):
    """Smallest A of every lifting size and code block count C that the base graph takes.

    BG1 takes A above 292 and BG2 A up to 3824 (TS 38.212 7.2.2). Two code
    blocks give the smallest blocks of any C above one, so A stops there.
    """
    smallest = {}
    low, high = (293, 2 * 8424 - 24) if bg == 1 else (24, 3824)
    for a in range(low, high + 1):
        info = getCBSInfo(a + (16 if a <= 3824 else 24), bg)
        key = (int(info["Zc"]), int(info["C"]))
        smallest.setdefault(key, a)
    return smallest


def buffer_layouts(bg):
    """Every (k0 column of rv 1, 2 and 3, last column) with its first lifting size and Ncb.

    Ncb is N with the full buffer, or floor(TBS_LBRM / (C * 2/3)) below N with
    a limited buffer, for every TBS_LBRM of at least A.
    """
    width = COLUMNS[bg] - 2
    numerators = [k0_numerator(bg, rv) for rv in (1, 2, 3)]
    layouts = {}
    for (zc, blocks), a in sorted(smallest_limits(bg).items()):
        n = width * zc
        sizes = {3 * t // (2 * blocks) for t in range(a, (2 * blocks * n) // 3 + 2)}
        for ncb in sorted({min(n, s) for s in sizes} | {n}):
            key = tuple(2 + x * ncb // n for x in numerators) + (2 + (ncb - 1) // zc,)
            layouts.setdefault(key, (zc, ncb))
    return layouts


def arc_masks(start, last, parity):
    """Active rows of every arc of columns from start, wrapping after the last column to 2."""
    row_of = {c: r for r, c in enumerate(parity) if c is not None}
    columns = list(range(start, last + 1)) + list(range(2, start))
    masks, mask = set(), (1 << CORE_ROWS) - 1
    for column in columns:
        mask |= 1 << row_of[column] if column in row_of else 0
        masks.add(mask)
    return masks


def rv_sets(bg):
    """Every active-row set of rv 0 new data followed by any rvs with any E.

    A transmission covers the columns from its k0 column to the column of its
    last LLR, wrapping at Ncb, so the transmissions of one rv reach a set of
    nested arcs and a soft buffer holds the longest arc of each rv it took.
    Returns the sets as sorted row tuples, each with the first layout,
    lifting size and Ncb found to reach it.
    """
    parity = parity_columns(bg)
    found = {}
    for layout, (zc, ncb) in buffer_layouts(bg).items():
        *starts, last = layout
        reached = arc_masks(2, last, parity)
        for start in starts:
            arcs = arc_masks(start, last, parity) | {0}
            reached = {a | b for a in reached for b in arcs}
        for mask in reached:
            found.setdefault(mask, (layout, zc, ncb))
    return sorted((tuple(r for r in range(mask.bit_length()) if mask >> r & 1), origin)
                  for mask, origin in found.items())


def sets_by_order(points):
    """Gapped sets of the grid grouped by the order they walk, n = highest row + 1."""
    groups = {bg: {} for bg in GRAPHS}
    for point in points:
        active = point["active"]
        if len(active) != active[-1] + 1:
            groups[point["bg"]].setdefault(active[-1] + 1, set()).add(active)
    return {bg: {n: sorted(s) for n, s in g.items()} for bg, g in groups.items()}


# Pipeline model


def simulate(walk, iterations, record=False, front=True):
    """Run one code block's iterations through a model of the sequencer.

    walk holds (active, reads, writes) for every entry of order_n. The walker
    takes one entry a cycle with a gap after the last, and stops while six
    entries are queued or in its ROM pipeline. An active layer is queued when
    the next active entry reaches the row lookup, or when the order closes.
    The read generator takes one column a cycle against 16 read-queue credits.
    A read issues at most once a cycle, after every earlier write to its
    column (same-cycle bypass), and a layer's first read waits for the slot of
    the layer three back to finish writing. Writes use one port, the first
    READ_TO_WRITE cycles after the layer's last read, and the first write of
    an iteration waits DECISION_HOLD cycles after the last write before it.

    Returns the first-read cycle of every iteration, the gap from each
    iteration's last write to the next one's first, and, if asked, the
    ready cycle of every column read in the final iteration. Without front,
    the walker and the read generator are left out, which the search uses
    for speed; the report always includes them.
    """
    ready = [FAR] * COLUMNS_MAX
    write_end = FAR
    write_ends = [FAR] * LAYERS_IN_FLIGHT
    departures = []
    last_generate = FAR
    last_issue = FAR
    starts, gaps, seen = [], [], []
    state = {"iteration_end": FAR}

    def run_layer(reads, writes, queued, first, iteration):
        nonlocal last_generate, last_issue, write_end
        final = record and iteration == iterations - 1
        if final:
            seen.append({c: ready[c] for c in reads})
        for index, column in enumerate(reads):
            if not front:
                issue = max(last_issue + 1, ready[column])
                if index == 0:
                    issue = max(issue, write_ends[-LAYERS_IN_FLIGHT] + 1)
                    if first:
                        starts.append(issue)
                last_issue = issue
                continue
            generate = last_generate + 1
            if index == 0 and queued + 1 > generate:
                generate = queued + 1
            if len(departures) >= READ_QUEUE and departures[-READ_QUEUE] + 1 > generate:
                generate = departures[-READ_QUEUE] + 1
            departure = max(generate + EDGE_TO_QUEUE + 1, last_issue)
            issue = max(departure + 1, last_issue + 1, ready[column])
            if index == 0:
                issue = max(issue, write_ends[-LAYERS_IN_FLIGHT] + 1)
                if first:
                    starts.append(issue)
            departures.append(departure)
            last_generate, last_issue = generate, issue
        first_write = max(last_issue + READ_TO_WRITE, write_end + 1)
        if first and iteration > 0:
            first_write = max(first_write, state["iteration_end"] + DECISION_HOLD)
            gaps.append(first_write - state["iteration_end"])
        for column in writes:
            ready[column] = first_write
            first_write += 1
        write_end = first_write - 1
        write_ends.append(write_end)
        return last_generate

    if not front:
        for iteration in range(iterations):
            first = True
            for active, reads, writes in walk:
                if active:
                    run_layer(reads, writes, FAR, first, iteration)
                    first = False
            state["iteration_end"] = write_end
        return starts, gaps, seen

    recent_active, recent_idle = [], []
    walk_cycle = FAR
    for iteration in range(iterations):
        held = None
        first = True
        for position, (active, reads, writes) in enumerate(walk):
            cycle = walk_cycle + (2 if position == 0 and iteration else 1)
            ends = recent_active[-WALK_QUEUE:] + recent_idle[-WALK_QUEUE:]
            if held is not None:
                ends.append(math.inf)
            if len(ends) >= WALK_QUEUE:
                cycle = max(cycle, heapq.nlargest(WALK_QUEUE, ends)[-1] + 1)
            walk_cycle = cycle
            if not active:
                recent_idle.append(cycle + WALK_TO_ROW)
                continue
            if held is not None:
                reads_held, writes_held, first_held = held
                recent_active.append(
                    run_layer(reads_held, writes_held, cycle + WALK_TO_ROW, first_held, iteration))
            held = (reads, writes, first)
            first = False

        # Close the order
        reads_held, writes_held, first_held = held
        recent_active.append(
            run_layer(reads_held, writes_held, walk_cycle + WALK_TO_CLOSE, first_held, iteration))
        state["iteration_end"] = write_end
    return starts, gaps, seen


def measure(walk, iterations=ITERATIONS):
    """Steady-state cycles per iteration and the smallest decision gap."""
    starts, gaps, _ = simulate(walk, iterations)
    periods = [b - a for a, b in zip(starts[1:], starts[2:])]
    return max(periods), min(gaps[1:]) if len(gaps) > 1 else gaps[0]


def walk_of(order, reads, writes, active):
    """Entries of order_n as the walker sees them for one active set."""
    return [(row in active, reads[row], writes[row]) for row in order]


def target(rows, active):
    return Fraction(11, 10) * sum(len(rows[r]) for r in active) + 16


# Lower bound over every order


def lower_bound(rows, active, order_length):
    """Fewest cycles per iteration that any layer order can reach on one set.

    Four limits of the pipeline each bound the period on their own, and the
    largest is returned with its name. The write port carries E writes and
    idles DECISION_HOLD - 1 cycles an iteration. A layer's first read waits
    for the writes of the layer three back, so three periods hold the read,
    pipeline and write time of every layer. The walker takes one order entry
    a cycle and one more cycle an iteration. Between adjacent layers sharing
    m columns, the next layer's last shared read comes READ_TO_WRITE cycles
    after the previous layer's last read at best, and the cheapest cycle
    through every layer bounds the period (an assignment relaxation).
    """
    degree = {r: len(rows[r]) for r in active}
    edges = sum(degree.values())
    count = len(active)
    limits = {
        "write port": edges + DECISION_HOLD - 1,
        "three back": math.ceil((2 * edges + (READ_TO_WRITE - 1) * count) / LAYERS_IN_FLIGHT),
        "walker": order_length + 1,
    }
    layers = list(active)
    cost = np.full((count, count), 10**6)
    for a, i in enumerate(layers):
        for b, j in enumerate(layers):
            shared = len(set(rows[i]) & set(rows[j]))
            if a != b:
                stall = READ_TO_WRITE - 1 + shared - degree[j] if shared else 0
                cost[a, b] = degree[i] + max(0, stall)
    if count > 1:
        pick_rows, pick_columns = linear_sum_assignment(cost)
        limits["adjacent layers"] = int(cost[pick_rows, pick_columns].sum())
    name = max(limits, key=limits.get)
    return limits[name], name


# Order search


def neighbours(rows, order, sets):
    """Distance in active layers to the next and previous user of every column.

    Each distance is the smallest over the sets that contain the layer, so a
    layer's orders suit the tightest neighbour it meets in any of them.
    """
    following = [{} for _ in order]
    preceding = [{} for _ in order]
    for active in sets:
        places = [i for i, row in enumerate(order) if row in active]
        count = len(places)
        users = {}
        for k, i in enumerate(places):
            for column in rows[order[i]]:
                users.setdefault(column, []).append(k)
        for column, ks in users.items():
            last = len(ks) - 1
            for j, k in enumerate(ks):
                ahead = ks[j + 1] if j < last else ks[0] + count
                behind = ks[j - 1] if j else ks[-1] - count
                i = places[k]
                reader = places[ahead % count]
                step = (ahead - k, reader)
                if column not in following[i] or step < following[i][column]:
                    following[i][column] = step
                preceding[i][column] = min(preceding[i].get(column, count), k - behind)
    return following, preceding


def write_orders(rows, order, reads, following):
    """Write first the columns that the following layers read soonest."""
    position = [{c: p for p, c in enumerate(reads[row])} for row in order]
    writes = {}
    for index, row in enumerate(order):
        steps = following[index]
        keys = {c: (steps[c][0], position[steps[c][1]][c], c) if c in steps else (math.inf, 0, c)
                for c in rows[row]}
        writes[row] = sorted(rows[row], key=keys.__getitem__)
    return writes


def evaluate_sets(rows, order, reads, writes, sets, iterations, record=False, front=True):
    """Cycles per iteration of every set and, if asked, the lateness of every read."""
    periods = []
    lateness = [{} for _ in order]
    for active in sets:
        walk = walk_of(order, reads, writes, active)
        starts, _, seen = simulate(walk, iterations, record=record, front=front)
        periods.append(max(b - a for a, b in zip(starts[1:], starts[2:])))
        if record:
            places = [i for i, row in enumerate(order) if row in active]
            for i, ready in zip(places, seen):
                base = min(ready.values())
                for column, cycle in ready.items():
                    late = cycle - base
                    if late > lateness[i].get(column, FAR):
                        lateness[i][column] = late
    return periods, lateness


def cost_of(rows, sets, periods):
    """Cycles over the target of the sets that miss, then the total cycles."""
    return violation(rows, sets, periods), sum(periods)


def derive_orders(rows, order, sets, rounds, iterations, front=True):
    """Alternate read and write orders from the simulated ready cycles."""
    following, preceding = neighbours(rows, order, sets)

    # Start with the columns of the nearest earlier writer read last
    reads = {
        row: sorted(rows[row], key=lambda c, b=preceding[i]: (-b.get(c, 0), c))
        for i, row in enumerate(order)
    }
    best = None
    for round_index in range(rounds):
        writes = write_orders(rows, order, reads, following)
        more = round_index < rounds - 1
        periods, lateness = evaluate_sets(rows, order, reads, writes, sets, iterations, record=more,
                                          front=front)
        cost = cost_of(rows, sets, periods)
        if best is None or cost < best[0]:
            best = (cost, dict(reads), writes, periods)
        if not more:
            break

        # Read late-ready columns last, keeping the previous order among ties
        for index, row in enumerate(order):
            rank = {c: (lateness[index].get(c, 0), p) for p, c in enumerate(reads[row])}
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


def search(rows, count, sets, seed, moves, start=None, name="", parity=None):
    """Annealed local search on the layer order, ends held to the degree rule.

    Two constraints hold on every set, in this rank: the cycles stay within
    the target, and one iteration in the order reaches every erased column
    (see unrecovered). The total cycles of the sets are the objective among
    orders that keep both. The cost of a move is the sum of the cycles over
    the target of the sets that miss, one cycle per erased column left and
    one hundredth of the total cycles, to guide the walk. The best order is
    ranked by the excess over the target, then the erased columns left, and
    by the total only among equals, so that an order that breaks a
    constraint never ranks above one that keeps it.

    Moves are costed without the walker and the read generator, for speed,
    and every order that then meets the target and improves on the best is
    checked against the full model. The search takes exactly the given
    number of moves. Returns the best order that meets the target in the
    full model, or the best order of the fast model where none does, with
    its read and write orders and the cycles of every set.
    """
    degree = [len(rows[r]) for r in range(count)]
    longest = max(degree)
    shortest = min(degree)
    generator = random.Random(seed)

    def allowed(order):
        return degree[order[0]] == longest and degree[order[-1]] == shortest

    def erased(order):
        return sum(unrecovered(rows, parity, order, s) for s in sets) if parity else 0

    def cost(order):
        periods = derive_orders(rows, order, sets, SEARCH_ROUNDS, SEARCH_ITERATIONS, front=False)[3]
        over, total = cost_of(rows, sets, periods)
        return over, erased(order), total

    def scalar(value):
        return float(value[0]) + ERASURE_WEIGHT * value[1] + TIE_WEIGHT * value[2]

    def final(order):
        return derive_orders(rows, order, sets, FINAL_ROUNDS, ITERATIONS)

    order = list(start) if start else initial_order(rows, count)
    current = best = cost(order)
    best_order = list(order)
    checked = None
    verified = None
    for move in range(moves + 1):
        # Check a candidate that meets the constraint against the full model
        if best[0] == 0 and checked != best:
            checked = best
            result = final(best_order)
            over, total = cost_of(rows, sets, result[3])
            value = (over, best[1], total)
            if over == 0 and (verified is None or value < verified[0]):
                verified = (value, list(best_order), result)
        if move == moves:
            break
        if move and move % PROGRESS_MOVES == 0:
            state = (f"target met, {verified[0][1]} erased columns left" if verified
                     else f"{float(best[0]):.1f} cycles over the targets")
            log(f"{name}: {move} of {moves} moves, {state}")
        trial = list(order)
        i, j = sorted(generator.sample(range(count), 2))
        if generator.random() < 0.5:
            trial[i], trial[j] = trial[j], trial[i]
        else:
            trial.insert(j, trial.pop(i))
        if not allowed(trial):
            continue
        value = cost(trial)
        heat = ANNEAL_START * (ANNEAL_END / ANNEAL_START) ** (move / max(1, moves - 1))
        change = scalar(current) - scalar(value)
        if change >= 0 or generator.random() < math.exp(change / heat):
            order, current = trial, value
            if value < best:
                best_order, best = list(trial), value
    if verified:
        _, best_order, result = verified
    else:
        result = final(best_order)
    _, reads, writes, periods = result
    return best_order, reads, writes, periods, moves


def erased_columns(parity, active):
    """Columns that a first iteration starts without.

    These are the two punctured columns and the parity column of the last row
    of every run of active extension rows, which the transmission can cover
    in part.
    """
    active = set(active)
    ends = {parity[r] for r in active if parity[r] is not None and r + 1 not in active}
    return set(PUNCTURED) | ends


def unrecovered(rows, parity, order, active):
    """Erased columns that one iteration in this order leaves without a message.

    A layer gives an erased column a message only when it is the one erased
    column of the layer, so the order must reach every erased column through
    such layers in one pass. An order that does not needs a second iteration
    before a noise-free block can pass.
    """
    active = set(active)
    erased = erased_columns(parity, active)
    for row in order:
        if row in active:
            left = erased.intersection(rows[row])
            if len(left) == 1:
                erased -= left
    return len(erased)


def violation(rows, sets, periods):
    """Cycles over the target, summed over the sets that miss."""
    return sum(max(Fraction(0), Fraction(p) - target(rows, s)) for p, s in zip(periods, sets))


def schedule_point(task):
    """Search one order of one graph and row count against the sets that walk it."""
    bg, count, gap_from, sets, attempt, start, seed, moves = task
    rows = load_rows(bg)
    began = time.time()
    name = f"{order_name(bg, count, gap_from)} attempt {attempt}"
    order, reads, writes, periods, taken = search(rows, count, sets, seed, moves, start, name,
                                                  parity_columns(bg))
    entry = {
        "order": order,
        "read": [reads[r] for r in order],
        "write": [writes[r] for r in order],
    }
    excess = [float(Fraction(p) - target(rows, s)) for p, s in zip(periods, sets)]
    return (bg, count, gap_from), entry, max(excess), taken, round(time.time() - began)



def order_name(bg, count, gap_from=None):
    return f"BG{bg} n = {count}" + ("" if gap_from is None else " gapped from {},{}".format(*gap_from))


def rtl_value(path, pattern):
    match = re.search(pattern, (ROOT / path).read_text())
    return int(match.group(1)) if match else None


def check_contract():
    """Stop if the RTL no longer has the pipeline that the model assumes."""
    import gen_tables

    package = gen_tables.shared_constants()
    stated = {
        "READ_TO_WRITE": (package.get("READ_TO_WRITE"), READ_TO_WRITE),
        "LAYERS_IN_FLIGHT": (package.get("LAYERS_IN_FLIGHT"), LAYERS_IN_FLIGHT),
        "walker LAYER_QUEUE_DEPTH": (
            rtl_value("rtl/seq/sx_seq_walk.sv", r"LAYER_QUEUE_DEPTH\s*=\s*(\d+)"), WALK_QUEUE),
        "edges READ_QUEUE_DEPTH": (
            rtl_value("rtl/seq/sx_seq_edges.sv", r"READ_QUEUE_DEPTH\s*=\s*(\d+)"), READ_QUEUE),
        "edges RADIX_STAGES": (
            rtl_value("rtl/seq/sx_seq_edges.sv", r"RADIX_STAGES\s*=\s*(\d+)"), RADIX_STAGES),
        "array done latency": (
            rtl_value("rtl/np/sx_np_array_chk.sv", r"p2_valid && p2_last \|-> ##(\d+) done_valid"),
            DONE_LATENCY),
    }
    wrong = {k: v for k, v in stated.items() if v[0] != v[1]}
    if wrong:
        raise SystemExit("schedule: the RTL states " + ", ".join(
            f"{k} = {v[0]} where the model assumes {v[1]}" for k, v in wrong.items()))


def first_gap(active):
    """Start and end of the lowest gap: its first inactive row and the active row after it.

    A gapless set gives (n, n) for its row count n.
    """
    rows = set(active)
    start = next(r for r in range(active[-1] + 2) if r not in rows)
    end = next((r for r in range(start, active[-1] + 1) if r in rows), start)
    return start, end


def gapped_excess(rows, entry, sets):
    """Worst excess over the target of a list of sets walking one order."""
    reads = dict(zip(entry["order"], entry["read"]))
    writes = dict(zip(entry["order"], entry["write"]))
    return max(float(measure(walk_of(entry["order"], reads, writes, set(s)))[0] - target(rows, s))
               for s in sets)


def split_group(sets):
    """First gap at which to split sets into two halves, or None if they share one first gap."""
    keys = sorted({first_gap(s) for s in sets})
    if len(keys) < 2:
        return None
    half = (len(sets) + 1) // 2
    for bound in keys[1:]:
        if sum(first_gap(s) < bound for s in sets) >= half:
            break
    return bound


def build_schedules(points, seed=SEED, budget=MOVES_PER_ROW, jobs=JOBS_MAX):
    """Layer, read and write orders for every graph and row count.

    order_n is first searched for the gapless set of n rows. Where a gapped set
    of the grid with highest row n - 1 misses on it, a gapped order is searched
    for every gapped set of n. Sets that still miss after two attempts are
    split at their first gap (the lowest inactive row and the active row
    after it) into two groups, each with its own order, up to
    GAPPED_ORDERS_MAX gapped orders per row count. A group that misses and
    cannot be split is searched a second time from its result. The sequencer
    picks the order of a set by its first gap.

    Every task draws from its own generator seeded from seed and takes at
    most budget moves per row (twice that on a second attempt), so the same
    seed and budget give the same orders on any machine and any job count.
    """
    check_contract()
    jobs = max(1, min(jobs, JOBS_MAX))
    began = time.time()
    gapped = sets_by_order(points)
    rows_of = {bg: load_rows(bg) for bg in GRAPHS}
    schedules = {bg: {} for bg in GRAPHS}
    schedules["gapped"] = {bg: {} for bg in GRAPHS}
    schedules["origin"] = {}
    attempts = {}
    taken = {}

    def task(key, sets, attempt, start=None):
        bg, n, gap_from = key
        step = 0 if gap_from is None else GAPPED_SEED_STEP * (1 + 64 * gap_from[0] + gap_from[1])
        moves = budget * n * attempt
        return (bg, n, gap_from, sets, attempt, start, seed + 100 * bg + n + step + attempt - 1, moves)

    def run(pool, tasks, phase):
        tasks.sort(key=lambda t: (-t[1] * len(t[3]), t[0], t[1], t[2] or (-1, -1)))
        log(f"{phase}: {len(tasks)} orders")
        results = []
        for done, (key, entry, worst, moves, seconds) in enumerate(
                pool.imap_unordered(schedule_point, tasks), 1):
            attempts.setdefault(key, []).append(worst)
            taken[key] = taken.get(key, 0) + moves
            log(f"{order_name(*key)} attempt {len(attempts[key])}: worst excess {worst:.1f} after "
                f"{moves} moves and {seconds} s ({done} of {len(tasks)}, {round(time.time() - began)} s in all)")
            results.append((key, entry, worst))
        return sorted(results, key=order_key)

    log(f"searching against {len(grid_keys(points))} sets, {jobs} processes, seed {seed}, "
        f"{budget} moves per row")
    groups = {}
    splits = {}
    with multiprocessing.Pool(jobs) as pool:
        # Search the gapless orders, twice where the first misses
        first = [task((bg, n, None), [tuple(range(n))], 1)
                 for bg in GRAPHS for n in range(ROWS_MIN, len(rows_of[bg]) + 1)]
        retry = []
        for key, entry, worst in run(pool, first, "gapless orders"):
            schedules[key[0]][key[1]] = entry
            if worst > 0:
                retry.append(task(key, [tuple(range(key[1]))], 2, entry["order"]))
        for key, entry, worst in run(pool, retry, "second attempts of gapless orders"):
            if worst < attempts[key][0]:
                schedules[key[0]][key[1]] = entry

        # Search gapped orders where the gapless order misses a gapped set
        groups = {}
        pending = []
        for bg in GRAPHS:
            for n, sets in sorted(gapped[bg].items()):
                if gapped_excess(rows_of[bg], schedules[bg][n], sets) > 0:
                    groups[(bg, n, (0, 0))] = sets
                    pending.append(task((bg, n, (0, 0)), sets, 1, schedules[bg][n]["order"]))
        retry = []
        while pending:
            for key, entry, worst in run(pool, pending, "gapped orders"):
                schedules["gapped"][key[0]].setdefault(key[1], {})[key[2]] = entry

            # Split the worst group of a row count that still misses at its first gap
            pending = []
            worst_group = {}
            for key in sorted(groups):
                bg, n, gap_from = key
                orders = schedules["gapped"][bg][n]
                excess = gapped_excess(rows_of[bg], orders[gap_from], groups[key])
                if excess <= 0 or key in {r[:3] for r in retry}:
                    continue
                if len(orders) < GAPPED_ORDERS_MAX and split_group(groups[key]):
                    if excess > worst_group.get((bg, n), (0, None))[0]:
                        worst_group[(bg, n)] = (excess, key)
                elif len(attempts[key]) == 1 or splits.get(key):
                    retry.append(task(key, groups[key], 2, orders[gap_from]["order"]))
            for (bg, n), (_, key) in sorted(worst_group.items()):
                sets = groups[key]
                bound = split_group(sets)
                log(f"{order_name(*key)}: splitting {len(sets)} sets at first gap {bound}")
                start = schedules["gapped"][bg][n][key[2]]["order"]
                groups[key] = [s for s in sets if first_gap(s) < bound]
                groups[(bg, n, bound)] = [s for s in sets if first_gap(s) >= bound]
                for part in (key, (bg, n, bound)):
                    splits.setdefault(part, []).append(len(groups[part]))
                    attempts.pop(part, None)
                    pending.append(task(part, groups[part], 1, start))

        # Search again the groups that miss and cannot be split
        retry.sort(key=lambda t: (t[0], t[1], t[2]))
        for key, entry, worst in run(pool, retry, "second attempts of gapped orders"):
            if worst < attempts[key][0]:
                schedules["gapped"][key[0]][key[1]][key[2]] = entry

    log(f"search took {round(time.time() - began)} s")
    record = dict(seed=seed, budget=budget, jobs=jobs, moves=taken, groups=groups, splits=splits)
    for bg in GRAPHS:
        schedules["gapped"][bg] = {n: [dict(gap_from=list(g), **entry) for g, entry in sorted(orders.items())]
                                   for n, orders in sorted(schedules["gapped"][bg].items())}
        schedules["origin"][bg] = (
            f"make schedule with SCHEDULE_SEED={seed} and SCHEDULE_BUDGET={budget} (moves per row "
            f"of a first attempt), gapless orders and up to {GAPPED_ORDERS_MAX} gapped orders per "
            "row count chosen by the first gap")
    return schedules, attempts, record


def rv_set_chunk(task):
    """Cycles and target of a list of sets of one graph on the given orders."""
    bg, sets, schedules = task
    rows = load_rows(bg)
    return bg, [(active, origin) + set_result(schedules, rows, bg, active)[1:3] for active, origin in sets]


def evaluate_rv_sets(schedules, jobs=JOBS_MAX):
    """Cycles and target of every set that rv sequences reach, by graph."""
    tasks = []
    for bg in GRAPHS:
        sets = rv_sets(bg)
        tasks += [(bg, sets[i:i + RV_CHUNK], schedules) for i in range(0, len(sets), RV_CHUNK)]
    results = {bg: [] for bg in GRAPHS}
    with multiprocessing.Pool(max(1, min(jobs, JOBS_MAX))) as pool:
        for bg, chunk in pool.imap(rv_set_chunk, tasks):
            results[bg] += chunk
    return results


def order_key(item):
    bg, n, gap_from = item[0]
    return bg, n, gap_from or (-1, -1)


def grid_keys(points):
    return {(p["bg"], p["active"]) for p in points}


# Report


def spans(active):
    """Group sorted rows into runs of consecutive values."""
    runs = []
    for row in sorted(active):
        if runs and row == runs[-1][1] + 1:
            runs[-1][1] = row
        else:
            runs.append([row, row])
    return runs


def span_text(active):
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in spans(active))


def has_gap(active):
    return len(active) != active[-1] + 1


def order_of(schedules, bg, active):
    """The order that one active set walks.

    A gapless set walks order_n. A gapped set walks the last gapped order of n
    whose gap_from is at most its first gap, or order_n where n has none.
    """
    count = active[-1] + 1
    gap = first_gap(active)
    chosen = schedules[bg][count]
    if gap[0] < count:
        for entry in schedules.get("gapped", {}).get(bg, {}).get(count, []):
            if tuple(entry["gap_from"]) <= gap:
                chosen = entry
    return chosen


def set_result(schedules, rows, bg, active):
    """Edges, cycles, target and decision gap of one active set."""
    entry = order_of(schedules, bg, active)
    reads = dict(zip(entry["order"], entry["read"]))
    writes = dict(zip(entry["order"], entry["write"]))
    period, gap = measure(walk_of(entry["order"], reads, writes, set(active)))
    edges = sum(len(rows[r]) for r in active)
    return edges, period, target(rows, active), gap


def rate_rows(bg, rate, row_count):
    """Active rows for a code rate: ceil(22/R) - 20 on BG1, ceil(10/R) - 8 on BG2."""
    return min(math.ceil(Fraction(SYSTEMATIC[bg]) / rate) - (SYSTEMATIC[bg] - 2), row_count)


def verdict(period, goal):
    return "pass" if period <= goal else "miss"


def two_run_chunk(task):
    """Every set of rows 0 to a and b to c for one graph and one c."""
    bg, last, entry, gapped_entries = task
    rows = load_rows(bg)
    schedules = {bg: {last + 1: entry}, "gapped": {bg: {last + 1: gapped_entries}}}
    count = misses = 0
    worst = (Fraction(-10**6), ())
    for a in range(ROWS_MIN - 1, last - 1):
        for b in range(a + 2, last + 1):
            active = tuple(range(a + 1)) + tuple(range(b, last + 1))
            _, period, goal, _ = set_result(schedules, rows, bg, active)
            count += 1
            misses += period > goal
            if period - goal > worst[0]:
                worst = (period - goal, active)
    return bg, count, misses, worst


MODEL_TEXT = f"""\
The model follows the sequencer cycle by cycle where it limits the iteration
time. The walker takes one entry of order_n a cycle, leaves one cycle after
the last entry, and stops while {WALK_QUEUE} entries are queued or in its ROM pipeline.
An active layer is queued when the next active entry reaches the row lookup,
or when the order closes. The read generator takes one column a cycle against
{READ_QUEUE} read-queue credits, and a read reaches the issue stage {EDGE_TO_QUEUE + 2} cycles after it
is generated. A read issues at most once a cycle and waits until every
earlier write to its column has issued, with a same-cycle bypass, and the
reads behind it wait too. A layer's first read waits until the layer
{LAYERS_IN_FLIGHT} back has finished writing. A layer's first write comes at least
{READ_TO_WRITE} cycles after its last read and follows the previous layer's writes
through the one write port. The first write of an iteration is held until
the array has reported the previous iteration's last layer ({DONE_LATENCY} cycles
after its last write), so it comes at least {DECISION_HOLD} cycles after that write.

Bound is the fewest cycles per iteration that any layer order can reach on a
set with this pipeline. It is the largest of four limits. The write port
carries E writes and idles {DECISION_HOLD - 1} cycles an iteration for the decision hold.
A layer's first read waits for the writes of the layer {LAYERS_IN_FLIGHT} back, so {LAYERS_IN_FLIGHT} periods
hold 2 * E + {READ_TO_WRITE - 1} * layers cycles. The walker takes one order entry a cycle and one
more cycle an iteration. Two adjacent layers sharing m columns are at least
d + max(0, {READ_TO_WRITE - 1} + m - d') cycles apart (d and d' their degrees, shared
columns written first and read last), and the cheapest cycle through every
layer by that distance, relaxed to an assignment, is the fourth limit.

Cycles per iteration are the largest distance between the first reads of
consecutive iterations over iterations 2 to {ITERATIONS - 1}, which is the steady
state. E counts the non-null circulants of the active rows and the target is
1.1 * E + 16. The count does not depend on Zc, so a set gives the same figure
at every lifting size. Gap is the smallest distance in cycles from an
iteration's last write to the next iteration's first write.
"""

GRID_TEXT = f"""\
Each point is a base graph, a lifting size, a transport block of one code
block, a code rate R and the limited-buffer setting. The transport blocks are
the largest and the smallest sizes A whose code block uses that lifting size
(TS 38.212 5.2.2 through py3gpp). E is {QM} * ceil(K' / ({QM} R)). With limited
buffer on, TBS_LBRM is A, so Ncb = min(N, floor(3 A / 2)). k0 follows TS 38.212
5.4.2.1 with the x of each rv read from py3gpp's rate matcher. A transmission
covers the positions from k0 onwards until its E-th LLR, fillers included and
wrapping at Ncb, and row m >= 4 is active when its degree-one parity column
holds a covered position. Each rv is listed alone (arc), and every soft buffer
that holds rv 0 and other rvs as the union of their arcs (union), first those
combined in the order {', '.join(str(r) for r in RV_SEQUENCE)}, then the other combinations.
A set with gaps walks order_n for n = highest active row + 1, or the gapped
order_n where the table has one, and skips the inactive rows. Each remaining
layer keeps its read and write orders.
"""


def example_rows(bg, a, transmissions):
    """Active rows of one code block's transmissions (rv, E) with the full buffer."""
    info = getCBSInfo(a + (16 if a <= 3824 else 24), bg)
    zc, k_prime, k = int(info["Zc"]), int(info["CBZ"]), int(info["K"])
    parity = parity_columns(bg)
    ncb = (COLUMNS[bg] - 2) * zc
    return tuple(sorted(frozenset().union(
        *(arc_rows(bg, zc, k_prime, k, e, rv, ncb, parity) for rv, e in transmissions))))


def rv_report(schedules, rows_of):
    """Report lines on every set that rv sequences reach, by graph and run count."""
    lines = ["", "Sets that rv sequences reach", ""]
    lines += textwrap.wrap(
        "A code block's soft buffer takes rv 0 new data and then any number of transmissions of "
        "rv 0 to 3 with any E. A transmission reaches the columns from the column of its k0 to "
        "the column of its last LLR, wrapping from the column of position Ncb - 1 to column 2, "
        "so the transmissions of one rv reach nested arcs and a set is the union of the longest "
        "arc of each rv, one arc per rv with rv 0's always present. Ncb is N, or with a limited "
        "buffer floor(TBS_LBRM / (C * 2/3)) for every TBS_LBRM of at least A, on every lifting "
        "size and code block count that the graph takes (A above 292 on BG1, up to 3824 on BG2). "
        "Runs counts the ranges of consecutive active rows. Each set walks the order that the "
        "sequencer selects for it, and worst is the largest excess over the target, in cycles, with "
        "a lifting size and Ncb that reach the worst set.", 88)
    lines += ["", f"{'':<4} {'runs':>4} {'sets':>6} {'miss':>6}  {'worst excess':>12}  worst rows"]
    results = evaluate_rv_sets(schedules)
    for bg in GRAPHS:
        by_runs = {}
        for active, (_, zc, ncb), period, goal in results[bg]:
            by_runs.setdefault(len(spans(active)), []).append((period - goal, active, zc, ncb))
        by_runs["all"] = [item for items in by_runs.values() for item in items]
        for runs, items in by_runs.items():
            worst = max(items, key=lambda w: (w[0], [-r for r in w[1]]))
            misses = sum(item[0] > 0 for item in items)
            where = f"{span_text(worst[1])} (Zc {worst[2]}, Ncb {worst[3]})" if misses else "-"
            lines.append(f"BG{bg} {runs:>4} {len(items):>6} {misses:>6}  {float(worst[0]):>12.1f}  {where}")
    lines += ["", "Examples of three runs: rv 0, 2 and 3 with the full buffer, E = G at Qm 2 and one layer",
              "",
              f"{'BG':<3} {'A':>5} {'E of rv 0, 2, 3':>16} {'E':>4} {'cycles':>6} {'target':>7}  rows"]
    for bg, a, lengths in RV_EXAMPLES:
        active = example_rows(bg, a, zip((0, 2, 3), lengths))
        edges, period, goal, _ = set_result(schedules, rows_of[bg], bg, active)
        lines.append(f"BG{bg} {a:>5} {', '.join(map(str, lengths)):>16} {edges:>4} {period:>6} "
                     f"{float(goal):>7.1f}  {span_text(active)}")
    return lines


def make_report(schedules, attempts, points, rom_bits, two_runs=True, record=None, rv=True):
    heading = f"{'':<16} BG  layers    E stalls cycles  target  gap  result"
    lines = [
        "Layer schedule report",
        "",
        ("Generated by scripts/gen_tables.py from rtl/gen/sx_layer_order.json and py3gpp 0.6.0 base\n"
         "graphs. Do not edit by hand." if record is None else
         "Generated by the search of scripts/schedule.py from py3gpp 0.6.0 base graphs."),
        "",
        MODEL_TEXT,
        "Measured points",
        "",
        "A rate R maps to n = ceil(22/R) - 20 active rows on BG1 and n = ceil(10/R) - 8 on BG2,",
        "clipped to the row count, with rows 0 to n-1 active.",
        "",
        heading.replace(" " * 16, f"{'rate':<16}", 1),
    ]
    rows_of = {bg: load_rows(bg) for bg in GRAPHS}
    for bg in GRAPHS:
        rows = rows_of[bg]
        for rate in RATES:
            active = tuple(range(rate_rows(bg, rate, len(rows))))
            edges, period, goal, gap = set_result(schedules, rows, bg, active)
            lines.append(f"{str(rate):<16} BG{bg} {len(active):>6} {edges:>4} {period - edges:>6} "
                         f"{period:>6} {float(goal):>7.1f} {gap:>4}  {verdict(period, goal)}")

    # Every point and set of the grid
    lines += ["", "Active-row sets of the grid", "", GRID_TEXT]
    lines.append(f"{'BG':<3} {'Zc':>3} {'A':>5} {'rate':>5} {'LBRM':>4} {'rv':>7} {'kind':<5} "
                 f"{'E':>4} {'cycles':>6} {'target':>7} {'bound':>5}  result  rows")
    results, bounds = {}, {}
    for point in points:
        key = (point["bg"], point["active"])
        if key not in results:
            results[key] = set_result(schedules, rows_of[point["bg"]], *key)
            bounds[key] = lower_bound(rows_of[point["bg"]], key[1],
                                      len(order_of(schedules, *key)["order"]))
        edges, period, goal, _ = results[key]
        lines.append(
            f"BG{point['bg']} {point['zc']:>3} {point['a']:>5} {str(point['rate']):>5} "
            f"{'on' if point['limited'] else 'off':>4} {','.join(map(str, point['rvs'])):>7} {point['kind']:<5} "
            f"{edges:>4} {period:>6} {float(goal):>7.1f} {bounds[key][0]:>5}  "
            f"{verdict(period, goal):<6}  {span_text(point['active'])}")
    missing = {k: v for k, v in results.items() if v[1] > v[2]}
    gapped = [k for k in results if len(k[1]) != k[1][-1] + 1]
    lines += [
        "",
        f"The grid gives {len(points)} point and set pairs and {len(results)} distinct sets, "
        f"{len(gapped)} of them with gaps.",
        f"{len(missing)} distinct sets miss the target.",
    ]

    # Orders searched twice
    lines += ["", "Second attempts", ""]
    retried = []
    if attempts is None:
        lines.append("The orders were read from the committed JSON copy and not searched in this run.")
    else:
        retried = [(order_name(*key), a) for key, a in sorted(attempts.items(), key=order_key)
                   if len(a) > 1]
        if retried:
            lines.append("These orders missed on some set of theirs after the first attempt and were")
            lines.append("searched again from its result. The figures are the worst excess over the")
            lines.append("target in cycles, attempt by attempt (a split group starts again).")
            lines.append("")
            for name, a in retried:
                lines.append(f"{name:<28} " + " ".join(f"{w:>6.1f}" for w in a))
        else:
            lines.append("Every order met the target on all its sets after the first attempt.")
    searched = attempts is not None
    lines += ["", "Sets that still miss after two attempts" if searched else "Sets that miss", ""]
    if missing:
        lines.append("The bound is the fewest cycles any order can reach on the set, and the")
        lines.append("limit named is the one that sets it.")
        lines.append("")
        for (bg, active), (edges, period, goal, _) in sorted(missing.items()):
            bound, limit = bounds[(bg, active)]
            lines.append(f"BG{bg} rows {span_text(active)}: {'best ' if searched else ''}{period} "
                         f"cycles against {float(goal):.1f} (E = {edges}), bound {bound} ({limit})")
    else:
        lines.append("None. Every set of the grid meets the target in the model.")
    above = sorted(k for k, v in bounds.items() if v[0] > results[k][2])
    lines += ["", "Sets whose bound is above the target", ""]
    if above:
        for bg, active in above:
            lines.append(f"BG{bg} rows {span_text(active)}: bound {bounds[(bg, active)][0]} "
                         f"({bounds[(bg, active)][1]}) against {float(results[(bg, active)][2]):.1f}")
    else:
        lines.append("None. On every set of the grid the bound is below the target, so a miss")
        lines.append("comes from the layer order and not from the pipeline.")

    # Erased columns that the first iteration does not reach
    lines += ["", "Erased columns after one iteration", ""]
    lines += textwrap.wrap(
        "A noise-free block can pass after one iteration only if the iteration reaches every "
        "column that starts without an LLR: the two punctured columns and the parity column of "
        "the last row of each run of active extension rows. A layer reaches such a column when "
        "it is the layer's only column still without one. The search holds this as a constraint "
        "below the iteration target. These sets and row counts leave columns unreached, with "
        "their count.", 88)
    lines.append("")
    parity_of = {bg: parity_columns(bg) for bg in GRAPHS}
    short = [(bg, active) for bg, active in sorted(results)]
    short += [(bg, tuple(range(n))) for bg in GRAPHS for n in sorted(schedules[bg])
              if (bg, tuple(range(n))) not in results]
    unreached = []
    for bg, active in sorted(set(short)):
        left = unrecovered(rows_of[bg], parity_of[bg], order_of(schedules, bg, active)["order"], active)
        if left:
            unreached.append(f"BG{bg} rows {span_text(active)}: {left}")
    lines += unreached or ["None."]

    # Search settings
    lines += ["", "Search", ""]
    if record is None:
        lines.append("The orders were read from rtl/gen/sx_layer_order.json, the committed output of")
        lines.append("make schedule, and no search ran for this report. The orders come from:")
        for bg in GRAPHS:
            lines.append("")
            lines += textwrap.wrap(f"BG{bg}: {schedules.get('origin', {}).get(bg, 'not stated')}", 88)
    else:
        lines += textwrap.wrap(
            f"The search ran with seed {record['seed']} and a budget of {record['budget']} moves "
            f"per row on a first attempt and {2 * record['budget']} on a second, in {record['jobs']} "
            f"processes. It took {sum(record['moves'].values())} moves in all. Every task has its "
            "own generator and a fixed move count, so the same seed and budget give the same "
            "orders on any machine and with any number of processes.", 88)

    # Gapped orders
    lines += ["", "Gapped orders", ""]
    lines += textwrap.wrap(
        "A row count gets gapped orders where a gapped set of the grid misses on order_n. A "
        "gapped set walks the last gapped order of its row count whose gap_from is at most its "
        "first gap, which is its lowest inactive row and the active row after it, compared "
        "start first. Worst is the largest excess over the target of the grid's sets that walk "
        "the order, in cycles.", 88)
    lines.append("")
    lines.append(f"{'order':<12} {'gap_from':>8} {'sets':>5} {'worst':>7}")
    walkers = {}
    for bg, active in results:
        if has_gap(active):
            walkers.setdefault(id(order_of(schedules, bg, active)), []).append(active)
    listed = False
    for bg in GRAPHS:
        for n, entries in sorted(schedules.get("gapped", {}).get(bg, {}).items()):
            for entry in entries:
                sets = walkers.get(id(entry), [])
                worst = gapped_excess(rows_of[bg], entry, sets) if sets else None
                lines.append(f"{'BG' + str(bg) + ' n = ' + str(n):<12} {'{},{}'.format(*entry['gap_from']):>8} "
                             f"{len(sets):>5} {'-' if worst is None else f'{worst:.1f}':>7}")
                listed = True
    if not listed:
        lines.append("None.")

    # Every two-run set, for information
    if not two_runs:
        lines += ["", "Sets of two runs", "",
                  "The sets of two runs were not evaluated in this run (--no-two-runs)."]
    tasks = [] if not two_runs else [
        (bg, last, schedules[bg][last + 1], schedules.get("gapped", {}).get(bg, {}).get(last + 1, []))
        for bg in GRAPHS for last in range(ROWS_MIN + 1, max(schedules[bg]))]
    totals = {bg: [0, 0, (Fraction(-10**6), ())] for bg in GRAPHS}
    with multiprocessing.Pool(JOBS_MAX) as pool:
        for bg, count, misses, worst in pool.imap_unordered(two_run_chunk, tasks):
            totals[bg][0] += count
            totals[bg][1] += misses
            totals[bg][2] = max(totals[bg][2], worst, key=lambda w: (w[0], [-r for r in w[1]]))
    lines += [] if not two_runs else [
        "",
        "Sets of two runs",
        "",
        "Every set of the form rows 0 to a and b to c, with a >= 3 and b >= a + 2, was also",
        "evaluated with the skip rule. Most of them are not produced by any rv, and the orders",
        "were not searched for them.",
        "",
        f"{'':<4} {'sets':>6} {'miss':>6}  {'worst excess':>12}  worst rows",
    ]
    for bg in GRAPHS if two_runs else ():
        count, misses, (excess, active) = totals[bg]
        lines.append(f"BG{bg} {count:>6} {misses:>6}  {float(excess):>12.1f}  "
                     f"{span_text(active) if active else 'none'}")

    lines += rv_report(schedules, rows_of) if rv else [
        "", "Sets that rv sequences reach", "",
        "The sets that rv sequences reach were not evaluated in this run (--no-rv-sets)."]

    lines += ["", "Every gapless row count", "", heading.replace(" " * 16, f"{'rows 0 to n-1':<16}", 1)]
    for bg in GRAPHS:
        rows = rows_of[bg]
        for count in sorted(schedules[bg]):
            active = tuple(range(count))
            edges, period, goal, gap = set_result(schedules, rows, bg, active)
            lines.append(f"{'n = ' + str(count):<16} BG{bg} {count:>6} {edges:>4} {period - edges:>6} "
                         f"{period:>6} {float(goal):>7.1f} {gap:>4}  {verdict(period, goal)}")

    lines += ["", "Layer-order ROM", ""]
    lines += [f"{name:<34} {bits:>7} bits" for name, bits in rom_bits]
    return "\n".join(lines) + "\n"


def order_json(schedules):
    """The orders as JSON, one active-row count per line."""
    lines = [
        "{",
        '"generated": "make schedule (scripts/schedule.py) from py3gpp 0.6.0 base graphs. '
        'This file is committed as the input of sx_layer_order_pkg.sv and doc/schedule_report.txt, '
        'which scripts/gen_tables.py writes from it. Do not edit by hand",',
        '"format": "order lists the rows in issue order, read and write list the columns '
        'of each of those layers in issue order; bgN holds order_n of every row count n, and '
        'bgN_gapped the orders of n for active rows with a gap below n, where n has them; a gapped '
        'set walks the last of them whose gap_from is at most its first gap, the lowest '
        'inactive row and the active row after it, compared start first",',
        f'"read_to_write": {READ_TO_WRITE},',
        f'"layers_in_flight": {LAYERS_IN_FLIGHT},',
        '"origin": {',
    ]
    origin = schedules.get("origin", {})
    for bg in GRAPHS:
        text = json.dumps(origin.get(bg, "not stated"))
        lines.append(f'"bg{bg}": {text}' + ("," if bg != GRAPHS[-1] else ""))
    lines.append("},")
    groups = [(f"bg{bg}", schedules[bg]) for bg in GRAPHS]
    groups += [(f"bg{bg}_gapped", schedules.get("gapped", {}).get(bg, {})) for bg in GRAPHS]
    for position, (key, orders) in enumerate(groups):
        lines.append(f'"{key}": {{')
        counts = sorted(orders)
        for count in counts:
            entry = json.dumps(orders[count], separators=(",", ":"))
            lines.append(f'"{count}": {entry}' + ("," if count != counts[-1] else ""))
        lines.append("}" + ("," if position < len(groups) - 1 else ""))
    lines.append("}")
    return "\n".join(lines) + "\n"


def write_outputs(schedules, attempts, points, gen_dir, report_path, show=False, two_runs=True, rv=True,
                  record=None):
    """Write the order package, its JSON copy and the report."""
    import gen_tables

    gen_dir.mkdir(parents=True, exist_ok=True)
    (gen_dir / "sx_layer_order.json").write_text(order_json(schedules))
    log(f"wrote {gen_dir / 'sx_layer_order.json'}")
    package, rom_bits = gen_tables.layer_order_package(schedules)
    (gen_dir / "sx_layer_order_pkg.sv").write_text(package)
    log(f"wrote {gen_dir / 'sx_layer_order_pkg.sv'}")
    report = make_report(schedules, attempts, points, rom_bits, two_runs, record, rv)
    report_path.parent.mkdir(parents=True, exist_ok=True)
    report_path.write_text(report)
    log(f"wrote {report_path}")
    if show:
        print(report, end="")


def load_json(path):
    """Orders of a committed JSON copy, for a report without a new search."""
    data = json.loads(Path(path).read_text())
    schedules = {bg: {int(n): e for n, e in data[f"bg{bg}"].items()} for bg in GRAPHS}
    schedules["origin"] = {bg: data.get("origin", {}).get(f"bg{bg}", "not stated") for bg in GRAPHS}
    schedules["gapped"] = {bg: {int(n): e for n, e in data.get(f"bg{bg}_gapped", {}).items()}
                           for bg in GRAPHS}
    return schedules


def main():
    parser = argparse.ArgumentParser(description="Search the layer orders and report the cycles.")
    parser.add_argument("--gen", type=Path, default=ROOT / "build" / "tables" / "schedule",
                        help="folder of the orders JSON and the order package")
    parser.add_argument("--report", type=Path,
                        default=ROOT / "build" / "tables" / "schedule" / "schedule_report.txt")
    parser.add_argument("--orders", type=Path,
                        help="report on the orders of this JSON copy instead of searching")
    parser.add_argument("--no-two-runs", action="store_true",
                        help="leave out the evaluation of every set of two runs")
    parser.add_argument("--seed", type=int, default=SEED, help="seed of the order search")
    parser.add_argument("--budget", type=int, default=MOVES_PER_ROW,
                        help="moves per row of a first attempt, twice that on a second")
    parser.add_argument("--jobs", type=int, default=JOBS_MAX,
                        help=f"search processes, at most {JOBS_MAX}")
    parser.add_argument("--no-rv-sets", action="store_true",
                        help="leave out the evaluation of the sets that rv sequences reach")
    args = parser.parse_args()
    points = grid_sets()
    log(f"{len(points)} point and set pairs on the grid")
    if args.orders:
        check_contract()
        schedules = load_json(args.orders)
        attempts = record = None
    else:
        schedules, attempts, record = build_schedules(points, args.seed, args.budget, args.jobs)
    write_outputs(schedules, attempts, points, args.gen, args.report, two_runs=not args.no_two_runs,
                  rv=not args.no_rv_sets,
                  record=record)
    return 0


if __name__ == "__main__":
    sys.exit(main())
