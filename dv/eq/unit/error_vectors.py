#!/usr/bin/env python3
"""Writes stimulus and expected beats for tb_cpr_eq_error from the tracker and error arithmetic."""
import argparse
import cmath
import math
import os
import pathlib
import random

LATENCY = 32
FULL_BITS = 25
SYMBOL_BITS = 10
SAMPLE_BITS = 8
ERROR_BITS = 8
ANGLE_BITS = 16
PHASE_BITS = 18
SUM_BITS = 20
SMOOTH_BITS = 30
SMOOTH_FRAC = 8
TRIG_AMPLITUDE = 2047
QUARTER = 256
SUBSET_SPACING = 6
RING_GRID = 60
ATAN = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5)

# settings_t, most significant field first
SETTINGS_FIELDS = [("mode", 2), ("mod_16qam", 1), ("freeze", 1), ("xy_align", 1), ("centre", 1),
                   ("r2_qpsk", 16), ("r2_16qam", 16), ("level_qpsk", 8), ("level_16qam", 8), ("mu_cma", 5),
                   ("mu_dd", 5), ("lambda", 5), ("xy_shift", 4), ("cma_shift", 5), ("glog", 3),
                   ("auto_windows", 8), ("freq_smooth", 4), ("track_threshold", 20), ("ring_inner", 16),
                   ("ring_outer", 16), ("los_threshold", 20), ("floor_threshold", 20), ("rho", 8),
                   ("centre_tc", 6), ("centre_td", 6)]
WINDOW_FIELDS = SETTINGS_FIELDS + [("dd", 1), ("window_log", 4)]
WINDOW_BITS = sum(width for _, width in WINDOW_FIELDS)

SETTINGS_RESET = {"mode": 0, "mod_16qam": 0, "freeze": 0, "xy_align": 1, "centre": 1, "r2_qpsk": 4050,
                  "r2_16qam": 2970, "level_qpsk": 45, "level_16qam": 15, "mu_cma": 4, "mu_dd": 4, "lambda": 0,
                  "xy_shift": 2, "cma_shift": 16, "glog": 0, "auto_windows": 16, "freq_smooth": 4,
                  "track_threshold": 64, "ring_inner": 1100, "ring_outer": 3100, "los_threshold": 16,
                  "floor_threshold": 64, "rho": 128, "centre_tc": 6, "centre_td": 4, "dd": 0, "window_log": 6}

COS_TABLE = [math.floor(TRIG_AMPLITUDE * math.cos(2.0 * math.pi * r / (4 * QUARTER)) + 0.5)
             for r in range(QUARTER + 1)]


# Integer helpers

def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift if shift > 0 else value


def sat(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


def wrap_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def fits(value, width):
    return -(1 << (width - 1)) <= value < (1 << (width - 1))


def cmul(a, b):
    return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])


def conj(a):
    return (a[0], -a[1])


def sincos(index):
    quadrant, offset = index >> 8, index & 0xFF
    near, far = COS_TABLE[offset], COS_TABLE[QUARTER - offset]
    return [(near, far), (-far, near), (-near, -far), (far, -near)][quadrant]


def trig_of(phase):
    return sincos(rnd(phase, PHASE_BITS - 10) % 1024)


def rot(value, phase):
    c, s = trig_of(phase)
    return (rnd(value[0] * c + value[1] * s, 11), rnd(value[1] * c - value[0] * s, 11))


def pow4(value):
    assert fits(value[0], SYMBOL_BITS) and fits(value[1], SYMBOL_BITS)
    a = cmul(value, value)
    w = (sat(rnd(a[0], 7), 12), sat(rnd(a[1], 7), 12))
    b = cmul(w, w)
    return (rnd(b[0], 8), rnd(b[1], 8))


def cordic(x0, y0):
    """Angle of a 20-bit vector in 2^-16 turn, read as a signed 16-bit value."""
    assert fits(x0, SUM_BITS) and fits(y0, SUM_BITS)
    if x0 == 0 and y0 == 0:
        return 0
    if x0 >= 0:
        x, y, z = x0, y0, 0
    else:
        x, y, z = -x0, -y0, 1 << 15
    for i, step in enumerate(ATAN):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + step
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - step
        z &= 0xFFFF
    return wrap_signed(z, ANGLE_BITS)


def subset_lane(index):
    return SUBSET_SPACING * (index // 2) + index % 2


class Tracker:
    """Tracker state and the per-beat arithmetic."""

    def __init__(self, lanes):
        self.lanes = lanes
        self.symbols = 2 * (lanes // SUBSET_SPACING)
        self.stats = {}
        self.reset()

    def reset(self):
        self.freq = (0, 0)
        self.omega = 0
        self.phase = 0
        self.theta = [0, 0]

    def count(self, key):
        self.stats[key] = self.stats.get(key, 0) + 1

    def beat(self, full, window):
        """full[pol][j] is the (re, im) FIR output of subset symbol j. Returns the expected outputs."""
        qam16 = window["mod_16qam"]
        threshold = window["track_threshold"]

        p = [[(sat(rnd(v[0], 8), SYMBOL_BITS), sat(rnd(v[1], 8), SYMBOL_BITS)) for v in row] for row in full]
        out = [[(sat(rnd(v[0], 10), SAMPLE_BITS), sat(rnd(v[1], 10), SAMPLE_BITS)) for v in row]
               for row in full]

        def takes_part(v):
            if not qam16:
                return True
            power = v[0] * v[0] + v[1] * v[1]
            inner = power < 16 * window["ring_inner"]
            outer = power >= 16 * window["ring_outer"]
            if power in (16 * window["ring_inner"], 16 * window["ring_outer"]):
                self.count("ring threshold met exactly")
            self.count("16qam inner" if inner else "16qam outer" if outer else "16qam middle")
            return inner or outer

        take = [[takes_part(v) for v in row] for row in p]

        # Frequency
        e_sum = [0, 0]
        for pol in range(2):
            for pair in range(self.symbols // 2):
                if not (take[pol][2 * pair] and take[pol][2 * pair + 1]):
                    continue
                d = cmul(p[pol][2 * pair + 1], conj(p[pol][2 * pair]))
                u = (sat(rnd(d[0], 8), SYMBOL_BITS), sat(rnd(d[1], 8), SYMBOL_BITS))
                if u != (rnd(d[0], 8), rnd(d[1], 8)):
                    self.count("differential saturates")
                q = pow4(u)
                e_sum[0] += q[0]
                e_sum[1] += q[1]
        if e_sum[0] != sat(e_sum[0], SUM_BITS) or e_sum[1] != sat(e_sum[1], SUM_BITS):
            self.count("frequency sum saturates")
        e_sum = [sat(e_sum[0], SUM_BITS), sat(e_sum[1], SUM_BITS)]
        shift = window["freq_smooth"]
        self.freq = tuple(f + (((e << SMOOTH_FRAC) - f) >> shift) for f, e in zip(self.freq, e_sum))
        assert all(fits(f, SMOOTH_BITS) for f in self.freq)
        fr, fi = self.freq[0] >> SMOOTH_FRAC, self.freq[1] >> SMOOTH_FRAC
        if abs(fr) + abs(fi) >= threshold:
            self.omega = cordic(fr, fi)
            self.count("omega moves")
        else:
            self.count("omega holds")

        # Lane angles and the phase accumulator
        mask = (1 << PHASE_BITS) - 1
        lane_phase = [(self.phase + subset_lane(j) * self.omega) & mask for j in range(self.symbols)]
        self.phase = (self.phase + self.lanes * self.omega) & mask

        # Beat phase
        for pol in range(2):
            s_sum = [0, 0]
            for j in range(self.symbols):
                if not take[pol][j]:
                    continue
                r = rot(p[pol][j], lane_phase[j])
                q = pow4((sat(r[0], SYMBOL_BITS), sat(r[1], SYMBOL_BITS)))
                s_sum[0] += q[0]
                s_sum[1] += q[1]
            if s_sum[0] != sat(s_sum[0], SUM_BITS) or s_sum[1] != sat(s_sum[1], SUM_BITS):
                self.count("phase sum saturates")
            sr, si = sat(s_sum[0], SUM_BITS), sat(s_sum[1], SUM_BITS)
            if abs(sr) + abs(si) >= threshold:
                self.theta[pol] = cordic(-sr, -si)
                self.count("theta moves")
            else:
                self.count("theta holds")
        delta = wrap_signed(self.theta[0] - self.theta[1], ANGLE_BITS)

        # Errors
        errors = [[None] * self.symbols for _ in range(2)]
        for pol in range(2):
            for j in range(self.symbols):
                v = p[pol][j]
                if window["dd"]:
                    carrier = (lane_phase[j] + self.theta[pol]) & mask
                    z = rot(v, carrier)
                    d = (self.decide(z[0], window), self.decide(z[1], window))
                    c, s = trig_of(carrier)
                    t = (rnd(d[0] * c - d[1] * s, 11), rnd(d[0] * s + d[1] * c, 11))
                    errors[pol][j] = (sat(v[0] - t[0], ERROR_BITS), sat(v[1] - t[1], ERROR_BITS))
                    self.count("dd")
                else:
                    r2 = window["r2_16qam"] if qam16 else window["r2_qpsk"]
                    k = v[0] * v[0] + v[1] * v[1] - 16 * r2
                    e = (v[0] * k, v[1] * k)
                    cma_shift = window["cma_shift"]
                    eq = (sat(rnd(e[0], cma_shift), ERROR_BITS), sat(rnd(e[1], cma_shift), ERROR_BITS))
                    if eq != (rnd(e[0], cma_shift), rnd(e[1], cma_shift)):
                        self.count("cma saturates")
                    else:
                        self.count("cma in range")
                    errors[pol][j] = eq
        return errors, out, delta, self.omega

    def decide(self, axis, window):
        negative = axis < 0
        if window["mod_16qam"]:
            level = 4 * window["level_16qam"]
            if abs(axis) >= 2 * level:
                level *= 3
                self.count("slice outer")
            else:
                self.count("slice inner")
        else:
            level = 4 * window["level_qpsk"]
        return -level if negative else level


# Packing

def pack_fields(values, fields):
    """Packs the named fields, ignoring the entries the testbench does not see."""
    word = 0
    for name, width in fields:
        word = (word << width) | (values[name] & ((1 << width) - 1))
    return word


def pack_complex(values, width):
    """Packed array of {re, im} structs, element 0 in the least significant position."""
    word = 0
    mask = (1 << width) - 1
    for k, (re, im) in enumerate(values):
        word |= (((re & mask) << width) | (im & mask)) << (2 * width * k)
    return word


def hex_word(value, bits):
    return f"{value:0{(bits + 3) // 4}x}"


# Stimulus

def random_window(rng, kind=None):
    window = {name: rng.getrandbits(width) for name, width in WINDOW_FIELDS}
    window["mod_16qam"] = rng.getrandbits(1) if kind is None else int(kind == "16qam")
    if rng.random() < 0.7:
        window["r2_qpsk"] = rng.randint(3000, 5000)
        window["r2_16qam"] = rng.randint(2000, 4000)
    if rng.random() < 0.7:
        window["level_qpsk"] = rng.randint(35, 55)
        window["level_16qam"] = rng.randint(10, 20)
    if rng.random() < 0.7:
        window["cma_shift"] = rng.randint(12, 22)
    window["track_threshold"] = rng.choice([0, 1, 64, 64, 64, 1000, rng.randint(0, 5000), 60000,
                                            rng.getrandbits(20)])
    if kind == "ring":
        points = sorted([(rng.randint(10, RING_GRID), rng.randint(0, RING_GRID)) for _ in range(2)],
                        key=lambda point: point[0] ** 2 + point[1] ** 2)
        window["mod_16qam"] = 1
        window["ring_points"] = points
        window["ring_inner"] = points[0][0] ** 2 + points[0][1] ** 2
        window["ring_outer"] = points[1][0] ** 2 + points[1][1] ** 2
        window["track_threshold"] = rng.choice([0, 16, 64])
    elif rng.random() < 0.7:
        window["ring_inner"] = rng.randint(800, 1400)
        window["ring_outer"] = rng.randint(2600, 3600)
    return window


class Signal:
    """FIR outputs of the subset lanes: a modulated carrier with an offset, or special patterns."""

    def __init__(self, rng, lanes):
        self.rng = rng
        self.lanes = lanes
        self.symbols = 2 * (lanes // SUBSET_SPACING)
        self.kind = "qpsk"
        self.phase = [rng.random(), rng.random()]
        self.offset = 0.0
        self.gain = 45.0
        self.noise = 1.0
        self.beat_index = 0
        self.ring_points = [(0, 0)]

    def configure(self, kind, window):
        rng = self.rng
        self.kind = kind
        self.ring_points = window.get("ring_points", [(0, 0)])
        self.offset = rng.choice([0.0, rng.uniform(-0.02, 0.02), rng.uniform(-0.002, 0.002)])
        self.gain = rng.uniform(35.0, 55.0) if kind == "qpsk" else rng.uniform(12.0, 18.0)
        self.noise = rng.choice([0.0, 1.0, 3.0, 8.0])

    def value(self, symbol, pol):
        rng = self.rng
        if self.kind == "zero":
            return (0, 0)
        if self.kind == "full":
            top = (1 << (FULL_BITS - 1)) - 1
            return (rng.randint(-top - 1, top), rng.randint(-top - 1, top))
        if self.kind == "wide":
            return (rng.randint(-140000, 140000), rng.randint(-140000, 140000))
        if self.kind == "edge":
            def part():
                base = rng.randint(-600, 600) * 256 + rng.choice([-129, -128, -127, 127, 128, 129, 0, 255])
                return max(-(1 << 24), min((1 << 24) - 1, base))
            return (part(), part())
        if self.kind == "ring":
            # p on a grid of 4, often on a ring threshold to test the compare at equality
            if rng.random() < 0.6:
                a, b = rng.choice(self.ring_points)
                a, b = rng.choice([(a, b), (b, a)])
                grid = (rng.choice((-a, a)), rng.choice((-b, b)))
            else:
                grid = (rng.randint(-RING_GRID, RING_GRID), rng.randint(-RING_GRID, RING_GRID))
            return tuple(1024 * g + rng.randint(-128, 127) for g in grid)
        if self.kind == "16qam":
            levels = (-3, -1, 1, 3)
            point = complex(rng.choice(levels), rng.choice(levels))
        else:
            point = complex(rng.choice((-1, 1)), rng.choice((-1, 1)))
        angle = 2 * math.pi * (self.phase[pol] + self.offset * symbol)
        value = point * self.gain * cmath.exp(1j * angle)
        value += complex(rng.gauss(0, self.noise), rng.gauss(0, self.noise))
        top = (1 << (FULL_BITS - 1)) - 1
        return (max(-top - 1, min(top, round(value.real * 1024))),
                max(-top - 1, min(top, round(value.imag * 1024))))

    def beat(self):
        base = self.lanes * self.beat_index
        self.beat_index += 1
        return [[self.value(base + subset_lane(j), pol) for j in range(self.symbols)] for pol in range(2)]

    def junk(self):
        top = (1 << (FULL_BITS - 1)) - 1
        return [[(self.rng.randint(-top - 1, top), self.rng.randint(-top - 1, top))
                 for _ in range(self.symbols)] for _ in range(2)]


class Stream:
    """Cycle-by-cycle stimulus, and the expected beats in the order the testbench checks them."""

    def __init__(self, rng, lanes):
        self.rng = rng
        self.lanes = lanes
        self.tracker = Tracker(lanes)
        self.signal = Signal(rng, lanes)
        self.lines = []
        self.expected = []
        self.in_flight = []
        self.started = False
        self.window_value = random_window(rng)
        self.next_window = None
        self.stall = 0.1
        self.gaps = 0.2

    def cycle(self, reset=0, advance=1, valid=0, first=0, last=0, full=None):
        rng = self.rng
        if not self.started and not (advance and valid):
            self.window_value = random_window(rng)
        if full is None or not advance:
            full = self.signal.junk()
        if reset:
            self.in_flight = []
            self.tracker.reset()
            self.started = False
        elif advance:
            # The beat at the output is taken by the next stage in this cycle
            for entry in self.in_flight:
                entry[0] += 1
            while self.in_flight and self.in_flight[0][0] > LATENCY:
                self.expected.append(self.in_flight.pop(0)[1])
            if valid:
                self.in_flight.append([1, None])
        flags = f"{reset:x} {advance:x} {valid:x} {first:x} {last:x}"
        window_hex = hex_word(pack_fields(self.window_value, WINDOW_FIELDS), WINDOW_BITS)
        data = " ".join(hex_word(pack_complex(row, FULL_BITS), 2 * FULL_BITS * len(row)) for row in full)
        self.lines.append(f"{flags} {window_hex} {data}")

    def wait(self):
        """Stall and bubble cycles before a beat."""
        rng = self.rng
        while True:
            if rng.random() < self.stall:
                self.cycle(advance=0, valid=rng.getrandbits(1), first=rng.getrandbits(1),
                           last=rng.getrandbits(1))
            elif rng.random() < self.gaps:
                self.cycle(advance=1, valid=0, first=rng.getrandbits(1), last=rng.getrandbits(1))
            else:
                return

    def window(self, length, window, kind=None, switch_early=4):
        """One window of beats under the given settings."""
        rng = self.rng
        if kind is not None:
            self.signal.configure(kind, window)
        for index in range(length):
            self.wait()
            first = int(index == 0)
            if first:
                self.window_value = window
            full = self.signal.beat()
            errors, out, delta, omega = self.tracker.beat(full, window)
            self.cycle(advance=1, valid=1, first=first, last=int(index == length - 1), full=full)
            self.started = True
            self.in_flight[-1][1] = (errors, out, delta, omega)
            if self.next_window is not None and length - 1 - index <= switch_early and rng.random() < 0.5:
                self.window_value = self.next_window

    def reset(self, cycles=3):
        for _ in range(cycles):
            self.cycle(reset=1, advance=self.rng.getrandbits(1))

    def flush(self):
        for _ in range(LATENCY + 2):
            self.cycle(advance=1, valid=0)


def plan(stream, rng, windows):
    """Runs a list of (length, window settings, signal kind)."""
    for position, (length, window, kind) in enumerate(windows):
        stream.next_window = windows[position + 1][1] if position + 1 < len(windows) else None
        stream.window(length, window, kind)


def run(rng, lanes, beats):
    stream = Stream(rng, lanes)

    # Before the first beat the settings follow the registers
    for _ in range(5):
        stream.cycle(advance=rng.getrandbits(1), valid=0, first=rng.getrandbits(1))

    # Tracking a QPSK carrier, then 16QAM, with an offset, under the default settings
    default = dict(SETTINGS_RESET)
    default_dd = dict(SETTINGS_RESET, dd=1)
    qam = dict(SETTINGS_RESET, mod_16qam=1, cma_shift=14)
    qam_dd = dict(qam, dd=1)
    stream.stall = 0.1
    stream.gaps = 0.2
    plan(stream, rng, [(64, default, "qpsk"), (64, default_dd, None), (64, qam, "16qam"), (64, qam_dd, None)])

    # New settings per window, all signal kinds
    kinds = ["qpsk", "qpsk", "16qam", "16qam", "zero", "full", "wide", "edge", "ring"]
    windows = []
    total = 0
    while total < beats:
        kind = rng.choice(kinds)
        window = random_window(rng, kind if kind in ("qpsk", "16qam", "ring") else None)
        length = rng.choice([64, 64, 72, 100, 128])
        windows.append((length, window, kind))
        total += length
    stream.stall = 0.15
    stream.gaps = 0.25
    plan(stream, rng, windows[:len(windows) // 2])

    # Back to back
    stream.stall = 0.0
    stream.gaps = 0.0
    plan(stream, rng, windows[len(windows) // 2:])

    # Zero input holds ω and θ, or zeroes them under a zero threshold
    hold = dict(SETTINGS_RESET, track_threshold=64)
    zero = dict(SETTINGS_RESET, track_threshold=0, dd=1)
    stream.stall = 0.2
    stream.gaps = 0.3
    plan(stream, rng, [(64, default, "qpsk"), (64, hold, "zero"), (64, zero, "zero"), (64, default_dd, "qpsk")])

    # Reset with beats in flight, then a fresh start
    stream.next_window = None
    stream.window(40, random_window(rng, "qpsk"), "qpsk")
    stream.reset()
    for _ in range(3):
        stream.cycle(advance=1, valid=0, first=rng.getrandbits(1))
    plan(stream, rng, [(64, random_window(rng, "qpsk"), "qpsk"), (64, random_window(rng, "16qam"), "16qam")])
    stream.flush()
    return stream


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--lanes", type=int,
                        default=12 if os.environ.get("CPR_EQ_BUILD") == "layout" else 48)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--beats", type=int, default=2500)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    stream = run(rng, args.lanes, args.beats)
    args.out.mkdir(parents=True, exist_ok=True)
    (args.out / "error_stimulus.txt").write_text("\n".join(stream.lines) + "\n")
    symbols = 2 * (args.lanes // SUBSET_SPACING)
    lines = []
    for errors, out, delta, omega in stream.expected:
        words = [hex_word(pack_complex(row, ERROR_BITS), 2 * ERROR_BITS * symbols) for row in errors]
        words += [hex_word(pack_complex(row, SAMPLE_BITS), 2 * SAMPLE_BITS * symbols) for row in out]
        words += [hex_word(delta & 0xFFFF, ANGLE_BITS), hex_word(omega & 0xFFFF, ANGLE_BITS)]
        lines.append(" ".join(words))
    (args.out / "error_expected.txt").write_text("\n".join(lines) + "\n")
    print(f"error: {args.lanes} lanes, {len(stream.lines)} cycles, {len(stream.expected)} beats checked")
    for key in sorted(stream.tracker.stats):
        print(f"  {key:28} {stream.tracker.stats[key]}")
    needed = ["omega moves", "omega holds", "theta moves", "theta holds", "dd", "cma saturates", "cma in range",
              "slice inner", "slice outer", "16qam inner", "16qam outer", "16qam middle", "ring threshold met exactly",
              "differential saturates"]
    missing = [key for key in needed if not stream.tracker.stats.get(key)]
    if missing:
        raise SystemExit("stimulus misses: " + ", ".join(missing))


if __name__ == "__main__":
    main()
