#!/usr/bin/env python3
"""Stimulus and expected estimates for tb_cpr_wiener, from the Wiener filter arithmetic of doc/design.rst."""

import argparse
import math
import random

COEF_BITS = 20
GUARD_BITS = 6
STATE_BITS = 27
ESTIMATE_BITS = 20
ESTIMATE_SHIFT = GUARD_BITS + 3
TERM_BITS = 12
SHIFT_RESET = 8
LAG_RESET = 0
GAP_SLACK = 2

BUILDS = {"full": (48, 16), "layout": (12, 11)}


def rnd(value, shift):
    return value if shift == 0 else (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


def mulr(value, coef):
    return rnd(value * coef, COEF_BITS)


def brent_kung(values, b):
    """Step 2 of the filter: up-sweep, then down-sweep, each level reading the previous level."""
    x = list(values)
    n = len(x)
    up_levels = []
    s = 0
    while 2 ** (s + 1) <= n:
        new = list(x)
        for k in range(2 ** (s + 1) - 1, n, 2 ** (s + 1)):
            new[k] = x[k] + mulr(x[k - 2**s], b[2**s])
        x = new
        up_levels.append(s)
        s += 1
    for s in reversed(up_levels):
        new = list(x)
        for k in range(2 ** (s + 1) + 2**s - 1, n, 2 ** (s + 1)):
            new[k] = x[k] + mulr(x[k - 2**s], b[2**s])
        x = new
    return x


def rescale(state, old_shift, new_shift):
    if new_shift > old_shift:
        return rnd(state, new_shift - old_shift)
    if new_shift < old_shift:
        return sat(state * 2 ** (old_shift - new_shift), STATE_BITS)
    return state


def model(beats, lanes, d_max, stats=None):
    """Estimates of every beat, as (re list, im list)."""
    stats = {} if stats is None else stats
    state = [0, 0]
    lag, shift, b = LAG_RESET, SHIFT_RESET, [0] * (lanes + 1)
    work = []
    for beat in beats:
        if beat["switch"]:
            new_lag, new_shift, table = beat["settings"]
            direction = "rescale up" if new_shift < shift else "rescale down" if new_shift > shift else "no rescale"
            stats[direction] = stats.get(direction, 0) + 1
            if not beat["restart"] and new_shift != shift and any(abs(f) >= 2 ** (STATE_BITS - 1) - 1 for f in state):
                key = f"{direction} of a saturated state, {'after a gap' if beat['gap'] else 'back to back'}"
                stats[key] = stats.get(key, 0) + 1
            if beat["restart"] and new_shift != shift:
                key = f"restart on a {direction}, {'after a gap' if beat['gap'] else 'back to back'}"
                stats[key] = stats.get(key, 0) + 1
            state = [rescale(f, shift, new_shift) for f in state]
            lag, shift, b = new_lag, new_shift, [0] + list(table)
        if beat["restart"]:
            # The restart clear wins over the rescale of a switch on the same beat
            key = "restart on a switch" if beat["switch"] else "restart"
            stats[key] = stats.get(key, 0) + 1
            state = [0, 0]
        parts = []
        for component in range(2):
            u = [term * 2**GUARD_BITS for term in beat["terms"][component]]
            prefix = brent_kung(u, b)
            suffix = brent_kung(u[::-1], b)[::-1]
            head = brent_kung(u[: d_max + 1][::-1], b)[::-1]
            causal = [sat(mulr(state[component], b[k + 1]) + prefix[k], STATE_BITS) for k in range(lanes)]
            clipped = sum(abs(f) >= 2 ** (STATE_BITS - 1) - 1 for f in causal)
            stats["saturated F"] = stats.get("saturated F", 0) + clipped
            state[component] = causal[lanes - 1]
            parts.append({"u": u, "L": suffix, "H": head, "F": causal})
        work.append({"D": min(lag, d_max), "b": b, "parts": parts})

    estimates = []
    for m, item in enumerate(work):
        look_ahead = (m + 1 < len(beats) and beats[m + 1]["near"] and not beats[m + 1]["switch"]
                      and not beats[m + 1]["restart"])
        D, b = item["D"], item["b"]
        result = []
        for component in range(2):
            own = item["parts"][component]
            u, L, F = own["u"], own["L"], own["F"]
            out = []
            if look_ahead:
                nxt = work[m + 1]["parts"][component]
                H1, F1 = nxt["H"], nxt["F"]
                B = [L[k] + mulr(H1[0], b[lanes - k]) for k in range(lanes)]
                for k in range(lanes):
                    Fd = F[k + D] if k + D <= lanes - 1 else F1[k + D - lanes]
                    Bd = B[k + D + 1] if k + D + 1 <= lanes - 1 else H1[k + D + 1 - lanes]
                    S = F[k] + B[k] - u[k] + mulr(Fd - Bd, b[D + 1])
                    out.append(sat(rnd(S, ESTIMATE_SHIFT), ESTIMATE_BITS))
            else:
                for k in range(lanes):
                    d = min(D, lanes - 1 - k)
                    Fd = F[k + d]
                    Bd = L[k + d + 1] if k + d + 1 <= lanes - 1 else 0
                    S = F[k] + L[k] - u[k] + mulr(Fd - Bd, b[d + 1])
                    out.append(sat(rnd(S, ESTIMATE_SHIFT), ESTIMATE_BITS))
            result.append(out)
        estimates.append(result)
    return estimates


def power_table(beta, lanes):
    return [min(round(2**COEF_BITS * beta**j), 2**COEF_BITS - 1) for j in range(1, lanes + 1)]


def make_tables(rng, lanes):
    tables = {name: power_table(beta, lanes) for name, beta in
              (("0.5", 0.5), ("0.9", 0.9), ("0.98", 0.98), ("255/256", 255 / 256))}
    tables["random"] = [rng.randrange(2**COEF_BITS) for _ in range(lanes)]
    tables["near one"] = [2**COEF_BITS - 1 - rng.randrange(64) for _ in range(lanes)]
    return tables


def terms(rng, mode, lanes, phase):
    top = 2 ** (TERM_BITS - 1)
    if mode == "random":
        return [[rng.randrange(-top, top) for _ in range(lanes)] for _ in range(2)], phase
    if mode == "full scale":
        return [[top - 1] * lanes, [-top] * lanes], phase
    if mode == "extreme":
        value = rng.choice((-top, top - 1))
        return [[value] * lanes, [-value - 1] * lanes], phase
    # Slowly turning carrier with noise, as the fourth-power term of a real signal
    re, im = [], []
    for _ in range(lanes):
        phase += rng.gauss(0.0, 0.01)
        re.append(max(-top, min(top - 1, round(1800 * math.cos(phase) + rng.gauss(0, 150)))))
        im.append(max(-top, min(top - 1, round(1800 * math.sin(phase) + rng.gauss(0, 150)))))
    return [re, im], phase


def build(rng, lanes, d_max, beats_per_segment):
    tables = make_tables(rng, lanes)
    names = list(tables)
    lags = list(range(d_max + 1)) + [d_max + 1, 31]
    rng.shuffle(lags)
    segments = [(None, "random", None, None)]
    for index, lag in enumerate(lags):
        settings = (lag, rng.randrange(16), tables[names[index % len(names)]])
        segments.append((settings, rng.choice(("random", "carrier", "carrier", "extreme")), None, None))
    # A second pass through the tables with random lags
    for name in names:
        segments.append(((rng.randrange(32), rng.randrange(16), tables[name]), "carrier", None, None))
    # A saturated state rescaled both ways, back to back and after a gap, then restarts on switches that move
    # the U shift far up and down
    segments += [
        ((d_max, 2, tables["near one"]), "full scale", False, None),
        ((3, 9, tables["near one"]), "full scale", False, 0),
        ((d_max, 1, tables["255/256"]), "full scale", False, 0),
        ((d_max, 7, tables["near one"]), "full scale", False, 3),
        ((1, 12, tables["near one"]), "full scale", False, 6),
        ((d_max, 13, tables["255/256"]), "full scale", True, 0),
        ((0, 2, tables["near one"]), "extreme", True, 0),
        ((5, 14, tables["0.9"]), "carrier", True, 4),
        ((7, 3, tables["0.98"]), "carrier", True, 6),
    ]

    beats = []
    cycles = []
    shadow = (LAG_RESET, SHIFT_RESET, [0] * lanes)
    phase = 0.0

    def garbage(valid_allowed):
        return {
            "advance": 1 if not valid_allowed else 0,
            "valid": rng.randrange(2) if valid_allowed else 0,
            "near": rng.randrange(2),
            "switch": rng.randrange(2),
            "restart": rng.randrange(2),
            "tag": rng.randrange(2**lanes),
            "terms": [[rng.randrange(-2048, 2048) for _ in range(lanes)] for _ in range(2)],
        }

    def stall_cycles():
        while rng.random() < 0.1:
            cycle = garbage(True)
            cycle["shadow"] = shadow
            cycles.append(cycle)

    for index, (settings, mode, restart_on_switch, switch_gap) in enumerate(segments):
        count = beats_per_segment + rng.randrange(beats_per_segment)
        load_at = rng.randrange(20, count - 5)
        for position in range(count):
            if index + 1 < len(segments) and position == load_at:
                shadow = segments[index + 1][0]
            gap = rng.choices((0, 1, 2, 3, 4, 6), weights=(55, 15, 10, 8, 6, 6))[0]
            if position == 0 and switch_gap is not None:
                gap = switch_gap
            for _ in range(gap):
                stall_cycles()
                cycle = garbage(False)
                cycle["shadow"] = shadow
                cycles.append(cycle)
            stall_cycles()
            first = not beats
            near = (not first) and gap <= GAP_SLACK and rng.random() < 0.85
            switch = position == 0 and settings is not None
            # Restarts right after reset, on some switching beats and now and then, and in the closing
            # segments only where they are placed
            if restart_on_switch is not None:
                restart = switch and restart_on_switch
            else:
                restart = first or (switch and rng.random() < 0.3) or rng.random() < 0.04
            values, phase = terms(rng, mode, lanes, phase)
            beat = {"near": near, "switch": switch, "restart": restart, "settings": settings, "terms": values,
                    "gap": gap}
            beats.append(beat)
            cycles.append({
                "advance": 1, "valid": 1, "near": int(near), "switch": int(switch), "restart": int(restart),
                "tag": (len(beats) - 1) % 2**lanes, "terms": values, "shadow": shadow,
            })
            if switch:
                assert shadow == settings
    for _ in range(24):
        stall_cycles()
        cycle = garbage(False)
        cycle["shadow"] = shadow
        cycles.append(cycle)
    return beats, cycles


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", choices=sorted(BUILDS), default="full")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--beats", type=int, default=40, help="shortest segment between switches")
    parser.add_argument("--stim", required=True)
    parser.add_argument("--expect", required=True)
    args = parser.parse_args()

    lanes, d_max = BUILDS[args.build]
    rng = random.Random(args.seed)
    beats, cycles = build(rng, lanes, d_max, args.beats)
    stats = {}
    estimates = model(beats, lanes, d_max, stats)

    with open(args.stim, "w") as stim:
        stim.write(f"{len(cycles)}\n")
        for cycle in cycles:
            lag, shift, table = cycle["shadow"]
            fields = [cycle["advance"], cycle["valid"], cycle["near"], cycle["switch"], cycle["restart"],
                      cycle["tag"],
                      lag, shift, *table, *cycle["terms"][0], *cycle["terms"][1]]
            stim.write(" ".join(str(v) for v in fields) + "\n")
    with open(args.expect, "w") as expect:
        expect.write(f"{len(estimates)}\n")
        for index, (re, im) in enumerate(estimates):
            expect.write(" ".join(str(v) for v in (index % 2**lanes, *re, *im)) + "\n")
    look_ahead = sum(1 for m in range(len(beats) - 1)
                     if beats[m + 1]["near"] and not beats[m + 1]["switch"] and not beats[m + 1]["restart"])
    required = ["restart", "restart on a switch", "rescale up of a saturated state, back to back",
                "rescale down of a saturated state, back to back", "rescale down of a saturated state, after a gap"]
    required += [f"restart on a rescale {way}, {when}"
                 for way in ("up", "down") for when in ("back to back", "after a gap")]
    for key in required:
        if not stats.get(key):
            raise SystemExit(f"stimulus misses: {key}")
    print(f"{args.build}: {len(cycles)} cycles, {len(beats)} beats, {look_ahead} with look-ahead, "
          f"{sum(b['switch'] for b in beats)} switches, "
          f"{sum(1 for m in range(1, len(beats)) if beats[m]['restart'] and beats[m]['near'])} near restarts, "
          + ", ".join(f"{count} {name}" for name, count in sorted(stats.items())))


if __name__ == "__main__":
    main()
