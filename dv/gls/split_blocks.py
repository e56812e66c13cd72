#!/usr/bin/env python3
# Netlist split into separately verilated blocks
#
# Verilator copies a module's logic for every instance before it writes any
# C++, so the whole netlist needs more memory than a shared machine has, and
# its hierarchical mode parses every source file again for each block. This
# script writes each block's own modules to its own source, with its sub-blocks
# left as the wrappers that --lib-create writes for them, and make rules that
# verilate and compile the blocks bottom-up into libraries. The top
# step then holds the modules outside every block and links the libraries.

import argparse
import re
import sys
from pathlib import Path

MODULE = re.compile(r"^module\s+(\w+)\s*\(")
INSTANCE = re.compile(r"^\s+(\w+)\s+\S+\s*\($")


def read_modules(path):
    """Return each module's text and the modules and macros it instances."""
    modules = {}
    order = []
    name = None
    lines = []
    for line in open(path):
        if name is None:
            match = MODULE.match(line)
            if match:
                name = match.group(1)
                lines = [line]
            continue
        lines.append(line)
        if line.startswith("endmodule"):
            modules[name] = "".join(lines)
            order.append(name)
            name = None
    children = {}
    for name in order:
        found = set()
        for line in modules[name].splitlines():
            match = INSTANCE.match(line)
            if match and match.group(1) not in ("wire", "reg", "input", "output"):
                found.add(match.group(1))
        children[name] = found
    return modules, order, children


def plain_ports(modules, children, block):
    """Rename a block's escaped ports, which the DPI wrapper cannot declare.

    Synthesis names the fields of an interface port like \\check.req_valid.
    Each becomes a plain name, in the block and on the pins of its instances.
    """
    header = modules[block][: modules[block].index(";")]
    ports = [port.strip() for port in header[header.index("(") + 1 : header.rindex(")")].split(",")]
    renames = {}
    for port in ports:
        if not port.startswith("\\"):
            continue
        name = re.sub(r"\W", "_", port[1:])
        while re.search(rf"(?<![\\\w]){name}(?!\w)", modules[block]) or name in renames.values():
            name += "_port"
        renames[port[1:]] = name
    if not renames:
        return 0
    # Leave the pins of sub-instances, which name the sub-module's own ports
    text = modules[block]
    for old, new in renames.items():
        text = re.sub(r"(?<!\.)" + re.escape("\\" + old) + r"(?=\s)", new, text)
    modules[block] = text

    # Rename the pins of the block's instances
    pin = re.compile(r"^(\s*\.)\\(\S+)(\s*\()")
    for parent in modules:
        if block not in children[parent]:
            continue
        lines = modules[parent].split("\n")
        inside = False
        for index, line in enumerate(lines):
            match = INSTANCE.match(line)
            if match:
                inside = match.group(1) == block
            elif inside and line.strip() == ");":
                inside = False
            elif inside:
                found = pin.match(line)
                if found and found.group(2) in renames:
                    lines[index] = found.group(1) + renames[found.group(2)] + line[found.end(2) :]
        modules[parent] = "\n".join(lines)
    return len(renames)


def write_changed(path, text):
    """Write a file only when its text changes, to keep make's times."""
    if not path.exists() or path.read_text() != text:
        path.write_text(text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--blocks", nargs="+", required=True)
    parser.add_argument("--macros", nargs="*", default=[])
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--flags", default="")
    parser.add_argument("--make-flags", default="")
    args = parser.parse_args()

    modules, order, children = read_modules(args.netlist)
    macros = {Path(path).stem: str(Path(path).resolve()) for path in args.macros}
    for name in [args.top] + args.blocks:
        if name not in modules:
            raise SystemExit(f"split_blocks: no module {name} in {args.netlist}")
    for name in order:
        unknown = children[name] - set(modules) - set(macros)
        if unknown:
            raise SystemExit(f"split_blocks: {name} instances unknown {sorted(unknown)}")

    blocks = set(args.blocks)
    args.out.mkdir(parents=True, exist_ok=True)
    for name in sorted(blocks):
        renamed = plain_ports(modules, children, name)
        if renamed:
            print(f"split_blocks: {name}: {renamed} escaped ports renamed")

    # Collect a step's own modules, its sub-blocks and its macros
    def collect(root):
        own, subs, used = [], set(), set()
        seen = set()

        def walk(name):
            if name in seen:
                return
            seen.add(name)
            if name in macros:
                used.add(name)
                return
            if name in blocks and name != root:
                subs.add(name)
                return
            own.append(name)
            for child in sorted(children[name]):
                walk(child)

        walk(root)
        return own, subs, used

    # Count the gates and flops a step verilates, with every instance expanded
    cell_counts = {}
    for name in order:
        cell_counts[name] = modules[name].count("always @(posedge") + len(
            re.findall(r"^\s+(?:and|or|not|buf|nand|nor|xor|xnor) \(", modules[name], re.M)
        )

    def expanded(name, root):
        if name in macros or (name in blocks and name != root):
            return 0
        total = cell_counts[name]
        for line in modules[name].splitlines():
            match = INSTANCE.match(line)
            if match and match.group(1) in modules:
                total += expanded(match.group(1), root)
        return total

    # Order the blocks so that each comes after its sub-blocks
    steps = []
    state = {}

    def visit(name):
        if state.get(name) == "done":
            return
        if state.get(name) == "open":
            raise SystemExit(f"split_blocks: block loop at {name}")
        state[name] = "open"
        for sub in sorted(collect(name)[1]):
            visit(sub)
        state[name] = "done"
        steps.append(name)

    for name in sorted(blocks):
        visit(name)
    top_own, top_subs, _ = collect(args.top)

    # Check that every block lies under the top
    reached = set()

    def reach(name):
        for sub in collect(name)[1]:
            if sub not in reached:
                reached.add(sub)
                reach(sub)

    reach(args.top)
    unreached = blocks - reached
    if unreached:
        raise SystemExit(f"split_blocks: blocks not under {args.top}: {sorted(unreached)}")

    # Write each block's source and its make rule
    rules = [f"VERILATOR = {args.verilator}", f"BLOCK_FLAGS = {args.flags}",
             f"BLOCK_MAKE_FLAGS = {args.make_flags}", ""]
    libraries = []
    for name in steps:
        own, subs, used = collect(name)
        folder = (args.out / name).resolve()
        folder.mkdir(exist_ok=True)
        source = folder / f"{name}.v"
        write_changed(source, "".join(modules[module] for module in own))
        wrappers = [str(args.out.resolve() / sub / "obj" / f"{sub}.sv") for sub in sorted(subs)]
        files = [str(source)] + wrappers + [macros[macro] for macro in sorted(used)]
        needs = [str(args.out.resolve() / sub / "obj" / f"lib{sub}.a") for sub in sorted(subs)]
        print(f"split_blocks: {name}: {len(own)} modules, {expanded(name, name)} gates and flops "
              f"with every instance expanded, sub-blocks {' '.join(sorted(subs)) or 'none'}")
        library = folder / "obj" / f"lib{name}.a"
        peak = "$$(awk '/Maximum resident/ {print int($$6 / 1024)}' " + str(folder)
        rules += [
            f"{library}: {source} {' '.join(needs + [macros[macro] for macro in sorted(used)])}",
            f"\t@echo 'gls-build: verilating block {name}'",
            f"\t@rm -rf {folder}/obj",
            f"\t@/usr/bin/time -v -o {folder}/build.time $(VERILATOR) --cc $(BLOCK_FLAGS) "
            f"--lib-create {name} --top-module {name} -Mdir {folder}/obj {' '.join(files)} "
            f"> {folder}/build.log 2>&1 || {{ tail -5 {folder}/build.log; exit 1; }}",
            f"\t@/usr/bin/time -v -o {folder}/compile.time $(MAKE) --no-print-directory "
            f"-C {folder}/obj -f V{name}.mk lib{name}.a $(BLOCK_MAKE_FLAGS) "
            f">> {folder}/build.log 2>&1 || {{ tail -5 {folder}/build.log; rm -f $@; exit 1; }}",
            f"\t@echo \"gls-build: block {name} built in $$(awk '/Elapsed/ {{print $$8}}' "
            f"{folder}/build.time) and $$(awk '/Elapsed/ {{print $$8}}' {folder}/compile.time), "
            f"Verilator peak {peak}/build.time) MB, C++ peak {peak}/compile.time) MB\"",
            "",
        ]
        libraries.append(str(library))
    rules.insert(0, f"all: {' '.join(libraries)}\n")
    write_changed(args.out / "blocks.mk", "\n".join(rules))

    # Write the top's own modules and its file list
    top_source = args.out / f"{args.top}.v"
    write_changed(top_source, "".join(modules[module] for module in top_own))
    top_files = [str(top_source.resolve())]
    top_files += [str((args.out / sub / "obj" / f"{sub}.sv").resolve()) for sub in sorted(top_subs)]
    write_changed(args.out / "top.f", "\n".join(top_files + list(reversed(libraries))) + "\n")
    print(f"split_blocks: {args.top}: {len(top_own)} modules, {expanded(args.top, args.top)} gates "
          f"and flops with every instance expanded, sub-blocks {' '.join(sorted(top_subs))}")
    print(f"split_blocks: {len(steps)} blocks, rules in {args.out / 'blocks.mk'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
