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


def last_module(path, root):
    """Name the module of the last file of a file list, or None."""
    files = sources(path, root)
    modules = MODULE.findall((root / files[-1]).read_text()) if files else []
    return modules[-1] if modules else None


def unit_tops(path, root):
    """Name the module of the last file of each unit list."""
    tops = []
    for kind, entry in read_list(path, root):
        if kind != "list" or entry in SHARED_LISTS:
            continue
        top = last_module(entry, root)
        if top is not None:
            tops.append(top)
    return tops


def list_top(path, root):
    """Name the module of the last file of a file list, which must have one."""
    top = last_module(path, root)
    if top is None:
        raise SystemExit(f"units: {path}: no module in its last file")
    return top


def inner_units(path, root, besides):
    """Name the modules of the files a list names itself, other than its top and the files of other lists."""
    others = set()
    for other in besides:
        others.update(sources(other, root))
    files = [entry for kind, entry in read_list(path, root) if kind == "file" and entry not in others]
    top = list_top(path, root)
    found = []
    for name in files:
        for module in MODULE.findall((root / name).read_text()):
            if module != top and module not in found:
                found.append(module)
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["sources", "units", "inner"])
    parser.add_argument("--filelist", required=True, action="append")
    parser.add_argument("--besides", action="append", default=[])
    parser.add_argument("--root", default=".")
    args = parser.parse_args()

    root = pathlib.Path(args.root).resolve()
    if args.command == "units":
        # The unit tops of every list, then the top of the list itself
        found = []
        for path in args.filelist:
            for top in unit_tops(path, root) + [list_top(path, root)]:
                if top not in found:
                    found.append(top)
        print(" ".join(found))
        return 0
    if args.command == "inner":
        found = []
        for path in args.filelist:
            found += [module for module in inner_units(path, root, args.besides) if module not in found]
        print(" ".join(found))
        return 0

    names = []
    for path in args.filelist:
        names += [str(root / name) for name in sources(path, root) if str(root / name) not in names]
    missing = [name for name in names if not pathlib.Path(name).exists()]
    if missing:
        print(f"units: missing sources: {' '.join(missing)}", file=sys.stderr)
        return 1
    print(" ".join(names))
    return 0


if __name__ == "__main__":
    sys.exit(main())
