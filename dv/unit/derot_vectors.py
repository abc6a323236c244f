#!/usr/bin/env python3
"""Writes stimulus and expected beats for tb_cpr_derot from the final derotation and slicing arithmetic."""
import argparse
import math
import pathlib
import random

SYMBOL_WIDTH = 10
THETA_WIDTH = 14
SAMPLE_WIDTH = 8
HARD_WIDTH = 4
TRIG_AMPLITUDE = 2047
QUARTER = 256
SOFT_LIMIT = 127
LANE_WIDTH = 6
THRESHOLD_WIDTH = 7

# MODE.MOD, MODE.DIFF and QAM.SLICE after reset
SETTINGS_RESET = {"mod_16qam": 0, "differential": 0, "slice_threshold": 30}

COS_TABLE = [math.floor(TRIG_AMPLITUDE * math.cos(2.0 * math.pi * r / (4 * QUARTER)) + 0.5)
             for r in range(QUARTER + 1)]


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift if shift > 0 else value


def sat_symmetric(value):
    return max(-SOFT_LIMIT, min(SOFT_LIMIT, value))


def sincos(index):
    quadrant, offset = index >> 8, index & 0xFF
    near, far = COS_TABLE[offset], COS_TABLE[QUARTER - offset]
    return [(near, far), (-far, near), (-near, -far), (far, -near)][quadrant]


def rotate(value, quadrant):
    re, im = value
    return [(re, im), (im, -re), (-re, -im), (-im, re)][quadrant]


def derotate(symbol, theta, quadrant):
    """Soft output of one symbol: sat(rnd(x' e^-j theta, 12)) times (-j)^q."""
    a, b = symbol
    c, s = sincos(rnd(theta, 4) % 1024)
    y = (sat_symmetric(rnd(a * c + b * s, 12)), sat_symmetric(rnd(b * c - a * s, 12)))
    return rotate(y, quadrant)


def quadrant(soft):
    """0 to 3 for the sign pairs (+, +), (-, +), (-, -), (+, -)."""
    re_negative, im_negative = int(soft[0] < 0), int(soft[1] < 0)
    return (im_negative << 1) | (re_negative ^ im_negative)


def hard(soft, previous, settings):
    """Hard decision of one symbol, given the quadrant of the symbol before it."""
    bits = (int(soft[1] < 0) << 1) | int(soft[0] < 0)
    if settings["mod_16qam"]:
        bits |= int(abs(soft[0]) > settings["slice_threshold"]) << 2
        bits |= int(abs(soft[1]) > settings["slice_threshold"]) << 3
    if settings["differential"]:
        difference = (quadrant(soft) - previous) % 4
        gray = ((difference >> 1) << 1) | ((difference >> 1) ^ (difference & 1))
        bits = (bits & 0b1100) | gray
    return bits


def pack(values, width):
    """Packed array with element 0 in the least significant position."""
    word = 0
    for k, v in enumerate(values):
        word |= (v & ((1 << width) - 1)) << (k * width)
    return word


def pack_complex(values, width):
    return pack([((re & ((1 << width) - 1)) << width) | (im & ((1 << width) - 1)) for re, im in values],
                2 * width)


def hex_word(value, bits):
    return f"{value:0{(bits + 3) // 4}x}"


# Stimulus

SYMBOL_MIN = -(1 << (SYMBOL_WIDTH - 1))
SYMBOL_MAX = (1 << (SYMBOL_WIDTH - 1)) - 1

# Components whose product with cos 0 lands on either side of the 127 limit after rounding
EDGE_COMPONENTS = [0, 1, -1, 253, 254, 255, 256, 257, -253, -254, -255, -256, -257, 362, -362,
                   SYMBOL_MIN, SYMBOL_MAX]

# Theta on the rounding step, at each table quadrant and at the wrap of the turn
EDGE_THETAS = [0, 7, 8, 9, 15, 16, 4087, 4088, 4095, 4096, 8183, 8184, 8192, 12280, 12287, 12288,
               16375, 16376, 16383, 2048, 6144, 10240, 14336]


def random_symbol(rng):
    kind = rng.random()
    if kind < 0.5:
        radius = rng.uniform(0, 362)
        angle = rng.uniform(0, 2 * math.pi)
        return (round(radius * math.cos(angle)), round(radius * math.sin(angle)))
    if kind < 0.75:
        return (rng.randint(SYMBOL_MIN, SYMBOL_MAX), rng.randint(SYMBOL_MIN, SYMBOL_MAX))
    return (rng.choice(EDGE_COMPONENTS), rng.choice(EDGE_COMPONENTS))


def random_theta(rng):
    if rng.random() < 0.25:
        return rng.choice(EDGE_THETAS)
    return rng.randrange(1 << THETA_WIDTH)


# Soft values that a component gives at theta 0, where c = 2047 and s = 0
def soft_components():
    table = {}
    for a in range(SYMBOL_MIN, SYMBOL_MAX + 1):
        table.setdefault(sat_symmetric(rnd(a * TRIG_AMPLITUDE, 12)), []).append(a)
    return table


SOFT_COMPONENTS = soft_components()

# Switch lanes that must be covered, and thresholds at the edges of the field
SWITCH_LANES = [0, 1, 30, 47]
EDGE_THRESHOLDS = [0, 1, 30, 62, 63, 64, 126, 127]
QUARTER_THETAS = [0, 4096, 8192, 12288]


def component_near(rng, thresholds):
    """A component whose soft value lies on, just below or just above one of the thresholds."""
    kind = rng.random()
    if kind < 0.8:
        level = rng.choice(thresholds) + rng.choice([-1, 0, 1])
    elif kind < 0.9:
        level = rng.choice([0, SOFT_LIMIT])
    else:
        level = rng.randint(0, SOFT_LIMIT)
    level = max(0, min(SOFT_LIMIT, level))
    if rng.random() < 0.5:
        level = -level
    return rng.choice(SOFT_COMPONENTS[level])


def random_settings(rng):
    threshold = rng.choice(EDGE_THRESHOLDS) if rng.random() < 0.5 else rng.randrange(1 << THRESHOLD_WIDTH)
    return {"mod_16qam": rng.randint(0, 1), "differential": rng.randint(0, 1), "slice_threshold": threshold}


def switch_schedule(rng, lanes, beats):
    """Switch lane and settings per beat, or None. Switches stay at least 4 beats apart."""
    schedule = [None] * beats
    forced = [lane for lane in SWITCH_LANES if lane < lanes] + [lanes // 2, lanes - 1]
    # Every pair of modes in turn at the listed lanes, then random switches
    combos = [(m, d) for m in (0, 1) for d in (0, 1)]
    m = 3
    step = 0
    while m < beats:
        if step < 3 * len(forced) * len(combos):
            lane = forced[step % len(forced)]
            mod_16qam, differential = combos[(step // len(forced)) % len(combos)]
            settings = random_settings(rng)
            settings.update(mod_16qam=mod_16qam, differential=differential)
        else:
            lane = rng.choice(forced) if rng.random() < 0.5 else rng.randrange(lanes)
            settings = random_settings(rng)
        schedule[m] = (lane, settings)
        step += 1
        m += rng.randint(4, 12)
    return schedule


def random_beat(rng, lanes, corner, thresholds):
    beat = {
        "est_switch": int(rng.random() < 0.05),
        "slip": rng.randint(0, 1),
        "pilot_error_y": rng.randint(0, 1),
        "pilot_error_x": rng.randint(0, 1),
        "pilot_mask": rng.getrandbits(lanes),
        "frame_start": rng.getrandbits(lanes),
        "quadrant_x": [rng.randrange(4) for _ in range(lanes)],
        "quadrant_y": [rng.randrange(4) for _ in range(lanes)],
    }
    if thresholds is not None:
        # Quarter-turn thetas keep the soft values exact, so they can be placed around the thresholds
        beat["theta"] = [rng.choice(QUARTER_THETAS) for _ in range(lanes)]
        beat["x"] = [(component_near(rng, thresholds), component_near(rng, thresholds)) for _ in range(lanes)]
        beat["y"] = [(component_near(rng, thresholds), component_near(rng, thresholds)) for _ in range(lanes)]
    elif corner:
        # One theta for the beat, every edge component on both axes, every quadrant
        theta = rng.choice(EDGE_THETAS)
        beat["theta"] = [theta] * lanes
        beat["x"] = [(rng.choice(EDGE_COMPONENTS), rng.choice(EDGE_COMPONENTS)) for _ in range(lanes)]
        beat["y"] = [(rng.choice(EDGE_COMPONENTS), rng.choice(EDGE_COMPONENTS)) for _ in range(lanes)]
        beat["quadrant_x"] = [k % 4 for k in range(lanes)]
        beat["quadrant_y"] = [(k // 4) % 4 for k in range(lanes)]
    else:
        beat["theta"] = [random_theta(rng) for _ in range(lanes)]
        beat["x"] = [random_symbol(rng) for _ in range(lanes)]
        beat["y"] = [random_symbol(rng) for _ in range(lanes)]
    return beat


class Slicer:
    """Symbol settings in use and the last quadrant of each polarization, in accepted order."""

    def __init__(self):
        self.settings = dict(SETTINGS_RESET)
        self.previous = {"x": 0, "y": 0}

    def beat(self, soft, polarization, switch, restart=0):
        bits = []
        if restart:
            # A restarted beat decodes lane 0 against quadrant 0
            self.previous[polarization] = 0
        for k, value in enumerate(soft):
            settings = switch[1] if switch is not None and k >= switch[0] else self.settings
            bits.append(hard(value, self.previous[polarization], settings))
            self.previous[polarization] = quadrant(value)
        return bits


def expected_line(beat, lanes, slicer):
    soft_x = [derotate(beat["x"][k], beat["theta"][k], beat["quadrant_x"][k]) for k in range(lanes)]
    soft_y = [derotate(beat["y"][k], beat["theta"][k], beat["quadrant_y"][k]) for k in range(lanes)]
    hard_x = slicer.beat(soft_x, "x", beat["switch"], beat["restart"])
    hard_y = slicer.beat(soft_y, "y", beat["switch"], beat["restart"])
    if beat["switch"] is not None:
        slicer.settings = dict(beat["switch"][1])
    fields = [
        (beat["slip"], 1),
        (beat["pilot_error_y"], 1),
        (beat["pilot_error_x"], 1),
        (beat["pilot_mask"], lanes),
        (beat["frame_start"], lanes),
        (pack(hard_y, HARD_WIDTH), HARD_WIDTH * lanes),
        (pack(hard_x, HARD_WIDTH), HARD_WIDTH * lanes),
        (pack_complex(soft_y, SAMPLE_WIDTH), 2 * SAMPLE_WIDTH * lanes),
        (pack_complex(soft_x, SAMPLE_WIDTH), 2 * SAMPLE_WIDTH * lanes),
    ]
    word, bits = 0, 0
    for value, width in fields:
        word = (word << width) | value
        bits += width
    return hex_word(word, bits)


def stimulus_line(beat, lanes):
    flags = (beat["restart"] << 4) | (beat["est_switch"] << 3) | (beat["slip"] << 2) | \
        (beat["pilot_error_y"] << 1) | beat["pilot_error_x"]
    # Switch word of sym_switch, lane, MOD, DIFF and SLICE, from the most significant bit down
    switch_word = 0
    if beat["switch"] is not None:
        lane, settings = beat["switch"]
        switch_word = (1 << (LANE_WIDTH + 2 + THRESHOLD_WIDTH)) | (lane << (2 + THRESHOLD_WIDTH)) | \
            (settings["mod_16qam"] << (1 + THRESHOLD_WIDTH)) | (settings["differential"] << THRESHOLD_WIDTH) | \
            settings["slice_threshold"]
    words = [
        hex_word(switch_word, 1 + LANE_WIDTH + 2 + THRESHOLD_WIDTH),
        hex_word(flags, 5),
        hex_word(beat["pilot_mask"], lanes),
        hex_word(beat["frame_start"], lanes),
        hex_word(pack(beat["quadrant_y"], 2), 2 * lanes),
        hex_word(pack(beat["quadrant_x"], 2), 2 * lanes),
        hex_word(pack(beat["theta"], THETA_WIDTH), THETA_WIDTH * lanes),
        hex_word(pack_complex(beat["y"], SYMBOL_WIDTH), 2 * SYMBOL_WIDTH * lanes),
        hex_word(pack_complex(beat["x"], SYMBOL_WIDTH), 2 * SYMBOL_WIDTH * lanes),
    ]
    return " ".join(words)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="folder for stimulus.hex and expected.hex")
    parser.add_argument("--lanes", type=int, default=48)
    parser.add_argument("--beats", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    schedule = switch_schedule(rng, args.lanes, args.beats)
    beats = []
    in_use = [SETTINGS_RESET["slice_threshold"]]
    for m in range(args.beats):
        switch = schedule[m]
        if switch is not None:
            in_use = [in_use[-1], switch[1]["slice_threshold"]]
        # Every third beat places its soft values around the thresholds in force
        thresholds = in_use if m % 3 == 1 else None
        beat = random_beat(rng, args.lanes, corner=(m % 8 == 0), thresholds=thresholds)
        beat["switch"] = switch
        # Restarts on the first beat, on some switching beats and now and then
        beat["restart"] = int(m == 0 or (switch is not None and rng.random() < 0.3) or rng.random() < 0.05)
        beats.append(beat)
    slicer = Slicer()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "stimulus.hex").write_text("".join(stimulus_line(b, args.lanes) + "\n" for b in beats))
    (out / "expected.hex").write_text("".join(expected_line(b, args.lanes, slicer) + "\n" for b in beats))


if __name__ == "__main__":
    main()
