#!/usr/bin/env python3
"""Layout plan of make pnr."""

import argparse
import os
import pathlib
import re
import signal
import subprocess
import sys
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import units  # noqa: E402

FILE_LISTS = {
    "inline": "rtl/sx_ldpc_inline.f",
    "lookaside": "rtl/sx_ldpc_lookaside.f",
}

# The units are the modules that the core holds, and the lookaside glue
# beside the core in the lookaside top
CORE = "sx_ldpc_core"

# Defines of the flow's synthesis, as VERILOG_DEFINES of syn/config.mk
# gives them
SYNTH_DEFINES = {"SX_ASAP7_MACROS"}

DESIGN_UNITS = ("module", "interface", "package", "program", "checker", "class")
HARMLESS_DIRECTIVES = {"timescale", "default_nettype", "resetall"}

TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<string>"")
  | (?P<number>(?:\d[\d_]*)?'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+|\d[\d_]*(?:\.\d+)?|'[01xXzZ])
  | (?P<pattern>'\{)
  | (?P<cast>'\()
  | (?P<system>\$[A-Za-z_][A-Za-z0-9_$]*)
  | (?P<name>[A-Za-z_][A-Za-z0-9_$]*)
  | (?P<directive>`[A-Za-z_][A-Za-z0-9_]*)
  | (?P<escaped>\\\S+)
  | (?P<operator>::|\+:|-:|<<<|>>>|<<=|>>=|<=|>=|==|!=|===|!==|&&|\|\||<<|>>|\*\*|->|\+\+|--|[-+*/%&|^~!?:;,.=<>#@()\[\]{}'])
""", re.VERBOSE)

# Comments, strings and attributes; @(*) is no attribute
COMMENT_OR_STRING = re.compile(r'//[^\n]*|/\*.*?\*/|"(?:\\.|[^"\\\n])*"|\(\*(?!\s*\))[^;]*?\*\)', re.DOTALL)

# Module items that hold logic, and the blocks that are skipped whole
PROCEDURAL = {"always", "always_ff", "always_comb", "always_latch", "initial", "final"}
SKIPPED_BLOCKS = {"function": "endfunction", "task": "endtask", "property": "endproperty",
                  "sequence": "endsequence", "clocking": "endclocking", "covergroup": "endgroup"}
ASSERTIONS = {"assert", "assume", "cover", "restrict"}
DECLARATION_STARTS = {"localparam", "parameter", "typedef", "import", "genvar", "export"}

# Words that never begin an instance
KEYWORDS = {
    "logic", "wire", "reg", "bit", "int", "integer", "byte", "shortint", "longint", "var",
    "input", "output", "inout", "ref", "typedef", "struct", "union", "enum", "signed",
    "unsigned", "packed", "localparam", "parameter", "genvar", "assign", "import", "export",
    "const", "automatic", "static", "tri", "supply0", "supply1", "wand", "wor", "real", "time",
    "string", "type", "begin", "end", "if", "else", "for", "case", "casez", "casex", "endcase",
    "default", "generate", "endgenerate", "module", "endmodule", "bind", "alias", "defparam",
}


IDENTIFIER = re.compile(r"^[A-Za-z_][A-Za-z0-9_]*$")


class PlanError(Exception):
    pass


class Token:
    __slots__ = ("kind", "text", "line")

    def __init__(self, kind, text, line):
        self.kind = kind
        self.text = text
        self.line = line


class Module:
    """One module definition with its items and instances."""

    def __init__(self, name, path):
        self.name = name
        self.path = path
        self.parameters = set()
        self.items = []
        self.instances = []


class Item:
    """One item of a module body."""

    def __init__(self, kind, line, text="", tokens=(), instance=None):
        self.kind = kind
        self.line = line
        self.text = text
        self.tokens = tokens
        self.instance = instance


class Instance:
    def __init__(self, module, name, line, connections):
        self.module = module
        self.name = name
        self.line = line
        self.connections = connections


# Source parsing

def strip_comments(text):
    """Blank out comments and strings, keeping the line breaks."""
    def blank(match):
        found = match.group(0)
        if found.startswith('"'):
            return '""'
        return "\n" * found.count("\n") or " "
    return COMMENT_OR_STRING.sub(blank, text)


def preprocess(text, path, defines):
    """Keep the lines of the branches taken under the given defines."""
    kept = []
    stack = []
    for number, line in enumerate(text.split("\n"), 1):
        stripped = line.strip()
        match = re.match(r"^`(\w+)\s*(\w*)\s*$", stripped)
        if match:
            directive, name = match.groups()
            active = all(taken for taken, _ in stack)
            if directive in ("ifdef", "ifndef"):
                taken = (name in defines) == (directive == "ifdef")
                stack.append((taken, taken))
            elif directive == "elsif":
                if not stack:
                    raise PlanError(f"{path}:{number}: `elsif without `ifdef")
                _, done = stack.pop()
                taken = not done and name in defines
                stack.append((taken, done or taken))
            elif directive == "else":
                if not stack:
                    raise PlanError(f"{path}:{number}: `else without `ifdef")
                _, done = stack.pop()
                stack.append((not done, True))
            elif directive == "endif":
                if not stack:
                    raise PlanError(f"{path}:{number}: `endif without `ifdef")
                stack.pop()
            elif directive in HARMLESS_DIRECTIVES:
                pass
            elif active:
                raise PlanError(f"{path}:{number}: directive `{directive} is not handled")
            kept.append("")
            continue
        if "`" in line and all(taken for taken, _ in stack):
            raise PlanError(f"{path}:{number}: macro or directive not handled: {stripped!r}")
        kept.append(line if all(taken for taken, _ in stack) else "")
    if stack:
        raise PlanError(f"{path}: `ifdef without `endif")
    return "\n".join(kept)


def tokenize(text, path):
    """Split preprocessed source into tokens with line numbers."""
    tokens = []
    line = 1
    position = 0
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match:
            raise PlanError(f"{path}:{line}: cannot read {text[position:position + 20]!r}")
        kind = match.lastgroup
        found = match.group(0)
        if kind == "escaped":
            raise PlanError(f"{path}:{line}: escaped identifier {found} not handled")
        if kind != "space":
            tokens.append(Token(kind, found, line))
        line += found.count("\n")
        position = match.end()
    return tokens


def skip_group(tokens, index):
    """Return the index after the bracket group that opens at index."""
    pairs = {"(": ")", "[": "]", "{": "}", "'{": "}", "'(": ")"}
    closing = []
    for position in range(index, len(tokens)):
        text = tokens[position].text
        if text in pairs:
            closing.append(pairs[text])
        elif closing and text == closing[-1]:
            closing.pop()
            if not closing:
                return position + 1
        elif text in (")", "]", "}"):
            raise PlanError(f"line {tokens[position].line}: unbalanced {text}")
    raise PlanError(f"line {tokens[index].line}: unclosed {tokens[index].text}")


def split_top_level(tokens, separator=","):
    """Split a token list at separators outside brackets."""
    parts = [[]]
    depth = 0
    for token in tokens:
        if token.text in ("(", "[", "{", "'{", "'("):
            depth += 1
        elif token.text in (")", "]", "}"):
            depth -= 1
        if depth == 0 and token.text == separator:
            parts.append([])
        else:
            parts[-1].append(token)
    return parts


def parse_file(path):
    """Return the modules, interfaces and package constants of one file."""
    text = preprocess(strip_comments(path.read_text()), path, SYNTH_DEFINES)
    tokens = tokenize(text, path)
    modules = []
    interfaces = set()
    constants = set()
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token.kind == "name" and token.text in DESIGN_UNITS:
            kind = token.text
            end_word = "end" + kind
            index += 1
            while index < len(tokens) and tokens[index].text in ("automatic", "static", "virtual"):
                index += 1
            if index >= len(tokens) or tokens[index].kind != "name":
                raise PlanError(f"{path}:{token.line}: {kind} without a name")
            name = tokens[index].text
            end = index
            while end < len(tokens) and tokens[end].text != end_word:
                if tokens[end].text in DESIGN_UNITS and end > index and kind != "class":
                    raise PlanError(f"{path}:{tokens[end].line}: nested {tokens[end].text} in {name}")
                end += 1
            if end >= len(tokens):
                raise PlanError(f"{path}:{token.line}: {kind} {name} has no {end_word}")
            if kind == "module":
                modules.append(parse_module(tokens[index + 1:end], name, path))
            elif kind == "interface":
                interfaces.add(name)
            elif kind == "package":
                constants |= declared_constants(tokens[index + 1:end])
            index = end + 1
            if index < len(tokens) and tokens[index].text == ":":
                index += 2
        else:
            index += 1
    return modules, interfaces, constants


def declared_constants(tokens):
    """Names declared as parameters, localparams, genvars or enum members."""
    names = set()
    for position, token in enumerate(tokens):
        if token.text in ("parameter", "localparam", "genvar"):
            # The name is the last identifier before = , ; or )
            scan = position + 1
            last = None
            while scan < len(tokens) and tokens[scan].text not in ("=", ";", ",", ")"):
                if tokens[scan].text in ("[", "(", "{"):
                    scan = skip_group(tokens, scan)
                    continue
                if tokens[scan].kind == "name":
                    last = tokens[scan].text
                scan += 1
            if last:
                names.add(last)
        elif token.text == "enum":
            scan = position + 1
            while scan < len(tokens) and tokens[scan].text != "{":
                scan += 1
            if scan < len(tokens):
                end = skip_group(tokens, scan)
                for part in split_top_level(tokens[scan + 1:end - 1]):
                    if part and part[0].kind == "name":
                        names.add(part[0].text)
    return names


def parse_module(tokens, name, path):
    """Read a module's header and body items."""
    module = Module(name, path)
    index = 0
    # Header: imports, parameter ports and ports up to the first ; outside them
    while index < len(tokens) and tokens[index].text != ";":
        if tokens[index].text == "import":
            index = statement_end(tokens, index) + 1
            continue
        if tokens[index].text == "(" and index > 0 and tokens[index - 1].text == "#":
            end = skip_group(tokens, index)
            module.parameters |= declared_constants(tokens[index:end])
            for part in split_top_level(tokens[index + 1:end - 1]):
                if part:
                    module.parameters.add(parameter_name(part))
            index = end
            continue
        if tokens[index].text in ("(", "[", "{"):
            index = skip_group(tokens, index)
            continue
        index += 1
    body = tokens[index + 1:]
    module.parameters |= declared_constants(body)
    end = read_items(body, 0, module.items, path, nested=False)
    if end != len(body):
        raise PlanError(f"{path}:{body[end].line}: {name}: unexpected {body[end].text}")
    module.instances = [item.instance for item in module.items if item.kind == "instance"]
    return module


def parameter_name(part):
    """The declared name of one parameter port: the identifier before =."""
    texts = [item.text for item in part]
    limit = texts.index("=") if "=" in texts else len(part)
    names = [item.text for item in part[:limit] if item.kind == "name"]
    return names[-1] if names else ""


def statement_end(tokens, index):
    """Return the index of the ; that ends the statement at index."""
    while index < len(tokens) and tokens[index].text != ";":
        if tokens[index].text in ("(", "[", "{", "'{", "'("):
            index = skip_group(tokens, index)
        else:
            index += 1
    if index >= len(tokens):
        raise PlanError(f"line {tokens[-1].line}: statement without ;")
    return index


def skip_label(tokens, index):
    """Step over the : label that may follow begin or end."""
    if index + 1 < len(tokens) and tokens[index].text == ":" and tokens[index + 1].kind == "name":
        return index + 2
    return index


def skip_statement(tokens, index):
    """Return the index after one procedural statement."""
    text = tokens[index].text
    if text in ("unique", "unique0", "priority"):
        return skip_statement(tokens, index + 1)
    if text in ("begin", "fork"):
        depth = 0
        while index < len(tokens):
            if tokens[index].text in ("begin", "fork"):
                depth += 1
            elif tokens[index].text in ("end", "join", "join_any", "join_none"):
                depth -= 1
                if depth == 0:
                    return skip_label(tokens, index + 1)
            index += 1
        raise PlanError(f"line {tokens[-1].line}: begin without end")
    if text in ("case", "casez", "casex"):
        depth = 0
        while index < len(tokens):
            if tokens[index].text in ("case", "casez", "casex"):
                depth += 1
            elif tokens[index].text == "endcase":
                depth -= 1
                if depth == 0:
                    return index + 1
            index += 1
        raise PlanError(f"line {tokens[-1].line}: case without endcase")
    if text == "if":
        index = skip_statement(tokens, skip_group(tokens, index + 1))
        if index < len(tokens) and tokens[index].text == "else":
            index = skip_statement(tokens, index + 1)
        return index
    if text in ("for", "while", "repeat", "foreach"):
        return skip_statement(tokens, skip_group(tokens, index + 1))
    if text in ("@", "#"):
        index += 1
        if tokens[index].text == "(":
            index = skip_group(tokens, index)
        else:
            index += 1
        return skip_statement(tokens, index)
    return statement_end(tokens, index) + 1


def instance_statement(statement):
    """Return the instances of a statement, or None when it is no instance."""
    first = statement[0]
    if first.kind != "name" or first.text in KEYWORDS:
        return None
    index = 1
    if index < len(statement) and statement[index].text == "#":
        if index + 1 >= len(statement) or statement[index + 1].text != "(":
            return None
        index = skip_group(statement, index + 1)
    found = []
    while True:
        if index >= len(statement) or statement[index].kind != "name":
            return None
        name = statement[index].text
        index += 1
        while index < len(statement) and statement[index].text == "[":
            index = skip_group(statement, index)
        if index >= len(statement) or statement[index].text != "(":
            return None
        end = skip_group(statement, index)
        found.append(Instance(first.text, name, first.line, statement[index + 1:end - 1]))
        if end == len(statement):
            return found
        if statement[end].text != ",":
            return None
        index = end + 1


def read_items(tokens, index, items, path, nested):
    """Collect the items of a module body or generate block."""
    while index < len(tokens):
        token = tokens[index]
        text = token.text
        if text == "end":
            if not nested:
                raise PlanError(f"{path}:{token.line}: end without begin")
            return skip_label(tokens, index + 1)
        if text in ("generate", "endgenerate", "else", ";"):
            index += 1
            continue
        if text == "begin":
            index = read_items(tokens, skip_label(tokens, index + 1), items, path, nested=True)
            continue
        if token.kind == "name" and text not in KEYWORDS and index + 1 < len(tokens) \
                and tokens[index + 1].text == ":":
            index += 2
            continue
        if text in ("for", "if"):
            if index + 1 >= len(tokens) or tokens[index + 1].text != "(":
                raise PlanError(f"{path}:{token.line}: {text} without a condition")
            index = skip_group(tokens, index + 1)
            items.append(Item("generate", token.line))
            continue
        if text in ("case", "casez", "casex"):
            raise PlanError(f"{path}:{token.line}: a generate case is not handled")
        if text in PROCEDURAL:
            index += 1
            if index < len(tokens) and tokens[index].text == "@":
                index += 1
                index = skip_group(tokens, index) if tokens[index].text == "(" else index + 1
            index = skip_statement(tokens, index)
            items.append(Item("logic", token.line, text=text))
            continue
        if text in SKIPPED_BLOCKS:
            while index < len(tokens) and tokens[index].text != SKIPPED_BLOCKS[text]:
                index += 1
            if index >= len(tokens):
                raise PlanError(f"{path}:{token.line}: {text} without {SKIPPED_BLOCKS[text]}")
            index = skip_label(tokens, index + 1)
            items.append(Item("logic", token.line, text=text))
            continue
        end = statement_end(tokens, index)
        statement = tokens[index:end]
        index = end + 1
        if text in ASSERTIONS:
            items.append(Item("logic", token.line, text=text))
        elif text in DECLARATION_STARTS:
            items.append(Item("constant", token.line))
        elif text == "assign":
            items.append(Item("assign", token.line, tokens=statement[1:]))
        else:
            instances = instance_statement(statement)
            if instances is None:
                items.append(Item("declaration", token.line, tokens=statement))
            else:
                for instance in instances:
                    items.append(Item("instance", token.line, instance=instance))
    if nested:
        raise PlanError(f"{path}: begin without end")
    return index


# Logic check of a connection-only module

def plain_select(tokens, constants):
    """A select inside [] is plain when every name in it is a constant."""
    for token in tokens:
        if token.kind == "name" and token.text not in constants:
            return False
        if token.kind in ("cast", "pattern", "string"):
            return False
    return True


def plain_expression(tokens, constants):
    """Names, member and constant selects, concatenations and literals only."""
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token.text == "[":
            end = skip_group(tokens, index)
            if not plain_select(tokens[index + 1:end - 1], constants):
                return False
            index = end
            continue
        if token.kind == "name":
            if index + 1 < len(tokens) and tokens[index + 1].text == "(":
                return False
        elif token.kind == "number":
            pass
        elif token.text in ("{", "}", ",", ".", "::", "'{"):
            pass
        else:
            return False
        index += 1
    return True


def logic_of(module, constants, modules):
    """Return the items of a module that hold logic (empty when none)."""
    known = constants | module.parameters
    findings = []
    for item in module.items:
        where = f"line {item.line}"
        if item.kind == "logic":
            findings.append(f"{where}: {item.text}")
        elif item.kind == "instance":
            instance = item.instance
            if instance.module not in modules and not instance.module.startswith("sx_"):
                findings.append(f"{where}: instance of {instance.module}")
            for part in split_top_level(instance.connections):
                if not part:
                    continue
                if part[0].text == ".":
                    if len(part) == 2:
                        continue
                    if len(part) < 4 or part[2].text != "(" or part[-1].text != ")":
                        findings.append(f"{where}: connection of {instance.name} not understood")
                        continue
                    expression = part[3:-1]
                else:
                    expression = part
                if not plain_expression(expression, known):
                    findings.append(f"line {part[0].line}: logic in a connection of {instance.name}")
        elif item.kind == "assign":
            for part in split_top_level(item.tokens):
                texts = [token.text for token in part]
                if texts.count("=") != 1:
                    findings.append(f"{where}: assign not understood")
                    continue
                split = texts.index("=")
                if not (plain_expression(part[:split], known) and plain_expression(part[split + 1:], known)):
                    findings.append(f"{where}: assign with logic")
        elif item.kind == "declaration":
            for part in split_top_level(item.tokens):
                texts = [token.text for token in part]
                if "=" in texts and not plain_expression(part[texts.index("=") + 1:], known):
                    findings.append(f"{where}: declaration with logic")
    return findings


# Design and layouts

class Design:
    """Module definitions of a set of source files."""

    def __init__(self, paths, cache):
        self.modules = {}
        self.interfaces = set()
        self.constants = set()
        for path in paths:
            if path not in cache:
                cache[path] = parse_file(path)
            modules, interfaces, constants = cache[path]
            for module in modules:
                if module.name in self.modules and self.modules[module.name].path != path:
                    raise PlanError(f"module {module.name} is defined in {self.modules[module.name].path} "
                                    f"and {path}")
                self.modules[module.name] = module
            self.interfaces |= interfaces
            self.constants |= constants

    def children(self, name):
        """The sx_ modules that a module instantiates, in order."""
        names = []
        for instance in self.modules[name].instances:
            child = instance.module
            if child in self.interfaces or child.endswith("_chk"):
                continue
            if child in self.modules:
                if child not in names:
                    names.append(child)
            elif child.startswith("sx_"):
                raise PlanError(f"{self.modules[name].path}:{instance.line}: {name} instantiates "
                                f"{child}, which no source defines")
        return names

    def below(self, name):
        """The module and every module instantiated below it."""
        seen = []
        pending = [name]
        while pending:
            current = pending.pop(0)
            if current in seen:
                continue
            seen.append(current)
            pending.extend(self.children(current))
        return seen


def rtl_sources(root, filelist):
    return [root / name for name in units.sources(filelist, root)]


def layout_sources(root, layout, filelist):
    """The files that make pnr copies for a layout, as mk/syn.mk picks them."""
    wrappers = root / "syn" / "wrappers"
    stand_ins = sorted((wrappers / layout).glob("*.sv")) if (wrappers / layout).is_dir() else []
    replaced = {path.name for path in stand_ins}
    files = [path for path in rtl_sources(root, filelist) if path.name not in replaced]
    files += stand_ins
    part = wrappers / f"{layout}.sv"
    flat = wrappers / f"{layout}_flat.sv"
    if part.exists():
        files.append(part)
        top = layout
    elif flat.exists():
        files.append(flat)
        top = f"{layout}_flat"
    else:
        top = layout
    return files, top, stand_ins


def layout_blackboxes(root, layout):
    """The modules that syn/config.mk reads as black boxes in a layout's synthesis."""
    config = root / "syn" / "config.mk"
    if not config.exists():
        raise PlanError(f"no {config}")
    nickname = None
    found = []
    for number, raw in enumerate(config.read_text().splitlines(), 1):
        line = raw.split("#")[0].strip()
        block = re.match(r"ifeq\s*\(\$\(SX_PNR_NICKNAME\),\s*(\S+?)\s*\)$", line)
        if block:
            nickname = block.group(1)
            continue
        if line == "endif":
            nickname = None
            continue
        setting = re.match(r"(?:export\s+)?SYNTH_BLACKBOXES\s*(\+?=|:=)\s*(.*)$", line)
        if setting:
            if nickname is None:
                raise PlanError(f"{config}:{number}: SYNTH_BLACKBOXES outside a layout's block")
            if nickname == layout:
                if setting.group(1) != "+=":
                    found = []
                found += setting.group(2).split()
    return found


class PlanLine:
    def __init__(self, number, layout, sources, peak_gb, unit, modules):
        self.number = number
        self.layout = layout
        self.sources = sources
        self.peak_gb = peak_gb
        self.unit = unit
        self.modules = modules


class WiresLine:
    def __init__(self, number, unit, module, reason):
        self.number = number
        self.unit = unit
        self.module = module
        self.reason = reason


def read_plan(path):
    """Parse the plan; a malformed line fails."""
    if not path.exists():
        raise PlanError(f"no layout plan {path}")
    layouts = []
    wires = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        where = f"{path.name} line {number}"
        # Names become work folders that make pnr removes, so only identifiers pass
        names = fields[1:3] if fields[0] == "wires" else fields[:1] + fields[3:]
        for name in names:
            if not IDENTIFIER.match(name):
                raise PlanError(f"{where}: {name!r} is not a module name")
        if fields[0] == "wires":
            if len(fields) < 4:
                raise PlanError(f"{where}: a wires line needs a unit, a module and a reason")
            wires.append(WiresLine(number, fields[1], fields[2], " ".join(fields[3:])))
            continue
        if len(fields) < 5:
            raise PlanError(f"{where}: expected <layout> <sources> <peak_gb> <unit> <module>...")
        layout, sources, peak, unit = fields[:4]
        if sources not in FILE_LISTS:
            raise PlanError(f"{where}: sources must be one of {', '.join(FILE_LISTS)}, not {sources}")
        try:
            peak_gb = float(peak)
        except ValueError:
            raise PlanError(f"{where}: peak memory {peak!r} is not a number")
        if not peak_gb > 0:
            raise PlanError(f"{where}: peak memory must be positive")
        layouts.append(PlanLine(number, layout, sources, peak_gb, unit, fields[4:]))
    if not layouts:
        raise PlanError(f"{path.name} names no layout")
    return layouts, wires


def distinct_layouts(lines):
    """One entry per layout, with the units it stands for."""
    layouts = {}
    for line in lines:
        entry = layouts.setdefault(line.layout, {"sources": line.sources, "peak_gb": line.peak_gb,
                                                 "units": [], "number": line.number})
        if entry["sources"] != line.sources or entry["peak_gb"] != line.peak_gb:
            raise PlanError(f"line {line.number}: {line.layout} is listed before with other "
                            f"sources or peak memory")
        if line.unit in entry["units"]:
            raise PlanError(f"line {line.number}: {line.layout} is listed twice for {line.unit}")
        entry["units"].append(line.unit)
    return layouts


# check

def check(root, plan_path, quiet=False):
    """Apply the coverage rule; return the errors in the plan and the modules held by none."""
    def say(text):
        if not quiet:
            print(text, flush=True)

    problems = []
    cache = {}
    lines, wires = read_plan(plan_path)
    layouts = distinct_layouts(lines)
    say(f"pnr plan: {len(layouts)} layouts on {len(lines)} lines read from {plan_path}")

    # Units of both tops
    designs = {}
    unit_kind = {}
    for kind, filelist in FILE_LISTS.items():
        design = Design(rtl_sources(root, filelist), cache)
        designs[kind] = design
        top_file = units.sources(filelist, root)[-1]
        tops = [module.name for module in cache[root / top_file][0]]
        if len(tops) != 1:
            raise PlanError(f"{top_file} must define exactly one top module")
        top = tops[0]
        if CORE not in design.modules:
            raise PlanError(f"{filelist} does not define {CORE}")
        children = design.children(CORE) if kind == "inline" else \
            [name for name in design.children(top) if name != CORE]
        for name in children:
            unit_kind.setdefault(name, kind)
        say(f"pnr plan: {kind} top {top}, units {' '.join(children)}")

    # Modules above the units must only connect them, because no layout
    # holds them
    above = []
    for kind, design in designs.items():
        top = units.sources(FILE_LISTS[kind], root)[-1]
        for name in (CORE, cache[root / top][0][0].name):
            if name in above:
                continue
            above.append(name)
            findings = logic_of(design.modules[name], design.constants, design.modules)
            if findings:
                problems.append(f"{name} holds logic outside every unit, which no layout holds "
                                f"({'; '.join(findings[:5])})")
            else:
                say(f"pnr plan: note: {name} is connection only")

    # Layout lines
    held = {unit: {} for unit in unit_kind}
    for line in lines:
        where = f"line {line.number} ({line.layout})"
        if line.unit not in unit_kind:
            problems.append(f"{where}: {line.unit} is not a unit")
            continue
        if unit_kind[line.unit] != line.sources and not (
                line.sources == "lookaside" and unit_kind[line.unit] == "inline"):
            problems.append(f"{where}: unit {line.unit} is not in the {line.sources} sources")
            continue
        design = designs[line.sources]
        files, top, stand_ins = layout_sources(root, line.layout, FILE_LISTS[line.sources])
        missing = [str(path) for path in files if not path.exists()]
        if missing:
            problems.append(f"{where}: missing sources {' '.join(missing)}")
            continue
        layout_design = Design(files, cache)
        if top not in layout_design.modules:
            problems.append(f"{where}: unknown layout: no syn/wrappers/{line.layout}.sv and no "
                            f"module {line.layout} in the {line.sources} sources")
            continue
        # A module read as a black box is replaced by ports of the part, so
        # neither it nor anything below it is held
        stand_in_files = set(stand_ins)
        boxes = layout_blackboxes(root, line.layout)
        unknown = [name for name in boxes if name not in layout_design.modules]
        if unknown:
            problems.append(f"{where}: black boxes {' '.join(unknown)} are not modules of the layout")
        contents = []
        pending = [top]
        while pending:
            current = pending.pop(0)
            if current in contents or current in boxes:
                continue
            contents.append(current)
            pending.extend(layout_design.children(current))
        contents = [name for name in contents
                    if layout_design.modules[name].path not in stand_in_files
                    and name in design.modules]
        unit_modules = design.below(line.unit)
        for name in line.modules:
            if name not in design.modules:
                problems.append(f"{where}: unknown module {name}")
            elif name not in unit_modules:
                problems.append(f"{where}: {name} is not below {line.unit}")
            elif name not in contents:
                problems.append(f"{where}: the layout does not hold {name}")
            else:
                held[line.unit].setdefault(name, []).append(line.layout)

    # Connection-only modules
    for entry in wires:
        where = f"line {entry.number} (wires)"
        if entry.unit not in unit_kind:
            problems.append(f"{where}: {entry.unit} is not a unit")
            continue
        design = designs[unit_kind[entry.unit]]
        if entry.module not in design.modules:
            problems.append(f"{where}: unknown module {entry.module}")
            continue
        if entry.module not in design.below(entry.unit):
            problems.append(f"{where}: {entry.module} is not below {entry.unit}")
            continue
        module = design.modules[entry.module]
        findings = logic_of(module, design.constants, design.modules)
        if findings:
            for finding in findings[:5]:
                problems.append(f"{where}: {entry.module} holds logic, {module.path.relative_to(root)} {finding}")
            continue
        say(f"pnr plan: {entry.unit}: {entry.module} is connection only ({entry.reason})")
        held[entry.unit].setdefault(entry.module, []).append("connection only")

    # Coverage of every unit
    not_held = 0
    for unit, kind in unit_kind.items():
        modules = designs[kind].below(unit)
        missing = [name for name in modules if name not in held[unit]]
        say(f"pnr plan: {unit}: {len(modules) - len(missing)} of {len(modules)} modules held")
        for name in modules:
            if name in held[unit]:
                say(f"pnr plan:   {name}: {', '.join(held[unit][name])}")
        for name in missing:
            say(f"pnr plan:   {name}: NOT HELD by any layout of {unit}")
        not_held += len(missing)

    for problem in problems:
        say(f"pnr plan: {problem}")
    if problems or not_held:
        say(f"pnr plan: FAILED ({len(problems)} errors in the plan, {not_held} modules of units "
            f"held by no layout)")
    else:
        say("pnr plan: every module of every unit is held")
    return len(problems), not_held


# run

def memory_total_gb():
    for line in pathlib.Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemTotal:"):
            return int(line.split()[1]) / 1024 / 1024
    raise PlanError("no MemTotal in /proc/meminfo")


def run(root, plan_path, make, cores, jobs, memory_gb, pnr_root):
    """Lay out every layout of the plan, several at a time."""
    lines, _ = read_plan(plan_path)
    layouts = distinct_layouts(lines)
    order = sorted(layouts, key=lambda name: (-layouts[name]["peak_gb"], layouts[name]["number"]))
    pnr_root.mkdir(parents=True, exist_ok=True)
    print(f"pnr: {len(order)} layouts, at most {jobs} at a time within {memory_gb:.1f} GB, "
          f"{cores} cores each", flush=True)

    pending = list(order)
    running = {}
    results = {}
    started = time.time()

    def stop(signum, _frame):
        for name, (process, _, _) in running.items():
            print(f"pnr: stopping {name} (pid {process.pid})", flush=True)
            try:
                os.killpg(process.pid, signal.SIGTERM)
            except ProcessLookupError:
                pass
        raise SystemExit(128 + signum)

    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)

    while pending or running:
        # Start the largest layouts that fit
        used = sum(layouts[name]["peak_gb"] for name in running)
        for name in list(pending):
            if len(running) >= jobs:
                break
            peak = layouts[name]["peak_gb"]
            alone = not running and peak > memory_gb
            if used + peak > memory_gb and not alone:
                continue
            log_path = pnr_root / f"{name}.log"
            command = [make, "--no-print-directory", "-C", str(root), "pnr", f"PNR_UNIT={name}",
                       f"RTL_F={FILE_LISTS[layouts[name]['sources']]}", f"PNR_CORES={cores}"]
            log = open(log_path, "w")
            process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, start_new_session=True)
            running[name] = (process, log, time.time())
            pending.remove(name)
            used += peak
            extra = ", over the memory budget, alone" if alone else ""
            print(f"pnr: started {name} ({', '.join(layouts[name]['units'])}, {peak:g} GB{extra}), "
                  f"log in {log_path}", flush=True)
        time.sleep(5)
        for name, (process, log, begun) in list(running.items()):
            status = process.poll()
            if status is None:
                continue
            log.close()
            del running[name]
            results[name] = status
            verdict = "passed" if status == 0 else f"FAILED (make exit status {status})"
            print(f"pnr: {name} {verdict} after {(time.time() - begun) / 60:.1f} min, "
                  f"{len(results)} of {len(order)} done", flush=True)

    failed = [name for name in order if results[name] != 0]
    print(f"pnr: all layouts done after {(time.time() - started) / 60:.1f} min, "
          f"{len(order) - len(failed)} passed, {len(failed)} failed", flush=True)
    return 1 if failed else 0


# summary

NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?)"
CHECK_LINES = [
    ("reading", re.compile(r"^reading the reports in .*$")),
    ("cells", re.compile(rf"^{NUMBER} cells \({NUMBER} um2\), {NUMBER} macros \({NUMBER} um2\), "
                         rf"core {NUMBER} um2, {NUMBER} signal nets$")),
    ("routing", re.compile(rf"^unrouted nets {NUMBER}, router DRC violations {NUMBER}$")),
    ("WC", re.compile(rf"^WC setup slack {NUMBER} ps, hold slack {NUMBER} ps$")),
    ("BC", re.compile(rf"^BC setup slack {NUMBER} ps, hold slack {NUMBER} ps$")),
    ("time", re.compile(rf"^flow run time {NUMBER} min, peak memory {NUMBER} GB(?: over (\d+) runs)?$")),
    ("passed", re.compile(r"^passed$")),
    ("failed", re.compile(r"^FAILED \((.*)\)$")),
]


def read_check_output(text, name):
    """Take the figures from the output of pnr_check.py; an unknown line fails."""
    figures = {}
    prefix = f"pnr: {name}: "
    for line in text.splitlines():
        if not line.startswith(prefix):
            raise PlanError(f"line not understood: {line!r}")
        body = line[len(prefix):]
        for key, pattern in CHECK_LINES:
            match = pattern.match(body)
            if match:
                if key in figures:
                    raise PlanError(f"line repeated: {line!r}")
                figures[key] = match.groups()
                break
        else:
            raise PlanError(f"line not understood: {line!r}")
    return figures


def changed_sources(root, work, layout, filelist, settings):
    """Name the copied sources and settings that differ from the present ones."""
    files, _, _ = layout_sources(root, layout, filelist)
    files += [root / name for name in settings]
    source_dir = work / "src"
    changed = []
    expected = set()
    for path in files:
        expected.add(path.name)
        copy = source_dir / path.name
        if not copy.exists() or not path.exists() or copy.read_bytes() != path.read_bytes():
            changed.append(path.name)
    extra = sorted(path.name for path in source_dir.glob("*") if path.name not in expected)
    return changed + extra


def summary(root, plan_path, pnr_root, python, settings):
    """Judge every layout of the plan from its work folder and print one table."""
    lines, _ = read_plan(plan_path)
    layouts = distinct_layouts(lines)
    rows = []
    failures = []
    for name, entry in layouts.items():
        work = pnr_root / name
        row = {"layout": name, "unit": ",".join(entry["units"])}
        reason = None
        if not work.is_dir():
            reason = f"no work folder {work}"
        else:
            command = [python, str(root / "syn" / "pnr_check.py"), "--work", str(work), "--unit", name]
            try:
                try:
                    result = subprocess.run(command, capture_output=True, text=True)
                except OSError as error:
                    raise PlanError(f"pnr_check.py did not run: {error}")
                if result.stderr.strip():
                    raise PlanError(f"pnr_check.py wrote to stderr: {result.stderr.strip().splitlines()[-1]}")
                figures = read_check_output(result.stdout, name)
                if "cells" in figures:
                    cells, _, macros, _, _, _ = figures["cells"]
                    row.update(cells=cells, macros=macros)
                if "routing" in figures:
                    row.update(unrouted=figures["routing"][0], drc=figures["routing"][1])
                if "WC" in figures and "BC" in figures:
                    row.update(setup=f"{figures['WC'][0]} / {figures['BC'][0]}",
                               hold=f"{figures['WC'][1]} / {figures['BC'][1]}")
                if "time" in figures:
                    runs = figures["time"][2]
                    row.update(time=f"{figures['time'][0]} min" + (f" ({runs} runs)" if runs else ""),
                               peak=figures["time"][1])
                if "failed" in figures:
                    reason = figures["failed"][0]
                elif "passed" not in figures or result.returncode != 0:
                    reason = f"pnr_check.py exit status {result.returncode} without a verdict"
                elif not all(key in figures for key in ("cells", "routing", "WC", "BC", "time")):
                    reason = "pnr_check.py output lacks figures"
            except PlanError as error:
                reason = f"pnr_check.py output: {error}"
            if reason is None:
                changed = changed_sources(root, work, name, FILE_LISTS[entry["sources"]], settings)
                if changed:
                    reason = f"sources or settings changed since the layout: {' '.join(changed)}"
                    row["result"] = "STALE"
        if reason:
            row.setdefault("result", "FAILED")
            failures.append(f"{name}: {reason}")
        else:
            row["result"] = "passed"
        rows.append(row)

    columns = [("layout", "Layout"), ("unit", "Unit"), ("cells", "Cells"), ("macros", "Macros"),
               ("setup", "Setup WC / BC (ps)"), ("hold", "Hold WC / BC (ps)"), ("drc", "Router DRC"),
               ("unrouted", "Unrouted"), ("time", "Run time"), ("peak", "Peak GB"), ("result", "Result")]
    widths = {key: max(len(title), *(len(str(row.get(key, "-"))) for row in rows)) for key, title in columns}
    print("pnr: layout summary")
    print("  ".join(title.ljust(widths[key]) for key, title in columns).rstrip())
    for row in rows:
        print("  ".join(str(row.get(key, "-")).ljust(widths[key]) for key, _ in columns).rstrip())
    for failure in failures:
        print(f"pnr: {failure}")
    passed = sum(1 for row in rows if row["result"] == "passed")
    print(f"pnr: {passed} of {len(rows)} layouts passed")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("command", choices=["check", "run", "summary"])
    parser.add_argument("--plan", default="syn/pnr_plan.txt")
    parser.add_argument("--root", default=".")
    parser.add_argument("--pnr-root", default="build/syn/pnr")
    parser.add_argument("--make", default="make")
    parser.add_argument("--python", default=sys.executable)
    parser.add_argument("--settings", default="",
                        help="the settings that make pnr copies beside the sources (PNR_SETTINGS)")
    parser.add_argument("--cores", type=int, default=os.cpu_count())
    parser.add_argument("--jobs", type=int, default=0)
    parser.add_argument("--memory-gb", type=float, default=0.0)
    args = parser.parse_args()

    root = pathlib.Path(args.root).resolve()
    plan_path = root / args.plan
    pnr_root = (root / args.pnr_root).resolve()
    try:
        if args.command == "check":
            return 1 if any(check(root, plan_path)) else 0
        if args.command == "run":
            if args.cores < 1:
                raise PlanError("the cores of a layout must be at least 1")
            jobs = args.jobs or max(1, os.cpu_count() // args.cores)
            memory_gb = args.memory_gb or memory_total_gb() - 2.0
            return run(root, plan_path, args.make, args.cores, jobs, memory_gb, pnr_root)
        settings = args.settings.split()
        if not settings:
            raise PlanError("summary needs the settings that make pnr copies (--settings)")
        failures = summary(root, plan_path, pnr_root, args.python, settings)
        try:
            errors, not_held = check(root, plan_path, quiet=True)
            verdict = f"{errors} errors in the plan, {not_held} modules of units held by no layout"
        except PlanError as error:
            errors, not_held = 1, 0
            verdict = str(error)
        if errors or not_held:
            print(f"pnr: the layout plan FAILED its check ({verdict}, see make pnr-plan-check)")
        else:
            print("pnr: the layout plan holds every module of every unit")
        return 1 if failures or errors or not_held else 0
    except PlanError as error:
        print(f"pnr plan: FAILED ({error})")
        return 1


if __name__ == "__main__":
    sys.exit(main())
