#!/usr/bin/env python3
# Turn a simulation log into one PASS or FAIL line per test case

import argparse
import pathlib
import re
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--log", required=True)
    parser.add_argument("--status", type=int, required=True)
    parser.add_argument("--cases", required=True, help="file with one case name a line")
    parser.add_argument("--extra", default="", help="further case names the testbench reports")
    parser.add_argument("--results", required=True)
    args = parser.parse_args()

    names = pathlib.Path(args.cases).read_text().split() + args.extra.split()
    log = pathlib.Path(args.log).read_text(errors="replace") if pathlib.Path(args.log).exists() else ""
    seen = {}
    for line in log.splitlines():
        match = re.match(r"^(PASS|FAIL) (\S+)", line)
        if match:
            name = match.group(2)
            # A case reported twice passes only if every report passed
            seen[name] = "FAIL" if seen.get(name) == "FAIL" else match.group(1)

    lines = []
    for name in names:
        lines.append(f"{seen.get(name, 'FAIL')} {name}")
    for name in sorted(set(seen) - set(names)):
        lines.append(f"{seen[name]} {name}")

    # An assertion, a simulator error or a bad exit fails the run as a whole
    problems = []
    if re.search(r"Assertion failed|%Error|%Fatal", log):
        problems.append("assertions")
    if args.status != 0:
        problems.append("exit_status")
    if not log:
        problems.append("no_log")
    for problem in problems:
        lines.append(f"FAIL {problem}")

    pathlib.Path(args.results).write_text("\n".join(lines) + "\n")
    failed = [line for line in lines if line.startswith("FAIL")]
    print(f"{pathlib.Path(args.results).stem}: {len(lines) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
