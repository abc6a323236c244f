#!/usr/bin/env python3
"""Pass or fail of a routed layout, from the reports of the flow and of its synthesis."""

import argparse
import json
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file() or path.stat().st_size == 0:
        raise ReportError(f"{path}: missing or empty")
    return path.read_text()


def figure(text, pattern, source):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise ReportError(f"{source}: no line matching '{pattern}'")
    return match.group(1)


def layout_figures(flow, corners):
    path = flow / "reports" / "6_layout_check.rpt"
    text = read(path)
    figures = {
        "cells": int(figure(text, r"^cells (\d+)$", path)),
        "cell_area": float(figure(text, r"^cell_area_um2 ([0-9.]+)$", path)),
        "core_area": float(figure(text, r"^core_area_um2 ([0-9.]+)$", path)),
        "die": figure(text, r"^die_um ([0-9.]+ [0-9.]+)$", path).split(),
        "utilization": float(figure(text, r"^utilization ([0-9.]+)$", path)),
        "signal_nets": int(figure(text, r"^signal_nets (\d+)$", path)),
        "unrouted_nets": int(figure(text, r"^unrouted_nets (\d+)$", path)),
    }
    for corner in corners:
        for check in ("setup", "hold"):
            pattern = rf"^{check}_slack_ps {corner} (-?[0-9.]+)$"
            figures[(check, corner)] = float(figure(text, pattern, path))
    return figures


def router_violations(flow):
    """Violations left by the detailed router, from its metrics, and from its report where it wrote one."""
    path = flow / "logs" / "5_2_route.json"
    metrics = json.loads(read(path))
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    count = int(metrics[key])
    report = flow / "reports" / "5_route_drc.rpt"
    if report.is_file():
        listed = len(re.findall(r"^\s*violation type:", report.read_text(), re.MULTILINE))
        if listed != count:
            raise ReportError(f"{report}: {listed} violations listed, metrics give {count}")
    return count


def seconds(path):
    return int(figure(read(path), r"^(\d+)$", path))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--flow", type=Path, required=True, help="work folder of the flow")
    parser.add_argument("--synth", type=Path, required=True, help="output folder of synthesis")
    parser.add_argument("--period", type=float, required=True, help="clock period in ps")
    parser.add_argument("--corners", nargs="+", required=True)
    parser.add_argument("--out", type=Path)
    args = parser.parse_args()

    try:
        layout = layout_figures(args.flow, args.corners)
        violations = router_violations(args.flow)
        synth_text = read(args.synth / "results.rpt")
        synth_cells = int(figure(synth_text, r"^cells (\d+)$", args.synth / "results.rpt"))
        synth_seconds = seconds(args.synth / "wall_seconds.txt")
        flow_seconds = seconds(args.flow / "wall_seconds.txt")
    except (ReportError, ValueError, json.JSONDecodeError) as error:
        print(f"pnr check FAILED: {error}")
        return 1

    failures = []
    if layout["signal_nets"] == 0:
        failures.append("no signal net in the layout")
    if layout["unrouted_nets"]:
        failures.append(f"{layout['unrouted_nets']} nets unrouted")
    if violations:
        failures.append(f"{violations} router DRC violations")
    for corner in args.corners:
        for check in ("setup", "hold"):
            if layout[(check, corner)] < 0:
                failures.append(f"{check} slack {layout[(check, corner)]:+.1f} ps at {corner}")

    frequency = 1.0e6 / args.period
    rows = [
        ("Cells after synthesis", f"{synth_cells:,}"),
        ("Cells after layout (no taps or fillers)", f"{layout['cells']:,}"),
        ("Standard-cell area", f"{layout['cell_area']:,.0f} um2 ({layout['cell_area'] / 1.0e6:.4f} mm2)"),
        ("Core and die", f"{layout['core_area']:,.0f} um2 core, die {layout['die'][0]} x {layout['die'][1]} um"),
        ("Utilization", f"{100 * layout['utilization']:.1f} percent"),
        ("Routed nets", f"{layout['signal_nets'] - layout['unrouted_nets']:,} of {layout['signal_nets']:,}"),
        ("Router DRC violations", f"{violations}"),
    ]
    for corner in args.corners:
        rows.append((f"Worst setup slack, {corner}", f"{layout[('setup', corner)]:+.1f} ps"))
        rows.append((f"Worst hold slack, {corner}", f"{layout[('hold', corner)]:+.1f} ps"))
    rows.append(("Run time", f"{synth_seconds / 60:.1f} min synthesis, {flow_seconds / 60:.1f} min layout"))

    lines = [f"Layout at {frequency:.0f} MHz ({args.period:.0f} ps)", "", "| Figure | Value |", "| --- | --- |"]
    lines += [f"| {name} | {value} |" for name, value in rows]
    lines.append("")
    lines += [f"FAIL: {failure}" for failure in failures] or ["PASS"]
    text = "\n".join(lines)
    print(text)
    if args.out:
        args.out.parent.mkdir(parents=True, exist_ok=True)
        args.out.write_text(text + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
