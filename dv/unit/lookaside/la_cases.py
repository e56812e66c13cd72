#!/usr/bin/env python3
# Top-level model cases for the lookaside variant

import argparse
import shutil
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import gen_cases  # noqa: E402

LLRS_PER_BEAT = 64


def packet_beats(case):
    """Beats of every packet in llr.hex, in job order."""
    beats = []
    count = 0
    for line in (case / "llr.hex").read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        count += 1
        if line.split()[0] == "1":
            beats.append(count)
            count = 0
    return beats


def g_values(case):
    values = []
    for line in (case / "jobs.txt").read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        values.append(int(line.split()[1], 16) & 0xFFFFFF)
    return values


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--suite", required=True)
    args = parser.parse_args()
    print(f"la_cases: writing suite {args.suite}", flush=True)
    target = gen_cases.write_suite(args.suite, args.out)

    # A lookaside packet has max(1, ceil(G / 64)) beats, so a case built on a
    # packet of another length tests the inline stream and is left out here
    for case in sorted(p for p in target.iterdir() if (p / "jobs.txt").exists()):
        wanted = [max(1, -(-g // LLRS_PER_BEAT)) for g in g_values(case)]
        found = packet_beats(case)
        if wanted != found:
            jobs = [j for j, (w, f) in enumerate(zip(wanted, found)) if w != f]
            note = (f"{args.suite}/{case.name} left out: jobs {jobs} have inline packets "
                    "whose length does not follow from G")
            print(f"la_cases: {note}", flush=True)
            with open(args.out / "left_out.txt", "a") as log:
                log.write(note + "\n")
            shutil.rmtree(case)
    return 0


if __name__ == "__main__":
    sys.exit(main())
