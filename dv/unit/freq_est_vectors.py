#!/usr/bin/env python3
"""Stimulus and expected values for tb_cpr_freq_est, from the frequency loop of doc/design.rst."""
import argparse
import math
import pathlib
import random

TERM_BITS = 12
UPDATE_BITS = 22
SIGNAL_BITS = 16
TURN_BITS = 16
NORM_BITS = 19
THRESHOLD_SHIFT = 12
ARCTAN = [8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5]
TERM_MIN, TERM_MAX = -(1 << (TERM_BITS - 1)), (1 << (TERM_BITS - 1)) - 1
SIGNAL_RESET = 16


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift if shift > 0 else value


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def cordic_turn(x0, y0):
    """Vectoring CORDIC of "Root and cycle count", keeping the 16-bit angle z."""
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
        z %= 1 << TURN_BITS
    return z


def differential_sum(terms, last):
    er = ei = 0
    previous = last
    for re, im in terms:
        er += re * previous[0] + im * previous[1]
        ei += im * previous[0] - re * previous[1]
        previous = (re, im)
    return er, ei


def measure(er, ei):
    """Normalization and arg of E, as a signed angle in 2^-16 turn."""
    m = max(abs(er), abs(ei))
    s = max(0, m.bit_length() - NORM_BITS)
    return signed(cordic_turn(er >> s, ei >> s), TURN_BITS), s


def loop_update(e, gain):
    if gain == 0:
        return 2 * e
    if gain == 1:
        return e
    return rnd(e, gain - 1)


class FreqEstModel:
    def __init__(self, lanes):
        self.lanes = lanes
        self.stats = {}
        self.reset()

    def reset(self):
        self.last = (0, 0)
        self.loop, self.gain, self.threshold = 0, 0, SIGNAL_RESET

    def note(self, key):
        self.stats[key] = self.stats.get(key, 0) + 1

    def beat(self, switch, loop, gain, threshold, terms, restart=0):
        if switch:
            self.loop, self.gain, self.threshold = loop, gain, threshold
        if restart:
            # Lane 0 of a restarted beat pairs with zero
            if self.last != (0, 0):
                self.note("restart drops the last term")
            if switch:
                self.note("restart on a switch")
            self.last = (0, 0)
        er, ei = differential_sum(terms, self.last)
        self.last = terms[-1]
        level = abs(er) + abs(ei)
        limit = self.threshold << THRESHOLD_SHIFT
        signal = int(level >= limit)
        if level - limit in (-1, 0):
            self.note("signal edge %d" % (level - limit))
        e, s = measure(er, ei)
        self.note("shift %d" % s)
        m = max(abs(er), abs(ei))
        if m and (m & (m - 1)) == 0:
            self.note("power of two")
        if er == 0 and ei == 0:
            self.note("zero sum")
        update = loop_update(e, self.gain) if self.loop and signal else 0
        if self.loop and signal:
            self.note("gain %d" % self.gain)
        return signal, update


def pack_terms(terms):
    word = 0
    mask = (1 << TERM_BITS) - 1
    for lane, (re, im) in enumerate(terms):
        word |= (((re & mask) << TERM_BITS) | (im & mask)) << (2 * TERM_BITS * lane)
    digits = (2 * TERM_BITS * len(terms) + 3) // 4
    return f"{word:0{digits}x}"


class Stream:
    """Cycles of stimulus, and the expected flag and update of every accepted beat, in order."""

    def __init__(self, lanes):
        self.model = FreqEstModel(lanes)
        self.lanes = lanes
        self.lines = []
        self.expected = []

    def cycle(self, reset=0, advance=1, valid=0, switch=0, loop=0, gain=0, threshold=0, terms=None,
              restart=0):
        terms = terms or [(0, 0)] * self.lanes
        if reset:
            self.model.reset()
        elif advance and valid:
            self.expected.append(self.model.beat(switch, loop, gain, threshold, terms, restart))
        self.lines.append(f"{reset:x} {advance:x} {valid:x} {switch:x} {restart:x} {loop:x} {gain:x} "
                          f"{threshold:04x} {pack_terms(terms)}")


# Beats of joint terms
def tone(rng, lanes, state, offset, amplitude, noise):
    terms = []
    for _ in range(lanes):
        state["phase"] += 4 * offset
        angle = 2 * math.pi * (state["phase"] + rng.gauss(0, noise))
        re = round(amplitude * math.cos(angle) + rng.gauss(0, noise * amplitude))
        im = round(amplitude * math.sin(angle) + rng.gauss(0, noise * amplitude))
        terms.append((max(TERM_MIN, min(TERM_MAX, re)), max(TERM_MIN, min(TERM_MAX, im))))
    return terms


def random_terms(rng, lanes, kind):
    if kind == "extreme":
        picks = (TERM_MIN, TERM_MIN + 1, -1, 0, 1, TERM_MAX)
        return [(rng.choice(picks), rng.choice(picks)) for _ in range(lanes)]
    if kind == "corner":
        return [(TERM_MIN, TERM_MIN)] * lanes
    if kind == "small":
        return [(rng.randint(-3, 3), rng.randint(-3, 3)) for _ in range(lanes)]
    return [(rng.randint(TERM_MIN, TERM_MAX), rng.randint(TERM_MIN, TERM_MAX)) for _ in range(lanes)]


def pair_products(value, imaginary):
    """Isolated lane pairs (a, b) whose products b conj(a) sum to value in one component."""
    pairs = []
    sign = -1 if value < 0 else 1
    rest = abs(value)
    while rest:
        if rest >= TERM_MAX:
            factor = min(rest // TERM_MAX, TERM_MAX)
            pairs.append((TERM_MAX, factor))
            rest -= TERM_MAX * factor
        else:
            pairs.append((1, rest))
            rest = 0
    terms = []
    for a, b in pairs:
        terms.append(((a, 0), (0, sign * b) if imaginary else (sign * b, 0)))
    return terms


def crafted(lanes, er, ei):
    """A beat with lane 0 at zero and the given differential sum, or None if it needs too many lanes."""
    pairs = pair_products(er, False) + pair_products(ei, True)
    if 1 + 3 * len(pairs) > lanes:
        return None
    terms = [(0, 0)] * lanes
    for index, (a, b) in enumerate(pairs):
        terms[1 + 3 * index] = a
        terms[2 + 3 * index] = b
    return terms


def edge_sums(rng, lanes):
    """Differential sums on the normalization and signal edges, with the threshold that goes with them."""
    out = []
    limit = 2 * TERM_MAX * TERM_MAX * ((lanes - 1) // 6)
    for bits in range(NORM_BITS - 1, 31):
        for base in ((1 << bits) - 1, 1 << bits, (1 << bits) + 1):
            if base > limit:
                continue
            for er, ei in ((base, 0), (-base, 0), (0, base), (0, -base),
                           (base, -rng.randrange(base + 1)), (-rng.randrange(base), base)):
                out.append((er, ei, rng.randrange(1 << SIGNAL_BITS)))
    for level in (0, 1, 4095, 4096, 4097, 8191, 8192, 65535, 65536, 65537, 1 << 22):
        for _ in range(2):
            if level > limit:
                continue
            er = rng.randint(0, level)
            ei = level - er
            er, ei = rng.choice((1, -1)) * er, rng.choice((1, -1)) * ei
            threshold = min((level >> THRESHOLD_SHIFT) + rng.choice((0, 1)), (1 << SIGNAL_BITS) - 1)
            out.append((er, ei, threshold))
    return out


def run(rng, lanes):
    stream = Stream(lanes)
    top_threshold = (1 << SIGNAL_BITS) - 1
    state = {"phase": 0.0}
    settings = {"loop": 0, "gain": 0, "threshold": SIGNAL_RESET}
    pending = None
    # Restart bits on stalled beats and bubbles, which must not act
    stray = {"restart": 0.0}

    def settings_word(switch):
        if switch:
            return settings["loop"], settings["gain"], settings["threshold"]
        return rng.randint(0, 1), rng.randrange(8), rng.randrange(1 << SIGNAL_BITS)

    def step(terms, switch_to=None, force=False, restart=0):
        """One beat, after random stalls and bubbles that carry junk."""
        nonlocal pending
        if switch_to is not None:
            pending = switch_to
        while not force and rng.random() < 0.3:
            junk = random_terms(rng, lanes, "uniform")
            if rng.random() < 0.5:
                stream.cycle(advance=0, valid=rng.randint(0, 1), switch=rng.randint(0, 1),
                             loop=rng.randint(0, 1), gain=rng.randrange(8),
                             threshold=rng.randrange(1 << SIGNAL_BITS), terms=junk,
                             restart=int(rng.random() < stray["restart"]))
            else:
                stream.cycle(valid=0, switch=rng.randint(0, 1), loop=rng.randint(0, 1),
                             gain=rng.randrange(8), threshold=rng.randrange(1 << SIGNAL_BITS),
                             terms=junk, restart=int(rng.random() < stray["restart"]))
        switch = 0
        if pending is not None:
            settings.update(pending)
            pending = None
            switch = 1
        loop, gain, threshold = settings_word(switch)
        stream.cycle(valid=1, switch=switch, loop=loop, gain=gain, threshold=threshold, terms=terms,
                     restart=restart)

    # Reset settings, with the loop off and every update zero
    for _ in range(6):
        step(tone(rng, lanes, state, 0.001, 900, 0.01))

    # Every gain, over tones of either sign, with noise and saturated terms
    for gain in range(8):
        step(tone(rng, lanes, state, 0.002, 1500, 0.02),
             switch_to={"loop": 1, "gain": gain, "threshold": rng.randrange(64)})
        for _ in range(8):
            offset = rng.choice((0.0003, -0.0004, 0.01, -0.02, 0.06, -0.1249, 0.1249))
            step(tone(rng, lanes, state, offset, rng.choice((60, 700, 2047, 2600)), rng.random() * 0.05))
        for kind in ("uniform", "extreme", "corner", "small"):
            step(random_terms(rng, lanes, kind))

    # Normalization and signal edges, each after a beat that ends in a zero lane
    for er, ei, threshold in edge_sums(rng, lanes):
        terms = crafted(lanes, er, ei)
        if terms is None:
            continue
        previous = random_terms(rng, lanes, "uniform")
        previous[-1] = (0, 0)
        step(previous)
        step(terms, switch_to={"loop": 1, "gain": rng.randrange(8), "threshold": threshold})

    # Zero beats, with the threshold at zero so that the flag is set
    step([(0, 0)] * lanes, switch_to={"loop": 1, "gain": 2, "threshold": 0})
    step([(0, 0)] * lanes)
    step([(0, 0)] * lanes, switch_to={"loop": 1, "gain": 0, "threshold": top_threshold})

    # Loop off and back on, and settings switched on consecutive beats
    for _ in range(30):
        switch_to = None
        if rng.random() < 0.4:
            switch_to = {"loop": rng.randint(0, 1), "gain": rng.randrange(8),
                         "threshold": rng.choice((0, 1, 16, 4096, top_threshold, rng.randrange(1 << 12)))}
        kind = rng.choice(("tone", "uniform", "extreme", "small"))
        if kind == "tone":
            terms = tone(rng, lanes, state, rng.uniform(-0.12, 0.12), rng.uniform(10, 2047), 0.02)
        else:
            terms = random_terms(rng, lanes, kind)
        step(terms, switch_to=switch_to, force=rng.random() < 0.5)

    # Restarts between bubbles and stalls, on switching beats and on consecutive beats
    stray["restart"] = 0.3
    for _ in range(12):
        step(tone(rng, lanes, state, 0.01, 1500, 0.02))
        step(tone(rng, lanes, state, 0.01, 1500, 0.02), restart=1)
        step(tone(rng, lanes, state, -0.02, 900, 0.02), restart=1,
             switch_to={"loop": 1, "gain": rng.randrange(8), "threshold": rng.randrange(16)})
        step(tone(rng, lanes, state, 0.03, 2047, 0.02), restart=rng.randint(0, 1), force=True)
        step(random_terms(rng, lanes, rng.choice(("uniform", "extreme", "corner"))), restart=1,
             force=rng.random() < 0.5)
    stray["restart"] = 0.0

    # Reset with beats in flight, then back-to-back beats after it
    stream.cycle(valid=1, terms=random_terms(rng, lanes, "uniform"))
    stream.cycle(reset=1, advance=0)
    settings.update({"loop": 0, "gain": 0, "threshold": SIGNAL_RESET})
    step(tone(rng, lanes, state, 0.003, 1200, 0.01), force=True, restart=1)
    for _ in range(4):
        step(tone(rng, lanes, state, 0.003, 1200, 0.01), force=True)
    step(tone(rng, lanes, state, -0.004, 1200, 0.01), switch_to={"loop": 1, "gain": 0, "threshold": 3})
    for _ in range(20):
        step(tone(rng, lanes, state, -0.004, 1200, 0.01), force=True)
    for _ in range(20):
        stream.cycle(advance=rng.randint(0, 1))
    for _ in range(20):
        stream.cycle()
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
    (args.outdir / "freq_est_stimulus.txt").write_text("\n".join(stream.lines) + "\n")
    mask = (1 << UPDATE_BITS) - 1
    lines = [f"{signal:x} {update & mask:06x}" for signal, update in stream.expected]
    (args.outdir / "freq_est_expected.txt").write_text("\n".join(lines) + "\n")
    print(f"freq_est: {len(stream.lines)} cycles, {len(stream.expected)} beats")
    for key in sorted(stream.model.stats):
        print(f"  {key:24} {stream.model.stats[key]}")
    needed = ["signal edge -1", "signal edge 0", "zero sum", "power of two"] + \
        [f"gain {gain}" for gain in range(8)] + [f"shift {s}" for s in range(0, 9)] + \
        ["restart drops the last term", "restart on a switch"]
    missing = [key for key in needed if not stream.model.stats.get(key)]
    if missing:
        raise SystemExit("stimulus misses: " + ", ".join(missing))


if __name__ == "__main__":
    main()
