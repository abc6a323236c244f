#!/usr/bin/env python3
"""Draws one-line RTL faults into dv/mutants/mutants.tsv and runs each on a copy of the RTL."""
import argparse
import concurrent.futures
import hashlib
import os
import pathlib
import random
import re
import shutil
import subprocess
import sys
import tempfile

TABLE = pathlib.Path("dv/mutants/mutants.tsv")
TABLE_OPTION = {"path": TABLE}


def table_path():
    return TABLE_OPTION["path"]

NOTE = ("# Deliberate test bugs: each row is a one-line fault planted in a copy of the RTL under "
        "build/mutants/, never in the product.")
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "status"]
DEFAULT_SEED = 1
PASSING_STATUS = ("equivalent", "waived")

# Operators, in a fixed order
BINARY_ARITH = re.compile(r"(?<=[\w\)\]]) ([+-]) (?=[\w\(\$'])")
COMPARE = re.compile(r"(?<![<>=!])(==|!=|<=|>=|<|>)(?![<>=])")
COMPARE_SWAP = {"==": "!=", "!=": "==", "<": ">=", ">=": "<", ">": "<=", "<=": ">"}
SIZED_LITERAL = re.compile(r"\b(\d+)'([dDhHbB])([0-9a-fA-F_]+)\b")
BARE_LITERAL = re.compile(r"(?<![\w'\.\$])(\d+)(?![\w'\.])")
DROP_TERM = re.compile(r" (&&|\|\||&|\||\^|\+) ([\w\.]+(?:\[[^\]]*\])?)(?=[\s;\)])")
NONBLOCKING = re.compile(r"^\s*[\w\.]+(\[[^\]]*\]|\.\w+)*\s*<=\s")
SKIP = re.compile(r"^\s*(//|`|module\b|endmodule|import\b|localparam\b|parameter\b|typedef\b|input\b|"
                  r"output\b|function\b|endfunction|return\b|logic\b|genvar\b|for\s*\(|\.\w+\s*\(|"
                  r"assert\b|cover\b|assume\b|[a-z_]+\s*:\s*(assert|cover|assume)\b|\$)")


def split_comment(text):
    code, marker, comment = text.partition("//")
    return code, marker + comment


def condition_span(code):
    """Span of the parenthesized condition after if, or None."""
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth == 0:
            return match.end(), index
    return None


def op_swap_arith(code):
    match = BINARY_ARITH.search(code)
    if not match:
        return None
    swapped = "-" if match.group(1) == "+" else "+"
    return code[:match.start(1)] + swapped + code[match.end(1):]


def op_invert_condition(code):
    span = condition_span(code)
    if not span:
        return None
    start, end = span
    return code[:start] + "!(" + code[start:end] + ")" + code[end:]


def op_constant(code):
    match = SIZED_LITERAL.search(code)
    if match:
        width, base, digits = match.groups()
        radix = {"d": 10, "h": 16, "b": 2}[base.lower()]
        value = (int(digits.replace("_", ""), radix) + 1) % (1 << int(width))
        text = {10: str(value), 16: format(value, "x"), 2: format(value, "b")}[radix]
        return code[:match.start()] + f"{width}'{base}{text}" + code[match.end():]
    for match in BARE_LITERAL.finditer(code):
        if "[" in code[:match.start()] and "]" in code[match.end():]:
            continue
        return code[:match.start()] + str(int(match.group(1)) + 1) + code[match.end():]
    return None


def op_swap_compare(code):
    start = 0
    assignment = NONBLOCKING.match(code)
    if assignment:
        start = assignment.end()
    for match in COMPARE.finditer(code, start):
        return code[:match.start()] + COMPARE_SWAP[match.group(1)] + code[match.end():]
    return None


def op_drop_term(code):
    match = DROP_TERM.search(code)
    if not match:
        return None
    return code[:match.start()] + code[match.end():]


OPERATORS = [
    ("swap_arith", op_swap_arith),
    ("invert_condition", op_invert_condition),
    ("constant", op_constant),
    ("swap_compare", op_swap_compare),
    ("drop_term", op_drop_term),
]


def mutations(code):
    result = []
    for name, operator in OPERATORS:
        new = operator(code)
        if new is not None and new != code:
            result.append((name, new))
    return result


def reset_registers(lines):
    """Registers loaded in a reset branch, which hold the control state."""
    names = set()
    inside = False
    for text in lines:
        code, _ = split_comment(text)
        if re.search(r"\bif\s*\(\s*!\s*rst_n", code):
            inside = True
            continue
        if inside:
            if re.search(r"\bend\b", code):
                inside = False
                continue
            match = re.match(r"\s*(\w+)", code)
            if match and "<=" in code:
                names.add(match.group(1))
    return names


def candidates(path):
    """Yields (line number, code, kind) for lines that an operator can change."""
    lines = path.read_text().splitlines()
    state = reset_registers(lines)
    in_checks = False
    in_always_ff = False
    for number, text in enumerate(lines, start=1):
        code, _ = split_comment(text)
        stripped = code.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_checks = True
        if in_checks:
            if stripped.startswith("`endif"):
                in_checks = False
            continue
        if stripped.startswith("always_ff"):
            in_always_ff = True
        elif stripped.startswith(("always", "assign", "endmodule")):
            in_always_ff = False
        if not stripped or SKIP.match(code) or not mutations(code.rstrip()):
            continue
        assigned = re.match(r"\s*(\w+)", code)
        control = bool(re.search(r"\b(if|case)\s*\(|\?", code)) or (
            in_always_ff and "<=" in code and assigned is not None and assigned.group(1) in state)
        yield number, code.rstrip(), "control" if control else "data"


def seeded_bytes(seed, size=1 << 16):
    stream = bytearray()
    counter = 0
    while len(stream) < size:
        stream += hashlib.sha256(f"{seed}:{counter}".encode()).digest()
        counter += 1
    return bytes(stream)


def shuf(items, count, seed):
    """Draws count items with coreutils shuf on a random source made from the seed."""
    if count <= 0 or not items:
        return []
    with tempfile.NamedTemporaryFile() as source:
        source.write(seeded_bytes(seed))
        source.flush()
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                                input="\n".join(items) + "\n", capture_output=True, text=True,
                                check=True)
    return result.stdout.split()


def read_table():
    rows = []
    for text in table_path().read_text().splitlines():
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if fields == COLUMNS:
            continue
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"{table_path()}: row has {len(fields)} fields, not {len(COLUMNS)}: {text}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows):
    lines = [NOTE, "\t".join(COLUMNS)]
    lines += ["\t".join(row[column] for column in COLUMNS) for row in rows]
    table_path().write_text("\n".join(lines) + "\n")


def line_set(text):
    """Line numbers of a list such as 120-150,212,300-310."""
    numbers = set()
    for part in text.split(","):
        match = re.fullmatch(r"\s*(\d+)\s*(?:-\s*(\d+))?\s*", part)
        if not match:
            raise SystemExit(f"--lines: cannot read '{part}', give ranges such as 120-150,212")
        first, last = int(match.group(1)), int(match.group(2) or match.group(1))
        if last < first:
            raise SystemExit(f"--lines: range {first}-{last} runs backwards")
        numbers.update(range(first, last + 1))
    return numbers


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    lines = None
    if args.lines is not None:
        if len(args.files) != 1:
            raise SystemExit("--lines restricts the draw to one file, so give exactly one with --files")
        lines = line_set(args.lines)
    pools = {"control": [], "data": []}
    for name in args.files:
        path = pathlib.Path(name)
        for number, code, kind in candidates(path):
            if lines is not None and number not in lines:
                continue
            if (name, str(number)) not in taken:
                pools[kind].append(f"{name}:{number}")
    if lines is not None:
        print(f"lines {args.lines} of {args.files[0]}: {len(pools['control'])} control and "
              f"{len(pools['data'])} data lines free to draw")
    control_count = (args.count + 1) // 2
    picked = shuf(pools["control"], control_count, f"{args.seed}:{args.unit}:control")
    picked += shuf(pools["data"], args.count - len(picked), f"{args.seed}:{args.unit}:data")
    if len(picked) < args.count:
        print(f"only {len(picked)} lines can be drawn for {args.unit}", file=sys.stderr)
    serial = sum(1 for row in rows if row["id"].startswith(f"{args.unit}.{args.seed}."))
    for place in picked:
        name, number = place.rsplit(":", 1)
        code = pathlib.Path(name).read_text().splitlines()[int(number) - 1].rstrip()
        code_only, _ = split_comment(code)
        choices = mutations(code_only.rstrip())
        operator, new = random.Random(f"{args.seed}:{place}").choice(choices)
        serial += 1
        rows.append({
            "id": f"{args.unit}.{args.seed}.{serial}",
            "unit": args.unit,
            "file": name,
            "line": number,
            "old": code_only.strip(),
            "new": new.strip(),
            "test": args.test,
            "status": "new",
        })
        kind = "control" if place in pools["control"] else "data"
        print(f"{rows[-1]['id']} {place} {kind} {operator}: {new.strip()}")
    write_table(rows)
    return 0


def locate(lines, row):
    """Line index of the row's old text, following it if the file has moved it."""
    index = int(row["line"]) - 1
    if index < len(lines) and split_comment(lines[index])[0].strip() == row["old"]:
        return index
    matches = [i for i, text in enumerate(lines) if split_comment(text)[0].strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def plant(row, build, source):
    root = build / row["id"]
    shutil.rmtree(root, ignore_errors=True)
    rtl = root / "rtl"
    shutil.copytree(source, rtl)
    target = rtl / pathlib.Path(row["file"]).relative_to(source)
    lines = target.read_text().splitlines()
    index = locate(lines, row)
    if index is None:
        return None
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    target.write_text("\n".join(lines) + "\n")
    return root


def status_of(path):
    if not path.exists():
        return None, ""
    verdict, _, reason = path.read_text().strip().partition(" ")
    return verdict, reason


def check(test, rtl, root, args):
    """Runs one test on an RTL folder: pass, fail, timeout, build-error or no-result."""
    test_name = test.split("/")[-1]
    command = [
        "make", "--no-print-directory", "check-one", f"TEST={test}", f"RTL_DIR={rtl}", f"BUILD={root}",
        f"RESULTS_DIR={root}/results", f"CASES={args.cases}", f"EQ_CASES={args.eq_cases}",
        f"CD_CASES={args.cd_cases}", "JOBS=1",
        f"CASE_TIMEOUT={args.timeout}"
    ]
    root.mkdir(parents=True, exist_ok=True)
    with open(root / "run.log", "w") as log:
        try:
            subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=args.timeout * 2)
        except subprocess.TimeoutExpired:
            return "timeout"
    build_verdict, _ = status_of(root / "results" / "build.status")
    if build_verdict != "pass":
        return "build-error"
    verdict, reason = status_of(root / "results" / "test" / f"{test_name}.status")
    if verdict is None:
        return "no-result"
    if verdict == "fail" and reason == "timed out":
        return "timeout"
    return verdict


def run_one(row, args, baseline):
    if baseline[row["test"]] != "pass":
        return row, "baseline-fails"
    root = plant(row, pathlib.Path(args.build), args.rtl)
    if root is None:
        return row, "line-gone"
    outcome = check(row["test"], root / "rtl", root, args)
    return row, {"pass": "survived", "fail": "killed"}.get(outcome, outcome)


def record(results, row, outcome):
    committed = row["status"]
    passed = outcome == "killed" or (outcome == "survived" and committed.startswith(PASSING_STATUS))
    path = results / (row["id"] + ".status")
    path.parent.mkdir(parents=True, exist_ok=True)
    reason = outcome if outcome != "survived" or not passed else f"survived, {committed}"
    path.write_text(f"{'pass' if passed else 'fail'} {reason}\n")
    print(f"{'PASS' if passed else 'FAIL'} mutant/{row['id']} {row['test']} {reason}")


def check_table(rows):
    """The table itself: known columns, unique ids and existing files."""
    problems = []
    ids = [row["id"] for row in rows]
    if len(ids) != len(set(ids)):
        problems.append("duplicate ids")
    for row in rows:
        if not pathlib.Path(row["file"]).exists():
            problems.append(f"{row['id']}: no file {row['file']}")
        if not re.fullmatch(r"(top|unit|eq_top|eq_unit|cd_top|cd_unit)/\w+", row["test"]):
            problems.append(f"{row['id']}: test {row['test']} is not top/, unit/, eq_top/, eq_unit/, cd_top/ or "
                            f"cd_unit/<name>")
    return problems


def run(args):
    results = pathlib.Path(args.results)
    results.mkdir(parents=True, exist_ok=True)
    rows = read_table()
    problems = check_table(rows)
    for problem in problems:
        print(problem)
    table_name = "table" if table_path() == TABLE else f"{table_path().parent.name}_table"
    (results / f"{table_name}.status").write_text("fail table\n" if problems else "pass \n")
    units = set(args.units.split())
    ids = set(args.ids.split())
    unknown = ids - {row["id"] for row in rows}
    if unknown:
        raise SystemExit(f"no row with id {' '.join(sorted(unknown))}")
    chosen = [row for row in rows if (not units or row["unit"] in units) and (not ids or row["id"] in ids)]
    if not units and not ids:
        chosen = []
    print(f"{len(chosen)} of {len(rows)} mutants enabled ({' '.join(sorted(units)) or 'any unit'}"
          f"{', ids ' + ' '.join(sorted(ids)) if ids else ''})")
    if any(row["test"].startswith("top/") for row in chosen) and not pathlib.Path(args.cases).is_dir():
        subprocess.run(["make", "--no-print-directory", "cases", f"CASES={args.cases}"], check=False)
    # Each test must pass on the unchanged RTL, or its kills mean nothing
    tests = sorted({row["test"] for row in chosen})
    baseline_root = pathlib.Path(args.build) / "baseline"
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        outcomes = pool.map(lambda test: check(test, args.rtl, baseline_root / test.replace("/", "-"), args),
                            tests)
        baseline = dict(zip(tests, outcomes))
    for test, outcome in baseline.items():
        print(f"baseline {test}: {outcome}")
    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for row, outcome in pool.map(lambda row: run_one(row, args, baseline), chosen):
            outcomes[row["id"]] = outcome
            record(results, row, outcome)
    if args.update:
        for row in rows:
            outcome = outcomes.get(row["id"])
            if outcome and not (outcome == "survived" and row["status"].startswith(PASSING_STATUS)):
                row["status"] = outcome
        write_table(rows)
    return 1 if problems else 0


def main():
    os.chdir(pathlib.Path(__file__).resolve().parent.parent)
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", type=pathlib.Path, default=TABLE, help="the mutant table")
    sub = parser.add_subparsers(dest="action", required=True)
    p = sub.add_parser("draw", help="add rows for one unit")
    p.add_argument("--unit", required=True)
    p.add_argument("--files", nargs="+", required=True)
    p.add_argument("--lines", help="draw only from these lines of the one file, such as 120-150,212")
    p.add_argument("--count", type=int, required=True)
    p.add_argument("--test", required=True,
                   help="top/<case>, unit/<name>, eq_top/<case>, eq_unit/<name>, cd_top/<case> or cd_unit/<name>")
    p.add_argument("--seed", type=int, default=DEFAULT_SEED)
    p.set_defaults(handler=draw)
    p = sub.add_parser("run", help="plant and test the rows of the enabled units")
    p.add_argument("--units", default="")
    p.add_argument("--ids", default="", help="run only these rows, by id")
    p.add_argument("--results", default="build/results/mutant")
    p.add_argument("--build", default="build/mutants")
    p.add_argument("--cases", default="build/cases")
    p.add_argument("--eq-cases", default="build/eq/cases")
    p.add_argument("--cd-cases", default="build/cd/cases")
    p.add_argument("--rtl", default="rtl", help="the RTL folder that each mutant copies")
    p.add_argument("--jobs", type=int, default=os.cpu_count())
    p.add_argument("--timeout", type=int, default=600, help="wall-clock seconds a run")
    p.add_argument("--update", action="store_true", help="write the outcomes into the table")
    p.set_defaults(handler=run)
    args = parser.parse_args()
    TABLE_OPTION["path"] = args.table
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main())
