#!/usr/bin/env python3
"""Stimulus and expected values for the cpr_freq and cpr_modrem unit testbenches."""
import argparse
import bisect
import math
import pathlib
import random

LATENCY = 3
PHASE_BITS = 24
DELTA_BITS = 22
SAMPLE_BITS = 8
SYMBOL_BITS = 10
SQUARE_BITS = 13
TERM_BITS = 12
MAX_SYMBOL = 362
U_SHIFT_RESET = 8


# Arithmetic of the design document
def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift if shift > 0 else value


def sat(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


COS_TABLE = [math.floor(2047 * math.cos(2 * math.pi * r / 1024) + 0.5) for r in range(257)]


def sincos(index):
    quadrant, offset = index >> 8, index & 0xFF
    near, far = COS_TABLE[offset], COS_TABLE[256 - offset]
    return [(near, far), (-far, near), (-near, -far), (far, -near)][quadrant]


def derotate(symbol, index):
    c, s = sincos(index)
    re, im = symbol
    return rnd(re * c + im * s, 10), rnd(im * c - re * s, 10)


def fourth_power(symbol):
    a, b = symbol
    t = (rnd(a * a - b * b, 6), rnd(2 * a * b, 6))
    limit = 1 << (SQUARE_BITS - 1)
    assert all(-limit <= part < limit for part in t), "rounded square leaves 13 bits"
    return t[0] * t[0] - t[1] * t[1], 2 * t[0] * t[1]


def joint_term(x, y, shift):
    vx, vy = fourth_power(x), fourth_power(y)
    return tuple(sat(rnd(-(vx[part] + vy[part]), shift), TERM_BITS) for part in range(2))


class FreqModel:
    def __init__(self, lanes):
        self.lanes = lanes
        self.reset()

    def reset(self):
        self.phase = 0
        self.delta = 0

    def beat(self, switch, delta, xs, ys):
        if switch:
            self.delta = delta
        out_x, out_y = [], []
        for lane in range(self.lanes):
            p = (self.phase + lane * self.delta) % (1 << PHASE_BITS)
            index = rnd(p, 14) % 1024
            out_x.append(derotate(xs[lane], index))
            out_y.append(derotate(ys[lane], index))
        self.phase = (self.phase + self.lanes * self.delta) % (1 << PHASE_BITS)
        return out_x, out_y


class ModremModel:
    def __init__(self, lanes):
        self.lanes = lanes
        self.reset()

    def reset(self):
        self.shift = U_SHIFT_RESET

    def beat(self, switch, shift, xs, ys):
        if switch:
            self.shift = shift
        return [joint_term(xs[lane], ys[lane], self.shift) for lane in range(self.lanes)]


# Formatting, lane 0 in the least significant position and the real part above the imaginary one
def pack(values, width):
    word = 0
    for lane, (re, im) in enumerate(values):
        cell = ((re & ((1 << width) - 1)) << width) | (im & ((1 << width) - 1))
        word |= cell << (2 * width * lane)
    digits = (2 * width * len(values) + 3) // 4
    return f"{word:0{digits}x}"


class Stream:
    """Cycles of stimulus, and the beats that leave the unit, in order."""

    def __init__(self, model, setting_bits, symbol_bits):
        self.model = model
        self.setting_bits = setting_bits
        self.symbol_bits = symbol_bits
        self.lines = []
        self.expected = []
        self.in_flight = []

    def cycle(self, reset=0, advance=1, valid=0, switch=0, setting=0, xs=None, ys=None):
        lanes = self.model.lanes
        xs = xs or [(0, 0)] * lanes
        ys = ys or [(0, 0)] * lanes
        if reset:
            self.in_flight.clear()
            self.model.reset()
        elif advance:
            for entry in self.in_flight:
                entry[0] += 1
            while self.in_flight and self.in_flight[0][0] == LATENCY:
                self.expected.append(self.in_flight.pop(0)[1])
            if valid:
                self.in_flight.append([0, self.model.beat(switch, setting, xs, ys)])
        setting_word = setting & ((1 << self.setting_bits) - 1)
        self.lines.append(f"{reset:x} {advance:x} {valid:x} {switch:x} {setting_word:x} "
                          f"{pack(xs, self.symbol_bits)} {pack(ys, self.symbol_bits)}")

    def flush(self):
        for _ in range(LATENCY + 2):
            self.cycle()
        assert not self.in_flight


def random_samples(rng, lanes, kind):
    low, high = -(1 << (SAMPLE_BITS - 1)), (1 << (SAMPLE_BITS - 1)) - 1
    if kind == "extreme":
        return [(rng.choice((low, high)), rng.choice((low, high))) for _ in range(lanes)]
    if kind == "corner":
        return [(low, low)] * lanes
    return [(rng.randint(low, high), rng.randint(low, high)) for _ in range(lanes)]


def random_symbols(rng, lanes, kind):
    if kind == "extreme":
        picks = (-MAX_SYMBOL, -MAX_SYMBOL + 1, -1, 0, 1, MAX_SYMBOL - 1, MAX_SYMBOL)
        return [(rng.choice(picks), rng.choice(picks)) for _ in range(lanes)]
    if kind == "circle":
        out = []
        for _ in range(lanes):
            radius = MAX_SYMBOL * math.sqrt(rng.random())
            angle = 2 * math.pi * rng.random()
            out.append((round(radius * math.cos(angle)), round(radius * math.sin(angle))))
        return out
    if kind == "qpsk":
        out = []
        for _ in range(lanes):
            amplitude = rng.randint(0, 256)
            angle = math.pi / 4 + math.pi / 2 * rng.randrange(4) + rng.gauss(0, 0.1)
            out.append((round(amplitude * math.cos(angle)), round(amplitude * math.sin(angle))))
        return out
    return [(rng.randint(-MAX_SYMBOL, MAX_SYMBOL), rng.randint(-MAX_SYMBOL, MAX_SYMBOL))
            for _ in range(lanes)]


def fourth_power_table():
    """Every symbol of the box, by the real and by the imaginary part of its fourth power."""
    parts = ({}, {})
    for a in range(-MAX_SYMBOL, MAX_SYMBOL + 1):
        for b in range(-MAX_SYMBOL, MAX_SYMBOL + 1):
            power = fourth_power((a, b))
            for part in range(2):
                parts[part].setdefault(power[part], (a, b))
    return [(part, sorted(part)) for part in parts]


def boundary_symbols(rng, lanes, shift, table):
    """Symbol pairs whose joint term lands on the saturation and rounding edges of the shift."""
    xs, ys = [], []
    half = (1 << shift) >> 1
    for lane in range(lanes):
        part = lane % 2
        edge = (2047, 2048, -2048, -2049)[(lane // 2) % 4]
        target = edge * (1 << shift) - half - (lane // 8) % 2
        symbols, values = table[part]
        low = bisect.bisect_left(values, -2 * abs(target) - 3)
        high = max(bisect.bisect_right(values, 2 * abs(target) + 3), low + 1)
        # an odd imaginary part cannot be reached, so the nearest neighbour stands in
        pair = None
        for joint in (target, target - 1, target + 1, target - 2, target + 2):
            for _ in range(3000):
                value = values[rng.randrange(low, high)]
                if -joint - value in symbols:
                    pair = symbols[value], symbols[-joint - value]
                    break
            if pair:
                break
        if pair is None:
            # beyond the reach of two symbols of the box at large shifts
            pair = random_symbols(rng, 2, "extreme")
        xs.append(pair[0])
        ys.append(pair[1])
    return xs, ys


def run_segments(stream, rng, settings, beats, draw, kinds, setting_bits):
    """Applies each setting at a tagged beat and runs a few beats with bubbles and stalls."""
    lanes = stream.model.lanes
    junk_range = 1 << setting_bits
    for setting in settings:
        pending = True
        for _ in range(rng.choice(beats)):
            roll = rng.random()
            if roll < 0.15:
                # stall, with junk that must not be taken
                stream.cycle(advance=0, valid=rng.randint(0, 1), switch=rng.randint(0, 1),
                             setting=rng.randrange(junk_range), xs=draw(rng, lanes, "uniform"),
                             ys=draw(rng, lanes, "uniform"))
                continue
            if roll < 0.25:
                stream.cycle(valid=0, setting=rng.randrange(junk_range),
                             xs=draw(rng, lanes, "uniform"), ys=draw(rng, lanes, "uniform"))
                continue
            switch = 1 if pending else 0
            pending = False
            kind = rng.choice(kinds)
            stream.cycle(valid=1, switch=switch,
                         setting=setting if switch else rng.randrange(junk_range),
                         xs=draw(rng, lanes, kind), ys=draw(rng, lanes, kind))
        if pending:
            stream.cycle(valid=1, switch=1, setting=setting, xs=draw(rng, lanes, "uniform"),
                         ys=draw(rng, lanes, "uniform"))


def freq_stream(rng, lanes):
    stream = Stream(FreqModel(lanes), DELTA_BITS, SAMPLE_BITS)
    kinds = ("uniform", "uniform", "extreme", "corner")
    top = (1 << (DELTA_BITS - 1)) - 1
    fixed = [1, -1, top, -top - 1, 8192, 8191, -8192, 0x12345, -0x0ABCD, 0]
    # reset offset first, so the accumulator must hold at zero
    for _ in range(4):
        stream.cycle(valid=1, xs=random_samples(rng, lanes, "uniform"),
                     ys=random_samples(rng, lanes, "uniform"))
    run_segments(stream, rng, fixed, (1, 2, 6, 20), random_samples, kinds, DELTA_BITS)
    run_segments(stream, rng, [rng.randint(-top - 1, top) for _ in range(30)], (1, 3, 8),
                 random_samples, kinds, DELTA_BITS)
    stream.cycle(advance=1)
    stream.cycle(reset=1, advance=0)
    for _ in range(3):
        stream.cycle(valid=1, xs=random_samples(rng, lanes, "uniform"),
                     ys=random_samples(rng, lanes, "uniform"))
    run_segments(stream, rng, [rng.randint(-top - 1, top) for _ in range(20)], (1, 4, 10),
                 random_samples, kinds, DELTA_BITS)
    stream.flush()
    return stream, SYMBOL_BITS


def modrem_stream(rng, lanes):
    stream = Stream(ModremModel(lanes), 4, SYMBOL_BITS)
    kinds = ("uniform", "circle", "qpsk", "extreme")
    for _ in range(4):
        stream.cycle(valid=1, xs=random_symbols(rng, lanes, "uniform"),
                     ys=random_symbols(rng, lanes, "uniform"))
    shifts = list(range(16))
    rng.shuffle(shifts)
    run_segments(stream, rng, shifts, (1, 2, 5, 12), random_symbols, kinds, 4)
    run_segments(stream, rng, [rng.randrange(16) for _ in range(30)], (1, 3, 8),
                 random_symbols, kinds, 4)
    stream.cycle(advance=1)
    stream.cycle(reset=1, advance=0)
    for _ in range(3):
        stream.cycle(valid=1, xs=random_symbols(rng, lanes, "extreme"),
                     ys=random_symbols(rng, lanes, "extreme"))
    run_segments(stream, rng, list(range(16)), (1, 4), random_symbols, kinds, 4)
    table = fourth_power_table()
    for shift in range(16):
        for number in range(2):
            xs, ys = boundary_symbols(rng, lanes, shift, table)
            stream.cycle(valid=1, switch=int(number == 0), setting=shift, xs=xs, ys=ys)
    stream.flush()
    return stream, TERM_BITS


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit", choices=("freq", "modrem"))
    parser.add_argument("outdir", type=pathlib.Path)
    parser.add_argument("--lanes", type=int, default=48)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    build = freq_stream if args.unit == "freq" else modrem_stream
    stream, out_bits = build(rng, args.lanes)
    args.outdir.mkdir(parents=True, exist_ok=True)
    (args.outdir / f"{args.unit}_stimulus.txt").write_text("\n".join(stream.lines) + "\n")
    if args.unit == "freq":
        lines = [f"{pack(x, out_bits)} {pack(y, out_bits)}" for x, y in stream.expected]
    else:
        lines = [pack(terms, out_bits) for terms in stream.expected]
    (args.outdir / f"{args.unit}_expected.txt").write_text("\n".join(lines) + "\n")
    print(f"{args.unit}: {len(stream.lines)} cycles, {len(stream.expected)} beats checked")


if __name__ == "__main__":
    main()
