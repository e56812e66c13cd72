#!/usr/bin/env python3
# Decode-loop results against the reference model

import argparse
import json
import sys
from pathlib import Path

SHOWN_ERRORS = 4


def parse(path):
    """Readout requests and finishes by code block, and whether the run ended."""
    requests = {}
    finishes = {}
    ended = False
    if not Path(path).exists():
        return requests, finishes, ended
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "Q" and len(fields) == 8:
            block, cycle, final, syndrome, iterations, crc = (int(v) for v in fields[1:7])
            requests.setdefault(block, []).append(
                dict(cycle=cycle, final=final, syndrome=syndrome, iterations=iterations, crc=crc,
                     hard=fields[7]))
        elif fields[0] == "F":
            finishes[int(fields[1])] = int(fields[2])
        elif fields[0] == "END":
            ended = True
        elif fields[0] != "WATCHDOG":
            raise SystemExit(f"loop_check: cannot parse {line[:80]}")
    return requests, finishes, ended


def assertion_failures(path):
    """Distinct assertion failures and errors in a simulation log."""
    if not Path(path).exists():
        return [f"no log {path}"]
    found = {}
    for line in Path(path).read_text().splitlines():
        if "Assertion failed" in line or line.startswith("%Error"):
            text = line.split("] ", 1)[-1]
            found[text] = found.get(text, 0) + 1
    return [f"{count} x {text}" for text, count in found.items()]


def check_block(record, requests, finish):
    """Compare one code block's readout requests with the model's decode."""
    errors = []
    if not requests:
        return ["no readout request"]
    *early, last = requests
    for request in early:
        if request["final"] or not request["syndrome"] or request["crc"]:
            errors.append(f"request at {request['cycle']} ended nothing but was not a failed CRC "
                          f"after a zero syndrome")
    final_expected = int(not record["crc_ok"] or record["read_only_pass"] or
                         record["iterations"] == record["max_iter"])
    got = [last["iterations"], last["syndrome"], last["crc"], last["final"]]
    wanted = [record["iterations"], int(record["syndrome_ok"]), int(record["crc_ok"]),
              final_expected]
    if got != wanted:
        errors.append(f"iterations, syndrome, CRC and final {got}, model {wanted}")
    if last["hard"] != record["hard"]:
        wrong = sum(a != b for a, b in zip(last["hard"], record["hard"]))
        first = next(i for i, (a, b) in enumerate(zip(last["hard"], record["hard"])) if a != b) \
            if wrong else len(record["hard"])
        errors.append(f"{wrong} of {len(record['hard'])} hard decisions differ from the model, "
                      f"first at bit {first}")
    if finish is None or finish < last["cycle"]:
        errors.append("no finish after the last request")
    return errors


def main():
    parser = argparse.ArgumentParser(description="Check the decode-loop results.")
    parser.add_argument("--blocks", required=True)
    parser.add_argument("--separate", required=True, help="results with a reset between blocks")
    parser.add_argument("--separate-log", required=True)
    parser.add_argument("--back-to-back", required=True, help="results with no reset between")
    parser.add_argument("--back-to-back-log", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--target", required=True)
    args = parser.parse_args()

    records = json.loads((Path(args.blocks) / "expected.json").read_text())
    max_iters = {}
    for line in (Path(args.blocks) / "blocks.txt").read_text().splitlines():
        fields = line.split()
        max_iters[int(fields[0])] = int(fields[6])
    for record in records:
        record["max_iter"] = max_iters[record["index"]]

    lines = []
    requests, finishes, ended = parse(args.separate)
    failures = assertion_failures(args.separate_log)
    for record in records:
        errors = check_block(record, requests.get(record["index"], []),
                             finishes.get(record["index"]))
        if not ended:
            errors.append("the run did not complete")
        errors += failures
        lines.append((record["name"], errors))

    # The same blocks back to back, as the decoder runs them
    requests, finishes, ended = parse(args.back_to_back)
    errors = []
    for record in records:
        errors += [f"{record['name']}: {e}" for e in
                   check_block(record, requests.get(record["index"], []),
                               finishes.get(record["index"]))]
    if not ended:
        errors.append("the run did not complete")
    errors += assertion_failures(args.back_to_back_log)
    lines.append(("loop_back_to_back", errors))

    known = set()
    if Path(args.known).exists():
        for line in Path(args.known).read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                known.add(line.split()[0])
    unknown = 0
    out = []
    for name, errors in lines:
        verdict = "FAIL" if errors else "PASS"
        out.append(f"{verdict} {name}")
        print(f"{verdict} {name}")
        for text in errors[:SHOWN_ERRORS]:
            print(f"  {text}")
        if errors and f"{args.target}/{name}" not in known:
            unknown += 1
    Path(args.results).write_text("\n".join(out) + "\n")
    failed = sum(1 for _, e in lines if e)
    print(f"loop_check: {len(lines) - failed} passed, {failed} failed, "
          f"{unknown} not listed as known issues")
    return 1 if unknown else 0


if __name__ == "__main__":
    sys.exit(main())
