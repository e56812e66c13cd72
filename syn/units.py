#!/usr/bin/env python3
"""List the sources and unit tops of a file list."""

import argparse
import pathlib
import re
import sys

MODULE = re.compile(r"^\s*module\s+([A-Za-z_][A-Za-z0-9_$]*)", re.MULTILINE)

# The shared blocks are synthesized inside the units that use them
SHARED_LISTS = {"rtl/common/common.f"}


def read_list(path, root):
    """Return the entries of a file list as (kind, path) pairs."""
    entries = []
    for raw in (root / path).read_text().splitlines():
        line = raw.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            entries.append(("list", line[3:].strip()))
        elif line.startswith(("+", "-")):
            raise SystemExit(f"units: {path}: option not handled: {line}")
        else:
            entries.append(("file", line))
    return entries


def sources(path, root, seen=None):
    """Expand a file list into its source files, in order."""
    seen = [] if seen is None else seen
    for kind, entry in read_list(path, root):
        if kind == "list":
            sources(entry, root, seen)
        elif entry not in seen:
            seen.append(entry)
    return seen


def unit_tops(path, root):
    """Name the module of the last file of each unit list."""
    tops = []
    for kind, entry in read_list(path, root):
        if kind != "list" or entry in SHARED_LISTS:
            continue
        files = sources(entry, root)
        if not files:
            continue
        modules = MODULE.findall((root / files[-1]).read_text())
        if modules:
            tops.append(modules[-1])
    return tops


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["sources", "units"])
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--root", default=".")
    args = parser.parse_args()

    root = pathlib.Path(args.root).resolve()
    if args.command == "units":
        print(" ".join(unit_tops(args.filelist, root)))
        return 0

    names = [str(root / name) for name in sources(args.filelist, root)]
    missing = [name for name in names if not pathlib.Path(name).exists()]
    if missing:
        print(f"units: missing sources: {' '.join(missing)}", file=sys.stderr)
        return 1
    print(" ".join(names))
    return 0


if __name__ == "__main__":
    sys.exit(main())
