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
INPUT_POWER_WIDTH = 20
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


def quarter_turn(a, quarters):
    """a times j^quarters"""
    for _ in range(quarters % 4):
        a = (-a[1], a[0])
    return a


# Model


class Window:

    def __init__(self, window_log, settings):
        self.window_log = window_log
        self.settings = settings  # dd, mode, freeze, los, floor, rho, centre
        self.beats = []
        self.moved = 0  # the tap bank reports a row move after this window's result


def output_sums(beats, lanes):
    """P_X, P_Y and the three lag correlations of the output symbols, before scaling."""
    subset = 2 * (lanes // SUBSET_SPACING)
    power_x = 0
    power_y = 0
    corr = {"0": [0, 0], "+": [0, 0], "-": [0, 0]}
    for beat in beats:
        for j in range(subset):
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
    return power_x, power_y, corr


def degeneracy_margins(power_x, power_y, corr, g, rho):
    """256 |c|^2 - RHO (P_X >> g)(P_Y >> g) per lag. A lag is degenerate when its margin is positive."""
    mean_x = power_x >> g
    mean_y = power_y >> g
    margins = {}
    for lag, value in corr.items():
        # the lag sums have one term a pair, the powers two
        scale = 1 if lag == "0" else 2
        c = ((scale * value[0]) >> g, (scale * value[1]) >> g)
        margins[lag] = 256 * power(c) - rho * mean_x * mean_y
    return margins


def window_result(window, lanes, taps, previous):
    """Sums and decisions of one window.

    previous holds the reinit and moved flags of the window before, either of which skips the degeneracy test.
    """
    subset = 2 * (lanes // SUBSET_SPACING)
    history = taps - 2
    g = window.window_log
    grad = [[[0, 0] for _ in range(taps)] for _ in range(FILTERS)]
    error_power = 0
    input_power = 0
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
        delta += beat["delta"]
        omega = beat["omega"]
    power_x, power_y, corr = output_sums(window.beats, lanes)

    settings = window.settings
    mean_in = input_power >> g
    mean_x = power_x >> g
    mean_y = power_y >> g
    los = mean_in < settings["los"]
    low = (settings["mode"] in (MODE_CMA, MODE_AUTO) and
           (mean_x < settings["floor"] or mean_y < settings["floor"]))
    margins = degeneracy_margins(power_x, power_y, corr, g, settings["rho"])
    degenerate = not settings["dd"] and settings["rho"] != 0 and max(margins.values()) > 0
    previous_skip = previous["reinit"] or previous["moved"]
    skipped = degenerate and previous_skip
    degenerate = degenerate and not previous_skip
    frozen = settings["freeze"]
    result = {
        "skipped": int(skipped and not frozen),
        "skipped_move": int(skipped and not frozen and previous["moved"] and not previous["reinit"]),
        # the compare was reached and decided the window
        "tested": int(not frozen and not los and not low and not settings["dd"] and settings["rho"] != 0 and
                      not previous_skip),
        "margins": margins,
        "los": int(los),
        "reload": int(not frozen and not los and low),
        "reinit": int(not frozen and not los and not low and degenerate),
        "dtheta": delta >> g,
        "error_power": error_power,
        "input_power": min(mean_in, (1 << INPUT_POWER_WIDTH) - 1),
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
    input_scale = {"los": 2, "silent": 0}.get(kind, 128)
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


# Degeneracy compare at equality

EQUAL_RHO = 128
EQUAL_LAGS = {"equal_0": "0", "equal_plus": "+", "equal_minus": "-",
              "above_0": "0", "above_plus": "+", "above_minus": "-"}


def equality_pairs(lag, pairs, a):
    """Outputs (x0, x1, y0, y1) per pair whose sums give 256 |c|^2 = 128 (P_X >> g)(P_Y >> g) at the lag.

    The signs of the pairs cancel the other two lags. For lag 0, pairs alternate between two kinds and
    C_0 = P a^2 (1 - j) against P_X = P_Y = 2 P a^2. For lags + and -, groups of eight pairs take all sign
    combinations of the two samples outside the lag, half with the lagged Y sample real and half with it
    imaginary. Each group then adds 4 a^2 (1 - j) to the lag sum against 16 a^2 to each power.
    """
    out = []
    if lag == "0":
        for i in range(pairs):
            sign = 1 if i % 2 == 0 else -1
            out.append(((a, 0), (sign * a, 0), (a, 0), (0, sign * a)))
        return out
    for i in range(pairs):
        first = 1 if (i % 4) in (0, 1) else -1
        second = 1 if (i % 4) in (0, 2) else -1
        lagged = (a, 0) if (i % 8) < 4 else (0, a)
        if lag == "+":
            # C_+ = x1 conj y0
            out.append(((first * a, 0), (a, 0), lagged, (second * a, 0)))
        else:
            # C_- = x0 conj y1
            out.append(((a, 0), (first * a, 0), (second * a, 0), lagged))
    return out


def equality_outputs(rng, beats, lanes, lag, a, conjugate):
    """Writes the equality outputs into the beats, with the pairs shuffled and turned per beat."""
    pairs = lanes // SUBSET_SPACING
    base = equality_pairs(lag, pairs, a)
    for beat in beats:
        order = list(range(pairs))
        rng.shuffle(order)
        # a common quarter turn of both polarizations leaves x conj y and the powers unchanged
        quarters = rng.randrange(4)
        out_x = []
        out_y = []
        for i in order:
            x0, x1, y0, y1 = (quarter_turn(value, quarters) for value in base[i])
            if conjugate:
                x0, x1, y0, y1 = ((v[0], -v[1]) for v in (x0, x1, y0, y1))
            out_x += [x0, x1]
            out_y += [y0, y1]
        beat["out_x"] = out_x
        beat["out_y"] = out_y


def nudge_above(rng, window, lanes, lag):
    """Moves one output sample of one beat by one LSB so that the window is degenerate by the least margin."""
    beat = window.beats[rng.randrange(len(window.beats))]
    subset = 2 * (lanes // SUBSET_SPACING)
    best = None
    for key in ("out_x", "out_y"):
        for j in range(subset):
            for part in (0, 1):
                for step in (-1, 1):
                    old = beat[key][j]
                    new = list(old)
                    new[part] += step
                    beat[key][j] = tuple(new)
                    margins = degeneracy_margins(*output_sums(window.beats, lanes), window.window_log,
                                                 EQUAL_RHO)
                    beat[key][j] = old
                    top = max(margins.values())
                    if top > 0 and (best is None or top < best[0]):
                        best = (top, key, j, tuple(new))
    if best is None:
        raise SystemExit(f"no one-LSB change puts the lag {lag} window above the limit")
    _, key, j, new = best
    beat[key][j] = new


def random_settings(rng, kind):
    mode = rng.choice([MODE_CMA, MODE_DD, MODE_AUTO, MODE_DD3])
    forced_cma = kind.startswith("degen") or kind in EQUAL_LAGS
    if forced_cma or kind.startswith("low"):
        mode = rng.choice([MODE_CMA, MODE_AUTO])
    if kind == "dd_below":
        mode = rng.choice([MODE_DD, MODE_DD3])
    if mode == MODE_CMA:
        dd = 0
    elif mode == MODE_AUTO:
        dd = 0 if forced_cma else rng.randint(0, 1)
    else:
        dd = 1
    return {
        "mode": mode,
        "dd": dd,
        "freeze": int(rng.random() < 0.25),
        "los": rng.choice([0, 16, rng.randrange(1 << THRESHOLD_WIDTH)]),
        "floor": rng.choice([0, 64, rng.randrange(1 << THRESHOLD_WIDTH)]),
        "rho": rng.choice([0, 128, rng.randrange(1 << RHO_WIDTH)]),
        "centre": rng.randint(0, 1),
    }


def place_thresholds(rng, window, kind, lanes, taps, previous, force=False):
    """Moves the window's thresholds onto the edge of its decisions."""
    settings = window.settings
    probe = window_result(window, lanes, taps, previous)
    mean_in, mean_x, mean_y = probe["means"]
    # a forced window takes the decision that its kind names
    step = 1 if force else rng.choice([-1, 0, 1, 1])
    if kind == "los":
        settings["los"] = max(0, min((1 << THRESHOLD_WIDTH) - 1, mean_in + step))
        return
    settings["los"] = min(settings["los"], mean_in) if force or rng.random() < 0.8 else settings["los"]
    if kind.startswith("low"):
        settings["floor"] = max(0, min((1 << THRESHOLD_WIDTH) - 1, min(mean_x, mean_y) + step))
        return
    if kind == "dd_below":
        # below the floor, which only CMA and AUTO heed
        settings["los"] = min(settings["los"], mean_in)
        settings["floor"] = min((1 << THRESHOLD_WIDTH) - 1, min(mean_x, mean_y) + rng.randint(1, 1000))
        return
    if kind.startswith("degen"):
        settings["los"] = min(settings["los"], mean_in)
        settings["floor"] = min(settings["floor"], mean_x, mean_y)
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
        # degenerate if and only if rho <= edge
        settings["rho"] = max(1, min(255, edge + (0 if force else rng.choice([0, 1]))))


def steps(result, settings):
    """True when the update of the window steps the taps, which lets the tap bank move a row."""
    return not (settings["freeze"] or result["los"] or result["reload"] or result["reinit"])


def build(rng, lanes, taps, count):
    kinds = ["random", "los", "low_x", "low_y", "degen_0", "degen_plus", "degen_minus"]
    windows = []
    previous = {"reinit": 0, "moved": 0}
    results = []
    pairs = lanes // SUBSET_SPACING
    assert pairs % 2 == 0, "the equality windows need an even number of pairs"
    # Degenerate runs first and now and then, so that the skip after a reinitialization shows
    runs = {0: "degen_0", 1: "degen_plus", 2: "degen_minus", 20: "degen_plus", 21: "degen_plus",
            22: "degen_minus", 23: "degen_0", 30: "degen_minus", 31: "degen_0", 32: "degen_0"}
    # A window without input that is no loss of signal, whose input power of 0 the tap bank reads as 1
    runs[5] = "silent"
    # The compare at equality and one LSB above it at each lag, and the skip after a move. A window
    # that must reach the compare follows one that neither reinitialized nor moved.
    runs.update({39: "step", 40: "equal_0", 41: "above_0", 42: "step_moved", 43: "degen_0",
                 44: "equal_plus", 45: "above_minus", 46: "step", 47: "equal_minus", 48: "above_plus",
                 49: "step_moved", 50: "degen_plus", 51: "step_moved", 52: "degen_minus", 53: "degen_0"})
    # Neighbours whose modes disagree on the floor, so that a decision taken with the next window's
    # settings shows
    runs.update({54: "dd_below", 55: "low_x", 56: "dd_below", 57: "step"})
    if pairs % 8 != 0:
        # the lag + and - patterns need groups of eight pairs
        runs.update({w: kind.split("_")[0] + "_0" for w, kind in runs.items() if kind in EQUAL_LAGS})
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
        beat_kind = {"dd_below": "low_x"}.get(kind, kind)
        if kind in EQUAL_LAGS or kind.startswith("step"):
            beat_kind = "random"
        for _ in range(1 << window_log):
            window.beats.append(random_beat(rng, lanes, taps, beat_kind, turn))
        if w == 3:
            # The largest difference sum and power sums of the widest window
            extreme = rng.choice([-(1 << 15), (1 << 15) - 1])
            for beat in window.beats:
                beat["delta"] = extreme
                beat["error_x"] = [(-128, -128)] * len(beat["error_x"])
                beat["x"] = [(-128, -128)] * len(beat["x"])
                beat["y"] = [(-128, -128)] * len(beat["y"])
        settings = window.settings
        if kind in EQUAL_LAGS:
            lag = EQUAL_LAGS[kind]
            # Conjugated, the negative part of c turns positive, and then no change of one LSB gets above
            above = kind.startswith("above")
            equality_outputs(rng, window.beats, lanes, lag, rng.randint(12, 31),
                             conjugate=not above and rng.random() < 0.5)
            settings["rho"] = EQUAL_RHO
            margins = degeneracy_margins(*output_sums(window.beats, lanes), window_log, EQUAL_RHO)
            assert margins[lag] == 0 and all(margins[other] < 0 for other in margins if other != lag), margins
            if above:
                nudge_above(rng, window, lanes, lag)
            probe = window_result(window, lanes, taps, previous)
            settings["los"] = min(settings["los"], probe["means"][0])
            settings["floor"] = min(settings["floor"], probe["means"][1], probe["means"][2])
        elif kind.startswith("step"):
            # no LOS, no reload and no degeneracy test, to have the update step
            settings.update({"los": 0, "floor": 0, "rho": 0, "centre": 1})
        elif kind != "random" or rng.random() < 0.5:
            place_thresholds(rng, window, kind, lanes, taps, previous, force=w in runs)
        result = window_result(window, lanes, taps, previous)
        if kind in EQUAL_LAGS:
            assert result["tested"] and result["reinit"] == int(kind.startswith("above")), (w, kind, result)
        if w in runs and kind.startswith("degen") and runs.get(w - 1) == "step_moved":
            assert result["skipped_move"], (w, kind)
        # A move follows only a window whose update steps with centring on, and not one before a window that
        # must reach the compare
        next_kind = runs.get(w + 1, "")
        if kind == "step_moved":
            window.moved = 1
        elif (w not in runs and settings["centre"] and steps(result, settings) and
              next_kind not in EQUAL_LAGS and rng.random() < 0.4):
            window.moved = 1
        result["edge"] = kind.split("_")[0] if kind in EQUAL_LAGS else ""
        previous = {"reinit": result["reinit"], "moved": window.moved}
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

    counts = {"los": 0, "reload": 0, "reinit": 0, "frozen": 0, "skipped": 0, "skipped_move": 0, "moved": 0,
              "equal": 0, "above": 0}
    with open(out / "windows.hex", "w") as f:
        for window, result in zip(windows, results):
            settings = window.settings
            grad = [tuple(value) for row in result["grad"] for value in row]
            f.write(" ".join([
                hex_word(window.window_log, 4),
                hex_word(settings["dd"], 1),
                hex_word(settings["mode"], 2),
                hex_word(settings["freeze"], 1),
                hex_word(settings["los"], THRESHOLD_WIDTH),
                hex_word(settings["floor"], THRESHOLD_WIDTH),
                hex_word(settings["rho"], RHO_WIDTH),
                hex_word(settings["centre"], 1),
                hex_word(window.moved, 1),
                hex_word(result["los"], 1),
                hex_word(result["reload"], 1),
                hex_word(result["reinit"], 1),
                hex_word(result["dtheta"], ANGLE_WIDTH),
                hex_word(result["error_power"], POWER_WIDTH),
                hex_word(result["input_power"], INPUT_POWER_WIDTH),
                hex_word(result["omega"], ANGLE_WIDTH),
                hex_word(pack_complex(grad, GRAD_WIDTH), 2 * GRAD_WIDTH * len(grad)),
            ]) + "\n")
            counts["los"] += result["los"]
            counts["reload"] += result["reload"]
            counts["reinit"] += result["reinit"]
            counts["frozen"] += settings["freeze"]
            counts["skipped"] += result["skipped"]
            counts["skipped_move"] += result["skipped_move"]
            counts["moved"] += window.moved
            if result["edge"]:
                counts[result["edge"]] += 1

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
          f"{counts['reinit']} reinitializations, {counts['skipped']} skipped after one "
          f"({counts['skipped_move']} after a move), {counts['moved']} moves, {counts['frozen']} frozen, "
          f"{counts['equal']} at exact equality, {counts['above']} just above it")


if __name__ == "__main__":
    main()
