#!/usr/bin/env python3
"""Run the front-end testbench and check the records its consumers took
against the reference."""

import argparse
import pathlib
import subprocess
import sys

import numpy as np

import front_ref
from run_calc import shortest_decode_cycles, write_descs

DEFAULT_ITER = 8
RECORD_FIELDS = ("index", "desc_ok", "decode") + front_ref.RESULT_FIELDS


def check_records(descs, path):
    """Every record must carry its descriptor and the reference's fields."""
    if not path.exists():
        print("run_front: no record file")
        return False
    rows = [dict(zip(RECORD_FIELDS, (int(v) for v in line.split())))
            for line in path.read_text().splitlines() if line.strip()]
    if len(rows) != len(descs):
        print(f"run_front: {len(rows)} records for {len(descs)} jobs")
        return False
    bad = 0
    for desc, row in zip(descs, rows):
        resolved = dict(desc, max_iter=desc["max_iter"] or DEFAULT_ITER)
        expect = front_ref.calc(resolved)
        problems = []
        if not row["desc_ok"]:
            problems.append("descriptor")
        if row["reject"] != expect["reject"]:
            problems.append(f"reject {row['reject']} expected {expect['reject']}")
        elif expect["reject"] == 0:
            problems += [f"{f} {row[f]} expected {expect[f]}" for f in front_ref.RESULT_FIELDS
                         if row[f] != expect[f]]
        if row["decode"] != int(expect["reject"] == 0):
            problems.append("decode flag")
        if problems:
            bad += 1
            if bad <= 5:
                print(f"run_front: record {row['index']}: {', '.join(problems)}")
    accepted = sum(1 for d in descs if front_ref.calc(dict(d, max_iter=d["max_iter"] or DEFAULT_ITER))["reject"] == 0)
    print(f"run_front: {len(rows) - bad} of {len(rows)} records match the reference "
          f"({accepted} accepted jobs)")
    return bad == 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()
    build = pathlib.Path(args.build)
    build.mkdir(parents=True, exist_ok=True)

    # Descriptors for the end-to-end record check
    rng = np.random.default_rng(args.seed)
    descs = [front_ref.random_descriptor(rng, bg=i % 2) for i in range(80)]
    descs += [d for d, _ in front_ref.reject_descriptors(rng)]
    desc_path = build / "record_descs.txt"
    record_path = build / "records.txt"
    write_descs(desc_path, descs)
    if record_path.exists():
        record_path.unlink()

    budget = shortest_decode_cycles(0)
    print(f"run_front: running the testbench, short-job budget {budget} cycles", flush=True)
    command = [args.sim, "+verilator+rand+reset+2", "+verilator+seed+3",
               f"+short_budget={budget}", f"+descs={desc_path}", f"+records={record_path}"]
    result = subprocess.run(command, capture_output=True, text=True)
    (build / "front.log").write_text(result.stdout + result.stderr)
    lines = result.stdout.splitlines()
    for line in lines:
        if not line.startswith(("PASS ", "FAIL ")) and not line.endswith(": running"):
            print(line)
    cases = [line for line in lines if line.startswith(("PASS ", "FAIL "))]
    if result.returncode != 0 or not any("front_tb:" in l for l in lines):
        print(f"run_front: testbench ended badly (exit {result.returncode})")
        print(result.stderr[-2000:])
        cases.append("FAIL front_tb_run")
    cases.append(f"{'PASS' if check_records(descs, record_path) else 'FAIL'} records_match")
    for line in cases:
        print(line)
    return 0 if all(line.startswith("PASS") for line in cases) else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception as error:  # a crash must show as a failed case
        print(f"run: {type(error).__name__}: {error}")
        print("FAIL front_driver")
        sys.exit(1)
