#!/usr/bin/env python3
"""Stimulus and expected values for tb_cpr_unwrap, from the arithmetic of doc/design.rst."""

import argparse
import math
import os
import random
import sys

ESTIMATE_WIDTH = 20
SYMBOL_WIDTH = 10
LANE_WIDTH = 6
TURN = 1 << 16
ARCTAN = [8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5]
COS_TABLE = [math.floor(2047 * math.cos(2 * math.pi * r / 1024) + 0.5) for r in range(257)]


def pilot_slots(lanes):
    return (lanes + 31) // 32 + 1


def rnd(v, s):
    return v if s == 0 else (v + (1 << (s - 1))) >> s


def sat_symmetric(v, limit):
    return max(-limit, min(limit, v))


def signed(v, width):
    v &= (1 << width) - 1
    return v - (1 << width) if v >> (width - 1) else v


def sincos(index):
    a, r = index >> 8, index & 255
    near, far = COS_TABLE[r], COS_TABLE[256 - r]
    return [(near, far), (-far, near), (-near, -far), (far, -near)][a]


def cordic(x0, y0):
    """Arg of (x0, y0) as a signed 12-bit angle in 2^-12 turn."""
    if x0 == 0 and y0 == 0:
        return 0
    if x0 >= 0:
        x, y, z = x0, y0, 0
    else:
        x, y, z = -x0, -y0, 1 << 15
    for i, a in enumerate(ARCTAN):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + a
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - a
        z %= TURN
    return signed(rnd(z, 4) % 4096, 12)


def rotate(v, n):
    """v (-j)^n by swap and negate."""
    re, im = v
    return [(re, im), (im, -re), (-re, -im), (-im, re)][n % 4]


def quadrant(v):
    re, im = v
    if re >= 0 and im >= 0:
        return 0
    if re < 0 and im >= 0:
        return 1
    if re < 0 and im < 0:
        return 2
    return 3


def pair_margin(a, b):
    """By how much the pair of own rotations beats the common one, the pilot power, and the weight."""
    margin = abs(a[0]) + abs(a[1]) + abs(b[0]) + abs(b[1]) - abs(a[0] + b[0]) - abs(a[1] + b[1])
    power = a[0] ** 2 + a[1] ** 2 + b[0] ** 2 + b[1] ** 2
    weight = 16 if quadrant(a) == 0 or quadrant(b) == 0 else 2
    return margin, power, weight


def derotate(symbol, theta):
    c, s = sincos(rnd(theta, 4) % 1024)
    a, b = symbol
    return (sat_symmetric(rnd(a * c + b * s, 12), 127), sat_symmetric(rnd(b * c - a * s, 12), 127))


class UnwrapModel:
    """Cycle count, phase estimate and pilot judgement across accepted beats."""

    def __init__(self, lanes):
        self.lanes = lanes
        self.phi_last = 0
        self.count = 0
        self.qx = self.qy = 0
        self.pending_x = self.pending_y = 0
        self.stats = {}

    def restart(self):
        """Previous angle, cycle count, quadrants and pending differences cleared ahead of the beat."""
        self.phi_last = 0
        self.count = 0
        self.qx = self.qy = 0
        self.pending_x = self.pending_y = 0

    def note(self, key):
        self.stats[key] = self.stats.get(key, 0) + 1

    def phase(self, estimates):
        """Theta of a beat, leaving the state as it was."""
        saved = (self.phi_last, self.count, dict(self.stats))
        theta = self.unwrap(estimates)
        self.phi_last, self.count, self.stats = saved
        return theta

    def unwrap(self, estimates):
        theta = []
        for k, (re, im) in enumerate(estimates):
            phi = cordic(re, im)
            d = phi - self.phi_last
            if d < -2048:
                self.count = (self.count + 1) % 4
                self.note("crossing up" if k else "crossing up at lane 0")
            elif d > 2048:
                self.count = (self.count - 1) % 4
                self.note("crossing down" if k else "crossing down at lane 0")
            if abs(d) in (2048, 2049):
                self.note("difference %d" % abs(d))
            if re == 0 and im == 0:
                self.note("zero estimate")
            self.phi_last = phi
            theta.append((phi + 4096 * self.count) % (1 << 14))
        return theta

    def beat(self, estimates, xs, ys, slots, signal=1):
        theta = self.unwrap(estimates)
        slip = error_x = error_y = False
        judged = slip_pilots = pilot_errors = 0
        residual_num = residual_den = 0
        quad_x = [self.qx] * self.lanes
        quad_y = [self.qy] * self.lanes
        if not signal:
            # No pilot of a beat without signal is judged
            if slots:
                self.note("pilots without signal")
            if slots and (self.pending_x or self.pending_y):
                self.note("pending kept without signal")
            slots = []
        for lane, value_x, value_y in slots:
            a0 = rotate(derotate(xs[lane], theta[lane]), value_x)
            b0 = rotate(derotate(ys[lane], theta[lane]), value_y)
            a = rotate(a0, self.qx)
            b = rotate(b0, self.qy)
            rx, ry = quadrant(a), quadrant(b)
            rs = quadrant((a[0] + b[0], a[1] + b[1]))
            margin, power, weight = pair_margin(a, b)
            score = power - weight * margin * margin
            confirm_x = rx != 0 and rx == self.pending_x
            confirm_y = ry != 0 and ry == self.pending_y
            common = rx == ry or (not confirm_x and not confirm_y and score >= 0)
            if score in (-1, 0, 1) and not (confirm_x or confirm_y):
                self.note("margin at threshold %d, weight %d" % (score, weight))
            if (confirm_x or confirm_y) and rx == ry:
                self.note("confirmation met by an equal rotation")
            if (confirm_x or confirm_y) and rx != ry and score >= 0:
                self.note("confirmation ahead of the common test")
            if rx != 0 and ry != 0 and rx != ry:
                self.note("two different rotations, %s" % ("common" if common else "apart"))
            judged += 1
            corrected = False
            corrected_a, corrected_b = a, b
            if common:
                self.note("common")
                corrected_a, corrected_b = rotate(a, rs), rotate(b, rs)
                if rs != 0:
                    self.qx = (self.qx + rs) % 4
                    self.qy = (self.qy + rs) % 4
                    slip = corrected = True
                    self.note("common correction %d" % rs)
                if rx != rs:
                    error_x = True
                    pilot_errors += 1
                if ry != rs:
                    error_y = True
                    pilot_errors += 1
            else:
                self.note("apart")
                if rx != 0:
                    error_x = True
                    pilot_errors += 1
                if ry != 0:
                    error_y = True
                    pilot_errors += 1
                if confirm_x:
                    corrected_a = rotate(a, rx)
                    self.qx = (self.qx + rx) % 4
                    slip = corrected = True
                    self.note("X correction %d" % rx)
                if confirm_y:
                    corrected_b = rotate(b, ry)
                    self.qy = (self.qy + ry) % 4
                    if confirm_x:
                        self.note("X and Y corrected at one pilot")
                    slip = corrected = True
                    self.note("Y correction %d" % ry)
            # Pending differences, as own rotations under the quadrants now in force
            self.pending_x = quadrant(rotate(a0, self.qx))
            self.pending_y = quadrant(rotate(b0, self.qy))
            if common and (self.pending_x or self.pending_y):
                self.note("pending left by a common rotation")
            if corrected:
                slip_pilots += 1
            for v in (corrected_a, corrected_b):
                residual_num += (v[1] - v[0]) ** 2
                residual_den += (v[0] + v[1]) ** 2
            for k in range(lane, self.lanes):
                quad_x[k] = self.qx
                quad_y[k] = self.qy
        if len(slots) > 1 and slip:
            self.note("slip in a beat of %d pilots" % len(slots))
        self.note("judged %d" % judged)
        self.note("slip pilots %d" % slip_pilots)
        self.note("pilot errors %d" % pilot_errors)
        monitors = (judged, slip_pilots, pilot_errors, residual_num, residual_den)
        return theta, quad_x, quad_y, slip, error_x, error_y, monitors


def pack(values, width):
    word = 0
    for k, v in enumerate(values):
        word |= (v & ((1 << width) - 1)) << (k * width)
    return word


def pack_complex(values, width):
    return pack([((re & ((1 << width) - 1)) << width) | (im & ((1 << width) - 1)) for re, im in values],
                2 * width)


def pack_info(lanes, valid, slots, rng, garbage=False, restart=0):
    n_slots = pilot_slots(lanes)
    words = []
    for s in range(n_slots):
        if s < len(slots):
            lane, vx, vy = slots[s]
            words.append((1 << 10) | (lane << 4) | (vy << 2) | vx)
        elif garbage:
            words.append(rng.getrandbits(11))
        else:
            words.append(rng.getrandbits(10))
    slot_word = pack(words, 11)
    mask = 0
    for lane, _, _ in slots:
        mask |= 1 << lane
    frame_start = rng.getrandbits(lanes)
    # Head word of valid, ten bits the unit only carries, and restart
    if garbage:
        restart = rng.getrandbits(1)
    head = (valid << 11) | (rng.getrandbits(10) << 1) | restart
    return (((head << lanes | frame_start) << lanes | mask) << (11 * n_slots)) | slot_word


class Stimulus:
    def __init__(self, lanes, seed):
        self.lanes = lanes
        self.rng = random.Random(seed)
        self.items = []
        self.carrier = 0.0
        self.symbol = 0
        self.pilot_offset = 5
        self.spacing = 32
        self.rot_x = 0
        self.rot_y = 0
        self.model = UnwrapModel(lanes)
        self.boundary = self.threshold_pairs()
        self.boundary_kinds = {}
        for a, b in self.boundary[1:]:
            margin, power, weight = pair_margin(a, b)
            self.boundary_kinds.setdefault((power - weight * margin * margin, weight), []).append((a, b))

    def threshold_pairs(self):
        """Pilot pairs within one of the common test's threshold, P - g D^2 in -1, 0 and 1, with both weights.

        With a in quadrant 0 and b in quadrant 1, and b = (-m, bi) with ar >= m, D is 2m and the weight is 16,
        so P - 16 D^2 = s asks for ar^2 + ai^2 + bi^2 = 63 m^2 + s. With a in quadrant 1 and b in quadrant 2
        and b = (br, -m) with ai >= m, the weight is 2 and ar^2 + ai^2 + br^2 = 7 m^2 + s. Neither sum can be 0
        for m > 0, because 63 m^2 and 7 m^2 are never sums of three squares, so the zero pair stands for the
        threshold itself. Each pair is also kept under every common turn that leaves it next to the threshold.
        """
        found = []
        for m in range(1, 16):
            for s in (-1, 1):
                for u in range(m, 128):
                    for v in range(0, 128):
                        rest = 63 * m * m + s - u * u - v * v
                        w = math.isqrt(max(rest, 0))
                        if rest >= 0 and w * w == rest and w <= 127:
                            found.append(((u, v), (-m, w)))
                        rest = 7 * m * m + s - u * u - v * v
                        w = math.isqrt(max(rest, 0))
                        if v > 0 and rest > 0 and w * w == rest and w <= 127:
                            found.append(((-v, u), (-w, -m)))
        pairs = [((0, 0), (0, 0))]
        for pair in found:
            for turn in range(4):
                a, b = rotate(pair[0], turn), rotate(pair[1], turn)
                margin, power, weight = pair_margin(a, b)
                if power - weight * margin * margin in (-1, 0, 1):
                    pairs.append((a, b))
        return pairs

    def invert(self, target, theta):
        """A symbol whose derotation by theta gives target exactly, or None."""
        c, s = sincos(rnd(theta, 4) % 1024)
        norm = c * c + s * s
        re0 = round(4096 * (target[0] * c - target[1] * s) / norm)
        im0 = round(4096 * (target[0] * s + target[1] * c) / norm)
        for dr in range(-3, 4):
            for di in range(-3, 4):
                symbol = (re0 + dr, im0 + di)
                if max(abs(symbol[0]), abs(symbol[1])) < 512 and derotate(symbol, theta) == target:
                    return symbol
        return None

    def place_threshold_pilot(self, est, xs, ys, slots, zero=False):
        """Put a pilot pair next to the common test's threshold into the first slot."""
        theta = self.model.phase(est)
        lane, vx, vy = slots[0]
        for _ in range(200):
            if zero:
                a, b = self.boundary[0]
            else:
                # Each score and weight equally often
                kind = self.rng.choice(sorted(self.boundary_kinds))
                a, b = self.rng.choice(self.boundary_kinds[kind])
            if self.rng.random() < 0.5:
                a, b = b, a
            y_x = rotate(rotate(a, -self.model.qx), -vx)
            y_y = rotate(rotate(b, -self.model.qy), -vy)
            x_symbol = self.invert(y_x, theta[lane])
            y_symbol = self.invert(y_y, theta[lane])
            if x_symbol is not None and y_symbol is not None:
                xs[lane], ys[lane] = x_symbol, y_symbol
                return
        raise RuntimeError("no symbol next to the common threshold")

    def estimate(self, angle4, magnitude):
        limit = (1 << (ESTIMATE_WIDTH - 1)) - 1
        re = int(round(magnitude * math.cos(2 * math.pi * angle4)))
        im = int(round(magnitude * math.sin(2 * math.pi * angle4)))
        return (max(-limit, min(limit, re)), max(-limit, min(limit, im)))

    def symbol_at(self, carrier, value, rotation, noise):
        """A QPSK symbol for table value at the carrier phase, turned by a quarter-turn count."""
        angle = carrier + 0.125 + 0.25 * value + 0.25 * rotation
        amplitude = self.rng.uniform(150, 260)
        re = amplitude * math.cos(2 * math.pi * angle) + self.rng.gauss(0, noise)
        im = amplitude * math.sin(2 * math.pi * angle) + self.rng.gauss(0, noise)
        limit = (1 << (SYMBOL_WIDTH - 1)) - 1
        return (max(-limit - 1, min(limit, int(round(re)))), max(-limit - 1, min(limit, int(round(im)))))

    def random_symbol(self):
        return (self.rng.randrange(-512, 512), self.rng.randrange(-512, 512))

    def bubble(self):
        lanes = self.lanes
        est = [(self.rng.randrange(-(1 << 19), 1 << 19), self.rng.randrange(-(1 << 19), 1 << 19))
               for _ in range(lanes)]
        xs = [self.random_symbol() for _ in range(lanes)]
        ys = [self.random_symbol() for _ in range(lanes)]
        slots = []
        lane = self.rng.randrange(lanes)
        slots.append((lane, self.rng.randrange(4), self.rng.randrange(4)))
        self.items.append(dict(valid=0, info=pack_info(lanes, 0, slots, self.rng, garbage=True),
                               est=est, xs=xs, ys=ys, slots=slots, signal=self.rng.randint(0, 1),
                               expected=None))

    def note_restart(self, slots, signal, expected):
        model = self.model
        model.note("restart")
        if slots and signal:
            model.note("restart with pilots")
        if not signal:
            model.note("restart without signal")
        if self.items and not self.items[-1]["valid"]:
            model.note("restart after a bubble")
        if self.items and self.items[-1]["valid"] and self.items[-1]["info"] >> self.info_restart_bit() & 1:
            model.note("restart twice in a row")
        if expected[3]:
            model.note("restart with a correction")

    def info_restart_bit(self):
        return 2 * self.lanes + 11 * pilot_slots(self.lanes)

    def pilot_lanes(self):
        lanes = []
        for k in range(self.lanes):
            if (self.symbol + k - self.pilot_offset) % self.spacing == 0:
                lanes.append(k)
        return lanes

    def beat(self, slope, noise=2.0, magnitude=None, zero_lanes=(), forced_slots=None,
             common_at=None, pilot_noise=8.0, random_phase=False, full_range=False, threshold=False,
             signal=1, restart=0):
        """One accepted beat. The estimate follows four times the carrier."""
        lanes = self.lanes
        phi_before = self.model.phi_last
        if restart:
            self.model.restart()
        est, xs, ys = [], [], []
        carriers = []
        steps = dict([common_at] if isinstance(common_at, tuple) else common_at or [])
        lane_rotation = []
        for k in range(lanes):
            if k in steps:
                # A cycle slip of the estimator looks like a quarter-turn step of the symbols
                self.rot_x = (self.rot_x + steps[k]) % 4
                self.rot_y = (self.rot_y + steps[k]) % 4
            lane_rotation.append((self.rot_x, self.rot_y))
            self.carrier += slope + self.rng.gauss(0, noise * 1e-4)
            carriers.append(self.carrier)
            if k in zero_lanes:
                est.append((0, 0))
            elif random_phase:
                est.append(self.estimate(self.rng.random(), self.rng.uniform(1, 2 ** 19)))
            elif full_range:
                est.append((self.rng.choice([-(1 << 19), (1 << 19) - 1, self.rng.randrange(-(1 << 19), 1 << 19)]),
                            self.rng.choice([-(1 << 19), (1 << 19) - 1, self.rng.randrange(-(1 << 19), 1 << 19)])))
            else:
                mag = magnitude if magnitude is not None else 2 ** self.rng.uniform(3, 19)
                est.append(self.estimate(4 * self.carrier, mag))
            xs.append(self.random_symbol())
            ys.append(self.random_symbol())
        slot_lanes = forced_slots if forced_slots is not None else self.pilot_lanes()
        slots = []
        for lane in slot_lanes:
            vx, vy = self.rng.randrange(4), self.rng.randrange(4)
            rot_x, rot_y = lane_rotation[lane]
            xs[lane] = self.symbol_at(carriers[lane], vx, rot_x, pilot_noise)
            ys[lane] = self.symbol_at(carriers[lane], vy, rot_y, pilot_noise)
            slots.append((lane, vx, vy))
        if threshold and slots:
            self.place_threshold_pilot(est, xs, ys, slots, zero=threshold == "zero")
        self.symbol += lanes
        expected = self.model.beat(est, xs, ys, slots, signal)
        if restart:
            self.note_restart(slots, signal, expected)
            if abs(cordic(*est[0]) - phi_before) > 2048:
                self.model.note("restart hides a crossing at lane 0")
        self.items.append(dict(valid=1, info=pack_info(lanes, 1, slots, self.rng, restart=restart),
                               est=est, xs=xs, ys=ys, slots=slots, signal=signal, expected=expected))


def build(lanes, seed):
    st = Stimulus(lanes, seed)
    rng = st.rng
    per_beat = 48 // lanes

    # Phase rising through the negative real axis exactly at the beat boundary
    st.carrier = (0.5 - 0.004 * (lanes + 0.5)) / 4
    for _ in range(40 * per_beat):
        st.beat(slope=0.001, noise=0.05)
        if rng.random() < 0.2:
            st.bubble()

    # Falling phase, crossing at lane 47 to 0 with bubbles between
    st.carrier = (-0.5 + 0.003 * (lanes + 0.5)) / 4
    for _ in range(20 * per_beat):
        st.beat(slope=-0.00075, noise=0.05)
        for _ in range(rng.randrange(3)):
            st.bubble()

    # Fast phase, differences close to half a turn
    for _ in range(20 * per_beat):
        st.beat(slope=rng.choice([0.124, -0.124, 0.126, -0.126]), noise=20)

    # Random phases and zero estimates
    for _ in range(30 * per_beat):
        zeros = [k for k in range(lanes) if rng.random() < 0.2]
        st.beat(slope=0.0005, random_phase=rng.random() < 0.5, zero_lanes=zeros)
    for _ in range(4):
        st.beat(slope=0.0005, zero_lanes=range(lanes))
        st.bubble()
    for _ in range(10 * per_beat):
        st.beat(slope=0.0, full_range=True)

    # Common slips, injected between pilots and at a pilot lane
    for step in (1, 2, 3, 1, 3, 2):
        for _ in range(4 * per_beat):
            st.beat(slope=0.0003)
        lane = rng.randrange(lanes)
        st.beat(slope=0.0003, common_at=(lane, step))
        if rng.random() < 0.5:
            st.bubble()

    # One polarization rotated, corrected at the second consecutive pilot
    for polarization in ("y", "x", "y", "x", "y", "x"):
        for turns in (1, 2, 3):
            if polarization == "y":
                st.rot_y = (st.rot_y + turns) % 4
            else:
                st.rot_x = (st.rot_x + turns) % 4
            for _ in range(6 * per_beat):
                st.beat(slope=0.0002)
                if rng.random() < 0.3:
                    st.bubble()

    # Three pilots in one beat, the most a beat can hold
    many = [0, 8, 40] if lanes == 48 else [2, 7]
    for step in (1, 2, 3, 0):
        st.beat(slope=0.0002, forced_slots=many, common_at=(many[1], step))
        st.bubble()
        st.rot_y = (st.rot_y + 1) % 4
        st.beat(slope=0.0002, forced_slots=many)
        st.beat(slope=0.0002, forced_slots=many, common_at=(many[-1], 1))

    # Pilots next to the threshold of the common test, and zero pilots on it
    for n in range(60):
        st.beat(slope=0.0002, forced_slots=[rng.randrange(lanes)], threshold="zero" if n < 3 else True)

    # Noisy pilots, so that errors and disagreements of every kind appear
    for _ in range(60 * per_beat):
        st.beat(slope=0.0002, pilot_noise=rng.choice([20.0, 60.0, 120.0]))
        if rng.random() < 0.1:
            st.bubble()

    # Beats without signal, whose pilots leave quadrants and pending differences alone, among slips and
    # rotations of one polarization
    for step in range(12):
        if step % 3 == 0:
            st.rot_y = (st.rot_y + 1 + step % 2) % 4
        for _ in range(3 * per_beat):
            st.beat(slope=0.0002, pilot_noise=rng.choice([8.0, 60.0]), signal=int(rng.random() < 0.6))
            if rng.random() < 0.2:
                st.bubble()
        lane = rng.randrange(lanes)
        st.beat(slope=0.0002, common_at=(lane, 1 + step % 3), signal=step % 2)

    # A pending difference held across a beat without signal, then confirmed
    for turns in (1, 2, 3):
        st.rot_x = (st.rot_x + turns) % 4
        for signal in (1, 0, 0, 1):
            st.beat(slope=0.0002, forced_slots=[rng.randrange(lanes)], signal=signal)
            st.bubble()

    # One polarization turned at one pilot and the other by the same step before the next, so that the
    # pending difference of the first meets a common slip
    for turns in (1, 3, 2):
        lane = rng.randrange(lanes)
        st.rot_x = (st.rot_x + turns) % 4
        st.beat(slope=0.0002, forced_slots=[lane], pilot_noise=2.0)
        st.rot_y = (st.rot_y + turns) % 4
        for _ in range(3):
            st.beat(slope=0.0002, forced_slots=[lane], pilot_noise=2.0)

    # A common step ahead of every pilot of a beat, so that each of them corrects
    for step in (1, 3, 2):
        st.beat(slope=0.0002, forced_slots=many, common_at=[(lane, step) for lane in many])
        st.bubble()

    # Polarizations half a turn apart and turned by half a turn at every later pilot, so that every pilot
    # disagrees, differs from the pending difference and has both pilot errors
    if lanes == 48:
        for _ in range(2):
            st.beat(slope=0.0002, forced_slots=many)
            st.beat(slope=0.0002, forced_slots=many)
            st.rot_x = (st.rot_x + 1) % 4
            st.rot_y = (st.rot_y + 3) % 4
            st.beat(slope=0.0002, forced_slots=many, common_at=[(lane, 2) for lane in many[1:]])

    # Full pilot slots with heavy noise, for every count of pilot errors
    for _ in range(150):
        st.beat(slope=0.0002, forced_slots=many, pilot_noise=rng.choice([60.0, 150.0, 250.0]))

    # Restarts with pilots in the beat, after bubbles, without signal, twice in a row, and between a pending
    # difference and the pilot that would have confirmed it
    for step in range(24):
        for _ in range(rng.randrange(3)):
            st.bubble()
        if step % 6 == 5:
            # The restart beat starts just past the negative real axis, which would count a crossing against
            # the previous angle but not against zero
            slope = 0.001 if step % 12 == 5 else -0.001
            st.carrier = (math.copysign(0.5, slope) - 4 * slope * (lanes + 0.5)) / 4
            st.beat(slope=slope, noise=0.05)
            st.beat(slope=slope, noise=0.05, restart=1)
            continue
        kind = step % 4
        lane = rng.randrange(lanes)
        if kind == 0:
            st.beat(slope=0.0004, forced_slots=many, restart=1)
        elif kind == 1:
            st.beat(slope=0.0004, forced_slots=[lane], restart=1, signal=0)
        elif kind == 2:
            st.beat(slope=0.0004, restart=1)
            st.beat(slope=0.0004, forced_slots=[lane], restart=1)
        else:
            if step % 8 == 3:
                st.rot_x = (st.rot_x + 1 + step % 3) % 4
            else:
                st.rot_y = (st.rot_y + 1 + step % 3) % 4
            st.beat(slope=0.0004, forced_slots=[lane])
            st.beat(slope=0.0004, forced_slots=[], restart=1)
            st.beat(slope=0.0004, forced_slots=[lane])
        for _ in range(3 * per_beat):
            st.beat(slope=0.0004)
            if rng.random() < 0.2:
                st.bubble()
    return st.items, st.model.stats


def write(items, out_dir):
    beats = 0
    with open(os.path.join(out_dir, "stimulus.hex"), "w") as stim, \
            open(os.path.join(out_dir, "expected.hex"), "w") as exp:
        for item in items:
            stim.write("%x %x %x %x %x\n" % (item["info"], item["signal"],
                                             pack_complex(item["est"], ESTIMATE_WIDTH),
                                             pack_complex(item["xs"], SYMBOL_WIDTH),
                                             pack_complex(item["ys"], SYMBOL_WIDTH)))
            if not item["valid"]:
                continue
            theta, qx, qy, slip, ex, ey, monitors = item["expected"]
            flags = (int(slip) << 2) | (int(ey) << 1) | int(ex)
            judged, slip_pilots, pilot_errors, num, den = monitors
            exp.write("%x %x %x %x %x %x %x %x %x\n" % (pack(theta, 14), pack(qx, 2), pack(qy, 2), flags,
                                                        judged, slip_pilots, pilot_errors, num, den))
            beats += 1
    return beats


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lanes", type=int, default=48, choices=(48, 12))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    items, stats = build(args.lanes, args.seed)
    beats = write(items, args.out)
    print("%d items, %d beats" % (len(items), beats))
    for key in sorted(stats):
        print("  %-32s %d" % (key, stats[key]))
    needed = ["common", "apart", "zero estimate", "crossing up at lane 0", "crossing down at lane 0",
              "common correction 1", "common correction 2", "common correction 3",
              "X correction 1", "X correction 2", "X correction 3",
              "Y correction 1", "Y correction 2", "Y correction 3",
              "margin at threshold -1, weight 16", "margin at threshold 0, weight 16",
              "margin at threshold 1, weight 16", "margin at threshold -1, weight 2",
              "margin at threshold 1, weight 2", "confirmation met by an equal rotation",
              "confirmation ahead of the common test",
              "two different rotations, common", "two different rotations, apart",
              "pending left by a common rotation",
              "pilots without signal", "pending kept without signal",
              "judged 0", "judged 1", "judged 2", "slip pilots 0", "slip pilots 1", "slip pilots 2",
              "pilot errors 0", "pilot errors 1", "pilot errors 2", "pilot errors 3", "pilot errors 4",
              "X and Y corrected at one pilot",
              "restart", "restart with pilots", "restart without signal", "restart after a bubble",
              "restart twice in a row", "restart with a correction", "restart hides a crossing at lane 0"]
    if args.lanes == 48:
        needed += ["judged 3", "slip pilots 3", "pilot errors 5", "pilot errors 6"]
    missing = [key for key in needed if not stats.get(key)]
    if missing:
        print("stimulus misses: " + ", ".join(missing))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
