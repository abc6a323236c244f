#!/usr/bin/env python3
"""Cells, area, slack and latest path of one gatesyn log, written one figure a line."""

import argparse
import re
import sys
from pathlib import Path

SUMMARY = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([0-9.]+); the clock of (\d+) ps is "
    r"(?:met with ([0-9.]+) ps to spare|missed by ([0-9.]+) ps)"
)
LATEST = re.compile(r"\[FLOW-046\] the latest path runs from (\S+) to (\S+?)(?: in module \S+)?;")
OUT_OF_REACH = "[FLOW-042]"


class LogError(Exception):
    pass


def figures(text):
    summary = SUMMARY.search(text)
    if not summary:
        raise LogError("no FLOW-040 line with cells, area and slack")
    latest = LATEST.search(text)
    if not latest:
        raise LogError("no FLOW-046 line with the latest path")
    cells, registers, area, period, spare, missed = summary.groups()
    return [
        ("cells", cells),
        ("registers", registers),
        ("area", area),
        ("period", period),
        ("slack", spare if spare is not None else f"-{missed}"),
        ("latest_from", latest.group(1)),
        ("latest_to", latest.group(2)),
        ("out_of_reach", "1" if OUT_OF_REACH in text else "0"),
    ]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("log", type=Path)
    parser.add_argument("out", type=Path)
    args = parser.parse_args()

    # Remove an older result first, so that a failed run leaves nothing for the report to read
    args.out.unlink(missing_ok=True)

    try:
        if not args.log.is_file() or args.log.stat().st_size == 0:
            raise LogError("missing or empty")
        lines = figures(args.log.read_text())
    except (LogError, OSError) as error:
        print(f"synth_log: {args.log}: {error}", file=sys.stderr)
        return 1

    args.out.write_text("".join(f"{name} {value}\n" for name, value in lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
