#!/usr/bin/env python3
"""Stimulus and expected values for the cpr_modrem unit testbench, from the design document."""
import argparse
import bisect
import dataclasses
import math
import pathlib
import random

LATENCY = 3
SYMBOL_BITS = 10
SQUARE_BITS = 13
TERM_BITS = 12
RING_BITS = 17
MAX_SYMBOL = 362
LANE_BITS = 6

# 16QAM levels of 15 and 45 input LSBs, in the half-LSB units of a derotated symbol
QAM_LEVELS = (30, 90)


@dataclasses.dataclass(frozen=True)
class Settings:
    """The settings the unit reads: the estimator U shift and the symbol settings."""
    u_shift: int = 8
    mod_16qam: int = 0
    ring_inner: int = 5400
    ring_outer: int = 12600
    outer_shift: int = 6

    def line(self):
        return (f"{self.u_shift:x} {self.mod_16qam:x} {self.ring_inner:x} {self.ring_outer:x} "
                f"{self.outer_shift:x}")


RESET = Settings()


def random_settings(rng):
    return Settings(rng.randrange(16), rng.randrange(2), rng.randrange(1 << RING_BITS),
                    rng.randrange(1 << RING_BITS), rng.randrange(8))


# Arithmetic of the design document
def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift if shift > 0 else value


def sat(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


def fourth_power(symbol):
    a, b = symbol
    t = (rnd(a * a - b * b, 6), rnd(2 * a * b, 6))
    limit = 1 << (SQUARE_BITS - 1)
    assert all(-limit <= part < limit for part in t), "rounded square leaves 13 bits"
    return t[0] * t[0] - t[1] * t[1], 2 * t[0] * t[1]


def ring_term(symbol, settings):
    """Fourth power after the 16QAM ring weighting. A power that is both inner and outer counts as outer."""
    v = fourth_power(symbol)
    if not settings.mod_16qam:
        return v
    power = symbol[0] ** 2 + symbol[1] ** 2
    if power >= settings.ring_outer:
        return tuple(rnd(part, settings.outer_shift) for part in v)
    if power >= settings.ring_inner:
        return 0, 0
    return v


def joint_term(x, y, settings, u_shift):
    vx, vy = ring_term(x, settings), ring_term(y, settings)
    return tuple(sat(rnd(-(vx[part] + vy[part]), u_shift), TERM_BITS) for part in range(2))


class ModremModel:
    def __init__(self, lanes):
        self.lanes = lanes
        self.reset()

    def reset(self):
        self.u_shift = RESET.u_shift
        self.symbol = RESET

    def beat(self, est_switch, sym_switch, sym_lane, shadow, xs, ys):
        old_shift = self.u_shift
        if est_switch:
            self.u_shift = shadow.u_shift
        low_shift = high_shift = self.u_shift
        # A modulation switch in mid-beat takes the larger U shift from the frame-start lane
        if sym_switch and not est_switch:
            high_shift = max(old_shift, shadow.u_shift)
        old_symbol = self.symbol
        if sym_switch:
            self.symbol = shadow
        terms = []
        for lane in range(self.lanes):
            high = sym_switch and lane >= sym_lane
            terms.append(joint_term(xs[lane], ys[lane], shadow if high else old_symbol,
                                    high_shift if high else low_shift))
        return terms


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

    def __init__(self, lanes, rng):
        self.model = ModremModel(lanes)
        self.lanes = lanes
        self.rng = rng
        self.lines = []
        self.expected = []
        self.in_flight = []
        self.beats = 0
        self.switches = 0

    def cycle(self, reset=0, advance=1, valid=0, est=0, sym=0, lane=None, shadow=None, xs=None,
              ys=None):
        rng = self.rng
        xs = xs or [(0, 0)] * self.lanes
        ys = ys or [(0, 0)] * self.lanes
        # Fields that must be ignored get junk
        if shadow is None:
            shadow = random_settings(rng)
        if lane is None:
            lane = rng.randrange(self.lanes) if sym else rng.randrange(1 << LANE_BITS)
        if reset:
            self.in_flight.clear()
            self.model.reset()
        elif advance:
            for entry in self.in_flight:
                entry[0] += 1
            while self.in_flight and self.in_flight[0][0] == LATENCY:
                self.expected.append(self.in_flight.pop(0)[1])
            if valid:
                assert not sym or lane > 0 or est, "a frame start in lane 0 switches the estimator too"
                self.in_flight.append([0, self.model.beat(est, sym, lane, shadow, xs, ys)])
                self.beats += 1
                self.switches += sym
        self.lines.append(f"{reset:x} {advance:x} {valid:x} {est:x} {sym:x} {lane:x} {shadow.line()} "
                          f"{pack(xs, SYMBOL_BITS)} {pack(ys, SYMBOL_BITS)}")

    def junk(self, draw):
        """A stall with junk, or a bubble."""
        rng = self.rng
        if rng.random() < 0.5:
            self.cycle(advance=0, valid=rng.randint(0, 1), est=rng.randint(0, 1), sym=rng.randint(0, 1),
                       xs=draw(rng, self.lanes, "uniform"), ys=draw(rng, self.lanes, "uniform"))
        else:
            self.cycle(valid=0, est=rng.randint(0, 1), sym=rng.randint(0, 1),
                       xs=draw(rng, self.lanes, "uniform"), ys=draw(rng, self.lanes, "uniform"))

    def flush(self):
        for _ in range(LATENCY + 2):
            self.cycle()
        assert not self.in_flight


# Symbols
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
    if kind == "qam":
        return qam_symbols(rng, lanes, rng.gauss(0, 0.05), rng.choice((0, 2, 6)))
    return [(rng.randint(-MAX_SYMBOL, MAX_SYMBOL), rng.randint(-MAX_SYMBOL, MAX_SYMBOL))
            for _ in range(lanes)]


def clip(value):
    return max(-MAX_SYMBOL, min(MAX_SYMBOL, value))


def qam_symbols(rng, lanes, phase, noise, pilot_spacing=0):
    """Noisy 16QAM symbols at a common phase, with outer-corner pilots every pilot_spacing lanes."""
    c, s = math.cos(phase), math.sin(phase)
    out = []
    for lane in range(lanes):
        if pilot_spacing and lane % pilot_spacing == 0:
            level = QAM_LEVELS[1]
            re, im = rng.choice((level, -level)), rng.choice((level, -level))
        else:
            re, im = rng.choice(QAM_LEVELS) * rng.choice((1, -1)), rng.choice(QAM_LEVELS) * rng.choice((1, -1))
        re, im = re + rng.gauss(0, noise), im + rng.gauss(0, noise)
        out.append((clip(round(re * c - im * s)), clip(round(re * s + im * c))))
    return out


def symbols_of_power(power):
    """Every symbol of the box with a^2 + b^2 = power."""
    out = []
    for a in range(-MAX_SYMBOL, MAX_SYMBOL + 1):
        rest = power - a * a
        if rest < 0:
            continue
        b = math.isqrt(rest)
        if b * b == rest and b <= MAX_SYMBOL:
            out.append((a, b))
            if b:
                out.append((a, -b))
    return out


def ring_edge_symbols(rng, lanes, settings):
    """Symbols whose power lies on or next to a ring threshold, and the other lanes from the constellation."""
    candidates = []
    for threshold in (settings.ring_inner, settings.ring_outer):
        for offset in (-2, -1, 0, 1):
            candidates += symbols_of_power(threshold + offset)
    xs, ys = [], []
    for _ in range(lanes):
        for out in (xs, ys):
            if candidates and rng.random() < 0.75:
                out.append(rng.choice(candidates))
            else:
                out.append(qam_symbols(rng, 1, rng.uniform(-0.3, 0.3), 3)[0])
    return xs, ys


# Joint terms on the saturation and rounding edges of the U shift, for QPSK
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
        # An odd imaginary part cannot be reached, so the nearest neighbour stands in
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
            # Beyond the reach of two symbols of the box at large shifts
            pair = random_symbols(rng, 2, "extreme")
        xs.append(pair[0])
        ys.append(pair[1])
    return xs, ys


# Segments
def run_segments(stream, rng, settings, beats, kinds):
    """Applies each setting at a beat tagged in lane 0 and runs a few beats with bubbles and stalls."""
    lanes = stream.lanes
    for shadow in settings:
        pending = True
        for _ in range(rng.choice(beats)):
            if rng.random() < 0.25:
                stream.junk(random_symbols)
                continue
            kind = rng.choice(kinds)
            stream.cycle(valid=1, est=int(pending), sym=int(pending), lane=0 if pending else None,
                         shadow=shadow if pending else None, xs=random_symbols(rng, lanes, kind),
                         ys=random_symbols(rng, lanes, kind))
            pending = False
        if pending:
            stream.cycle(valid=1, est=1, sym=1, lane=0, shadow=shadow,
                         xs=random_symbols(rng, lanes, "uniform"), ys=random_symbols(rng, lanes, "uniform"))


def qpsk_settings(shifts):
    return [Settings(u_shift=shift) for shift in shifts]


def mid_beat_switch(stream, rng, lane, shadow, kinds, gaps=True):
    """A symbol switch at lane, then the estimator switch at the next accepted beat."""
    lanes = stream.lanes
    kind = rng.choice(kinds)
    stream.cycle(valid=1, est=int(lane == 0), sym=1, lane=lane, shadow=shadow,
                 xs=random_symbols(rng, lanes, kind), ys=random_symbols(rng, lanes, kind))
    if lane == 0:
        return
    while gaps and rng.random() < 0.4:
        # Junk settings may not reach the unit here, because the shadow registers are locked
        stream.cycle(advance=rng.randint(0, 1), valid=0, shadow=shadow,
                     xs=random_symbols(rng, lanes, "uniform"), ys=random_symbols(rng, lanes, "uniform"))
    kind = rng.choice(kinds)
    stream.cycle(valid=1, est=1, shadow=shadow, xs=random_symbols(rng, lanes, kind),
                 ys=random_symbols(rng, lanes, kind))


def modrem_stream(rng, lanes):
    stream = Stream(lanes, rng)
    kinds = ("uniform", "circle", "qpsk", "extreme")
    qam_kinds = ("qam", "qam", "uniform", "circle", "extreme")

    # QPSK at every U shift, then the rounding and saturation edges
    for _ in range(4):
        stream.cycle(valid=1, xs=random_symbols(rng, lanes, "uniform"), ys=random_symbols(rng, lanes, "uniform"))
    shifts = list(range(16))
    rng.shuffle(shifts)
    run_segments(stream, rng, qpsk_settings(shifts), (1, 2, 5, 12), kinds)
    run_segments(stream, rng, qpsk_settings(rng.randrange(16) for _ in range(30)), (1, 3, 8), kinds)
    stream.cycle(advance=1)
    stream.cycle(reset=1, advance=0)
    for _ in range(3):
        stream.cycle(valid=1, xs=random_symbols(rng, lanes, "extreme"), ys=random_symbols(rng, lanes, "extreme"))
    run_segments(stream, rng, qpsk_settings(range(16)), (1, 4), kinds)
    table = fourth_power_table()
    for shift in range(16):
        for number in range(2):
            xs, ys = boundary_symbols(rng, lanes, shift, table)
            first = int(number == 0)
            stream.cycle(valid=1, est=first, sym=first, lane=0 if first else None,
                         shadow=Settings(u_shift=shift) if first else None, xs=xs, ys=ys)

    # 16QAM with the reset rings and every outer shift
    for outer_shift in range(8):
        settings = [Settings(u_shift=rng.randrange(16), mod_16qam=1, outer_shift=outer_shift)
                    for _ in range(2)]
        run_segments(stream, rng, settings, (2, 4), qam_kinds)
        for _ in range(2):
            shadow = Settings(u_shift=rng.randrange(16), mod_16qam=1, outer_shift=outer_shift)
            stream.cycle(valid=1, est=1, sym=1, lane=0, shadow=shadow,
                         xs=qam_symbols(rng, lanes, rng.gauss(0, 0.1), 3, 32),
                         ys=qam_symbols(rng, lanes, rng.gauss(0, 0.1), 3, 32))

    # Symbols on the ring edges, at the reset rings, at random rings and at the ends of the range
    top = (1 << RING_BITS) - 1
    rings = [(5400, 12600), (0, 0), (0, top), (top, top), (1, 2), (12600, 5400), (100000, 130000),
             (top, 0), (9000, 9001)]
    rings += [tuple(sorted((rng.randrange(top + 1), rng.randrange(top + 1)))) for _ in range(12)]
    for inner, outer in rings:
        shadow = Settings(u_shift=rng.randrange(4, 16), mod_16qam=1, ring_inner=inner, ring_outer=outer,
                          outer_shift=rng.randrange(8))
        for number in range(3):
            first = int(number == 0)
            xs, ys = ring_edge_symbols(rng, lanes, shadow)
            stream.cycle(valid=1, est=first, sym=first, lane=0 if first else None,
                         shadow=shadow if first else None, xs=xs, ys=ys)
            if rng.random() < 0.3:
                stream.junk(random_symbols)

    # Mode switches in mid-beat, with U shifts up, down and equal
    lane_choices = sorted({0, 1, min(20, lanes - 1), lanes - 1})
    qpsk_shift = 8
    for lane in lane_choices * 3:
        qam_shift = rng.choice((qpsk_shift - rng.randint(1, qpsk_shift) if qpsk_shift else 0,
                                min(15, qpsk_shift + rng.randint(1, 6)), qpsk_shift))
        to_qam = Settings(u_shift=qam_shift, mod_16qam=1, ring_inner=rng.choice((5400, 6000)),
                          ring_outer=rng.choice((12600, 11000)), outer_shift=rng.randrange(8))
        mid_beat_switch(stream, rng, lane, to_qam, qam_kinds)
        for _ in range(rng.randint(1, 3)):
            stream.cycle(valid=1, xs=qam_symbols(rng, lanes, rng.gauss(0, 0.1), 3, 32),
                         ys=qam_symbols(rng, lanes, rng.gauss(0, 0.1), 3, 32))
        qpsk_shift = rng.randrange(16)
        back = rng.choice(lane_choices)
        mid_beat_switch(stream, rng, back, Settings(u_shift=qpsk_shift), kinds)
        for _ in range(rng.randint(1, 3)):
            stream.cycle(valid=1, xs=random_symbols(rng, lanes, "qpsk"), ys=random_symbols(rng, lanes, "qpsk"))

    # Switches between 16QAM rings in mid-beat, and switches at every lane
    for lane in range(lanes):
        shadow = random_settings(rng)
        mid_beat_switch(stream, rng, lane, shadow, qam_kinds)
        if rng.random() < 0.5:
            xs, ys = ring_edge_symbols(rng, lanes, shadow)
            stream.cycle(valid=1, xs=xs, ys=ys)

    # Reset returns to QPSK and the reset U shift
    stream.cycle(advance=1)
    stream.cycle(reset=1, advance=0)
    for _ in range(3):
        stream.cycle(valid=1, xs=random_symbols(rng, lanes, "qam"), ys=random_symbols(rng, lanes, "qam"))
    stream.flush()
    return stream


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--lanes", type=int, default=48)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    stream = modrem_stream(rng, args.lanes)
    args.out.mkdir(parents=True, exist_ok=True)
    (args.out / "modrem_stimulus.txt").write_text("\n".join(stream.lines) + "\n")
    (args.out / "modrem_expected.txt").write_text(
        "\n".join(pack(terms, TERM_BITS) for terms in stream.expected) + "\n")
    print(f"modrem: {len(stream.lines)} cycles, {len(stream.expected)} beats checked, "
          f"{stream.switches} symbol switches")


if __name__ == "__main__":
    main()
