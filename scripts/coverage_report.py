#!/usr/bin/env python3
"""Line and branch coverage of the RTL, or the testbench cover points, from merged Verilator data."""
import argparse
import collections
import pathlib
import sys

HEADER = "# SystemC::Coverage-3"
# Every point stands for the source lines of its span. Points other than plain blocks are the arms of an
# if, case or ?: and count as branches.
PLAIN_BLOCKS = {"block"}
# Functional points of cover properties and covergroup bins
COVER_TYPES = {"user", "covergroup"}


class DataError(Exception):
    pass


def parse_point(line, number):
    """One 'C '<key><value>...' count' row; keys and values are separated by 0x01 and 0x02."""
    if not line.startswith("C '"):
        raise DataError(f"line {number}: not a coverage point")
    end = line.rfind("'")
    if end <= 2:
        raise DataError(f"line {number}: unterminated point")
    try:
        count = int(line[end + 1:].strip())
    except ValueError:
        raise DataError(f"line {number}: bad count") from None
    fields = {}
    for item in line[3:end].split("\x01"):
        if not item:
            continue
        key, sep, value = item.partition("\x02")
        if not sep:
            raise DataError(f"line {number}: field without value")
        fields[key] = value
    for key in ("f", "l", "t"):
        if key not in fields:
            raise DataError(f"line {number}: no '{key}' field")
    return fields, count


def read_points(path):
    if not path.is_file():
        raise DataError(f"{path}: no coverage data")
    lines = path.read_text(errors="strict").splitlines()
    if not lines or lines[0].strip() != HEADER:
        raise DataError(f"{path}: not Verilator coverage data")
    points = []
    for number, line in enumerate(lines[1:], start=2):
        if line.strip():
            points.append(parse_point(line, number))
    return points


def span_lines(fields):
    """Source lines a point stands for: its span where given, else its own line."""
    span = fields.get("S")
    if not span:
        return [int(fields["l"])]
    lines = []
    for part in span.split(","):
        low, _, high = part.partition("-")
        lines.extend(range(int(low), int(high or low) + 1))
    return lines


def read_exclusions(path):
    """Rows 'FILE:LINE reason'; every row needs a reason and must match a point."""
    exclusions = {}
    if path is None or not path.exists():
        return exclusions
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        place, _, reason = line.partition(" ")
        name, sep, line_text = place.partition(":")
        if not sep or not line_text.isdigit() or not reason.strip():
            raise DataError(f"{path}:{number}: expected 'FILE:LINE reason'")
        exclusions[(name, int(line_text))] = reason.strip()
    return exclusions


def read_cover_list(path):
    """Rows 'NAME reason'; every name once, every row with a reason."""
    if not path.is_file():
        raise DataError(f"{path}: no cover point list")
    names = {}
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        if not reason.strip():
            raise DataError(f"{path}:{number}: expected 'NAME reason'")
        if name in names:
            raise DataError(f"{path}:{number}: {name} listed twice")
        names[name] = reason.strip()
    if not names:
        raise DataError(f"{path}: lists no cover point")
    return names


def cover_name(fields):
    """A cover property is named by its label, a covergroup bin by its path."""
    if fields["t"] == "user":
        return fields.get("o", "")
    return fields.get("h", "")


def report_cover_points(points, rtl, path):
    """Hit count of every listed point; the testbench's own points must all be listed."""
    required = read_cover_list(path)
    rtl_files = {p.name for p in rtl.glob("*.sv")}
    hits = collections.defaultdict(int)
    for fields, count in points:
        if fields["t"] not in COVER_TYPES or pathlib.PurePath(fields["f"]).name in rtl_files:
            continue
        hits[cover_name(fields)] += count

    width = max(len(name) for name in required)
    print(f"{'cover point':<{width}} {'hits':>10}")
    missed = []
    for name in required:
        if name not in hits:
            print(f"{name:<{width}} {'absent':>10}  missed")
            missed.append(name)
        elif hits[name] == 0:
            print(f"{name:<{width}} {0:>10}  missed")
            missed.append(name)
        else:
            print(f"{name:<{width}} {hits[name]:>10}  hit")
    unlisted = sorted(set(hits) - set(required))
    for name in unlisted:
        print(f"coverage: cover point {name} is not in {path}")
    print(f"cover points: {len(required) - len(missed)} of {len(required)} hit")
    return 0 if not missed and not unlisted else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", type=pathlib.Path, help="merged coverage.dat")
    parser.add_argument("--rtl", type=pathlib.Path, default=pathlib.Path("rtl"))
    parser.add_argument("--exclusions", type=pathlib.Path)
    parser.add_argument("--goal", type=float, default=90.0, help="percent, for lines and for branches")
    parser.add_argument("--missed", type=pathlib.Path, help="write the missed lines and branches here")
    parser.add_argument("--cover-points", type=pathlib.Path,
                        help="report the testbench cover points listed here instead of lines and branches")
    args = parser.parse_args()

    try:
        points = read_points(args.data)
        if args.cover_points:
            return report_cover_points(points, args.rtl, args.cover_points)
        exclusions = read_exclusions(args.exclusions)
    except (DataError, UnicodeDecodeError, ValueError) as error:
        print(f"coverage: {error}")
        return 1

    rtl_files = {p.name for p in args.rtl.glob("*.sv")}
    if not rtl_files:
        print(f"coverage: no RTL files in {args.rtl}")
        return 1

    # Instances of a module share their points, and a point is hit if any instance hit it
    line_hits = collections.defaultdict(int)
    branch_hits = collections.defaultdict(int)
    used_exclusions = set()
    for fields, count in points:
        name = pathlib.PurePath(fields["f"]).name
        if name not in rtl_files or fields["t"] not in ("line", "branch"):
            continue
        if (name, int(fields["l"])) in exclusions:
            used_exclusions.add((name, int(fields["l"])))
            continue
        for line in span_lines(fields):
            line_hits[(name, line)] = max(line_hits[(name, line)], count)
        if fields["t"] == "branch" or fields.get("o", "") not in PLAIN_BLOCKS:
            key = (name, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
            branch_hits[key] = max(branch_hits[key], count)

    if not line_hits:
        print(f"coverage: {args.data} has no line points in {args.rtl}/")
        return 1
    stale = set(exclusions) - used_exclusions
    for name, line in sorted(stale):
        print(f"coverage: exclusion {name}:{line} matches no point")
    if stale:
        return 1

    def tally(hits):
        table = collections.defaultdict(lambda: [0, 0])
        for key, count in hits.items():
            table[key[0]][1] += 1
            table[key[0]][0] += count > 0
        return table

    lines = tally(line_hits)
    branches = tally(branch_hits)

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'file':<22} {'lines':>15} {'branches':>15}")
    for name in sorted(set(lines) | set(branches)):
        line_hit, line_total = lines.get(name, (0, 0))
        branch_hit, branch_total = branches.get(name, (0, 0))
        print(f"{name:<22} {line_hit:>5}/{line_total:<5} {percent(line_hit, line_total):5.1f}%"
              f" {branch_hit:>5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")
    line_hit = sum(v[0] for v in lines.values())
    line_total = sum(v[1] for v in lines.values())
    branch_hit = sum(v[0] for v in branches.values())
    branch_total = sum(v[1] for v in branches.values())
    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    print(f"{'total':<22} {line_hit:>5}/{line_total:<5} {line_percent:5.1f}%"
          f" {branch_hit:>5}/{branch_total:<5} {branch_percent:5.1f}%")
    for (name, line), reason in sorted(exclusions.items()):
        print(f"excluded {name}:{line} {reason}")

    if args.missed:
        rows = [f"line {name}:{line}" for (name, line), count in sorted(line_hits.items()) if not count]
        rows += [f"branch {name}:{line} column {column} {kind}"
                 for (name, line, column, kind), count in sorted(branch_hits.items()) if not count]
        args.missed.parent.mkdir(parents=True, exist_ok=True)
        args.missed.write_text("".join(row + "\n" for row in rows))

    passed = line_percent >= args.goal and branch_percent >= args.goal
    print(f"goal {args.goal:.0f}% of lines and of branches: {'met' if passed else 'missed'}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
