#!/usr/bin/env python3
"""Writes input windows, tap sets and expected full-precision outputs for tb_cpr_eq_fir."""
import argparse
import os
import pathlib
import random

SAMPLE_WIDTH = 8
TAP_WIDTH = 12
FULL_WIDTH = 25
FILTERS = 4  # XX, XY, YX, YY
UNITY = 1 << 10


def pack(values, width):
    """Packs signed values into one integer, element 0 in the least significant position."""
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def pack_complex(values, width):
    """Packs (re, im) pairs as {re, im} fields of 2 width bits."""
    return pack([(re << width) | (im & ((1 << width) - 1)) for re, im in values], 2 * width)


def hex_digits(bits):
    return (bits + 3) // 4


class Stream:
    """Samples by sample number of one polarization, zero before the start and after each restart."""

    def __init__(self):
        self.samples = {}
        self.origin = 0

    def value(self, index):
        if index < self.origin:
            return (0, 0)
        return self.samples[index]


def draw_sample(rng, kind):
    if kind == "full":
        return (rng.randint(-128, 127), rng.randint(-128, 127))
    if kind == "edge":
        return (rng.choice([-128, 127, -127, 0, -1, 1]), rng.choice([-128, 127, -127, 0, -1, 1]))
    if kind == "small":
        return (rng.randint(-8, 8), rng.randint(-8, 8))
    return (0, 0)


def draw_taps(rng, kind, taps, previous):
    centre = (taps - 1) // 2
    if kind == "hold" and previous is not None:
        return previous
    if kind == "spike":
        result = [[(0, 0)] * taps for _ in range(FILTERS)]
        result[0][centre] = (UNITY, 0)
        result[3][centre] = (UNITY, 0)
        return result
    if kind == "single":
        result = [[(0, 0)] * taps for _ in range(FILTERS)]
        filter_index = rng.randrange(FILTERS)
        result[filter_index][rng.randrange(taps)] = (rng.randint(-2048, 2047), rng.randint(-2048, 2047))
        return result
    if kind == "edge":
        levels = [-2048, 2047, -2047, 0]
        return [[(rng.choice(levels), rng.choice(levels)) for _ in range(taps)] for _ in range(FILTERS)]
    if kind == "worst":
        # All products at full magnitude with one sign, to test the width of the sums
        sign = rng.choice([1, -1])
        return [[(-2048, -2048 if sign > 0 else 2047) for _ in range(taps)] for _ in range(FILTERS)]
    return [[(rng.randint(-2048, 2047), rng.randint(-2048, 2047)) for _ in range(taps)]
            for _ in range(FILTERS)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="folder for stimulus.hex and expected.hex")
    default_lanes = 12 if os.environ.get("CPR_EQ_BUILD") == "layout" else 48
    parser.add_argument("--lanes", type=int, default=default_lanes)
    parser.add_argument("--taps", type=int, default=11)
    parser.add_argument("--beats", type=int, default=0, help="0 picks a count for the build")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    lanes = args.lanes
    taps = args.taps
    beats = args.beats or (300 if lanes > 12 else 800)
    history = taps - 2
    window = 2 * lanes + history
    rng = random.Random(args.seed)

    x_stream = Stream()
    y_stream = Stream()
    previous_taps = None
    stimulus_lines = []
    expected_lines = []

    for m in range(beats):
        base = 2 * lanes * m
        # A restart now and then clears the history, as a reset does
        if m > 0 and rng.random() < 0.03:
            x_stream.origin = base
            y_stream.origin = base

        sample_kind = rng.choice(["full", "full", "full", "edge", "small", "zero"])
        if rng.random() < 0.05:
            sample_kind = "edge"
        worst = rng.random() < 0.04
        for s in range(2 * lanes):
            if worst:
                x_stream.samples[base + s] = (-128, 127 if m % 2 else -128)
                y_stream.samples[base + s] = (-128, 127 if m % 2 else -128)
            else:
                x_stream.samples[base + s] = draw_sample(rng, sample_kind)
                y_stream.samples[base + s] = draw_sample(rng, sample_kind)

        tap_kind = rng.choice(["random", "random", "random", "hold", "spike", "single", "edge"])
        if worst:
            tap_kind = "worst"
        tap_set = draw_taps(rng, tap_kind, taps, previous_taps)
        previous_taps = tap_set

        # Window as ingress registers it, element i = sample i - (N - 2) of the beat
        x_window = [x_stream.value(base + i - history) for i in range(window)]
        y_window = [y_stream.value(base + i - history) for i in range(window)]

        # Y_X(m, n) and Y_Y(m, n) by sample number
        out_x = []
        out_y = []
        for n in range(lanes):
            total = {0: [0, 0], 1: [0, 0]}
            for target in (0, 1):
                for k in range(taps):
                    index = base + 2 * n + 1 - k
                    for source, stream in ((0, x_stream), (1, y_stream)):
                        tr, ti = tap_set[2 * target + source][k]
                        sr, si = stream.value(index)
                        total[target][0] += tr * sr - ti * si
                        total[target][1] += tr * si + ti * sr
            for target in (0, 1):
                for part in total[target]:
                    assert -(1 << (FULL_WIDTH - 1)) <= part < (1 << (FULL_WIDTH - 1))
            out_x.append(tuple(total[0]))
            out_y.append(tuple(total[1]))

        tap_word = pack_complex([tap_set[f][k] for f in range(FILTERS) for k in range(taps)], TAP_WIDTH)
        stimulus_lines.append("%0*x %0*x %0*x" % (
            hex_digits(FILTERS * taps * 2 * TAP_WIDTH), tap_word,
            hex_digits(window * 2 * SAMPLE_WIDTH), pack_complex(y_window, SAMPLE_WIDTH),
            hex_digits(window * 2 * SAMPLE_WIDTH), pack_complex(x_window, SAMPLE_WIDTH)))
        expected_lines.append("%0*x %0*x" % (
            hex_digits(lanes * 2 * FULL_WIDTH), pack_complex(out_y, FULL_WIDTH),
            hex_digits(lanes * 2 * FULL_WIDTH), pack_complex(out_x, FULL_WIDTH)))

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "stimulus.hex").write_text("\n".join(stimulus_lines) + "\n")
    (out / "expected.hex").write_text("\n".join(expected_lines) + "\n")


if __name__ == "__main__":
    main()
