#!/usr/bin/env python3
"""Merge the identical module copies of an elaborated hierarchy."""

import argparse
import collections
import hashlib
import re
import sys

MODULE = re.compile(r"^module (\S+)\n(.*?)^end\n", re.MULTILINE | re.DOTALL)
AUTO_NAME = re.compile(r"(?<=\s)\$\S+")


def split_modules(text):
    """Return the modules of an RTLIL file as (name, body, attributes) in file order."""
    modules = []
    position = 0
    for match in MODULE.finditer(text):
        head = text[position:match.start()]
        attributes = [line for line in head.splitlines() if line.startswith("attribute")]
        modules.append((match.group(1), match.group(2), attributes))
        position = match.end()
    return modules


def base_name(name):
    """Strip the instance path that the elaboration appends to a module name."""
    return name.split("$", 1)[0]


def canonical(body, children):
    """Rename the tool's own names in order of use, and the child modules by their key."""
    renamed = {}
    lines = []
    for line in body.splitlines():
        words = line.split()
        if len(words) >= 3 and words[0] == "cell":
            kind = children.get(words[1], words[1])
            name = renamed.setdefault(words[2], f"$n{len(renamed)}") if words[2].startswith("$") else words[2]
            lines.append(f"cell {kind} {name}")
            continue
        lines.append(AUTO_NAME.sub(lambda match: renamed.setdefault(match.group(0), f"$n{len(renamed)}"),
                                   " " + line.strip()))
    return "\n".join(lines)


def share(modules, top):
    """Give each module a key over its own body and its children's keys."""
    bodies = {name: body for name, body, _ in modules}
    uses = {name: [line.split()[1] for line in body.splitlines()
                   if line.startswith("  cell ") and line.split()[1] in bodies]
            for name, body, _ in modules}
    keys = {}

    def key(name):
        if name not in keys:
            children = {child: key(child) for child in uses[name]}
            text = base_name(name) + "\n" + canonical(bodies[name], children)
            keys[name] = hashlib.sha256(text.encode()).hexdigest()
        return keys[name]

    sys.setrecursionlimit(10000)
    for name, _, _ in modules:
        key(name)

    # Name the shared modules after their source module
    variants = collections.defaultdict(list)
    for name, _, _ in modules:
        if keys[name] not in variants[base_name(name)]:
            variants[base_name(name)].append(keys[name])
    names = {}
    for base, found in variants.items():
        for index, value in enumerate(found):
            names[value] = base if len(found) == 1 else f"{base}_{index + 1}"
    names[keys[top]] = top
    return keys, names, uses


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--input", required=True)
    parser.add_argument("--output", required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--top", required=True)
    args = parser.parse_args()

    text = open(args.input).read()
    modules = split_modules(text)
    top = "\\" + args.top
    if top not in {name for name, _, _ in modules}:
        raise SystemExit(f"share_modules: top {args.top} not in {args.input}")
    keys, names, uses = share(modules, top)

    # Count the instances of each shared module below the top
    count = collections.Counter()
    example = {}

    def walk(name, path, times):
        shared = names[keys[name]]
        count[shared] += times
        example.setdefault(shared, path)
        for child, number in collections.Counter(uses[name]).items():
            walk(child, child.split("$", 1)[-1], times * number)

    walk(top, args.top, 1)

    # Write one copy of each module and point the instances at it
    written = set()
    with open(args.output, "w") as out:
        for name, body, attributes in modules:
            if any("blackbox" in line for line in attributes):
                continue
            shared = names[keys[name]]
            if shared in written:
                continue
            written.add(shared)
            for line in attributes:
                out.write(line + "\n")
            out.write(f"module {shared}\n")
            for line in body.splitlines():
                words = line.split()
                if len(words) >= 3 and words[0] == "cell" and words[1] in keys:
                    line = line.replace(words[1], names[keys[words[1]]], 1)
                out.write(line + "\n")
            out.write("end\n")

    with open(args.report, "w") as report:
        report.write("module instances example\n")
        for shared in sorted(count, key=lambda item: (-count[item], item)):
            report.write(f"{shared.lstrip(chr(92))} {count[shared]} {example[shared]}\n")
    print(f"share_modules: {len(modules)} elaborated modules, {len(written)} unique, "
          f"{sum(count.values())} instances below {args.top}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
