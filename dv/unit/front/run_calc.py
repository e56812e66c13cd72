#!/usr/bin/env python3
"""Run the calculator testbench on random and reject descriptors and compare
every derived field with the reference."""

import argparse
import collections
import pathlib
import subprocess
import sys

import numpy as np
from py3gpp.nrLDPCEncode import _load_basegraph

import front_ref

CORE_ROWS = 4


def write_descs(path, descs):
    with open(path, "w") as handle:
        for desc in descs:
            handle.write(" ".join(str(desc[f]) for f in front_ref.DESC_FIELDS) + "\n")


def run_sim(sim, build, name, descs, stall):
    desc_path = build / f"{name}_descs.txt"
    result_path = build / f"{name}_results.txt"
    write_descs(desc_path, descs)
    command = [str(sim), f"+descs={desc_path}", f"+results={result_path}", f"+stall={stall}",
               "+verilator+rand+reset+2", "+verilator+seed+11"]
    log = subprocess.run(command, capture_output=True, text=True)
    (build / f"{name}.log").write_text(log.stdout + log.stderr)
    timing = {}
    for line in log.stdout.splitlines():
        if line.startswith("TIMING"):
            timing = {k: int(v) for k, v in (f.split("=") for f in line.split()[1:])}
    rows = []
    if result_path.exists():
        for line in result_path.read_text().splitlines():
            values = [int(v) for v in line.split()]
            rows.append(dict(zip(("index", "latency") + front_ref.RESULT_FIELDS, values)))
    ok = log.returncode == 0 and len(rows) == len(descs) and "FAIL" not in log.stdout
    if not ok:
        print(f"run_calc: {name}: simulation ended badly (exit {log.returncode}, "
              f"{len(rows)} of {len(descs)} results)")
    return ok, rows, timing


def compare(desc, expect, got):
    """Field names that differ; derived fields count only for accepted jobs."""
    if got["reject"] != expect["reject"]:
        return ["reject"]
    if expect["reject"]:
        return []
    return [f for f in front_ref.RESULT_FIELDS if f in expect and got[f] != expect[f]]


def check(name, descs, expects, rows, limit=5):
    bad = 0
    for desc, expect, got in zip(descs, expects, rows):
        diff = compare(desc, expect, got)
        if diff:
            bad += 1
            if bad <= limit:
                print(f"run_calc: {name}: job {got['index']} {desc}")
                for f in diff:
                    print(f"    {f}: expected {expect.get(f)} got {got[f]}")
    return bad


def shortest_decode_cycles(bg):
    """Circulants of the always-active rows: one iteration cannot take fewer
    cycles than this at one circulant a cycle."""
    graph = _load_basegraph(0, 1 if bg == 0 else 2)
    return int(np.count_nonzero(graph[:CORE_ROWS] >= 0))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--count", type=int, default=2400)
    parser.add_argument("--seed", type=int, default=2024)
    args = parser.parse_args()
    build = pathlib.Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    results = []

    # Random descriptors over both graphs
    descs = [front_ref.random_descriptor(rng, bg=i % 2) for i in range(args.count)]
    print(f"run_calc: reference for {len(descs)} random descriptors", flush=True)
    expects = [front_ref.calc(d) for d in descs]
    accepted = [e for e in expects if e["reject"] == 0]
    seen = collections.defaultdict(set)
    for d, e in zip(descs, expects):
        if e["reject"] == 0:
            for f in ("bg", "qm", "nl", "rv", "lbrm"):
                seen[f].add(d[f])
    coverage = {
        "bg": {0, 1}, "qm": {1, 2, 4, 6, 8}, "nl": {1, 2, 3, 4}, "rv": {0, 1, 2, 3},
        "lbrm": {0, 1},
    }
    missing = {f: sorted(v - seen[f]) for f, v in coverage.items() if v - seen[f]}
    kinds = collections.Counter()
    for d, e in zip(descs, expects):
        if e["reject"]:
            continue
        n = (66 if d["bg"] == 0 else 50) * e["zc"]
        filler_start = e["kprime"] - 2 * e["zc"]
        filler_end = filler_start + e["filler"]
        kinds["full" if e["cover_low_full"] else "partial"] += 1
        if not e["cover_low_full"] and e["cover_low_last"] < e["cover_low_first"]:
            kinds["wrapped"] += 1
        if e["ncb"] < n:
            kinds["limited Ncb"] += 1
        if filler_start < e["ncb"] < filler_end:
            kinds["Ncb inside the fillers"] += 1
        if filler_start <= e["k0"] < filler_end:
            kinds["k0 inside the fillers"] += 1
        if e["r_high"] < e["c"]:
            kinds["two E values"] += 1
    print(f"run_calc: {len(accepted)} accepted; {dict(kinds)}")
    walk_bad = sum(not front_ref.check_walk_against_py3gpp(d, e) for d, e in zip(descs, expects))
    print(f"run_calc: reference walk against py3gpp rate recovery: {walk_bad} differ")

    print("run_calc: simulating random descriptors back to back", flush=True)
    ok, rows, timing = run_sim(args.sim, build, "random", descs, 0)
    bad = check("calc_random", descs, expects, rows) if ok else len(descs)
    corners = ("wrapped", "limited Ncb", "Ncb inside the fillers", "k0 inside the fillers",
               "two E values", "full")
    thin = [c for c in corners if kinds[c] == 0]
    if thin:
        print(f"run_calc: corner cases never drawn: {thin}")
    passed = (ok and bad == 0 and not missing and walk_bad == 0 and len(accepted) >= 2000
              and not thin)
    if missing:
        print(f"run_calc: values never accepted: {missing}")
    print(f"run_calc: calc_random: {len(descs) - bad} of {len(descs)} match")
    results.append(("calc_random", passed))

    # The same jobs with random stalls on both sides
    print("run_calc: simulating with random stalls", flush=True)
    ok, rows, _ = run_sim(args.sim, build, "stall", descs[:600], 1)
    bad = check("calc_stall", descs[:600], expects[:600], rows) if ok else 600
    results.append(("calc_stall", ok and bad == 0))

    # Every reject code the descriptor decides
    cases = front_ref.reject_descriptors(rng)
    codes = sorted({code for _, code in cases})
    print(f"run_calc: simulating {len(cases)} reject descriptors for codes {codes}", flush=True)
    reject_descs = [d for d, _ in cases]
    reject_expects = [front_ref.calc(d) for d in reject_descs]
    ok, rows, _ = run_sim(args.sim, build, "reject", reject_descs, 0)
    for code in codes:
        picked = [i for i, (_, c) in enumerate(cases) if c == code]
        good = ok and all(reject_expects[i]["reject"] == code and rows[i]["reject"] == code
                          for i in picked)
        if not good and ok:
            for i in picked:
                print(f"run_calc: reject {code}: expected {reject_expects[i]['reject']} "
                      f"got {rows[i]['reject']} for {reject_descs[i]}")
        results.append((f"calc_reject_{code}", good))

    # NO_LIFTING cannot come from a descriptor that passes the earlier rows
    hits = front_ref.no_lifting_reachable()
    print(f"run_calc: descriptors reaching NO_LIFTING over every A: {hits}")
    results.append(("calc_no_lifting_unreachable", hits == 0))

    # Throughput against the shortest decode
    if timing:
        budget = min(shortest_decode_cycles(0), shortest_decode_cycles(1))
        print(f"run_calc: calculator latency {timing['latency_min']} to {timing['latency_max']} "
              f"cycles, interval {timing['interval_min']} to {timing['interval_max']} cycles "
              f"per job back to back")
        print(f"run_calc: one iteration of the always-active rows takes at least "
              f"{shortest_decode_cycles(0)} cycles on BG1 and {shortest_decode_cycles(1)} on BG2")
        results.append(("calc_interval", timing["interval_max"] <= budget))
    else:
        results.append(("calc_interval", False))

    for name, good in results:
        print(f"{'PASS' if good else 'FAIL'} {name}")
    return 0 if all(good for _, good in results) else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception as error:  # a crash must show as a failed case
        print(f"run: {type(error).__name__}: {error}")
        print("FAIL calc_driver")
        sys.exit(1)
