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


def hard(soft):
    return (int(soft[1] < 0) << 1) | int(soft[0] < 0)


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


def random_beat(rng, lanes, corner):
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
    if corner:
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


def expected_line(beat, lanes):
    soft_x = [derotate(beat["x"][k], beat["theta"][k], beat["quadrant_x"][k]) for k in range(lanes)]
    soft_y = [derotate(beat["y"][k], beat["theta"][k], beat["quadrant_y"][k]) for k in range(lanes)]
    fields = [
        (beat["slip"], 1),
        (beat["pilot_error_y"], 1),
        (beat["pilot_error_x"], 1),
        (beat["pilot_mask"], lanes),
        (beat["frame_start"], lanes),
        (pack([hard(v) for v in soft_y], HARD_WIDTH), HARD_WIDTH * lanes),
        (pack([hard(v) for v in soft_x], HARD_WIDTH), HARD_WIDTH * lanes),
        (pack_complex(soft_y, SAMPLE_WIDTH), 2 * SAMPLE_WIDTH * lanes),
        (pack_complex(soft_x, SAMPLE_WIDTH), 2 * SAMPLE_WIDTH * lanes),
    ]
    word, bits = 0, 0
    for value, width in fields:
        word = (word << width) | value
        bits += width
    return hex_word(word, bits)


def stimulus_line(beat, lanes):
    flags = (beat["est_switch"] << 3) | (beat["slip"] << 2) | (beat["pilot_error_y"] << 1) | \
        beat["pilot_error_x"]
    words = [
        hex_word(flags, 4),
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
    beats = [random_beat(rng, args.lanes, corner=(m % 8 == 0)) for m in range(args.beats)]
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "stimulus.hex").write_text("".join(stimulus_line(b, args.lanes) + "\n" for b in beats))
    (out / "expected.hex").write_text("".join(expected_line(b, args.lanes) + "\n" for b in beats))


if __name__ == "__main__":
    main()
