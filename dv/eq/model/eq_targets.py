#!/usr/bin/env python3
"""Checks the specification's targets on the beats the RTL delivered for one case folder."""
import argparse
import copy
import json
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
# make_cases first, because eq_model puts the engine's model folder, which has its own make_cases, ahead
import make_cases as mc  # noqa: E402
import eq_metrics as mt  # noqa: E402
import eq_model as em  # noqa: E402

FLOAT_WITHIN_DB = 0.3
PENALTY_DB_MAX = 0.5
CMA_SPAN_BEATS = 1000  # CMA stretch compared with DD, ending where DD starts


def read_received(folder, reference):
    """Received beats placed at their stimulus beat, NaN where nothing arrived. Returns (x, y, count,
    expected count)."""
    path = folder / "received.txt"
    if not path.exists():
        raise FileNotFoundError(f"{path} is missing, so the simulation did not run")
    lanes = int(reference["lanes"])
    delivered = reference["delivered"]
    segment = reference["segment"]
    slots = [[i for i in np.flatnonzero(delivered) if segment[i] == s] for s in range(int(segment.max()) + 1)]
    rx = np.full((len(delivered), lanes), np.nan, dtype=complex)
    ry = np.full((len(delivered), lanes), np.nan, dtype=complex)
    part = 0
    count = 0
    got = 0
    for line in path.read_text().split():
        if line.startswith("#"):
            continue
        if line == "X":
            part += 1
            count = 0
            continue
        if part >= len(slots) or count >= len(slots[part]):
            raise ValueError("received.txt holds more beats than the case delivers")
        x, y = em.unpack_beat(line, lanes)
        rx[slots[part][count]] = x
        ry[slots[part][count]] = y
        count += 1
        got += 1
    return rx, ry, got, int(delivered.sum())


def by_symbol(out, channel_beat, symbols, lanes):
    """Outputs placed at their transmitted symbol, k = L beat + n - 2."""
    placed = np.full(symbols, np.nan, dtype=complex)
    for row, beat in zip(out, channel_beat):
        if beat < 0:
            continue
        first = lanes * int(beat) - em.CENTRE_DELAY
        lo = max(first, 0)
        hi = min(first + lanes, symbols)
        if hi > lo:
            placed[lo:hi] = row[lo - first:hi - first]
    return placed


def cma_cost(out, r2):
    """mean((|o|^2 - R2)^2) / R2^2 of one polarization's output symbols."""
    power = np.abs(np.asarray(out, dtype=complex).reshape(-1)) ** 2
    return float(np.mean((power - r2) ** 2) / r2 ** 2)


def cost_radius(targets):
    """R2 of the CMA cost, by default the reset value of R2.QPSK."""
    return int(targets.get("r2", em.SETTINGS[em.ADDR_R2][1] & 0xFFFF))


def last_beats_cost(out_x, out_y, rows, r2):
    """CMA cost of X and Y over the given output beats, None where a beat is missing."""
    ox, oy = out_x[rows], out_y[rows]
    if np.isnan(ox).any() or np.isnan(oy).any():
        return None
    return cma_cost(ox, r2), cma_cost(oy, r2)


def span_metrics(out_x, out_y, sym_x, sym_y, span, lanes):
    first, end = span
    lo = lanes * first
    hi = min(lanes * end - em.CENTRE_DELAY, len(sym_x))
    ox, oy = out_x[lo:hi], out_y[lo:hi]
    if np.isnan(ox).any() or np.isnan(oy).any():
        return None
    return mt.measure(ox, oy, sym_x[lo:hi], sym_y[lo:hi], start=0)


class Table:
    def __init__(self):
        self.rows = []
        self.failures = []

    def add(self, name, value, limit, ok):
        self.rows.append([name, value, limit, "ok" if ok else "MISS"])
        if not ok:
            self.failures.append(f"{name}: {value} (limit {limit})")

    def show(self):
        header = ["check", "value", "limit", "result"]
        widths = [max(len(str(r[i])) for r in [header] + self.rows) for i in range(4)]
        for row in [header] + self.rows:
            print("  " + "  ".join(str(v).ljust(w) for v, w in zip(row, widths)))


def case_name(folder):
    """The name in the stimulus's title line, else the folder's."""
    stim = folder / "stim.txt"
    if stim.exists():
        first = stim.read_text().split("\n", 1)[0]
        if first.startswith("# ") and "," in first:
            return first[2:].split(",", 1)[0].strip()
    return folder.name


def definition_of(name):
    found = mc.load_definitions([name])
    if not found:
        raise ValueError(f"no case definition named {name}")
    return found[0]


def baseline_without_rotation(name, lanes):
    """Bit-true and float outputs of the same case with the polarization standing still."""
    definition = copy.deepcopy(definition_of(name))
    channel = definition["channel"]
    for part in [channel] + channel.get("segments", []):
        if "pol_rate" in part:
            part["pol_rate"] = 0.0
    runner, _ = mc.build(definition)
    b = runner.builder
    return (np.array(b.out_x).reshape(-1, lanes), np.array(b.out_y).reshape(-1, lanes),
            np.array(b.float_x).reshape(-1, lanes), np.array(b.float_y).reshape(-1, lanes),
            np.array(b.channel_beat))


def modulation_at(params, beat):
    """Modulation of channel beat `beat`, from the segments' parameters."""
    start = 0
    for segment in params:
        beats = segment.get("beats")
        if beats is None or beat < start + beats:
            return segment.get("modulation")
        start += beats
    return params[-1].get("modulation")


def fmt(v, digits=2):
    return "-" if v is None or (isinstance(v, float) and math.isnan(v)) else f"{v:.{digits}f}"


def check(folder):
    reference = np.load(folder / "reference.npz")
    targets = json.loads(str(reference["targets"]))
    params = json.loads(str(reference["params"]))
    if isinstance(params, dict):
        params = [params]
    lanes = int(reference["lanes"])
    name = case_name(folder)
    kind = targets.get("kind")
    table = Table()
    if not targets:
        print(f"{name}: no targets")
        return table

    rx, ry, got, expected = read_received(folder, reference)
    table.add("beats received", got, f"= {expected}", got == expected)
    channel_beat = reference["channel_beat"]
    sym_x = reference["sym_x"]
    sym_y = reference["sym_y"]
    n = len(sym_x)
    sources = {
        "rtl": (rx, ry),
        "bit-true": (reference["out_x"], reference["out_y"]),
        "float64": (reference["float_x"], reference["float_y"]),
    }
    placed = {key: (by_symbol(v[0], channel_beat, n, lanes), by_symbol(v[1], channel_beat, n, lanes))
              for key, v in sources.items()}

    def measure(key, span):
        ox, oy = placed[key]
        return span_metrics(ox, oy, sym_x, sym_y, span, lanes)

    figures = []

    def report(label, span, key):
        result = measure(key, span)
        if result is None:
            figures.append([label, key, f"{span[0]}-{span[1]}", "missing beats", "-", "-", "-"])
            return None
        a = result["assignment"]
        figures.append([label, key, f"{span[0]}-{span[1]}", fmt(result["snr"]), fmt(result["xy_deg"]),
                        f"x<-{a['x'][0]}{a['x'][1]:+d} y<-{a['y'][0]}{a['y'][1]:+d}",
                        "yes" if result["degenerate"] else "no"])
        return result

    if kind == "spike_passthrough":
        stim = [line.split()[2] for line in (folder / "stim.txt").read_text().splitlines()
                if line.startswith("B ")]
        inputs = [em.unpack_beat(h, 2 * lanes) for h in stim]
        x = np.concatenate([v[0] for v in inputs])
        y = np.concatenate([v[1] for v in inputs])
        ox, oy = rx.reshape(-1), ry.reshape(-1)
        index = np.arange(len(ox)) - em.CENTRE_DELAY
        history = np.where(index >= 0, 2 * index, 0)
        want_x = np.where(index >= 0, x[history], 0)
        want_y = np.where(index >= 0, y[history], 0)
        wrong = int(np.sum((ox != want_x) | (oy != want_y)))
        table.add("outputs differing from sample 2k", wrong, "= 0", wrong == 0)
        return finish(name, table, figures)

    if kind == "cma_cost":
        limit = float(targets["cost_max"])
        r2 = cost_radius(targets)
        count = int(targets["cost_beats"])
        rows = np.flatnonzero(reference["delivered"])[-count:]
        if len(rows) < count:
            raise ValueError(f"{name}: the case delivers fewer than {count} beats")
        span_text = f"{int(rows[0])}-{int(rows[-1]) + 1}"
        costs = {}
        for key, (ox, oy) in sources.items():
            costs[key] = last_beats_cost(np.asarray(ox), np.asarray(oy), rows, r2)
            shown = costs[key] or (None, None)
            figures.append([span_text, key, fmt(shown[0], 4), fmt(shown[1], 4)])
        for pol, index in (("X", 0), ("Y", 1)):
            value = costs["rtl"][index] if costs["rtl"] else None
            table.add(f"rtl CMA cost {pol}", fmt(value, 4), f"< {limit}", value is not None and value < limit)
        return finish(name, table, figures, ["beats", "source", "X cost", "Y cost"])

    span = targets.get("measure")
    if span is None:
        raise ValueError(f"{name}: the targets give no measure range")
    results = {key: report("measure", span, key) for key in sources}
    rtl = results["rtl"]
    if rtl is None:
        table.add("measure range delivered", "no", "yes", False)
        return finish(name, table, figures)

    if "snr_db_min" in targets:
        table.add("rtl SNR dB", fmt(rtl["snr"]), f">= {targets['snr_db_min']}", rtl["snr"] >= targets["snr_db_min"])
    within = targets.get("float_within_db", FLOAT_WITHIN_DB if kind == "snr" else None)
    if within is not None:
        diff = rtl["snr"] - results["float64"]["snr"]
        table.add("rtl - float64 SNR dB", fmt(diff), f"|.| <= {within}", abs(diff) <= within)
    if targets.get("degenerate") is False or kind == "snr":
        table.add("rtl degenerate", rtl["degenerate"], "False", not rtl["degenerate"])
    if "xy_delay" in targets:
        # X output's delay against the sent symbols less the Y output's, from the assignment search
        delay = rtl["assignment"]["x"][1] - rtl["assignment"]["y"][1]
        table.add("rtl X-Y delay symbols", delay, f"= {targets['xy_delay']}", delay == targets["xy_delay"])
    if "xy_phase_deg_max" in targets:
        bound = targets["xy_phase_deg_max"]
        table.add("rtl X-Y phase deg", fmt(rtl["xy_deg"]), f"|.| <= {bound}", abs(rtl["xy_deg"]) <= bound)
    if "degen_count_min" in targets:
        reinit = int(reference["window_flags"][:, 2].sum())
        table.add("model reinitializations", reinit, f">= {targets['degen_count_min']}",
                  reinit >= targets["degen_count_min"])

    if "qpsk_measure" in targets:
        q = report("qpsk", targets["qpsk_measure"], "rtl")
        report("qpsk", targets["qpsk_measure"], "float64")
        ok = q is not None and q["snr"] >= targets.get("qpsk_snr_db_min", -math.inf)
        table.add("rtl QPSK SNR dB", fmt(q["snr"] if q else None), f">= {targets.get('qpsk_snr_db_min')}", ok)

    dd = None
    if "dd_measure" in targets:
        dd_span = targets["dd_measure"]
        dd = {key: report("dd", dd_span, key) for key in sources}
        ok = dd["rtl"] is not None and dd["rtl"]["snr"] >= targets.get("dd_snr_db_min", -math.inf)
        table.add("rtl DD SNR dB", fmt(dd["rtl"]["snr"] if dd["rtl"] else None),
                  f">= {targets.get('dd_snr_db_min')}", ok)
        if dd["rtl"] is not None:
            diff = dd["rtl"]["snr"] - dd["float64"]["snr"]
            table.add("rtl - float64 DD SNR dB", fmt(diff), f"|.| <= {within or FLOAT_WITHIN_DB}",
                      abs(diff) <= (within or FLOAT_WITHIN_DB))

    # DD above CMA in 16QAM, from the last CMA stretch before the first DD window
    window_dd = reference["window_dd"]
    window_beat = reference["window_beat"]
    if kind == "snr" and modulation_at(params, span[0]) == "16qam" and window_dd.any():
        first_dd = int(np.argmax(window_dd))
        if first_dd > 0:
            dd_start = int(window_beat[first_dd - 1])  # beats accepted when the first DD window began
            cma_span = [max(dd_start - CMA_SPAN_BEATS, 0), dd_start]
            if "dd_from_window" in targets:
                table.add("first DD window", first_dd, f"= {targets['dd_from_window']}",
                          first_dd == targets["dd_from_window"])
            if modulation_at(params, cma_span[0]) == "16qam":
                cma = report("cma", cma_span, "rtl")
                report("cma", cma_span, "float64")
                ok = cma is not None and rtl["snr"] > cma["snr"]
                table.add("rtl DD - CMA SNR dB (16QAM)", fmt(rtl["snr"] - cma["snr"] if cma else None), "> 0", ok)

    if "rotation_penalty_db_max" in targets:
        limit = targets["rotation_penalty_db_max"]
        bx, by, fx, fy, cb = baseline_without_rotation(name, lanes)
        placed["bit-true still"] = (by_symbol(bx, cb, n, lanes), by_symbol(by, cb, n, lanes))
        placed["float64 still"] = (by_symbol(fx, cb, n, lanes), by_symbol(fy, cb, n, lanes))
        spans = [("cma", span, rtl)]
        if dd is not None:
            spans.append(("dd", targets["dd_measure"], dd["rtl"]))
        for label, s, moving in spans:
            still = report(label, s, "bit-true still")
            report(label, s, "float64 still")
            penalty = still["snr"] - moving["snr"] if still and moving else None
            table.add(f"rtl rotation penalty {label} dB", fmt(penalty), f"<= {limit}",
                      penalty is not None and penalty <= limit)
    return finish(name, table, figures)


def finish(name, table, figures, header=None):
    print(f"{name}")
    if figures:
        header = header or ["range", "source", "beats", "SNR dB", "X-Y deg", "assignment", "degenerate"]
        widths = [max(len(str(r[i])) for r in [header] + figures) for i in range(len(header))]
        for row in [header] + figures:
            print("  " + "  ".join(str(v).ljust(w) for v, w in zip(row, widths)))
        print()
    table.show()
    return table


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="case folder holding reference.npz and received.txt")
    args = parser.parse_args()
    folder = pathlib.Path(args.case).resolve()
    try:
        table = check(folder)
    except (FileNotFoundError, ValueError, KeyError) as err:
        print(f"{folder.name}: FAILED, {err}")
        return 1
    if table.failures:
        print(f"{folder.name}: FAILED, {len(table.failures)} target(s) missed")
        return 1
    print(f"{folder.name}: PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
