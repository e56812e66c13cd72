#!/usr/bin/env python3
"""Sum up the per-target test result files into one closing line."""

import argparse
import pathlib
import sys


def load_known(path):
    known = {}
    file = pathlib.Path(path)
    if not file.exists():
        return known
    for line in file.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        known[name] = reason.strip()
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--results", required=True)
    parser.add_argument("--targets", required=True)
    parser.add_argument("--known", required=True)
    args = parser.parse_args()

    known = load_known(args.known)
    passed = 0
    failed = []
    known_failed = []
    missing = []

    for target in args.targets.split():
        result = pathlib.Path(args.results) / f"{target}.txt"
        if not result.exists():
            missing.append(target)
            continue
        lines = [l.split() for l in result.read_text().splitlines() if l.strip()]
        if not lines:
            missing.append(target)
            continue
        code_file = pathlib.Path(args.results) / f"{target}.rc"
        if not code_file.exists():
            print(f"{target} left no exit code")
            missing.append(target)
            continue
        code = code_file.read_text().strip()
        if code != "0" and not any(f and f[0] == "FAIL" for f in lines):
            print(f"{target} exited with {code} but reported no failing case")
            missing.append(target)
        for fields in lines:
            if len(fields) < 2 or fields[0] not in ("PASS", "FAIL"):
                print(f"unparsed result line in {result}: {' '.join(fields)}")
                missing.append(target)
                continue
            name = f"{target}/{fields[1]}"
            if fields[0] == "PASS":
                passed += 1
            elif name in known:
                known_failed.append(name)
            else:
                failed.append(name)

    for name in failed:
        print(f"FAILED {name}")
    for target in missing:
        print(f"FAILED {target}: no result, or an unparsed one")
    for name in known_failed:
        print(f"known issue, still failing: {name} ({known[name]})")
    print(f"known issues failing: {len(known_failed)}")
    print(f"{passed} passed, {len(failed) + len(missing)} failed")
    return 1 if failed or missing else 0


if __name__ == "__main__":
    sys.exit(main())
