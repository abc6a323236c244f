#!/usr/bin/env python3
"""Area, timing and filter-multiply table from the reports of one synthesis run."""

import argparse
import re
import sys
from pathlib import Path

UM2_PER_MM2 = 1.0e6
FILTER_INSTANCE = "u_wiener"
PATH_LINES = 10


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file() or path.stat().st_size == 0:
        raise ReportError(f"{path}: missing or empty")
    return path.read_text()


def module_base(name):
    """Module name without the variant suffixes of synthesis (m__hash, m$v1, m$1)."""
    return re.split(r"__|\$", name, maxsplit=1)[0]


def parse_cell_usage(text):
    """Own area and submodule counts of every module."""
    modules = {}
    hierarchy_area = None
    current = None
    for number, line in enumerate(text.splitlines(), 1):
        header = re.match(r"^=== (.+) ===$", line)
        if header:
            current = None if header.group(1) == "design hierarchy" else header.group(1)
            if current is not None:
                modules[current] = {"area": None, "subs": {}}
            continue
        stripped = line.strip()
        if not stripped:
            continue
        if current is None:
            top_area = re.match(r"^Chip area for top module '\\?(.+)': ([0-9.eE+-]+)$", stripped)
            if top_area:
                hierarchy_area = float(top_area.group(2))
            continue
        own_area = re.match(r"^Chip area for module '\\?(.+)': ([0-9.eE+-]+)$", stripped)
        if own_area:
            if own_area.group(1) != current:
                raise ReportError(f"cell usage line {number}: area of {own_area.group(1)} under {current}")
            modules[current]["area"] = float(own_area.group(2))
            continue
        sub = re.match(r"^(\d+)\s+-\s+(\S+)$", stripped)
        if sub and sub.group(2) not in ("ports", "submodules"):
            modules[current]["subs"][sub.group(2)] = int(sub.group(1))
            continue
        if re.match(r"^(\d+)\s+(-|[0-9.]+)\s+(\S.*)$", stripped) or stripped.startswith("of which"):
            continue
        raise ReportError(f"cell usage line {number}: not understood: {stripped}")
    for name, module in modules.items():
        if module["area"] is None:
            raise ReportError(f"cell usage: no area for module {name}")
        for sub in module["subs"]:
            if sub not in modules:
                raise ReportError(f"cell usage: module {name} holds {sub}, which has no entry")
    if hierarchy_area is None:
        raise ReportError("cell usage: no area for the design hierarchy")
    return modules, hierarchy_area


def total_area(modules, name, memo):
    if name not in memo:
        module = modules[name]
        memo[name] = module["area"] + sum(
            count * total_area(modules, sub, memo) for sub, count in module["subs"].items()
        )
    return memo[name]


def parse_words(text):
    """Products of signals and kept instances of every module of the word-level design."""
    modules = {}
    current = None
    for line in text.splitlines():
        header = re.search(r"\bmodule\s+\\?(\S+?)\s*\(", line)
        if header and not line.lstrip().startswith("assign"):
            current = header.group(1)
            modules[current] = {"products": 0, "subs": []}
            continue
        if current is None:
            continue
        if line.startswith("endmodule"):
            current = None
            continue
        product = re.match(r"^\s*assign\s+\S+\s*=\s*(\S+)\s*\*\s*(\S+?)\s*;$", line)
        if product:
            # A product by a constant is built from shifted sums, so it is no multiply
            if not any(re.match(r"^\d*'", operand) for operand in product.groups()):
                modules[current]["products"] += 1
            continue
        plain = re.sub(r"\(\*.*?\*\)|@\*|@\(\*\)", "", line)
        if "*" in plain:
            # Index arithmetic scales by constants, which are no multiplies
            scaled = re.sub(r"\*\s*\d*'[sS]?[bdhBDH][0-9a-fA-F_]+|[0-9]*'[sS]?[bdhBDH][0-9a-fA-F_]+\s*\*", "",
                            plain)
            if "*" in scaled:
                raise ReportError(f"words: a product not understood: {line.strip()}")
        placed = re.match(r"^\s+\\?(\S+)\s+\\?(\S+)\s*\(", line)
        if placed and placed.group(1) not in ("assign", "always", "begin", "if", "else"):
            modules[current]["subs"].append(placed.group(1))
    if not modules:
        raise ReportError("words: no module")
    return modules


def count_products(words, name, memo):
    if name not in memo:
        module = words[name]
        memo[name] = module["products"] + sum(
            count_products(words, sub, memo) for sub in module["subs"] if sub in words
        )
    return memo[name]


def top_instances(netlist_path, top, modules):
    """Instance name and module of every kept module placed in the top module."""
    instances = []
    in_top = False
    with netlist_path.open() as netlist:
        for line in netlist:
            if line.startswith("module "):
                in_top = re.match(r"^module\s+\\?(\S+?)\s*\(", line).group(1) == top
                continue
            if not in_top:
                continue
            if line.startswith("endmodule"):
                break
            placed = re.match(r"^\s+\\?(\S+)\s+\\?(\S+)\s*\($", line)
            if placed and placed.group(1) in modules:
                instances.append((placed.group(2), placed.group(1)))
    if not instances:
        raise ReportError(f"{netlist_path}: no kept module placed in {top}")
    return instances


def parse_results(text):
    figures = {}
    for key, pattern in (
        ("cells", r"^cells (\d+)$"),
        ("registers", r"^registers (\d+)$"),
        ("area", r"^area ([0-9.]+)$"),
        ("worst_slack", r"^worst slack (-?[0-9.]+)$"),
        ("tns", r"^total negative slack (-?[0-9.]+)$"),
        ("cpu", r"^cpu ([0-9.]+) s$"),
        ("memory", r"^peak memory (\d+) MB$"),
    ):
        found = re.search(pattern, text, re.MULTILINE)
        if not found:
            raise ReportError(f"results: no line for {key}")
        figures[key] = float(found.group(1))
    return figures


def parse_log_figures(text):
    """Figures of the synthesis log, one name and value a line."""
    figures = {}
    for key, pattern, kind in (
        ("cells", r"\d+", int),
        ("registers", r"\d+", int),
        ("area", r"[0-9.]+", float),
        ("period", r"\d+", int),
        ("slack", r"-?[0-9.]+", float),
        ("latest_from", r"\S+", str),
        ("latest_to", r"\S+", str),
        ("out_of_reach", r"[01]", lambda value: value == "1"),
    ):
        found = re.search(rf"^{key} ({pattern})$", text, re.MULTILINE)
        if not found:
            raise ReportError(f"log figures: no line for {key}")
        figures[key] = kind(found.group(1))
    return figures


def parse_endpoints(text):
    paths = []
    for number, line in enumerate(text.splitlines(), 1):
        if not line.strip():
            continue
        found = re.match(r"^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$", line)
        if not found:
            raise ReportError(f"endpoints line {number}: not understood: {line}")
        paths.append((float(found.group(2)), found.group(3), found.group(1)))
    if not paths:
        raise ReportError("endpoints: no path")
    return paths


def parse_estimate(text):
    """Latest paths by the layout estimate, worst first."""
    paths = []
    for line in text.splitlines():
        if not line.startswith("Path from "):
            continue
        found = re.match(r"^Path from (\S+) to (\S+): starts at [0-9.]+, arrives at [0-9.]+, "
                         r"is needed at [0-9.]+, slack (-?[0-9.]+)$", line)
        if not found:
            raise ReportError(f"estimate: not understood: {line}")
        paths.append((float(found.group(3)), found.group(1), found.group(2)))
    if not paths:
        raise ReportError("estimate: no path")
    return sorted(paths)


def estimate_units(text, instances):
    """Worst listed slack by the layout estimate of each top-level instance, and its path.

    A module built apart has a section of its own, whose paths count for every instance of it."""
    units = {}
    module = None
    for line in text.splitlines():
        header = re.match(r"^Module (\S+?): period", line)
        if header:
            module = header.group(1)
            continue
        if not line.startswith("Path from "):
            continue
        found = re.match(r"^Path from (\S+) to (\S+): starts at [0-9.]+, arrives at [0-9.]+, "
                         r"is needed at [0-9.]+, slack (-?[0-9.]+)$", line)
        if not found or module is None:
            raise ReportError(f"estimate: not understood: {line}")
        start, end, slack = found.group(1), found.group(2), float(found.group(3))
        if any(placed == module for _, placed in instances):
            owners = [name for name, placed in instances if placed == module]
            start, end = f"{module}: {start}", end
        else:
            pin = end if "/" in end else start
            owners = [pin.split("/", 1)[0] if "/" in pin else "top level"]
        for owner in owners:
            if owner not in units or slack < units[owner][0]:
                units[owner] = (slack, start, end)
    return units


def register_name(pin):
    """A register's name without its bit, cell suffix and pin, to group the bits of one word."""
    name = re.sub(r"\$_[A-Z0-9_]+_/[A-Z]+$", "", pin)
    name = re.sub(r"/[A-Z]+$", "", name)
    return re.sub(r"\[\d+\]$", "", name)


def distinct_paths(paths, count):
    """The worst path of each pair of start and end words."""
    seen = set()
    chosen = []
    for slack, start, end in sorted(paths):
        key = (register_name(start), register_name(end))
        if key in seen:
            continue
        seen.add(key)
        chosen.append((slack, start, end))
        if len(chosen) == count:
            break
    return chosen


def unit_slacks(paths):
    """Worst slack, count of failing endpoints and worst path of each top-level instance."""
    units = {}
    for slack, start, end in paths:
        unit = end.split("/", 1)[0] if "/" in end else "top level"
        worst, failing, worst_start, worst_end = units.get(unit, (slack, 0, start, end))
        if slack < worst:
            worst, worst_start, worst_end = slack, start, end
        units[unit] = (worst, failing + (slack < 0), worst_start, worst_end)
    return units


IDENTIFIER = r"(?:\\\S+|[A-Za-z_][\w$]*)"
REFERENCE = re.compile(r"(?<![\w'$\\])(" + IDENTIFIER + r")(?:\s*\[(\d+)(?::(\d+))?\])?")
LITERAL = re.compile(r"^(\d+)'[sS]?([bdhBDH])([0-9a-fA-F_xzXZ]+)$")


def literal_value(text):
    """Value of a sized literal, read as signed in its width, or None."""
    found = LITERAL.match(text.strip())
    if not found or re.search(r"[xzXZ]", found.group(3)):
        return None
    width = int(found.group(1))
    value = int(found.group(3).replace("_", ""), {"b": 2, "d": 10, "h": 16}[found.group(2).lower()])
    return value - (1 << width) if value >> (width - 1) else value


def odd_part(value):
    value = abs(value)
    while value and value % 2 == 0:
        value //= 2
    return value


def module_statements(text, name):
    """Statements of one module of the word-level design, without attributes, each on one line."""
    found = re.search(r"\bmodule\s+\\?" + re.escape(name) + r"\s*\(", text)
    if not found:
        raise ReportError(f"words: no module {name}")
    end = text.find("\nendmodule", found.end())
    if end < 0:
        raise ReportError(f"words: module {name} has no end")
    body = re.sub(r"\(\*.*?\*\)", " ", text[found.end():end], flags=re.S)
    # An always block's closing end comes before the next statement
    statements = [re.sub(r"^(?:end\s+)+", "", " ".join(statement.split())) for statement in body.split(";")]
    # The port list ends the first statement
    ports, _, first = statements[0].rpartition(")")
    return [port.strip() for port in ports.split(",")] + [first.strip()] + statements[1:]


class WordModule:
    """Definitions, widths and registers of one module, enough to follow bits through it."""

    def __init__(self, statements):
        self.widths = {}
        self.defs = {}
        self.registers = set()
        self.users = {}
        self.products = []
        self.loads = []
        for statement in statements:
            declared = re.match(r"^(?:input|output|inout|wire|reg)\b(?:\s+(?:reg|wire|signed))*\s*"
                                r"(?:\[(\d+):(\d+)\])?\s*(" + IDENTIFIER + r")$", statement)
            if declared:
                high, low = declared.group(1), declared.group(2)
                width = int(high) - int(low) + 1 if high is not None else 1
                self.widths[declared.group(3)] = width
                continue
            if "<=" in statement:
                for stored in re.finditer(r"(" + IDENTIFIER + r")\s*(?:\[[^\]]*\])?\s*<=\s*(\S+(?:\s*\[[\d:]+\])?)",
                                          statement):
                    self.registers.add(stored.group(1))
                    self.loads.append(stored.group(2))
            assigned = re.match(r"^assign\s+(" + IDENTIFIER + r")\s*=\s*(.+)$", statement)
            if not assigned:
                continue
            name, expression = assigned.groups()
            self.defs[name] = expression
            for reference in REFERENCE.finditer(expression):
                self.users.setdefault(reference.group(1), []).append(name)
            product = re.match(r"^(\S+)\s*\*\s*(\S+)$", expression)
            if product:
                left, right = product.groups()
                for signal, constant in ((left, right), (right, left)):
                    value = literal_value(constant)
                    if value is not None and literal_value(signal) is None and odd_part(value) > 1:
                        self.products.append((name, signal, odd_part(value)))
                        break

    def width(self, name):
        return self.widths.get(name, 1)

    def bits(self, name, low, high, memo, stops=None, depth=0):
        """Register and port bits that bits low to high of a signal are formed from. A signal in stops is
        given as itself, with its value from stops, and not followed further."""
        if stops is not None and name in stops:
            return {stops[name]}
        expression = self.defs.get(name)
        if expression is None or name in self.registers:
            return set() if stops is not None else {(name, bit) for bit in range(low, high + 1)}
        key = (name, low, high)
        if key in memo:
            return memo[key]
        if depth > 2000:
            raise ReportError(f"words: the bits of {name} run too deep")
        memo[key] = set()
        expression = expression.strip()
        found = set()
        cast = re.match(r"^\$(?:un)?signed\((.+)\)$", expression)
        piece = cast.group(1).strip() if cast else expression
        reference = REFERENCE.fullmatch(piece)
        concat = re.match(r"^\{(.+)\}$", expression)
        if reference:
            source, first, last = reference.groups()
            offset = int(last if last is not None else first) if first is not None else 0
            top = int(first) if first is not None else self.width(source) - 1
            for bit in range(low, high + 1):
                at = min(offset + bit, top)
                found |= self.bits(source, at, at, memo, stops, depth + 1)
        elif concat and "{" not in concat.group(1):
            parts = [part.strip() for part in concat.group(1).split(",")]
            position = 0
            for part in reversed(parts):
                value = literal_value(part)
                if value is not None:
                    position += int(LITERAL.match(part).group(1))
                    continue
                inner = REFERENCE.fullmatch(part)
                if not inner:
                    raise ReportError(f"words: a concatenation not understood: {expression}")
                source, first, last = inner.groups()
                width = (int(first) - int(last if last is not None else first) + 1) if first is not None \
                    else self.width(source)
                offset = int(last if last is not None else first) if first is not None else 0
                for bit in range(max(low, position), min(high, position + width - 1) + 1):
                    found |= self.bits(source, offset + bit - position, offset + bit - position, memo, stops,
                                       depth + 1)
                position += width
        else:
            for inner in REFERENCE.finditer(expression):
                source, first, last = inner.groups()
                if first is None:
                    found |= self.bits(source, 0, self.width(source) - 1, memo, stops, depth + 1)
                else:
                    found |= self.bits(source, int(last if last is not None else first), int(first), memo, stops,
                                       depth + 1)
        memo[key] = found
        return found


def twiddle_products(text, module):
    """Twiddle products of one transform: the number, the count of each size and the number with equal parts.

    Every product of a signal by a constant that is not a power of two is one real part of a twiddle product.
    Parts whose inputs share at least half of their register bits, or that feed one register bit, belong to
    the same product. Half and not one bit, because synthesis keeps one register for bits that are always
    equal, such as the low bits of a butterfly's sum and difference, which different products then share."""
    words = WordModule(module_statements(text, module))
    parent = list(range(len(words.products)))

    def root(index):
        while parent[index] != index:
            parent[index] = parent[parent[index]]
            index = parent[index]
        return index

    def join(first, second):
        parent[root(first)] = root(second)

    memo = {}
    inputs = []
    readers = {}
    for index, (name, signal, _) in enumerate(words.products):
        reference = REFERENCE.fullmatch(signal)
        if not reference:
            raise ReportError(f"words: a product operand not understood in {module}: {signal}")
        source, first, last = reference.groups()
        if first is None:
            bits = words.bits(source, 0, words.width(source) - 1, memo)
        else:
            bits = words.bits(source, int(last if last is not None else first), int(first), memo)
        inputs.append(bits)
        for bit in bits:
            readers.setdefault(bit, []).append(index)
    stops = {name: index for index, (name, _, _) in enumerate(words.products)}
    cones = {}
    for load in words.loads:
        reference = REFERENCE.fullmatch(load)
        if not reference or literal_value(load) is not None:
            continue
        source, first, last = reference.groups()
        low = int(last if last is not None else first) if first is not None else 0
        high = int(first) if first is not None else words.width(source) - 1
        for bit in range(low, high + 1):
            feeding = sorted(words.bits(source, bit, bit, cones, stops))
            for other in feeding[1:]:
                join(feeding[0], other)
    for index, bits in enumerate(inputs):
        shared = {}
        for bit in bits:
            for other in readers[bit]:
                if other > index:
                    shared[other] = shared.get(other, 0) + 1
        for other, count in shared.items():
            if 2 * count >= min(len(bits), len(inputs[other])):
                join(index, other)
    groups = {}
    for index, (_, _, constant) in enumerate(words.products):
        groups.setdefault(root(index), []).append(constant)
    sizes = {}
    for constants in groups.values():
        sizes[len(constants)] = sizes.get(len(constants), 0) + 1
    equal_parts = sum(1 for constants in groups.values() if len(set(constants)) == 1)
    return len(groups), len(words.products), sizes, equal_parts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", type=Path, required=True, help="folder of the run")
    parser.add_argument("--top", required=True)
    size = parser.add_mutually_exclusive_group(required=True)
    size.add_argument("--lanes", type=int)
    size.add_argument("--size", help="the build's size as the title gives it, for a block without lanes")
    parser.add_argument("--area-limit", type=float, required=True, help="mm2 of standard cells")
    parser.add_argument("--multiply-limit", type=float,
                        help="real filter multiplies per symbol per polarization, where the block has a limit")
    parser.add_argument("--filter-instance", help=f"instance whose products are counted (default {FILTER_INSTANCE} "
                        "where no twiddle instances are given)")
    parser.add_argument("--twiddle-instances", nargs="+", default=[],
                        help="transforms whose twiddle products are counted, one line each")
    parser.add_argument("--estimate-per-unit", action="store_true",
                        help="also give each unit's worst slack among the latest paths of the layout estimate")
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()
    filter_instance = args.filter_instance or (None if args.twiddle_instances else FILTER_INSTANCE)

    try:
        modules, hierarchy_area = parse_cell_usage(read(args.dir / "cell_usage.rpt"))
        results = parse_results(read(args.dir / "results.rpt"))
        log = parse_log_figures(read(args.dir / "synth_log.txt"))
        endpoints = parse_endpoints(read(args.dir / "endpoints.rpt"))
        words_text = read(args.dir / "words.v")
        words = parse_words(words_text)
        estimate_text = read(args.dir / "estimate.rpt")
        estimate = parse_estimate(estimate_text)
        seconds = int(read(args.dir / "wall_seconds.txt").strip())
        netlist = args.dir / f"{args.top}.v"
        read(netlist)
        if args.top not in modules:
            raise ReportError(f"cell usage: no entry for the top {args.top}")
        instances = top_instances(netlist, args.top, modules)
    except (ReportError, OSError, ValueError) as error:
        print(f"synth_report: {error}", file=sys.stderr)
        return 1

    memo = {}
    total = total_area(modules, args.top, memo)
    if abs(total - hierarchy_area) > 1e-4 * hierarchy_area or abs(total - results["area"]) > 1e-4 * total:
        print(f"synth_report: unit areas add up to {total:.1f} um2, the reports give {hierarchy_area:.1f} "
              f"and {results['area']:.1f}", file=sys.stderr)
        return 1

    rows = [(name, module, total_area(modules, module, memo)) for name, module in instances]
    glue = modules[args.top]["area"]
    placed_subs = {}
    for _, module in instances:
        placed_subs[module] = placed_subs.get(module, 0) + 1
    if placed_subs != modules[args.top]["subs"]:
        print("synth_report: the netlist's instances in the top differ from the cell usage report",
              file=sys.stderr)
        return 1

    products = {}
    for name, module in instances:
        if module_base(module) not in {module_base(word_module) for word_module in words}:
            print(f"synth_report: module {module} of {name} is not in the word-level design", file=sys.stderr)
            return 1
        word_module = module if module in words else next(
            word_module for word_module in words if module_base(word_module) == module_base(module))
        products[name] = count_products(words, word_module, {})
    if filter_instance is not None:
        if filter_instance not in products:
            print(f"synth_report: no instance {filter_instance} in {args.top}", file=sys.stderr)
            return 1
        multiplies = products[filter_instance]
        if multiplies == 0:
            print(f"synth_report: no product under {filter_instance}", file=sys.stderr)
            return 1
        per_lane = multiplies / args.lanes
        # The joint filter serves both polarizations, so a beat carries 2 * lanes symbols
        per_symbol = multiplies / (2 * args.lanes)

    twiddles = {}
    placed = dict(instances)
    try:
        for name in args.twiddle_instances:
            if name not in placed:
                raise ReportError(f"no instance {name} in {args.top}")
            twiddles[name] = twiddle_products(words_text, placed[name])
            if twiddles[name][0] == 0:
                raise ReportError(f"no twiddle product found in {name} ({placed[name]})")
    except ReportError as error:
        print(f"synth_report: {error}", file=sys.stderr)
        return 1

    total_mm2 = total / UM2_PER_MM2
    lines = []
    size = f"{args.lanes} lanes" if args.lanes is not None else args.size
    lines.append(f"Synthesis of {args.top}, {size}, slow corner, clock {log['period']} ps")
    lines.append("")
    lines.append("Area per unit (standard cells, hierarchy kept)")
    lines.append(f"  {'instance':<18} {'module':<24} {'um2':>10} {'mm2':>8} {'share':>7}")
    for name, module, area in sorted(rows, key=lambda row: -row[2]) + [("top level", args.top, glue)]:
        lines.append(f"  {name:<18} {module:<24} {area:10.1f} {area / UM2_PER_MM2:8.4f} "
                     f"{100 * area / total:6.1f}%")
    lines.append(f"  {'total':<18} {'':<24} {total:10.1f} {total_mm2:8.4f}")
    verdict = "met" if total_mm2 < args.area_limit else "MISSED"
    lines.append(f"  target under {args.area_limit} mm2: {verdict}")
    lines.append(f"  cells {int(results['cells'])}, registers {int(results['registers'])}")
    lines.append("")
    lines.append("Setup timing")
    slack_word = "met" if log["slack"] >= 0 else "MISSED"
    lines.append(f"  worst slack by the layout estimate: {log['slack']:.1f} ps ({slack_word})"
                 + (", clock out of reach" if log["out_of_reach"] else ""))
    lines.append("  latest paths by the layout estimate (slack ps, start -> end):")
    for slack, start, end in estimate[:PATH_LINES]:
        lines.append(f"    {slack:8.1f}  {start} -> {end}")
    if args.estimate_per_unit:
        # The estimate lists only the latest few paths of each kind, for the top and for each module built
        # apart, so a unit may have none among them
        try:
            listed = estimate_units(estimate_text, instances)
        except ReportError as error:
            print(f"synth_report: {error}", file=sys.stderr)
            return 1
        lines.append("  worst slack by the layout estimate per unit, among the paths it lists (ps, worst path):")
        for unit in [name for name, _, _ in sorted(rows, key=lambda row: -row[2])] + ["top level"]:
            if unit in listed:
                slack, start, end = listed[unit]
                lines.append(f"    {unit:<18} {slack:8.1f}  {start} -> {end}")
            else:
                lines.append(f"    {unit:<18}        -  no path of it among those listed")
    ideal_word = "met" if results["worst_slack"] >= 0 else "MISSED"
    lines.append(f"  worst slack with ideal clocks and fan-out wires, before repair: "
                 f"{results['worst_slack']:.1f} ps ({ideal_word}), total negative {results['tns']:.1f} ps")
    lines.append("  worst paths before repair, one per pair of words (slack ps, start -> end):")
    for slack, start, end in distinct_paths(endpoints, PATH_LINES):
        lines.append(f"    {slack:8.1f}  {start} -> {end}")
    lines.append("  worst slack before repair per unit of the endpoint (ps, failing endpoints, worst path):")
    for unit, (slack, failing, start, end) in sorted(unit_slacks(endpoints).items(), key=lambda item: item[1][0]):
        lines.append(f"    {unit:<18} {slack:8.1f} {failing:7d}  {start} -> {end}")
    lines.append("")
    lines.append("Real multiplies (products of two signals in the word-level design)")
    for name, module, _ in sorted(rows, key=lambda row: -products[row[0]]):
        if products[name]:
            lines.append(f"  {name:<18} {products[name]:6d}")
    if filter_instance is not None:
        lines.append(f"  filter ({filter_instance}) per lane: {per_lane:.2f}")
        if args.multiply_limit is not None:
            verdict = "met" if per_symbol <= args.multiply_limit else "MISSED"
            lines.append(f"  filter per symbol per polarization: {per_symbol:.2f} (target at most "
                         f"{args.multiply_limit:g}: {verdict})")
        else:
            lines.append(f"  filter per symbol per polarization: {per_symbol:.2f}")
    lines.append("")
    if twiddles:
        lines.append("Non-trivial twiddle products per transform, counted in the word-level design")
        lines.append("  Each product of a signal by a constant other than a power of two is one part, and parts")
        lines.append("  whose inputs share half their register bits or that feed one register bit are one product.")
        lines.append(f"  {'instance':<18} {'products':>8} {'parts':>6} {'equal parts':>12}  parts a product")
        for name, (count, parts, sizes, equal_parts) in twiddles.items():
            spread = ", ".join(f"{number} x {size}" for size, number in sorted(sizes.items()))
            lines.append(f"  {name:<18} {count:8d} {parts:6d} {equal_parts:12d}  {spread}")
        lines.append("  Equal parts are products whose parts all use one constant up to sign and powers of two,")
        lines.append("  which are the multiples of exp(j pi/4).")
        lines.append("")
    lines.append("Run")
    lines.append(f"  wall time {seconds} s, cpu {results['cpu']:.0f} s, peak memory {int(results['memory'])} MB")

    args.out.write_text("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
