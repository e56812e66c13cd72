#!/usr/bin/env python3
"""Synthesize unit tops on ASAP7 and summarize the results."""

import argparse
import os
import pathlib
import re
import resource
import signal
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import units  # noqa: E402

SYN_DIR = pathlib.Path(__file__).resolve().parent
CLOCK_PS = 3000
MEMORY_MAX_BITS = 4096
TIME_LIMIT_S = int(float(os.environ.get("SYN_TIME_LIMIT_H", "1")) * 3600)
MEMORY_LIMIT_GB = float(os.environ.get("SYN_MEMORY_GB", "10"))
LIB_GROUPS = ("AO", "INVBUF", "OA", "SEQ", "SIMPLE")
MACROS = ("fakeregfile_128x64", "fakeram7_64x256")
DONT_USE = ("*x1p*_ASAP7*", "*xp*_ASAP7*", "SDF*", "ICG*")
# Nets a hierarchical run may report as driven twice, each with its reason.
# None at present: only the array drives the lane test response, and the
# shift network takes the interface through a modport without it.
DRIVER_EXCEPTIONS = ()
FIELDS = ("cells", "area_um2", "macros", "flops", "rom_bits", "arrival_ps", "slack_ps",
          "reg_slack_ps", "startpoint", "endpoint", "wide_macro_nets")


def slow_libraries(flow_home):
    """Return the slow-corner RVT cell libraries, the flop library and the macro libraries."""
    lib_dir = pathlib.Path(flow_home) / "platforms" / "asap7" / "lib" / "NLDM"
    libs = []
    for group in LIB_GROUPS:
        found = sorted(lib_dir.glob(f"asap7sc7p5t_{group}_RVT_SS_nldm_2*.lib*"))
        if len(found) != 1:
            raise SystemExit(f"synth: expected one {group} slow-corner library in {lib_dir}, found {len(found)}")
        libs.append(str(found[0]))
    dff = [lib for lib in libs if "_SEQ_" in lib][0]
    macros = []
    for macro in MACROS:
        path = lib_dir / f"{macro}.lib"
        if not path.exists():
            raise SystemExit(f"synth: macro library {path} not found")
        macros.append(str(path))
    return libs, dff, macros


def cap_memory():
    """Keep one tool run from taking the memory of a shared machine."""
    size = int(MEMORY_LIMIT_GB * 2**30)
    resource.setrlimit(resource.RLIMIT_AS, (size, size))


def run(command, log, env, limit):
    """Run a tool under /usr/bin/time with its output in a log; return the exit code, or None on a time-out."""
    usage = pathlib.Path(str(log) + ".time")
    with open(log, "w") as handle:
        # Start the tool in a session of its own and stop the whole session on a
        # time-out, because killing /usr/bin/time alone leaves the tool running
        process = subprocess.Popen(["/usr/bin/time", "-v", "-o", str(usage)] + command, stdout=handle,
                                   stderr=subprocess.STDOUT, env=env, preexec_fn=cap_memory,
                                   start_new_session=True)
        try:
            return process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def parse_usage(path):
    """Read the wall time in seconds and the peak memory in MB of one tool run."""
    text = path.read_text() if path.exists() else ""
    wall = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)", text)
    peak = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    if not wall or not peak:
        return None
    seconds = 0.0
    for part in wall.group(1).split(":"):
        seconds = seconds * 60 + float(part)
    return seconds, int(peak.group(1)) / 1024


def parse_area(text):
    """Read the cell count, area, macros and flops from a Yosys stat report."""
    result = {}
    cells = re.search(r"^\s*(\d+)\s+(?:\S+\s+)?cells\s*$", text, re.MULTILINE)
    area = re.search(r"Chip area for (?:top )?module .*?:\s*([0-9.]+)", text)
    if cells:
        result["cells"] = int(cells.group(1))
    if area:
        result["area_um2"] = float(area.group(1))
    counts = re.findall(r"^\s*(\d+)\s+(?:[0-9.E+-]+\s+)?([A-Za-z0-9_]+)\s*$", text, re.MULTILINE)
    if counts:
        result["macros"] = sum(int(n) for n, name in counts if name in MACROS)
        result["flops"] = sum(int(n) for n, name in counts if name.startswith("DFF"))
    return result


def parse_timing(text):
    """Read the worst path and the worst register-to-register slack from OpenSTA."""
    result = {}
    paths = re.split(r"^Startpoint:", text, flags=re.MULTILINE)[1:]
    if paths:
        first = "Startpoint:" + paths[0]
        start = re.search(r"Startpoint:\s*(\S+)", first)
        end = re.search(r"Endpoint:\s*(\S+)", first)
        arrival = re.search(r"^\s*(-?[0-9.]+)\s+data arrival time", first, re.MULTILINE)
        slack = re.search(r"^\s*(-?[0-9.]+)\s+slack \((?:MET|VIOLATED)\)", first, re.MULTILINE)
        if start and end and arrival and slack:
            result.update(startpoint=start.group(1), endpoint=end.group(1),
                          arrival_ps=float(arrival.group(1)), slack_ps=float(slack.group(1)))
    if len(paths) > 1:
        slack = re.search(r"^\s*(-?[0-9.]+)\s+slack \((?:MET|VIOLATED)\)", paths[1], re.MULTILINE)
        if slack:
            result["reg_slack_ps"] = float(slack.group(1))
    elif "No paths found" in text and paths:
        result["reg_slack_ps"] = "none"
    return result


def check_problems(path):
    """Return the problems of a Yosys check report that have no written reason."""
    if not path.exists():
        return ["no check.rpt"]
    text = path.read_text()
    found = re.search(r"Found and reported (\d+) problems", text)
    if found is None:
        return ["no problem count in check.rpt"]
    warnings = re.findall(r"^Warning: (.*)$", text, re.MULTILINE)
    other = [line for line in warnings if not any(re.match(pattern, line) for pattern in DRIVER_EXCEPTIONS)]
    if len(warnings) != int(found.group(1)):
        return [f"check.rpt lists {len(warnings)} warnings for {found.group(1)} problems"]
    return [f"check: {line}" for line in other[:20]]


def parse_module_stats(text):

    """Read the local cells, flops, macros and area of every module from a Yosys stat report."""
    stats = {}
    module = None
    for line in text.splitlines():
        head = re.match(r"^=== (.+) ===$", line)
        if head:
            module = head.group(1).lstrip("\\") if head.group(1) != "design hierarchy" else None
            if module is not None:
                stats[module] = {"cells": {}, "area": 0.0}
            continue
        if module is None:
            continue
        entry = re.match(r"^\s+(\d+)\s+([0-9.eE+-]+)\s{3}(\S+)\s*$", line)
        if entry:
            area = 0.0 if entry.group(2) == "-" else float(entry.group(2))
            stats[module]["cells"][entry.group(3).lstrip("\\")] = (int(entry.group(1)), area)
        area = re.match(r"^\s*Chip area for module '\\?(.+)': ([0-9.]+)", line)
        if area:
            stats[module]["area"] = float(area.group(2))
    return stats


def parse_instances(netlist):
    """Return the module instances of every module of a hierarchical netlist."""
    text = netlist.read_text()
    bodies = re.findall(r"^module\s+(\\?\S+?)\s*\(.*?^endmodule", text, re.MULTILINE | re.DOTALL)
    defined = [name.lstrip("\\") for name in bodies]
    children = {name: [] for name in defined}
    for match in re.finditer(r"^module\s+(\\?\S+?)\s*\((.*?)^endmodule", text, re.MULTILINE | re.DOTALL):
        parent = match.group(1).lstrip("\\")
        for kind, name in re.findall(r"^  (\\?\S+)\s+(\\?\S+)\s+\($", match.group(2), re.MULTILINE):
            if kind.lstrip("\\") in children:
                children[parent].append((kind.lstrip("\\"), name.lstrip("\\")))
    return children


def hierarchy_rows(out, top, depth=2):
    """Total the cells, flops, macros and area of every instance down to a depth."""
    stats = parse_module_stats((out / "area.rpt").read_text())
    children = parse_instances(out / "netlist.v")
    totals = {}

    def total(module):
        if module not in totals:
            local = stats.get(module, {"cells": {}, "area": 0.0})
            leaf = {name: value for name, value in local["cells"].items() if name not in children}
            result = {"cells": sum(n for n, _ in leaf.values()),
                      "flops": sum(n for name, (n, _) in leaf.items() if name.startswith("DFF")),
                      "macros": sum(n for name, (n, _) in leaf.items() if name in MACROS),
                      "area_um2": local["area"]}
            for kind, _ in children.get(module, []):
                for key, value in total(kind).items():
                    result[key] += value
            totals[module] = result
        return totals[module]

    rows = [(top, top, total(top))]

    def walk(module, path, level):
        for kind, name in children.get(module, []):
            child = f"{path}/{name}" if path else name
            rows.append((child, kind, total(kind)))
            if level < depth:
                walk(kind, child, level + 1)

    walk(top, "", 1)
    return rows, stats


def source_commit(root):
    """Name the commit of the sources, marked when rtl/ or syn/ differ from it."""
    try:
        commit = subprocess.run(["git", "rev-parse", "--short", "HEAD"], cwd=root, capture_output=True,
                                text=True, check=True).stdout.strip()
        changed = subprocess.run(["git", "status", "--porcelain", "rtl", "syn"], cwd=root,
                                 capture_output=True, text=True, check=True).stdout.strip()
    except (OSError, subprocess.CalledProcessError):
        return "unknown"
    return f"{commit} with changes" if changed else commit


def synth_unit(args):
    out = pathlib.Path(args.build).resolve()
    out.mkdir(parents=True, exist_ok=True)
    keep = {"synth.log", "synth.log.time", "netlist.v", "area.rpt", "check.rpt", "latches.rpt",
            "memories.rpt", "modules.rpt", "mapped.il", "COMMIT"} if args.timing_only else set()
    for old in out.glob("*"):
        if old.is_file() and old.name not in keep:
            old.unlink()
    root = pathlib.Path(".").resolve()
    if not args.timing_only:
        (out / "COMMIT").write_text(source_commit(root) + "\n")
    sources = [str(root / name) for name in units.sources(args.filelist, root)]
    if args.wrapper:
        sources.append(str(root / args.wrapper))
    libs, dff, macros = slow_libraries(args.flow_home)
    env = dict(os.environ, TMPDIR="/tmp", TERM="xterm",
               SX_TOP=args.top, SX_SOURCES=" ".join(sources), SX_LIBS=" ".join(libs),
               SX_MACRO_LIBS=" ".join(macros), SX_DFF_LIB=dff, SX_DONT_USE=" ".join(DONT_USE),
               SX_ABC_SCRIPT=str(pathlib.Path(args.flow_home) / "scripts" / "abc_speed.script"),
               SX_CLOCK_PS=str(CLOCK_PS), SX_SDC=str(SYN_DIR / "constraint.sdc"), SX_OUT=str(out),
               SX_HIER="1" if args.hier else "0", SX_PYTHON=sys.executable,
               SX_SHARE=str(SYN_DIR / "share_modules.py"), SX_BLACKBOX=" ".join(args.blackbox))

    print(f"synth: {args.unit}: Yosys on {args.top}, log in {out}/synth.log", flush=True)
    if args.timing_only:
        print(f"synth: {args.unit}: timing the netlist of the last run again", flush=True)
        code = 0 if (out / "netlist.v").exists() else 1
    else:
        code = run([args.yosys, "-c", str(SYN_DIR / "synth.tcl")], out / "synth.log", env, TIME_LIMIT_S)
    if code != 0:
        reason = "time-out" if code is None else f"exit {code}"
        log = (out / "synth.log").read_text(errors="replace").splitlines()
        print("\n".join(f"synth: {args.unit}: | {line}" for line in log[-20:]))
        print(f"synth: {args.unit}: FAILED (Yosys {reason})")
        return 1

    rows = []
    if args.hier:
        rows, _ = hierarchy_rows(out, args.top)
        env["SX_UNITS"] = " ".join(path for path, _, _ in rows[1:])

    print(f"synth: {args.unit}: OpenSTA, log in {out}/sta.log", flush=True)
    code = run(["sta", "-no_init", "-exit", str(SYN_DIR / "synth_sta.tcl")], out / "sta.log", env, TIME_LIMIT_S)
    if code != 0:
        reason = "time-out" if code is None else f"exit {code}"
        print(f"synth: {args.unit}: FAILED (OpenSTA {reason})")
        return 1

    # Collect the report sections
    problems = []
    result = {}
    for name, parser in (("area.rpt", parse_area), ("timing.rpt", parse_timing)):
        path = out / name
        if path.exists():
            result.update(parser(path.read_text()))
        else:
            problems.append(f"no {name}")

    if args.hier:
        problems += check_problems(out / "check.rpt")

    # Count the nets that drive more than eight macro pins
    fanout = out / "macro_fanout.rpt"
    found = re.search(r"^(\d+) drivers of more than eight macro pins$", fanout.read_text(),
                      re.MULTILINE) if fanout.exists() else None
    if found is None:
        problems.append("no macro fan-out count")
    else:
        result["wide_macro_nets"] = int(found.group(1))

    latches = out / "latches.rpt"
    found = re.search(r"(\d+) objects", latches.read_text()) if latches.exists() else None
    if found is None:
        problems.append("no latch count")
    elif int(found.group(1)) != 0:
        problems.append(f"{found.group(1)} latches")

    memories = out / "memories.rpt"
    if not memories.exists() or not memories.read_text().startswith("memories"):
        problems.append("no memory list")
    else:
        rom_bits = 0
        for line in memories.read_text().splitlines()[1:]:
            words = int(line.split()[-5])
            kind, bits = line.split()[-2], int(line.split()[-1])
            if kind == "rom":
                rom_bits += bits
            elif words > 1 and bits > MEMORY_MAX_BITS:
                problems.append(f"RAM not on a macro: {line}")
        result["rom_bits"] = rom_bits
    # Total a hierarchical run from its modules, and check the total against Yosys
    instance_lines = []
    if args.hier:
        top_total = rows[0][2]
        whole = re.search(r"Chip area for top module .*?:\s*([0-9.]+)", (out / "area.rpt").read_text())
        if whole is None or abs(float(whole.group(1)) - top_total["area_um2"]) > 0.01 * float(whole.group(1)):
            problems.append("hierarchy area does not add up to the top module area")
        result.update(top_total)
        timing = {}
        path = out / "units_timing.rpt"
        if path.exists():
            for line in path.read_text().splitlines()[1:]:
                words = line.split()
                timing[words[0]] = words[1:4]
        else:
            problems.append("no units_timing.rpt")
        for instance, module, total in rows[1:]:
            endpoints, failing, worst = timing.get(instance, ("0", "0", "none"))
            instance_lines.append(f"instance {instance} {module} {total['cells']} {total['flops']} "
                                  f"{total['macros']} {total['area_um2']:.1f} {endpoints} {failing} {worst}")

    problems += [f"no {field} in the reports" for field in FIELDS if field not in result]

    # Record the wall time and peak memory of each tool
    usage_lines = []
    for tool, log in (("yosys", "synth.log"), ("sta", "sta.log")):
        usage = parse_usage(out / (log + ".time"))
        if usage is None:
            problems.append(f"no run time of {tool}")
        else:
            usage_lines.append(f"usage_{tool} {usage[0]:.0f} {usage[1]:.0f}")

    commit = (out / "COMMIT").read_text().strip() if (out / "COMMIT").exists() else "unknown"
    lines = [f"unit {args.unit}", f"top {args.top}", f"commit {commit}",
             f"run {'hier' if args.hier else 'flat'}"]
    if args.blackbox:
        lines.append(f"blackbox {' '.join(args.blackbox)}")
    lines += [f"{field} {result[field]}" for field in FIELDS if field in result]
    lines += usage_lines + instance_lines
    lines += [f"problem {problem}" for problem in problems]
    (out / "summary.txt").write_text("\n".join(lines) + "\n")
    if problems:
        print(f"synth: {args.unit}: FAILED ({'; '.join(problems)})")
        return 1
    print(f"synth: {args.unit}: {result['cells']} cells, {result['area_um2']:.0f} um2, "
          f"slack {result['slack_ps']} ps, {result['wide_macro_nets']} nets into more than eight macro pins",
          flush=True)
    return 0


def print_table(header, rows):
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(cell).rjust(width) if i else str(cell).ljust(width)
                        for i, (cell, width) in enumerate(zip(row, widths))))


def summary(args):
    build = pathlib.Path(args.build)
    header = ("unit", "run", "cells", "flops", "macros", "ROM bits", "area um2", "longest ps", "slack ps",
              "reg slack ps", "macro nets > 8", "yosys s", "yosys MB", "sta s", "sta MB")
    rows = []
    instances = []
    notes = []
    failed = 0
    units = args.units.split()
    for unit in units:
        path = build / unit / "summary.txt"
        fields = {}
        if path.exists():
            for line in path.read_text().splitlines():
                key, _, value = line.partition(" ")
                if key == "instance":
                    instances.append([unit] + value.split())
                fields.setdefault(key, value)
        if "blackbox" in fields:
            notes.append(f"synth: {unit} was synthesized with black boxes: {fields['blackbox']}")
        if not path.exists() or "problem" in fields or any(f not in fields for f in FIELDS):
            rows.append((unit, fields.get("run", ""), "FAILED") + ("",) * (len(header) - 3))
            failed += 1
            continue
        yosys = fields.get("usage_yosys", "- -").split()
        sta = fields.get("usage_sta", "- -").split()
        rows.append((unit, fields.get("run", "flat"), fields["cells"], fields["flops"], fields["macros"],
                     fields["rom_bits"], f"{float(fields['area_um2']):.0f}", fields["arrival_ps"],
                     fields["slack_ps"], fields["reg_slack_ps"], fields["wide_macro_nets"], yosys[0], yosys[1],
                     sta[0], sta[1]))

    # Give each unit that only a top holds the row of its instance there, with
    # the endpoints of the instances below it
    if args.inner_top in units:
        for unit in args.inner.split():
            found = [row for row in instances if row[0] == args.inner_top and row[2] == unit]
            below = [row for row in instances if found and row[0] == args.inner_top
                     and (row[1] == found[0][1] or row[1].startswith(found[0][1] + "/"))]
            slacks = [float(row[9]) for row in below if row[9] != "none"]
            if len(found) != 1 or not slacks:
                rows.append((unit, f"in {args.inner_top}", "FAILED") + ("",) * (len(header) - 3))
                notes.append(f"synth: {unit}: {len(found)} instances in {args.inner_top}, "
                             f"{len(slacks)} of them and their children with timed endpoints")
                failed += 1
                continue
            _, _, _, cells, flops, macros, area, _, _, _ = found[0]
            rows.append((unit, f"in {args.inner_top}", cells, flops, macros, "-", f"{float(area):.0f}", "-",
                         f"{min(slacks):.1f}", "-", "-", "-", "-", "-", "-"))

    print("synth: summary, ASAP7 slow corner, clock 3000 ps")
    print_table(header, rows)
    if instances:
        print("synth: units inside the hierarchical runs, timed in the stitched netlist")
        print_table(("top", "instance", "module", "cells", "flops", "macros", "area um2", "endpoints",
                     "failing", "worst slack ps"), instances)
    for note in notes:
        print(note)
    print(f"synth: {len(rows) - failed} units passed, {failed} failed")
    return 1 if failed or not rows else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    unit = sub.add_parser("unit")
    unit.add_argument("--unit", required=True)
    unit.add_argument("--top", required=True)
    unit.add_argument("--wrapper", default="")
    unit.add_argument("--filelist", required=True)
    unit.add_argument("--flow-home", required=True)
    unit.add_argument("--yosys", default="yosys")
    unit.add_argument("--build", required=True)
    unit.add_argument("--hier", action="store_true")
    unit.add_argument("--timing-only", action="store_true")
    unit.add_argument("--blackbox", nargs="*", default=[])
    table = sub.add_parser("summary")
    table.add_argument("--build", required=True)
    table.add_argument("--units", required=True)
    table.add_argument("--inner-top", default="")
    table.add_argument("--inner", default="")
    args = parser.parse_args()
    return synth_unit(args) if args.command == "unit" else summary(args)


if __name__ == "__main__":
    sys.exit(main())
