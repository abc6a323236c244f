#!/usr/bin/env python3
"""Stimulus and expected values for the cpr_freq unit testbench, from doc/design.rst."""
import argparse
import math
import pathlib
import random

LATENCY = 3
K_DELAY = 18
PHASE_BITS = 24
DELTA_BITS = 22
UPDATE_BITS = 22
SAMPLE_BITS = 8
SYMBOL_BITS = 10


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift if shift > 0 else value


def wrap(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


COS_TABLE = [math.floor(2047 * math.cos(2 * math.pi * r / 1024) + 0.5) for r in range(257)]


def sincos(index):
    quadrant, offset = index >> 8, index & 0xFF
    near, far = COS_TABLE[offset], COS_TABLE[256 - offset]
    return [(near, far), (-far, near), (-near, -far), (far, -near)][quadrant]


def derotate(symbol, index):
    c, s = sincos(index)
    re, im = symbol
    return rnd(re * c + im * s, 10), rnd(im * c - re * s, 10)


class FreqModel:
    """Phase accumulator, offset and the loop's update queue."""

    def __init__(self, lanes):
        self.lanes = lanes
        self.stats = {}
        self.reset()

    def reset(self):
        self.phase = 0
        self.delta = 0
        self.setting = 0
        self.updates = []

    def note(self, key):
        self.stats[key] = self.stats.get(key, 0) + 1

    def beat(self, switch, keep, delta, update, xs, ys, restart=0):
        # The DELTA setting in use changes at every switch, and the shadow is only read there
        if switch:
            self.setting = delta
        if restart:
            # Zero accumulator, offset from the DELTA in use whatever KEEP_DELTA says, and the beat count
            # starts over
            self.phase = 0
            self.updates = []
            if switch:
                self.note("restart on a switch keeping delta" if keep else "restart on a switch loading delta")
            elif self.setting != delta:
                self.note("restart with another shadow delta")
        n = len(self.updates)
        due = self.updates[n - K_DELAY - 1] if n >= K_DELAY + 1 else 0
        if restart or (switch and not keep):
            self.delta = self.setting
            if due:
                self.note("load with queued updates")
        else:
            moved = self.delta + due
            if moved != wrap(moved, DELTA_BITS):
                self.note("wrap up" if due > 0 else "wrap down")
            self.delta = wrap(moved, DELTA_BITS)
            if switch:
                self.note("switch keeping delta")
        self.updates.append(update)
        out_x, out_y = [], []
        for lane in range(self.lanes):
            p = (self.phase + lane * self.delta) % (1 << PHASE_BITS)
            index = rnd(p, 14) % 1024
            out_x.append(derotate(xs[lane], index))
            out_y.append(derotate(ys[lane], index))
        self.phase = (self.phase + self.lanes * self.delta) % (1 << PHASE_BITS)
        return self.delta, out_x, out_y


def pack(values, width):
    word = 0
    for lane, (re, im) in enumerate(values):
        cell = ((re & ((1 << width) - 1)) << width) | (im & ((1 << width) - 1))
        word |= cell << (2 * width * lane)
    digits = (2 * width * len(values) + 3) // 4
    return f"{word:0{digits}x}"


def random_samples(rng, lanes, kind="uniform"):
    low, high = -(1 << (SAMPLE_BITS - 1)), (1 << (SAMPLE_BITS - 1)) - 1
    if kind == "extreme":
        return [(rng.choice((low, high)), rng.choice((low, high))) for _ in range(lanes)]
    if kind == "corner":
        return [(low, low)] * lanes
    return [(rng.randint(low, high), rng.randint(low, high)) for _ in range(lanes)]


class Stream:
    """Cycles of stimulus, the beats that leave the unit, and the offset of every beat.

    The update of beat m is delivered in some cycle after that beat entered and at the latest in the cycle
    in which beat m + K enters, as the estimator does. The delivery policy sets how early.
    """

    def __init__(self, lanes, rng):
        self.model = FreqModel(lanes)
        self.lanes = lanes
        self.rng = rng
        self.lines = []
        self.expected = []
        self.deltas = []
        self.in_flight = []
        self.undelivered = []
        self.beats = 0
        self.policy = "random"

    def deliver_now(self, needed):
        if not self.undelivered:
            return False
        if needed or self.policy == "eager":
            return True
        if self.policy == "lazy":
            return False
        return self.rng.random() < 0.3

    def cycle(self, reset=0, advance=1, valid=0, switch=0, keep=0, delta=0, update=None, xs=None,
              ys=None, restart=0):
        lanes = self.lanes
        xs = xs or random_samples(self.rng, lanes)
        ys = ys or random_samples(self.rng, lanes)
        update_valid, update_value = 0, self.rng.randrange(1 << UPDATE_BITS)
        needed = bool(advance and valid and self.undelivered
                      and self.beats >= self.undelivered[0][0] + K_DELAY)
        if needed:
            self.model.note("update due on arrival")
        if not reset and self.deliver_now(needed):
            update_valid, update_value = 1, self.undelivered.pop(0)[1]
        if reset:
            self.in_flight.clear()
            self.undelivered.clear()
            self.model.reset()
            self.beats = 0
        elif advance:
            for entry in self.in_flight:
                entry[0] += 1
            while self.in_flight and self.in_flight[0][0] == LATENCY:
                self.expected.append(self.in_flight.pop(0)[1])
            if valid:
                if update is None:
                    update = wrap(self.rng.randrange(1 << UPDATE_BITS), UPDATE_BITS)
                if restart:
                    # The updates still owed for earlier beats arrive later and must be dropped
                    if self.undelivered:
                        self.model.note("restart with updates owed")
                    if self.policy == "eager" and len(self.model.updates) >= K_DELAY:
                        self.model.note("restart with updates queued")
                d, out_x, out_y = self.model.beat(switch, keep, delta, update, xs, ys, restart)
                self.deltas.append(d)
                self.in_flight.append([0, (out_x, out_y)])
                self.undelivered.append((self.beats, update))
                self.beats += 1
        self.lines.append(f"{reset:x} {advance:x} {valid:x} {switch:x} {keep:x} {restart:x} "
                          f"{delta & ((1 << DELTA_BITS) - 1):x} {update_valid:x} "
                          f"{update_value & ((1 << UPDATE_BITS) - 1):x} "
                          f"{pack(xs, SAMPLE_BITS)} {pack(ys, SAMPLE_BITS)}")

    def beat(self, **fields):
        """One beat, after random stalls and bubbles."""
        while self.rng.random() < self.gaps:
            advance = self.rng.randint(0, 1)
            self.cycle(advance=advance, valid=0 if advance else self.rng.randint(0, 1),
                       switch=self.rng.randint(0, 1), keep=self.rng.randint(0, 1),
                       delta=self.rng.randrange(1 << DELTA_BITS),
                       restart=int(self.rng.random() < self.stray_restart))
        self.cycle(valid=1, **fields)

    def flush(self):
        for _ in range(LATENCY + 2):
            self.cycle()
        assert not self.in_flight

    gaps = 0.2
    # Restart bits on stalled beats and bubbles, which must not act
    stray_restart = 0.0


def small_update(rng):
    return rng.randint(-(1 << 17), (1 << 17) - 1)


def sign_free(rng):
    return rng.randint(-(1 << 16), (1 << 16) - 1)


def run(rng, lanes):
    stream = Stream(lanes, rng)
    top = (1 << (DELTA_BITS - 1)) - 1
    kinds = ("uniform", "uniform", "extreme", "corner")

    def junk_delta():
        return rng.randrange(1 << DELTA_BITS)

    def plain(update=None, **fields):
        fields.setdefault("delta", junk_delta())
        fields.setdefault("keep", rng.randint(0, 1))
        stream.beat(update=small_update(rng) if update is None else update,
                    xs=random_samples(rng, lanes, rng.choice(kinds)),
                    ys=random_samples(rng, lanes, rng.choice(kinds)), **fields)

    # Zero updates after reset, then the first K + 1 beats apply nothing
    for _ in range(3):
        plain(update=0)
    for policy in ("eager", "random", "lazy"):
        stream.policy = policy
        for _ in range(2 * K_DELAY):
            plain()

    # Loads of the offset with updates still queued, and switches that keep it
    for policy in ("eager", "lazy", "random"):
        stream.policy = policy
        for value in (1, -1, top, -top - 1, 0x12345, -0x0ABCD, 0):
            plain(switch=1, keep=0, delta=value)
            for _ in range(rng.choice((0, 1, 5, 19))):
                plain()
            plain(switch=1, keep=1)
            for _ in range(rng.choice((1, 3, 20))):
                plain()

    # Wrap at plus and minus 1/8 turn, with large updates
    stream.policy = "random"
    for value, sign in ((top - 1000, 1), (-top - 1 + 1000, -1)):
        plain(switch=1, keep=0, delta=value)
        for _ in range(2 * K_DELAY):
            plain(update=sign * rng.randint(0, 1 << 17))
        for _ in range(K_DELAY):
            plain(update=wrap(rng.randrange(1 << UPDATE_BITS), UPDATE_BITS))

    # Back to back, without gaps
    stream.gaps = 0.0
    stream.policy = "lazy"
    for _ in range(3 * K_DELAY):
        plain()
    stream.policy = "eager"
    for _ in range(2 * K_DELAY):
        plain()

    # Restarts with updates queued and owed, between bubbles and stalls, and on switching beats
    stream.gaps = 0.3
    stream.stray_restart = 0.3
    for policy in ("lazy", "eager", "random"):
        stream.policy = policy
        for _ in range(K_DELAY + 3):
            plain(update=sign_free(rng))
        plain(restart=1, delta=rng.randint(-top - 1, top))
        for _ in range(rng.choice((0, 2, 7))):
            plain()
        plain(restart=1, switch=1, keep=1, delta=rng.randint(-top - 1, top))
        for _ in range(K_DELAY + 4):
            plain()
        plain(restart=1, switch=1, keep=0, delta=rng.randint(-top - 1, top))
        for _ in range(2 * K_DELAY):
            plain()

    # Restarts on consecutive beats and a few beats apart, without gaps
    stream.gaps = 0.0
    for policy in ("lazy", "eager"):
        stream.policy = policy
        for _ in range(K_DELAY + 1):
            plain()
        for spacing in (1, 1, 2, 3, 5, 17, 18, 19):
            plain(restart=1, delta=rng.randint(-top - 1, top))
            for _ in range(spacing - 1):
                plain()
        for _ in range(2 * K_DELAY):
            plain()
    stream.stray_restart = 0.0

    # Reset with updates queued, then a fresh start
    stream.gaps = 0.3
    stream.policy = "random"
    stream.cycle(advance=1)
    stream.cycle(reset=1, advance=0)
    for _ in range(3 * K_DELAY):
        plain()
    plain(switch=1, keep=0, delta=rng.randint(-top - 1, top))
    for _ in range(2 * K_DELAY):
        plain()

    # Reset, and a restart on the first beat after it
    stream.cycle(advance=1)
    stream.cycle(reset=1, advance=0)
    plain(restart=1, delta=rng.randint(-top - 1, top))
    for _ in range(2 * K_DELAY):
        plain()
    for _ in range(2 * K_DELAY):
        stream.cycle(advance=rng.randint(0, 1))
    stream.flush()
    return stream


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir", type=pathlib.Path)
    parser.add_argument("--lanes", type=int, default=48)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    stream = run(rng, args.lanes)
    args.outdir.mkdir(parents=True, exist_ok=True)
    (args.outdir / "freq_stimulus.txt").write_text("\n".join(stream.lines) + "\n")
    lines = [f"{pack(x, SYMBOL_BITS)} {pack(y, SYMBOL_BITS)}" for x, y in stream.expected]
    (args.outdir / "freq_expected.txt").write_text("\n".join(lines) + "\n")
    mask = (1 << DELTA_BITS) - 1
    (args.outdir / "freq_delta.txt").write_text("\n".join(f"{d & mask:06x}" for d in stream.deltas) + "\n")
    print(f"freq: {len(stream.lines)} cycles, {len(stream.expected)} beats checked")
    for key in sorted(stream.model.stats):
        print(f"  {key:28} {stream.model.stats[key]}")
    needed = ["load with queued updates", "switch keeping delta", "wrap up", "wrap down",
              "update due on arrival", "restart with updates owed", "restart with updates queued",
              "restart on a switch keeping delta", "restart on a switch loading delta",
              "restart with another shadow delta"]
    missing = [key for key in needed if not stream.model.stats.get(key)]
    if missing:
        raise SystemExit("stimulus misses: " + ", ".join(missing))


if __name__ == "__main__":
    main()
