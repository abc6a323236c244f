#!/usr/bin/env python3
"""Writes window stimulus and expected window results for tb_cpr_eq_grad from the correlator arithmetic."""
import argparse
import math
import pathlib
import random

SAMPLE_WIDTH = 8
ERROR_WIDTH = 8
GRAD_WIDTH = 32
POWER_WIDTH = 32
ANGLE_WIDTH = 16
FILTERS = 4
SUBSET_SPACING = 6
WINDOW_LOG_MIN = 6
WINDOW_LOG_MAX = 10
THRESHOLD_WIDTH = 20
RHO_WIDTH = 8

MODE_CMA, MODE_DD, MODE_AUTO, MODE_DD3 = 0, 1, 2, 3

EDGE_VALUES = [-128, -127, -1, 0, 1, 126, 127]


def subset_lane(index):
    return SUBSET_SPACING * (index // 2) + index % 2


def mask(value, bits):
    return value & ((1 << bits) - 1)


def pack_complex(values, width):
    """Packed array of {re, im}, element 0 in the least significant position."""
    word = 0
    for k, (re, im) in enumerate(values):
        word |= ((mask(re, width) << width) | mask(im, width)) << (2 * width * k)
    return word


def hex_word(value, bits):
    return f"{mask(value, bits):0{(bits + 3) // 4}x}"


def cmul_conj(a, b):
    """a conj(b)"""
    return (a[0] * b[0] + a[1] * b[1], a[1] * b[0] - a[0] * b[1])


def power(a):
    return a[0] * a[0] + a[1] * a[1]


# Model


class Window:

    def __init__(self, window_log, settings):
        self.window_log = window_log
        self.settings = settings  # dd, mode, freeze, los, floor, rho
        self.beats = []


def window_result(window, lanes, taps, previous_reinit):
    """Sums and decisions of one window, as the design document's correlator section defines them."""
    subset = 2 * (lanes // SUBSET_SPACING)
    history = taps - 2
    g = window.window_log
    grad = [[[0, 0] for _ in range(taps)] for _ in range(FILTERS)]
    error_power = 0
    input_power = 0
    power_x = 0
    power_y = 0
    corr = {"0": [0, 0], "+": [0, 0], "-": [0, 0]}
    delta = 0
    omega = 0
    for beat in window.beats:
        for j in range(subset):
            n = subset_lane(j)
            errors = (beat["error_x"][j], beat["error_y"][j])
            inputs = (beat["x"], beat["y"])
            for f in range(FILTERS):
                e = errors[f // 2]
                samples = inputs[f % 2]
                for k in range(taps):
                    # window element of sample 2n + 1 - k of the beat
                    term = cmul_conj(e, samples[2 * n + 1 - k + history])
                    grad[f][k][0] += term[0]
                    grad[f][k][1] += term[1]
            error_power += power(beat["error_x"][j]) + power(beat["error_y"][j])
            input_power += power(beat["x"][2 * n + 1 + history]) + power(beat["y"][2 * n + 1 + history])
            power_x += power(beat["out_x"][j])
            power_y += power(beat["out_y"][j])
            term = cmul_conj(beat["out_x"][j], beat["out_y"][j])
            corr["0"][0] += term[0]
            corr["0"][1] += term[1]
        for i in range(subset // 2):
            term = cmul_conj(beat["out_x"][2 * i + 1], beat["out_y"][2 * i])
            corr["+"][0] += term[0]
            corr["+"][1] += term[1]
            term = cmul_conj(beat["out_x"][2 * i], beat["out_y"][2 * i + 1])
            corr["-"][0] += term[0]
            corr["-"][1] += term[1]
        delta += beat["delta"]
        omega = beat["omega"]

    s = window.settings
    mean_in = input_power >> g
    mean_x = power_x >> g
    mean_y = power_y >> g
    los = mean_in < s["los"]
    low = s["mode"] in (MODE_CMA, MODE_AUTO) and (mean_x < s["floor"] or mean_y < s["floor"])
    degenerate = False
    if not s["dd"] and s["rho"] != 0:
        for lag, value in corr.items():
            # the lag sums have one term a pair, the powers two
            scale = 1 if lag == "0" else 2
            c = ((scale * value[0]) >> g, (scale * value[1]) >> g)
            if 256 * power(c) > s["rho"] * mean_x * mean_y:
                degenerate = True
    skipped = degenerate and previous_reinit
    degenerate = degenerate and not previous_reinit
    frozen = s["freeze"]
    result = {
        "skipped": int(skipped and not frozen),
        "los": int(los),
        "reload": int(not frozen and not los and low),
        "reinit": int(not frozen and not los and not low and degenerate),
        "dtheta": delta >> g,
        "error_power": error_power,
        "omega": omega,
        "grad": grad,
        # for choosing thresholds
        "means": (mean_in, mean_x, mean_y),
        "corr": corr,
    }
    assert -(1 << 15) <= result["dtheta"] < (1 << 15)
    for row in grad:
        for value in row:
            assert all(-(1 << 31) <= part < (1 << 31) for part in value)
    return result


# Stimulus


def sample(rng, scale):
    if scale >= 128:
        if rng.random() < 0.15:
            return rng.choice(EDGE_VALUES)
        return rng.randint(-128, 127)
    return rng.randint(-scale, scale)


def csample(rng, scale):
    return (sample(rng, scale), sample(rng, scale))


def random_beat(rng, lanes, taps, kind, turn):
    subset = 2 * (lanes // SUBSET_SPACING)
    samples = 2 * lanes + taps - 2
    input_scale = 2 if kind == "los" else 128
    beat = {
        "x": [csample(rng, input_scale) for _ in range(samples)],
        "y": [csample(rng, input_scale) for _ in range(samples)],
        "error_x": [csample(rng, 128) for _ in range(subset)],
        "error_y": [csample(rng, 128) for _ in range(subset)],
        "delta": rng.randint(-(1 << 15), (1 << 15) - 1),
        "omega": rng.randint(-(1 << 15), (1 << 15) - 1),
    }
    out_scale = {"low_x": 3, "low_y": 128}.get(kind, 128)
    beat["out_x"] = [csample(rng, out_scale) for _ in range(subset)]
    beat["out_y"] = [csample(rng, 3 if kind == "low_y" else 128) for _ in range(subset)]
    # Correlated outputs at one lag, turned by the window's angle, with some noise
    noise = 40

    def copy(source):
        re = source[0] * turn[0] - source[1] * turn[1] + rng.randint(-noise, noise)
        im = source[0] * turn[1] + source[1] * turn[0] + rng.randint(-noise, noise)
        return (max(-128, min(127, round(re))), max(-128, min(127, round(im))))

    if kind == "degen_0":
        beat["out_y"] = [copy(o) for o in beat["out_x"]]
    elif kind in ("degen_plus", "degen_minus"):
        out_y = list(beat["out_y"])
        for i in range(subset // 2):
            source = beat["out_x"][2 * i + 1] if kind == "degen_plus" else beat["out_x"][2 * i]
            target = 2 * i if kind == "degen_plus" else 2 * i + 1
            out_y[target] = copy(source)
        beat["out_y"] = out_y
    return beat


def random_settings(rng, kind):
    mode = rng.choice([MODE_CMA, MODE_DD, MODE_AUTO, MODE_DD3])
    if kind.startswith("degen") or kind.startswith("low"):
        mode = rng.choice([MODE_CMA, MODE_AUTO])
    if mode == MODE_CMA:
        dd = 0
    elif mode == MODE_AUTO:
        dd = 0 if kind.startswith("degen") else rng.randint(0, 1)
    else:
        dd = 1
    return {
        "mode": mode,
        "dd": dd,
        "freeze": int(rng.random() < 0.25),
        "los": rng.choice([0, 16, rng.randrange(1 << THRESHOLD_WIDTH)]),
        "floor": rng.choice([0, 64, rng.randrange(1 << THRESHOLD_WIDTH)]),
        "rho": rng.choice([0, 128, rng.randrange(1 << RHO_WIDTH)]),
    }


def place_thresholds(rng, window, kind, lanes, taps, previous_reinit, force=False):
    """Moves the window's thresholds onto the edge of its decisions."""
    s = window.settings
    probe = window_result(window, lanes, taps, previous_reinit)
    mean_in, mean_x, mean_y = probe["means"]
    step = rng.choice([-1, 0, 1, 1])
    if kind == "los":
        s["los"] = max(0, min((1 << THRESHOLD_WIDTH) - 1, mean_in + step))
        return
    s["los"] = min(s["los"], mean_in) if rng.random() < 0.8 else s["los"]
    if kind.startswith("low"):
        s["floor"] = max(0, min((1 << THRESHOLD_WIDTH) - 1, min(mean_x, mean_y) + step))
        return
    if kind.startswith("degen"):
        s["los"] = min(s["los"], mean_in)
        s["floor"] = min(s["floor"], mean_x, mean_y)
        g = window.window_log
        best = 0
        for lag, value in probe["corr"].items():
            scale = 1 if lag == "0" else 2
            c = ((scale * value[0]) >> g, (scale * value[1]) >> g)
            best = max(best, 256 * power(c))
        product = mean_x * mean_y
        if best == 0:
            edge = 0
        elif product == 0:
            edge = 255
        else:
            edge = (best - 1) // product
        # degenerate exactly when rho <= edge
        s["rho"] = max(1, min(255, edge + (0 if force else rng.choice([0, 1]))))


def build(rng, lanes, taps, count):
    kinds = ["random", "los", "low_x", "low_y", "degen_0", "degen_plus", "degen_minus"]
    windows = []
    previous_reinit = False
    results = []
    # Degenerate runs first and now and then, so that the skip after a reinitialization shows
    runs = {0: "degen_0", 1: "degen_plus", 2: "degen_minus", 20: "degen_plus", 21: "degen_plus",
            22: "degen_minus", 23: "degen_0", 30: "degen_minus", 31: "degen_0", 32: "degen_0"}
    for w in range(count):
        if w in runs:
            kind = runs[w]
        elif w < 2 * len(kinds) + 4:
            kind = kinds[w % len(kinds)]
        else:
            kind = rng.choice(kinds + ["degen_0", "degen_plus", "degen_minus", "random"])
        angle = rng.uniform(0, 2 * math.pi)
        turn = (math.cos(angle), math.sin(angle))
        if w == 3:
            window_log = WINDOW_LOG_MAX
        elif rng.random() < 0.2:
            window_log = rng.randint(WINDOW_LOG_MIN + 1, WINDOW_LOG_MIN + 2)
        else:
            window_log = WINDOW_LOG_MIN
        window = Window(window_log, random_settings(rng, kind))
        if (kind != "random" and rng.random() < 0.7) or w in runs:
            window.settings["freeze"] = 0
        for _ in range(1 << window_log):
            window.beats.append(random_beat(rng, lanes, taps, kind, turn))
        if w == 3:
            # The largest difference sum and power sums of the widest window
            extreme = rng.choice([-(1 << 15), (1 << 15) - 1])
            for beat in window.beats:
                beat["delta"] = extreme
                beat["error_x"] = [(-128, -128)] * len(beat["error_x"])
                beat["x"] = [(-128, -128)] * len(beat["x"])
                beat["y"] = [(-128, -128)] * len(beat["y"])
        if kind != "random" or rng.random() < 0.5:
            place_thresholds(rng, window, kind, lanes, taps, previous_reinit, force=w in runs)
        result = window_result(window, lanes, taps, previous_reinit)
        previous_reinit = bool(result["reinit"])
        windows.append(window)
        results.append(result)
    return windows, results


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="folder for windows.hex and beats.hex")
    parser.add_argument("--lanes", type=int, default=48)
    parser.add_argument("--taps", type=int, default=11)
    parser.add_argument("--windows", type=int, default=60)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    windows, results = build(rng, args.lanes, args.taps, args.windows)
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    counts = {"los": 0, "reload": 0, "reinit": 0, "frozen": 0, "skipped": 0}
    with open(out / "windows.hex", "w") as f:
        for window, result in zip(windows, results):
            s = window.settings
            grad = [tuple(value) for row in result["grad"] for value in row]
            f.write(" ".join([
                hex_word(window.window_log, 4),
                hex_word(s["dd"], 1),
                hex_word(s["mode"], 2),
                hex_word(s["freeze"], 1),
                hex_word(s["los"], THRESHOLD_WIDTH),
                hex_word(s["floor"], THRESHOLD_WIDTH),
                hex_word(s["rho"], RHO_WIDTH),
                hex_word(result["los"], 1),
                hex_word(result["reload"], 1),
                hex_word(result["reinit"], 1),
                hex_word(result["dtheta"], ANGLE_WIDTH),
                hex_word(result["error_power"], POWER_WIDTH),
                hex_word(result["omega"], ANGLE_WIDTH),
                hex_word(pack_complex(grad, GRAD_WIDTH), 2 * GRAD_WIDTH * len(grad)),
            ]) + "\n")
            counts["los"] += result["los"]
            counts["reload"] += result["reload"]
            counts["reinit"] += result["reinit"]
            counts["frozen"] += s["freeze"]
            counts["skipped"] += result["skipped"]

    samples = 2 * args.lanes + args.taps - 2
    subset = 2 * (args.lanes // SUBSET_SPACING)
    beats = 0
    with open(out / "beats.hex", "w") as f:
        for window in windows:
            for beat in window.beats:
                f.write(" ".join([
                    hex_word(pack_complex(beat["x"], SAMPLE_WIDTH), 2 * SAMPLE_WIDTH * samples),
                    hex_word(pack_complex(beat["y"], SAMPLE_WIDTH), 2 * SAMPLE_WIDTH * samples),
                    hex_word(pack_complex(beat["error_x"], ERROR_WIDTH), 2 * ERROR_WIDTH * subset),
                    hex_word(pack_complex(beat["error_y"], ERROR_WIDTH), 2 * ERROR_WIDTH * subset),
                    hex_word(pack_complex(beat["out_x"], SAMPLE_WIDTH), 2 * SAMPLE_WIDTH * subset),
                    hex_word(pack_complex(beat["out_y"], SAMPLE_WIDTH), 2 * SAMPLE_WIDTH * subset),
                    hex_word(beat["delta"], ANGLE_WIDTH),
                    hex_word(beat["omega"], ANGLE_WIDTH),
                ]) + "\n")
                beats += 1
    print(f"{len(windows)} windows, {beats} beats, {counts['los']} LOS, {counts['reload']} reloads, "
          f"{counts['reinit']} reinitializations, {counts['skipped']} skipped after one, "
          f"{counts['frozen']} frozen")


if __name__ == "__main__":
    main()
