#!/usr/bin/env python3
"""Mutant table: draw one-line RTL faults and run each against its unit test."""

import argparse
import csv
import hashlib
import io
import json
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = pathlib.Path(__file__).resolve().parents[1]

UNITS = [
    ("front", "rtl/front/front.f", "test-front"),
    ("intake", "rtl/intake/intake.f", "test-raterec"),
    ("raterec", "rtl/raterec/raterec.f", "test-raterec"),
    ("harq", "rtl/harq/harq.f", "test-harq"),
    ("store", "rtl/store/store.f", "test-store"),
    ("shift", "rtl/shift/shift.f", "test-shift"),
    ("np", "rtl/np/np.f", "test-np"),
    ("seq", "rtl/seq/seq.f", "test-seq"),
    ("out", "rtl/out/out.f", "test-out"),
    ("test", "rtl/test/test.f", "test-online"),
]

CONTROL_COUNT = 15
DATAPATH_COUNT = 15
SEED_TEXT = "sussex-ldpc mutant draw"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old_text", "new_text",
           "test_target"]
TABLE_NOTE = ("# Deliberate test bugs. Each row is applied to a copy of the repository by "
              "scripts/mutants.py run and never to the product RTL.")
COPY_DIRS = ["rtl", "dv", "mk", "scripts"]
COPY_FILES = ["Makefile"]

# Operators in the order they are tried; the first one that applies wins
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("lt_to_le", r"(?<![<\-])<(?![<=])", "<="),
    ("le_to_lt", None, "<"),
    ("gt_to_ge", r"(?<![>\-=])>(?![>=])", ">="),
    ("ge_to_gt", r"(?<![>])>=", ">"),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("add_to_sub", r" \+ ", " - "),
    ("sub_to_add", r" - ", " + "),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("drop_not", r"!(?!=)", ""),
]

SKIP_WORDS = re.compile(
    r"^\s*(module|endmodule|import|localparam|parameter|typedef|genvar|function|"
    r"endfunction|input|output|inout|interface|modport|`)|\bassert\b|\bassume\b|"
    r"\bcover\b|\$\w+|\bgenvar\b|\bfor\s*\(|\brst_n\b")
DECLARATION = re.compile(r"^\s*(logic|wire|reg|int|bit|integer|sx_\w+_[et]|\w+_t|\w+_e)\s")
GENERATE_IF = re.compile(r"\bbegin\s*:\s*g_")
CONTROL_NAME = re.compile(
    r"(valid|ready|state|count|cnt|ptr|pointer|enable|_en\b|^en\b|_en_|busy|done|start|"
    r"last|first|full|empty|idle|stall|grant|req|ack|pending|credit|addr|index|epoch|"
    r"phase|step|slot|head|tail|fire|accept|issue|claim|owner|level|open|active|written|"
    r"held|hold|wait|cursor)", re.IGNORECASE)
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?(if|unique\s+case|unique0\s+case|priority\s+case|"
                       r"case|casez|while)\b")
ASSIGNED = re.compile(r"^\s*(assign\s+|\w+\s*:\s*)?([A-Za-z_][\w\.]*)\s*(\[[^=]*\])?\s*(<=|=)(?!=)")


def log(message):
    print(f"mutants: {message}", flush=True)


def code_part(line):
    """Return the line without a trailing // comment."""
    index = line.find("//")
    return line if index < 0 else line[:index]


def nonblocking_span(code):
    """Return the column of a non-blocking assignment on the line, or -1."""
    offset = 0
    condition = re.match(r"^\s*(end\s+)?(else\s+)?if\s*\(", code)
    if condition:
        depth = 0
        for position in range(condition.end() - 1, len(code)):
            depth += {"(": 1, ")": -1}.get(code[position], 0)
            if depth == 0:
                offset = position + 1
                break
    match = re.match(r"^\s*(\w+\s*:\s*)?[A-Za-z_][\w\.]*(\s*\[[^\]]*\])*\s*<=", code[offset:])
    return offset + match.end() - 2 if match else -1


def apply_operator(line):
    """Return (operator, new line) for the first operator that applies, or None."""
    code = code_part(line)
    comment = line[len(code):]
    nba = nonblocking_span(code)
    for name, pattern, replacement in OPERATORS:
        if name == "le_to_lt":
            spans = [m.span() for m in re.finditer(r"(?<![<])<=", code) if m.start() != nba]
        else:
            spans = [m.span() for m in re.finditer(pattern, code)]
            if name == "lt_to_le":
                spans = [s for s in spans if s[0] != nba]
        if spans:
            start, end = spans[0]
            return name, code[:start] + replacement + code[end:] + comment
    return None


def statement_text(lines, index):
    """Join the statement that contains lines[index], from its first line."""
    start = index
    while start > 0:
        previous = code_part(lines[start - 1]).rstrip()
        if (not previous or previous.endswith((";", "begin", "end", "else", ":"))
                or re.search(r"\bbegin\s*:\s*\w+$", previous) or previous.endswith("endcase")
                or CONDITION.match(previous)):
            break
        start -= 1
    return " ".join(code_part(l).strip() for l in lines[start:index + 1]), start


def classify(lines, index):
    text, start = statement_text(lines, index)
    if CONDITION.match(code_part(lines[index])) or CONDITION.match(code_part(lines[start])):
        return "control"
    match = ASSIGNED.match(text)
    if match and CONTROL_NAME.search(match.group(2)):
        return "control"
    return "datapath"


def unit_files(filelist):
    files = []
    for entry in (ROOT / filelist).read_text().split():
        if entry.startswith("-") or entry.endswith(("_pkg.sv", "_chk.sv")):
            continue
        if entry.startswith("rtl/gen/"):
            continue
        files.append(entry)
    return files


def candidates():
    """Return a dict (unit, class) -> list of candidate rows."""
    found = {}
    for unit, filelist, target in UNITS:
        for path in unit_files(filelist):
            lines = (ROOT / path).read_text().splitlines()
            in_block_comment = False
            for index, line in enumerate(lines):
                code = code_part(line)
                if "/*" in code:
                    in_block_comment = True
                if in_block_comment:
                    if "*/" in line:
                        in_block_comment = False
                    continue
                if not code.strip() or SKIP_WORDS.search(code) or DECLARATION.match(code):
                    continue
                if GENERATE_IF.search(code):
                    continue
                mutated = apply_operator(line)
                if mutated is None:
                    continue
                operator, new_line = mutated
                row = {
                    "unit": unit,
                    "file": path,
                    "line": str(index + 1),
                    "class": classify(lines, index),
                    "operator": operator,
                    "old_text": line.strip(),
                    "new_text": new_line.strip(),
                    "test_target": target,
                }
                found.setdefault((unit, row["class"]), []).append(row)
    return found


def seed_file(path, text):
    """Write a fixed byte stream for shuf --random-source."""
    data = bytearray()
    counter = 0
    while len(data) < 1 << 20:
        data += hashlib.sha256(f"{text}/{counter}".encode()).digest()
        counter += 1
    path.write_bytes(bytes(data))


def shuffle(items, source):
    if not items:
        return []
    result = subprocess.run(["shuf", f"--random-source={source}"],
                            input="\n".join(items) + "\n", capture_output=True, text=True,
                            check=True)
    return result.stdout.splitlines()


def read_table(path):
    if not path.exists():
        return []
    text = "".join(l for l in path.read_text().splitlines(keepends=True)
                   if not l.startswith("#"))
    return list(csv.DictReader(io.StringIO(text)))


def write_table(path, rows):
    buffer = io.StringIO()
    writer = csv.DictWriter(buffer, fieldnames=COLUMNS, lineterminator="\n")
    writer.writeheader()
    for row in rows:
        writer.writerow({k: row[k] for k in COLUMNS})
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text(TABLE_NOTE + "\n" + buffer.getvalue())


def draw(args):
    table = pathlib.Path(args.table)
    build = pathlib.Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    rows = read_table(table)
    log(f"{len(rows)} rows already in {table}")
    taken = {(r["file"], r["line"]) for r in rows}
    wanted = {
        "control": CONTROL_COUNT - sum(r["class"] == "control" for r in rows),
        "datapath": DATAPATH_COUNT - sum(r["class"] == "datapath" for r in rows),
    }
    if wanted["control"] <= 0 and wanted["datapath"] <= 0:
        log("the table already holds its share of both classes; nothing drawn")
        return 0

    # Seed each later draw apart from the first so a top-up never repeats it
    source = build / "seed.bin"
    seed_file(source, f"{SEED_TEXT}/{len(rows)}")
    found = candidates()
    for (unit, kind), items in sorted(found.items()):
        log(f"{unit:8s} {kind:8s} {len(items)} candidate lines")

    unit_order = shuffle([u for u, _, _ in UNITS], source)
    next_id = max([int(r["id"]) for r in rows], default=0) + 1
    added = []
    for kind in ("control", "datapath"):
        queues = {}
        for unit in unit_order:
            pool = {f"{r['file']}:{r['line']}": r for r in found.get((unit, kind), [])
                    if (r["file"], r["line"]) not in taken}
            queues[unit] = [pool[key] for key in shuffle(sorted(pool), source)]

        # Take one line per unit in turn until the class is full
        need = wanted[kind]
        while need > 0 and any(queues.values()):
            for unit in unit_order:
                if need > 0 and queues[unit]:
                    row = dict(queues[unit].pop(0))
                    row["id"] = f"{next_id:02d}"
                    next_id += 1
                    added.append(row)
                    taken.add((row["file"], row["line"]))
                    need -= 1
        if need > 0:
            log(f"only {wanted[kind] - need} {kind} lines were available, {need} short")

    write_table(table, rows + added)
    for row in added:
        log(f"added {row['id']} {row['unit']} {row['class']} {row['file']}:{row['line']} "
            f"{row['operator']}")
    log(f"{len(added)} rows added, {len(rows) + len(added)} in the table")
    return 0


def prepare_copy(row, folder):
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    for name in COPY_DIRS:
        shutil.copytree(ROOT / name, folder / name,
                        ignore=shutil.ignore_patterns("__pycache__"))
    for name in COPY_FILES:
        shutil.copy2(ROOT / name, folder / name)
    target = folder / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old_text"]:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    ending = "\n" if lines[index].endswith("\n") else ""
    lines[index] = indent + row["new_text"] + ending
    target.write_text("".join(lines))
    return True


SETUP_FAILURE = re.compile(r"^FAIL (\w*build|\w*_vectors|seq_cases|seq_loop_cases|"
                           r"case_generation|\w*_package_stale)$")


def known_issues(folder):
    path = folder / "dv" / "known_issues.txt"
    if not path.exists():
        return set()
    return {l.split()[0] for l in path.read_text().splitlines()
            if l.strip() and not l.startswith("#")}


def judge(row, folder, status, timed_out):
    """Return (result, reason) for one finished run."""
    if timed_out:
        return "no-result", "wall-clock time-out"
    results = folder / "build" / "results" / f"{row['test_target']}.txt"
    lines = results.read_text().splitlines() if results.exists() else []
    for line in lines:
        if SETUP_FAILURE.match(line.strip()):
            return "no-result", f"build or setup error ({line.strip()})"
    known = known_issues(folder)
    failing = [l.split()[1] for l in lines
               if l.startswith("FAIL ") and len(l.split()) > 1
               and f"{row['test_target']}/{l.split()[1]}" not in known]
    if status == 0:
        if failing:
            return "no-result", f"target passed but lists failures: {' '.join(failing[:4])}"
        return "survived", "test passed"
    if failing:
        return "killed", f"failing: {' '.join(failing[:4])}"
    return "no-result", f"make exited {status} with no failing case recorded"


def run_one(row, build, timeout):
    folder = build / row["id"]
    started = time.time()
    log(f"{row['id']} start {row['test_target']} {row['file']}:{row['line']} {row['operator']}")
    if not prepare_copy(row, folder):
        record = {"id": row["id"], "result": "not-applied",
                  "reason": "old text is no longer on that line", "seconds": 0}
    else:
        env = {k: v for k, v in os.environ.items()
               if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
        command = ["make", "--no-print-directory", row["test_target"],
                   f"BUILD={folder / 'build'}"]
        with open(folder / "run.log", "w") as output:
            process = subprocess.Popen(command, cwd=folder, stdout=output,
                                       stderr=subprocess.STDOUT, env=env,
                                       start_new_session=True)
            timed_out = False
            try:
                status = process.wait(timeout=timeout)
            except subprocess.TimeoutExpired:
                timed_out = True
                os.killpg(process.pid, signal.SIGKILL)
                status = process.wait()
        result, reason = judge(row, folder, status, timed_out)
        record = {"id": row["id"], "result": result, "reason": reason,
                  "seconds": round(time.time() - started)}
    (folder / "result.json").write_text(json.dumps(record) + "\n")
    log(f"{row['id']} {record['result']} after {record['seconds']} s ({record['reason']})")
    return record


def run(args):
    table = pathlib.Path(args.table)
    build = pathlib.Path(args.build).resolve()
    rows = read_table(table)
    if not rows:
        log(f"no rows in {table}; run the draw first")
        return 1
    if args.ids in (None, "", "all"):
        chosen = rows
    else:
        wanted = {i.strip() for i in args.ids.replace(",", " ").split()}
        chosen = [r for r in rows if r["id"] in wanted]
        missing = wanted - {r["id"] for r in chosen}
        if missing:
            log(f"ids not in the table: {' '.join(sorted(missing))}")
            return 1
    log(f"running {len(chosen)} of {len(rows)} mutants, {args.jobs} at a time, "
        f"{args.timeout} s wall-clock limit each")
    build.mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        list(pool.map(lambda r: run_one(r, build, args.timeout), chosen))

    # Report every row, using the last recorded run of those not run now
    report = []
    results = []
    counts = {}
    for row in rows:
        path = build / row["id"] / "result.json"
        if path.exists():
            record = json.loads(path.read_text())
        else:
            record = {"result": "not-run", "reason": "no run recorded", "seconds": 0}
        counts[record["result"]] = counts.get(record["result"], 0) + 1
        report.append(f"{row['id']} {row['unit']:8s} {row['class']:8s} {row['test_target']:13s} "
                      f"{record['result']:11s} {row['file']}:{row['line']} {row['operator']} "
                      f"({record['reason']}, {record['seconds']} s)")
        status = "PASS" if record["result"] == "killed" else "FAIL"
        results.append(f"{status} mutant_{row['id']}")
    (build / "report.txt").write_text("\n".join(report) + "\n")
    pathlib.Path(args.results).parent.mkdir(parents=True, exist_ok=True)
    pathlib.Path(args.results).write_text("\n".join(results) + "\n")
    for line in report:
        print(line)
    summary = ", ".join(f"{counts[k]} {k}" for k in sorted(counts))
    log(f"{len(rows)} mutants: {summary}")
    return 0 if counts.get("killed", 0) == len(rows) else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["draw", "run"])
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/table.csv"))
    parser.add_argument("--build", default=str(ROOT / "build/mutants"))
    parser.add_argument("--results", default=str(ROOT / "build/results/test-mutants.txt"))
    parser.add_argument("--ids", default="all")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
