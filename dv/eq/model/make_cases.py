#!/usr/bin/env python3
"""Writes the equalizer's top-level case folders from the JSON definitions in dv/eq/tests/cases."""
import argparse
import json
import math
import multiprocessing
import pathlib
import sys
import zlib

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import eq_channel as ch  # noqa: E402
import eq_model as em  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[3]
CASE_DIR = ROOT / "dv" / "eq" / "tests" / "cases"
DEFAULT_OUT = ROOT / "build" / "eq" / "cases"
CFG_DEFAULTS = {"sink": "always", "ready_pct": 100, "seed": 1, "watchdog": 4000, "check_latency": 0}

# Reads of ID that run before a reset under a sink that can stall, so that every accepted beat has left
DRAIN_READS = 32
UNMAPPED = [0x038, 0x03C, 0x04C, 0x078, 0x07C, 0x080, 0x0FC, 0x100, 0x400, 0xFFC]


def seed_number(value):
    """A seed given by a readable name is the CRC-32 of the name, kept positive for the testbench."""
    if isinstance(value, str):
        return zlib.crc32(value.encode()) & 0x7FFF_FFFF
    return int(value)


def register(name):
    if isinstance(name, int):
        return name
    if name in em.NAMES:
        return em.NAMES[name]
    return int(name, 16)


def number(value):
    """An integer, a string in any base, or a value per build ({"full": ..., "layout": ...})."""
    if isinstance(value, dict):
        value = value[em.BUILD]
    return int(value, 0) if isinstance(value, str) else int(value)


# Channel

def jones(spec):
    if spec is None or spec == "random":
        return "random"
    if spec == "identity":
        return np.eye(2)
    if isinstance(spec, dict) and "retarder" in spec:
        angle = float(spec["retarder"]) * math.pi
        return np.diag([np.exp(1j * angle), np.exp(-1j * angle)])
    if isinstance(spec, dict) and "swap" in spec:
        return np.array([[0, 1], [1, 0]], dtype=complex)
    return np.array([[complex(*v) for v in row] for row in spec])


def make_channel(spec, lanes, seed):
    """Input samples and transmitted symbols of a channel definition: one segment, or a list of them
    concatenated (each with its own seed offset and modulation)."""
    segments = spec.get("segments", [spec])
    parts = []
    for index, segment in enumerate(segments):
        merged = {k: v for k, v in spec.items() if k not in ("segments", "beats")}
        merged.update(segment)
        beats = number(merged.pop("beats"))
        kind = merged.pop("kind", "signal")
        seed_offset = merged.pop("seed_offset", index)
        if kind == "zero":
            zeros = np.zeros(2 * lanes * beats, dtype=complex)
            parts.append({"x": zeros, "y": zeros, "sym_x": np.zeros(lanes * beats, dtype=complex),
                          "sym_y": np.zeros(lanes * beats, dtype=complex), "params": {"kind": "zero"}})
            continue
        if "rotation" in merged:
            merged["rotation"] = jones(merged["rotation"])
        parts.append(ch.generate(beats, lanes, seed + 7919 * seed_offset, **merged))
    out = {key: np.concatenate([p[key] for p in parts]) for key in ("x", "y", "sym_x", "sym_y")}
    out["params"] = [p["params"] for p in parts]
    return out


# Case builder

# Kinds of cycle that an access during traffic can aim to complete in
AIMS = ("accept", "stall", "gap")


class CaseBuilder:
    """Runs the bit-true and float models event by event and records stim.txt and expect.txt.

    Between beats, the testbench runs the accesses queued before a beat in the idle cycles ahead of it, and the
    idle count of the beat must leave room for them. During traffic, each access line also gives the beat it is
    placed before and the kind of cycle it aims to complete in. The testbench then completes it after the
    acceptance of the previous beat and no later than that of the beat it is placed before, and the beats keep
    their idle counts."""

    def __init__(self, name, lanes, sink, traffic=False, random_aims=False, aim_seed=0):
        self.name = name
        self.lanes = lanes
        self.sink = sink
        self.traffic = traffic
        self.random_aims = random_aims
        self.aim_rng = np.random.default_rng([aim_seed, 5])
        self.offer_rng = np.random.default_rng([aim_seed, 7])
        self.span = False  # the access after the last reset was in its access phase at the fall
        self.aim = None  # aim of the accesses of the step being run, None for the default
        self.eq = em.Equalizer(lanes)
        self.fq = em.Equalizer(lanes, float_mode=True)
        self.stim = [f"# {name}, written by dv/eq/model/make_cases.py"]
        self.queue = []
        self.segments = [[]]
        self.edges = []  # accept edge of each beat of the segment, relative to its first
        self.after_reset = False
        self.next_idle = 0
        self.out_x, self.out_y, self.float_x, self.float_y = [], [], [], []
        self.channel_beat = []
        self.segment_of = []
        self.delivered = []
        self.counts = {}

    def count(self, what):
        self.counts[what] = self.counts.get(what, 0) + 1

    # Register lines

    def write(self, addr, data, strb=0xF, expect_err=None):
        addr = register(addr)
        data &= 0xFFFF_FFFF
        err = self.eq.write(addr, data, strb)
        self.fq.write(addr, data, strb)
        if expect_err is not None and expect_err != err:
            raise AssertionError(f"{self.name}: write {addr:03x} answers {err}, case expects {expect_err}")
        self.queue.append((f"W {addr:03x} {data:08x} {strb:x} {err}", self.aim))
        return err

    def read(self, addr, expect=None, mask=0xFFFF_FFFF):
        addr = register(addr)
        data, err = self.eq.read(addr)
        self.fq.read(addr)
        if err:
            mask = 0
        if expect is not None and (data & mask) != (expect & mask):
            raise AssertionError(f"{self.name}: read {addr:03x} gives {data:08x}, case expects {expect:08x}")
        self.queue.append((f"R {addr:03x} {data:08x} {mask:08x} {err}", self.aim))
        return data, err

    def tap_write(self, index, re=None, im=None, expect_err=None):
        self.write(em.ADDR_TAP_INDEX, index)
        errs = []
        if re is not None:
            errs.append(self.write(em.ADDR_TAP_RE, re & 0xFFFF_FFFF, 0xF, expect_err))
        if im is not None:
            errs.append(self.write(em.ADDR_TAP_IM, im & 0xFFFF_FFFF, 0xF, expect_err))
        return errs

    def tap_read(self, index):
        self.write(em.ADDR_TAP_INDEX, index)
        self.read(em.ADDR_TAP_RE)
        self.read(em.ADDR_TAP_IM)

    def command(self, tap_reset=False, clear=False, strb=0xF):
        self.write(em.ADDR_COMMAND, int(bool(tap_reset)) | (int(bool(clear)) << 1), strb)

    def default_aim(self, last_before_beat):
        """Only the last access before a beat can complete with it. In a script it does so, and in the soak it
        aims at any kind."""
        if not last_before_beat:
            return str(self.aim_rng.choice(AIMS[1:]))
        if self.random_aims:
            return str(self.aim_rng.choice(AIMS))
        return "accept"

    def flush(self, beat_follows):
        placed = len(self.segments[-1])
        for index, (line, aim) in enumerate(self.queue):
            if self.traffic:
                if self.after_reset and beat_follows:
                    aim = "accept"
                elif aim is None:
                    aim = self.default_aim(beat_follows and index == len(self.queue) - 1)
                line = f"{line} {placed} {aim}"
            self.stim.append(line)
        self.queue = []

    # Beats and resets

    def beat(self, x, y, idle=0, channel_beat=-1):
        if self.after_reset:
            if len(self.queue) > 1:
                raise ValueError(f"{self.name}: at most one access may run with the first beat after a reset")
            if self.span and not self.queue:
                raise ValueError(f"{self.name}: a reset with an access across its fall needs that access")
            idle = 0
        elif self.traffic:
            idle = max(idle, self.next_idle)
        else:
            idle = max(idle, self.next_idle, 2 * len(self.queue))
        self.next_idle = 0
        self.flush(beat_follows=True)
        self.stim.append(f"B {idle} {em.pack_in_beat(x, y)}")
        ox, oy = self.eq.beat(x, y)
        fx, fy = self.fq.beat(x, y)
        self.segments[-1].append(len(self.out_x))
        self.edges.append(0 if self.after_reset or not self.edges else self.edges[-1] + idle + 1)
        self.out_x.append(ox)
        self.out_y.append(oy)
        self.float_x.append(fx)
        self.float_y.append(fy)
        self.channel_beat.append(channel_beat)
        self.segment_of.append(len(self.segments) - 1)
        self.delivered.append(True)
        self.after_reset = False

    def pause(self, cycles):
        self.next_idle = max(self.next_idle, int(cycles))

    def reset(self, cycles=4, drain=True, offer=False, span=False):
        """With offer, the next beat is offered at the first edges of the reset (a number of them, or a random
        number for true) and is accepted only after the release. With span, the access after the reset starts
        before the fall and completes in the first cycle after the release, so it counts as made after the
        reset, as any access there does."""
        if self.after_reset:
            raise ValueError(f"{self.name}: a reset needs a beat after the one before")
        if self.sink != "always" or self.traffic:
            # Without a drain, which beats are still in flight depends on the sink and on where the accesses
            # fell, so every accepted beat stays expected and the scoreboard accepts a tail cut off in flight
            while drain and len(self.queue) < DRAIN_READS:
                self.read(em.ADDR_ID)
        elif self.edges:
            # A beat accepted at edge a leaves at edge a + Latency. The reset falls after the queued
            # accesses, two edges each, and cuts off every beat that has not left by then.
            # An access across the fall takes its setup phase with the last beat, or after the queued accesses
            cut = self.edges[-1] + 2 * len(self.queue) + (1 if span and self.queue else 0)
            for index, edge in zip(self.segments[-1], self.edges):
                if edge + em.LATENCY > cut:
                    self.delivered[index] = False
        self.flush(beat_follows=False)
        held = int(self.offer_rng.integers(1, cycles + 1)) if offer is True else int(offer)
        if not 0 <= held <= cycles:
            raise ValueError(f"{self.name}: a beat can be offered at 0 to {cycles} edges of the reset")
        self.stim.append(f"X {cycles} {held} {int(bool(span))}" if held or span else f"X {cycles}")
        self.span = bool(span)
        self.eq.reset()
        self.fq.reset()
        self.segments.append([])
        self.edges = []
        self.after_reset = True
        self.count("reset")

    def finish(self, idle=16):
        if self.after_reset:
            raise ValueError(f"{self.name}: the stimulus must not end right after a reset")
        self.flush(beat_follows=False)
        self.stim.append(f"E {idle}")
        expect = []
        for index, segment in enumerate(self.segments):
            if index:
                expect.append("X")
            expect.extend(em.pack_out_beat(self.out_x[i], self.out_y[i]) for i in segment if self.delivered[i])
        return expect

    # Register sweeps

    def sweep(self, what, step_beat):
        eq = self.eq
        if what == "reset_values":
            for addr in list(em.SETTINGS) + [em.ADDR_ID, em.ADDR_COMMAND, em.ADDR_TAP_INDEX, em.ADDR_STATUS,
                                            em.ADDR_BEAT_COUNT, em.ADDR_ERROR_POWER, em.ADDR_DEGEN_COUNT,
                                            em.ADDR_LOS_COUNT, em.ADDR_RELOAD_COUNT, em.ADDR_OMEGA,
                                            em.ADDR_WINDOW_COUNT, em.ADDR_SHIFT_COUNT, em.ADDR_CENTROID]:
                self.read(addr)
            self.tap_read(0)
            self.tap_read((em.TAPS - 1) // 2)
            self.tap_read(3 * em.TAPS + (em.TAPS - 1) // 2)
        elif what == "readback":
            # distinct values everywhere first, then read back, so an aliased address shows
            for addr in em.SETTINGS:
                self.write(addr, (0xA5C3_5A3C ^ (addr * 0x0101_0101 * 37)) & 0xFFFF_FFFF)
            self.write(em.ADDR_TAP_INDEX, 0x5A)
            for addr in list(em.SETTINGS) + [em.ADDR_TAP_INDEX]:
                self.read(addr)
            step_beat()
            for addr in em.SETTINGS:
                self.write(addr, 0xFFFF_FFFF)
                self.read(addr)
                self.write(addr, 0)
                self.read(addr)
            step_beat()
        elif what == "strobes":
            for addr in list(em.SETTINGS) + [em.ADDR_TAP_INDEX]:
                self.write(addr, 0xFFFF_FFFF)
                for lane in range(4):
                    self.write(addr + lane, 0, 1 << lane)
                    self.read(addr)
                    self.write(addr, 0xFFFF_FFFF, 1 << lane)
                    self.read(addr + 3 - lane)
                self.write(addr, 0, 0)
                self.read(addr)
                step_beat()
        elif what == "errors":
            for addr in UNMAPPED:
                self.read(addr)
                self.write(addr, 0xFFFF_FFFF, 0xF, 1)
                self.write(addr + 2, 0, 0x1, 1)
            for addr in em.READ_ONLY:
                before = eq.read(addr)[0]
                self.write(addr, 0xFFFF_FFFF, 0xF, 1)
                self.write(addr, 0, 0xF, 1)
                self.read(addr, before)
            self.read(em.ADDR_COMMAND, 0)
            for index in (4 * em.TAPS, 4 * em.TAPS + 1, 0x7F):
                self.write(em.ADDR_TAP_INDEX, index)
                self.read(em.ADDR_TAP_INDEX, index)
                self.read(em.ADDR_TAP_RE)
                self.read(em.ADDR_TAP_IM)
                self.write(em.ADDR_TAP_RE, 0, 0xF, 1)
                self.write(em.ADDR_TAP_IM, 0, 0xF, 1)
            step_beat()
        elif what == "restore":
            for addr, (_, value) in em.SETTINGS.items():
                self.write(addr, value)
            self.write(em.ADDR_TAP_INDEX, 0)
        else:
            raise ValueError(f"{self.name}: unknown sweep {what}")


# Scripts

class Runner:
    def __init__(self, definition):
        self.definition = definition
        self.name = definition["name"]
        self.seed = seed_number(definition.get("seed", 1))
        self.lanes = em.LANES
        self.cfg = dict(CFG_DEFAULTS, seed=self.seed)
        self.cfg.update(definition.get("cfg", {}))
        accesses = definition.get("accesses", "between_beats")
        if accesses not in ("between_beats", "during_traffic"):
            raise ValueError(f"{self.name}: accesses must be between_beats or during_traffic")
        self.builder = CaseBuilder(self.name, self.lanes, self.cfg["sink"], traffic=accesses == "during_traffic",
                                   random_aims="soak" in definition, aim_seed=self.seed)
        self.channel = make_channel(definition["channel"], self.lanes, self.seed)
        self.channel_beats = len(self.channel["x"]) // (2 * self.lanes)
        self.cursor = 0
        self.rng = np.random.default_rng([self.seed, 3])

    def gaps(self, count, step):
        definition = self.definition
        if "random_gaps" in definition:
            lo, hi = definition["random_gaps"]
            return self.rng.integers(lo, hi + 1, count).tolist()
        pattern = definition.get("gaps", step.get("gaps", [0]))
        if "random_gaps" in step:
            lo, hi = step["random_gaps"]
            return self.rng.integers(lo, hi + 1, count).tolist()
        return [int(pattern[i % len(pattern)]) for i in range(count)]

    def next_beat(self, idle=0):
        if self.cursor >= self.channel_beats:
            raise ValueError(f"{self.name}: script uses more beats than the channel has")
        span = slice(2 * self.lanes * self.cursor, 2 * self.lanes * (self.cursor + 1))
        self.builder.beat(self.channel["x"][span], self.channel["y"][span], idle, self.cursor)
        self.cursor += 1

    def run_step(self, step):
        if step.get("build", em.BUILD) != em.BUILD:
            return
        outer = self.builder.aim
        aim = step.get("aim", outer)
        if aim is not None and aim not in AIMS:
            raise ValueError(f"{self.name}: aim must be one of {', '.join(AIMS)}")
        self.builder.aim = aim
        self.run_one(step)
        self.builder.aim = outer

    def run_one(self, step):
        b = self.builder
        op = step["op"]
        if op == "beats":
            count = self.channel_beats - self.cursor if step["count"] == "rest" else int(step["count"])
            if step.get("to_window_end"):
                count = self.to_window_end()
            for idle in self.gaps(count, step):
                self.next_beat(idle)
        elif op == "write":
            b.write(step["reg"], number(step["data"]), number(step.get("strb", 0xF)), step.get("err"))
        elif op == "read":
            b.read(step["reg"], number(step["expect"]) if "expect" in step else None)
        elif op == "tap_write":
            b.tap_write(int(step["index"]), number(step["re"]) if "re" in step else None,
                        number(step["im"]) if "im" in step else None, step.get("err"))
        elif op == "tap_read":
            indices = range(4 * em.TAPS) if step["index"] == "all" else [int(step["index"])]
            for index in indices:
                b.tap_read(index)
        elif op == "command":
            b.command(step.get("tap_reset", 0), step.get("clear", 0), number(step.get("strb", 0xF)))
        elif op == "pause":
            b.pause(step["cycles"])
        elif op == "reset":
            b.reset(step.get("cycles", 4), step.get("drain", True), step.get("offer", False), step.get("span", False))
        elif op == "monitors":
            for addr in (em.ADDR_STATUS, em.ADDR_BEAT_COUNT, em.ADDR_ERROR_POWER, em.ADDR_DEGEN_COUNT,
                         em.ADDR_LOS_COUNT, em.ADDR_RELOAD_COUNT, em.ADDR_OMEGA, em.ADDR_WINDOW_COUNT,
                         em.ADDR_SHIFT_COUNT, em.ADDR_CENTROID):
                b.read(addr)
        elif op == "expect_model":
            # Model state, so that a case does what its definition says
            value = getattr(b.eq, step["attr"])
            if "min" in step and value < step["min"]:
                raise AssertionError(f"{self.name}: {step['attr']} = {value}, expected at least {step['min']}")
            if "equal" in step and value != step["equal"]:
                raise AssertionError(f"{self.name}: {step['attr']} = {value}, expected {step['equal']}")
        elif op == "sweep":
            b.sweep(step["what"], self.next_beat)
        elif op == "repeat":
            for _ in range(int(step["times"])):
                for inner in step["steps"]:
                    self.run_step(inner)
        else:
            raise ValueError(f"{self.name}: unknown step {op}")

    def to_window_end(self):
        eq = self.builder.eq
        if eq.started and eq.window_position:
            size = 1 << eq.settings.window_log
        else:
            size = 1 << (6 + min(eq.regs[em.ADDR_WINDOW] & 7, 4))
        return size - eq.window_position if eq.window_position else size

    def run(self):
        for step in self.definition["script"]:
            self.run_step(step)
        return self.builder.finish(self.definition.get("end_idle", 16))


# Soak

SOAK_GAPS = ((0.55, 0, 0), (0.25, 1, 3), (0.14, 4, 12), (0.05, 13, 60), (0.01, 61, 400))


class Soak(Runner):
    """One long run mixing gaps, backpressure, mode switches, freeze, tap access, loss of signal and resets,
    drawn from one seed. Decisions look at the model's state, which only steers the stimulus."""

    def gap(self):
        pick = self.rng.random()
        for share, lo, hi in SOAK_GAPS:
            if pick < share:
                return int(self.rng.integers(lo, hi + 1))
            pick -= share
        return 0

    def run(self):
        soak = self.definition["soak"]
        b = self.builder
        eq = b.eq
        rng = self.rng
        resets = set(int(v) for v in rng.integers(200, self.channel_beats - 200, soak.get("resets", 6)))
        b.write(em.ADDR_STEP, number(soak.get("step", em.SETTINGS[em.ADDR_STEP][1])))
        while self.cursor < self.channel_beats:
            m = self.cursor
            if m in resets:
                b.reset(int(rng.integers(2, 7)))
                kind = int(rng.integers(0, 3))
                if kind == 0:
                    b.read(em.ADDR_STATUS)
                elif kind == 1:
                    b.write(em.ADDR_STEP, number(soak.get("step", em.SETTINGS[em.ADDR_STEP][1])))
                else:
                    b.write(em.ADDR_CTRL, 0x18)
                self.next_beat()
                continue
            r = rng.random()
            if r < 0.004:
                # Row centring stays on in most settings, so that its moves meet the rest of the traffic
                ctrl = int(rng.choice([0x30, 0x31, 0x32, 0x33, 0x34, 0x36, 0x38, 0x10, 0x00, 0x3C]))
                b.write(em.ADDR_CTRL, ctrl)
                self.count("ctrl")
            elif r < 0.005:
                b.write(em.ADDR_CENTRE, (int(rng.integers(0, 9)) << 8) | int(rng.integers(0, 11)))
                self.count("centre")
            elif r < 0.006:
                b.write(em.ADDR_WINDOW, (int(rng.integers(0, 20)) << 8) | int(rng.integers(0, 6)))
                self.count("window")
            elif r < 0.008:
                b.write(em.ADDR_STEP, (int(rng.integers(0, 5)) << 24) | (int(rng.choice([0, 0, 12, 16])) << 16)
                        | (int(rng.integers(2, 7)) << 8) | int(rng.integers(2, 6)))
                self.count("step")
            elif r < 0.010:
                b.command(tap_reset=rng.random() < 0.7, clear=rng.random() < 0.3)
                self.count("command")
            elif r < 0.030:
                index = int(rng.integers(0, 4 * em.TAPS + 2))
                if rng.random() < 0.5:
                    b.tap_read(index)
                    self.count("tap_read")
                else:
                    value = int(rng.integers(-(1 << 21), 1 << 21))
                    if rng.random() < 0.3:
                        value = int(eq.H.reshape(-1)[min(index, 4 * em.TAPS - 1)].real)
                    before = eq.tap_writable() and index < 4 * em.TAPS
                    b.tap_write(index, value, value // 3)
                    self.count("tap_write_ok" if before else "tap_write_refused")
            elif r < 0.040:
                b.read(int(rng.choice([em.ADDR_STATUS, em.ADDR_BEAT_COUNT, em.ADDR_ERROR_POWER, em.ADDR_OMEGA,
                                       em.ADDR_WINDOW_COUNT, em.ADDR_LOS_COUNT, em.ADDR_RELOAD_COUNT,
                                       em.ADDR_DEGEN_COUNT, em.ADDR_SHIFT_COUNT, em.ADDR_CENTROID,
                                       em.ADDR_CTRL, em.ADDR_CENTRE, 0xFFC])))
                self.count("read")
            elif r < 0.041:
                b.write(int(rng.choice([em.ADDR_ID, em.ADDR_STATUS, 0x038])), int(rng.integers(0, 1 << 32)))
                self.count("refused_write")
            self.next_beat(self.gap())
        return b.finish(16)

    def count(self, what):
        self.builder.count(what)


def build(definition):
    runner = Soak(definition) if "soak" in definition else Runner(definition)
    expect = runner.run()
    return runner, expect


def write_case(definition, out_dir):
    runner, expect = build(definition)
    b = runner.builder
    folder = pathlib.Path(out_dir) / definition["name"]
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "stim.txt").write_text("\n".join(b.stim) + "\n")
    (folder / "expect.txt").write_text("\n".join(expect) + "\n")
    cfg = runner.cfg
    lines = [f"# {definition['name']}"] + [f"{k}={v}" for k, v in cfg.items()]
    (folder / "case.cfg").write_text("\n".join(lines) + "\n")
    trace = b.eq.trace
    np.savez_compressed(
        folder / "reference.npz",
        lanes=runner.lanes, taps=em.TAPS, centre_delay=em.CENTRE_DELAY,
        sym_x=runner.channel["sym_x"], sym_y=runner.channel["sym_y"],
        channel_beat=np.array(b.channel_beat, dtype=np.int64),
        segment=np.array(b.segment_of, dtype=np.int64),
        delivered=np.array(b.delivered, dtype=bool),
        out_x=np.array(b.out_x).reshape(-1, runner.lanes) if b.out_x else np.zeros((0, runner.lanes)),
        out_y=np.array(b.out_y).reshape(-1, runner.lanes) if b.out_y else np.zeros((0, runner.lanes)),
        float_x=np.array(b.float_x).reshape(-1, runner.lanes), float_y=np.array(b.float_y).reshape(-1, runner.lanes),
        taps_end=b.eq.H, float_taps_end=b.fq.H,
        window_beat=np.array([t["beat"] for t in trace], dtype=np.int64),
        window_error_power=np.array([t["error_power"] for t in trace], dtype=float),
        window_delta=np.array([t["delta"] for t in trace], dtype=float),
        window_dd=np.array([t["dd"] for t in trace], dtype=bool),
        window_flags=np.array([[t["los"], t["reload"], t["reinit"], t["frozen"]] for t in trace], dtype=bool)
        .reshape(-1, 4),
        targets=json.dumps(definition.get("targets", {})),
        params=json.dumps(runner.channel["params"], default=lambda v: np.asarray(v).tolist() if not isinstance(
            v, complex) else [v.real, v.imag]),
        counts=json.dumps(b.counts),
    )
    return folder, len(b.out_x), b.counts


def load_definitions(names=None):
    definitions = []
    for path in sorted(CASE_DIR.glob("*.json")):
        definition = json.loads(path.read_text())
        if "stimulus_of" in definition:
            base = json.loads((CASE_DIR / f"{definition['stimulus_of']}.json").read_text())
            base.update({k: v for k, v in definition.items() if k != "stimulus_of"})
            definition = base
        if names and definition["name"] not in names:
            continue
        definitions.append(definition)
    return definitions


def _job(args):
    definition, out = args
    folder, beats, counts = write_case(definition, out)
    return definition["name"], beats, str(folder), counts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", nargs="*", help="case names, all when none are given")
    parser.add_argument("-o", "--out", default=str(DEFAULT_OUT))
    parser.add_argument("-j", "--jobs", type=int, default=8)
    args = parser.parse_args()
    definitions = load_definitions(args.cases)
    if args.cases and len(definitions) != len(args.cases):
        found = {d["name"] for d in definitions}
        sys.exit(f"unknown case: {', '.join(c for c in args.cases if c not in found)}")
    # longest first, so the soak does not start last
    definitions.sort(key=lambda d: -sum(number(s.get("beats", 0))
                                        for s in d["channel"].get("segments", [d["channel"]])))
    with multiprocessing.Pool(min(args.jobs, len(definitions))) as pool:
        for name, beats, folder, counts in pool.imap_unordered(_job, [(d, args.out) for d in definitions]):
            extra = f" ({', '.join(f'{k} {v}' for k, v in sorted(counts.items()))})" if counts else ""
            print(f"{name}: {beats} beats -> {folder}{extra}", flush=True)
    failed = []
    for definition in definitions:
        other = definition.get("expect_same_as")
        if other:
            mine = (pathlib.Path(args.out) / definition["name"] / "expect.txt").read_text()
            path = pathlib.Path(args.out) / other / "expect.txt"
            if not path.exists() or path.read_text() != mine:
                failed.append(definition["name"])
    if failed:
        sys.exit(f"expect.txt differs from the case it must equal: {', '.join(failed)}")


if __name__ == "__main__":
    main()
