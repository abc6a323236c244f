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
        "design": figure(text, r"^design (\S+)$", path),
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
            pattern = rf"^reset_{check}_slack_ps {corner} (-?[0-9.]+)$"
            figures[("reset_" + check, corner)] = float(figure(text, pattern, path))
    figures["reset_gated_ports"] = int(figure(text, r"^reset_gated_ports (\d+)$", path))
    ungated = figure(text, r"^reset_ungated_ports (\d+.*)$", path).split()
    if int(ungated[0]) != len(ungated) - 1:
        raise ReportError(f"{path}: reset_ungated_ports gives {ungated[0]} ports and lists {len(ungated) - 1}")
    figures["reset_ungated_ports"] = ungated[1:]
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


def peak_memory(flow):
    """Largest peak memory of a flow step in KB, and the step, from the time lines of the flow's logs."""
    peaks = []
    for path in sorted((flow / "logs").glob("*.log")):
        for match in re.finditer(r"Peak memory: (\d+)KB", path.read_text(errors="replace")):
            peaks.append((int(match.group(1)), path.stem))
    if not peaks:
        raise ReportError(f"{flow / 'logs'}: no step log gives its peak memory")
    return max(peaks)


def violated_endpoints(flow, limit=10):
    """Endpoints with negative slack per corner and check, from the path report of the layout check."""
    path = flow / "reports" / "6_layout_paths.rpt"
    section = None
    found = {}
    for line in read(path).splitlines():
        header = re.match(r"^# (\S+) (setup|hold)$", line)
        if header:
            section = (header.group(2), header.group(1))
            continue
        match = re.match(r"^(\S+).*\s(-[0-9.]+) \(VIOLATED\)$", line)
        if match and section:
            rows = found.setdefault(section, [])
            if len(rows) < limit and match.group(1) not in [row[0] for row in rows]:
                rows.append((match.group(1), float(match.group(2))))
    return found


def unit_of(endpoint):
    """The instance under the top that holds an endpoint, such as u_top/u_fir, or the port."""
    parts = re.split(r"[/.]", endpoint.lstrip("\\"))
    return "/".join(parts[:2]) if len(parts) > 2 else parts[0]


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
        memory_kb, memory_step = peak_memory(args.flow)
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
    if layout["reset_gated_ports"] == 0:
        failures.append("no output has a timed path from the reset's assertion")
    for port in layout["reset_ungated_ports"]:
        failures.append(f"{port} changes with the reset's clears but has no timed path from rst_ni")
    # A missed check also names its worst endpoints and the units that hold them
    endpoints = None
    for corner in args.corners:
        for check in ("setup", "hold"):
            if layout[(check, corner)] < 0:
                failures.append(f"{check} slack {layout[(check, corner)]:+.1f} ps at {corner}")
                if endpoints is None:
                    try:
                        endpoints = violated_endpoints(args.flow)
                    except ReportError as error:
                        failures.append(str(error))
                        endpoints = {}
                for endpoint, slack in endpoints.get((check, corner), []):
                    failures.append(f"{corner} {check} {slack:+.1f} ps in {unit_of(endpoint)} at {endpoint}")
            if layout[("reset_" + check, corner)] < 0:
                failures.append(f"{check} slack {layout[('reset_' + check, corner)]:+.1f} ps from the reset's "
                                f"assertion to the outputs at {corner} (6_layout_reset.rpt)")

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
        rows.append((f"Reset assertion to the outputs, setup and hold slack, {corner}",
                     f"{layout[('reset_setup', corner)]:+.1f} ps, {layout[('reset_hold', corner)]:+.1f} ps"))
    rows.append(("Outputs gated by the reset's assertion", f"{layout['reset_gated_ports']}, "
                 f"{len(layout['reset_ungated_ports'])} changed by the clears without a timed path"))
    rows.append(("Run time", f"{synth_seconds / 60:.1f} min synthesis, {flow_seconds / 60:.1f} min layout"))
    rows.append(("Peak memory of a layout step", f"{memory_kb / 1024 ** 2:.1f} GB ({memory_step})"))

    lines = [f"Layout of {layout['design']} at {frequency:.0f} MHz ({args.period:.0f} ps)", "", "| Figure | Value |",
             "| --- | --- |"]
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
