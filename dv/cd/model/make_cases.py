#!/usr/bin/env python3
"""Writes the dispersion compensator's top-level case folders from the JSON definitions in dv/cd/tests/cases."""
import argparse
import importlib
import json
import multiprocessing
import pathlib
import sys
import zlib

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import cd_arith as ca  # noqa: E402
import cd_model as cm  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[3]
CASE_DIR = ROOT / "dv" / "cd" / "tests" / "cases"
DEFAULT_OUT = ROOT / "build" / "cd" / "cases"
CFG_DEFAULTS = {"sink": "always", "ready_pct": 100, "seed": 1, "watchdog": 4000, "check_latency": 0}
AIMS = ("accept", "stall", "gap")
UNMAPPED = [0x014, 0x018, 0x01C, 0x028, 0x02C, 0x03C, 0x04C, 0x050, 0x0FC, 0x100, 0x7FC, 0xFFC]

# Reads of ID ahead of a reset or the end when the sink can stall, so that every accepted beat has left
DRAIN_READS = 150
DRAIN_CYCLES = 300
END_IDLE_ALWAYS = 40
END_IDLE_STALLING = 400

# CHIRP at the range edges, +5,000 ps/nm needing a negative chirp
CHIRP_PLUS_5000 = {"full": -5378022, "layout": -16 * 5378022}
EDGE_ROLLOFF_02 = {"full": 39, "layout": 10}


VERDICT = {True: "PASS", False: "FAIL", None: "SKIP"}


class CaseError(Exception):
    pass


def seed_number(value):
    """A seed given by a readable name is the CRC-32 of the name, kept positive for the testbench."""
    if isinstance(value, str):
        return zlib.crc32(value.encode()) & 0x7FFF_FFFF
    return int(value)


def register(name):
    if isinstance(name, int):
        return name
    if name in cm.NAMES:
        return cm.NAMES[name]
    return int(name, 16)


def number(value, build):
    """An integer, a string in any base, a named constant, or a value per build ({"full": ..., "layout": ...})."""
    if isinstance(value, dict):
        value = value[build]
    if isinstance(value, str):
        named = {"CHIRP_PLUS_5000": CHIRP_PLUS_5000[build], "CHIRP_MINUS_5000": -CHIRP_PLUS_5000[build],
                 "EDGE_ROLLOFF_02": EDGE_ROLLOFF_02[build], "N": ca.BUILDS[build]["points"],
                 "N/2": ca.BUILDS[build]["points"] // 2}
        if value in named:
            return named[value]
        return int(value, 0)
    return int(value)


# Input samples

class Source:
    """Beats of input samples drawn from a seed, or taken from a channel."""

    def __init__(self, definition, build, seed, channel_seed):
        self.build = build
        self.samples = ca.BUILDS[build]["samples"]
        self.rng = np.random.default_rng([seed, 1])
        self.default = definition.get("input", {"kind": "random"})
        self.channel = None
        self.cursor = 0
        if "channel" in definition:
            try:
                channel = importlib.import_module("cd_channel")
            except ImportError as error:
                raise CaseError(f"{definition['name']}: a channel case needs dv/cd/model/cd_channel.py ({error})")
            beats = int(definition.get("beats", 0)) or count_beats(definition)
            x, y, meta = channel.generate(definition["channel"], beats, build, channel_seed)
            self.channel = (np.asarray(x), np.asarray(y), meta)

    def next(self, spec=None):
        spec = spec or self.default
        m = self.samples
        if self.channel is not None and spec is self.default:
            x, y, _ = self.channel
            if (self.cursor + 1) * m > len(x):
                raise CaseError("the script uses more beats than the channel has")
            span = slice(self.cursor * m, (self.cursor + 1) * m)
            self.cursor += 1
            return x[span], y[span]
        kind = spec.get("kind", "random")
        if kind == "random":
            return tuple(self.rng.integers(-128, 128, m) + 1j * self.rng.integers(-128, 128, m) for _ in "xy")
        if kind == "gaussian":
            rms = float(spec.get("rms", 32))
            return tuple(np.clip(np.round(self.rng.normal(0, rms, m)), -128, 127)
                         + 1j * np.clip(np.round(self.rng.normal(0, rms, m)), -128, 127) for _ in "xy")
        if kind == "full_scale":
            return tuple(self.rng.choice([-128, 127], m) + 1j * self.rng.choice([-128, 127], m) for _ in "xy")
        if kind == "zero":
            return np.zeros(m, dtype=complex), np.zeros(m, dtype=complex)
        if kind == "constant":
            value = complex(*spec["value"])
            return np.full(m, value), np.full(m, value if spec.get("pol", "xy") == "xy" else 0)
        if kind == "impulse":
            lane = number(spec["lane"], self.build) if spec["lane"] != "last" else m - 1
            x = np.zeros(m, dtype=complex)
            y = np.zeros(m, dtype=complex)
            (x if spec.get("pol", "x") == "x" else y)[lane] = complex(*spec.get("value", [127, 0]))
            return x, y
        raise CaseError(f"unknown input kind {kind}")


def count_beats(definition):
    total = 0

    def walk(steps, times=1):
        nonlocal total
        for step in steps:
            if step["op"] == "beats":
                total += times * int(step["count"])
            elif step["op"] == "repeat":
                walk(step["steps"], times * int(step["times"]))
    walk(definition.get("script", []))
    if "script" not in definition:
        total += int(definition.get("beats", 0))
    return total + int(definition.get("soak", {}).get("beats", 0))


# Case builder

class CaseBuilder:
    """Runs the model line by line and records stim.txt and expect.txt.

    Between beats, each line starts in the cycle after the one before ended, so the model's timeline is the
    testbench's under an always-ready sink. During traffic, accesses queue up before the next beat and their
    lines name that beat and an aim."""

    def __init__(self, name, build, sink, seed):
        self.name = name
        self.build = build
        self.sink = sink
        self.model = cm.Compensator(build)
        self.model.set_timing(sink_always=sink == "always", traffic=False)
        self.traffic = False
        self.aim = None
        self.aim_rng = np.random.default_rng([seed, 5])
        self.random_aims = False
        self.stim = [f"# {name}, written by dv/cd/model/make_cases.py"]
        self.queue = []
        self.segments = [[]]
        self.delivered = {}
        self.counts = {}
        self.segment_lines = 0
        self.beats_in_segment = 0
        self.span_due = False
        self.hold_due = False

    def count(self, what):
        self.counts[what] = self.counts.get(what, 0) + 1

    def fail(self, message):
        raise CaseError(f"{self.name}: {message}")

    def set_mode(self, accesses):
        if accesses not in ("between_beats", "during_traffic"):
            self.fail("accesses must be between_beats or during_traffic")
        if self.segment_lines:
            self.fail("a reset segment runs its accesses either between beats or during traffic")
        self.traffic = accesses == "during_traffic"
        self.model.set_timing(traffic=self.traffic)

    def _line(self, text):
        self.span_due = False
        self.segment_lines += 1
        if self.traffic:
            self.queue.append((text, self.aim))
        else:
            self.stim.append(text)

    # Register lines

    def write(self, addr, data, strb=0xF, expect_err=None):
        addr = register(addr)
        data &= 0xFFFF_FFFF
        try:
            err = self.model.write(addr, data, strb)
        except cm.Uncertain as error:
            self.fail(f"write {addr:03x} {data:08x}: {error}")
        if expect_err is not None and int(expect_err) != err:
            self.fail(f"write {addr:03x} {data:08x} {strb:x} answers PSLVERR {err}, the case expects {expect_err}")
        self._line(f"W {addr:03x} {data:08x} {strb:x} {err}")
        self.count("refused" if err else "write")
        return err

    def read(self, addr, expect=None, mask=0xFFFF_FFFF, expect_err=None):
        addr = register(addr)
        try:
            data, err, certain = self.model.read(addr)
        except cm.Uncertain as error:
            self.fail(f"read {addr:03x}: {error}")
        if expect_err is not None and int(expect_err) != err:
            self.fail(f"read {addr:03x} answers PSLVERR {err}, the case expects {expect_err}")
        if expect is not None:
            if mask & ~certain:
                self.fail(f"read {addr:03x}: bits {mask & ~certain:08x} are not certain here")
            if (data ^ expect) & mask:
                self.fail(f"read {addr:03x} gives {data:08x}, the case expects {expect:08x} under {mask:08x}")
        self._line(f"R {addr:03x} {data:08x} {certain:08x} {err}")
        self.count("refused" if err else "read")
        return data, err, certain

    def idle(self, cycles):
        if self.traffic:
            self.fail("idle lines belong to between-beat segments")
        self.no_span_due()
        self.model.idle(cycles)
        self.stim.append(f"C {int(cycles)}")
        self.segment_lines += 1

    def default_aim(self, last_before_beat):
        if self.random_aims:
            return str(self.aim_rng.choice(AIMS if last_before_beat else AIMS[1:]))
        if not last_before_beat:
            return str(self.aim_rng.choice(AIMS[1:]))
        return "accept"

    def flush(self, beat_follows):
        placed = self.beats_in_segment
        first_after_reset = self.model.after_reset
        if first_after_reset and beat_follows and len(self.queue) > 1:
            self.fail("during traffic, at most one access may run with the first beat after a reset")
        for index, (line, aim) in enumerate(self.queue):
            if first_after_reset and beat_follows:
                aim = "accept"
            elif aim is None:
                aim = self.default_aim(beat_follows and index == len(self.queue) - 1)
            self.stim.append(f"{line} {placed} {aim}")
        self.queue = []

    # Beats and resets

    def no_span_due(self):
        if self.span_due:
            self.fail("the first line after a reset that an access spans must be that access")

    def beat(self, x, y, idle=0):
        self.no_span_due()
        self.hold_due = False
        if self.traffic:
            self.flush(beat_follows=True)
        index = self.model.beat(x, y, idle)
        self.stim.append(f"B {int(idle)} {cm.pack_beat(x, y)}")
        self.segments[-1].append(index)
        self.beats_in_segment += 1
        self.segment_lines += 1
        return index

    def drain(self):
        """Lets every accepted beat leave before a reset or the end."""
        if self.sink == "always":
            if not self.traffic:
                self.idle(self.model.latency + 2)
            else:
                for _ in range(self.model.latency // 2 + 2):
                    self.read(cm.ADDR_ID)
        elif self.traffic:
            for _ in range(DRAIN_READS):
                self.read(cm.ADDR_ID)
        else:
            self.idle(DRAIN_CYCLES)

    def ends_with_lone_beat(self):
        """The segment's last line is a beat, and during traffic no access was placed before it."""
        lines = [line for line in self.stim if not line.startswith("#")]
        if not lines or not lines[-1].startswith("B "):
            return False
        return not (self.traffic and len(lines) > 1 and lines[-2][0] in "WR")

    def reset(self, cycles=4, drain=True, hold=0, span=False):
        """An X line. With hold, the next beat stays offered across the fall for that many reset cycles, and
        with span the next line, an access, sets up in the last cycle before the reset."""
        self.no_span_due()
        if self.hold_due:
            self.fail("a reset that holds a beat across its fall needs a beat after it")
        if drain:
            self.drain()
        if self.traffic:
            self.flush(beat_follows=False)
        if hold or span:
            if not 0 <= hold <= cycles:
                self.fail(f"a beat held for {hold} cycles of a reset of {cycles}")
            # The access sets up in the cycle that takes the last beat, which must carry no access of its own
            if not self.ends_with_lone_beat():
                self.fail("a reset with a beat held or an access spanning its fall must follow a beat without an "
                          "access")
        delivered = self.model.reset_line(cycles)
        if delivered is not None:
            for index in self.segments[-1]:
                self.delivered[index] = index in delivered
        # Under backpressure the model cannot tell which beats left before the reset. The testbench accepts
        # expected beats that a reset cut off in flight, so every beat of the segment stays expected.
        if hold or span:
            self.stim.append(f"X {int(cycles)} {int(hold)} {int(bool(span))}")
            self.count("reset_across_fall")
        else:
            self.stim.append(f"X {int(cycles)}")
        self.segments.append([])
        self.segment_lines = 0
        self.beats_in_segment = 0
        self.span_due = bool(span)
        self.hold_due = hold > 0
        self.count("reset")

    def finish(self):
        self.no_span_due()
        if self.hold_due:
            self.fail("a reset that holds a beat across its fall needs a beat after it")
        self.drain()
        if self.traffic:
            self.flush(beat_follows=False)
        self.stim.append(f"E {END_IDLE_ALWAYS if self.sink == 'always' else END_IDLE_STALLING}")
        expect = []
        for number_, segment in enumerate(self.segments):
            if number_:
                expect.append("X")
            for index in segment:
                if self.delivered.get(index, True):
                    x, y, _ = self.model.output(index)
                    expect.append(cm.pack_beat(x, y))
        return expect

    # Composite steps

    def coef_write(self, values, start=0):
        """Writes bins start onward of the shadow bank through COEF_DATA, one COEF_INDEX write first."""
        self.write(cm.ADDR_COEF_INDEX, start)
        errors = []
        for re, im in values:
            errors.append(self.write(cm.ADDR_COEF_DATA, cm.pack_coef(re, im)))
        return errors

    def coef_read(self, active, count=None, start=0):
        self.write(cm.ADDR_COEF_INDEX, start | (int(active) << 16))
        return [self.read(cm.ADDR_COEF_DATA) for _ in range(count or self.model.points)]

    def command(self, apply=False, generate=False, clear=False, strb=0xF, expect_err=None):
        data = int(bool(apply)) * cm.APPLY | int(bool(generate)) * cm.GENERATE | int(bool(clear)) * cm.CLEAR
        return self.write(cm.ADDR_COMMAND, data, strb, expect_err)


# Scripts

class Runner:
    def __init__(self, definition, build):
        self.definition = definition
        self.build = build
        self.name = definition["name"]
        self.seed = seed_number(definition.get("seed", self.name))
        self.cfg = dict(CFG_DEFAULTS, seed=self.seed)
        self.cfg.update(definition.get("cfg", {}))
        self.builder = CaseBuilder(self.name, build, self.cfg["sink"], self.seed)
        self.builder.set_mode(definition.get("accesses", "between_beats"))
        self.source = Source(definition, build, self.seed, definition.get("seed", self.name))
        self.rng = np.random.default_rng([self.seed, 3])
        self.gap_rng = np.random.default_rng([self.seed, 4])
        self.hold_rng = np.random.default_rng([self.seed, 6])
        self.checks = []
        self.labels = {}

    def n(self, value):
        return number(value, self.build)

    def gaps(self, count, step):
        spec = step.get("random_gaps", self.definition.get("random_gaps"))
        if spec is not None:
            return self.gap_rng.integers(spec[0], spec[1] + 1, count).tolist()
        pattern = step.get("gaps", self.definition.get("gaps", [0]))
        return [int(pattern[i % len(pattern)]) for i in range(count)]

    def next_beat(self, idle=0, spec=None):
        x, y = self.source.next(spec)
        return self.builder.beat(x, y, idle)

    def run_step(self, step):
        outer = self.builder.aim
        aim = step.get("aim", outer)
        if aim is not None and aim not in AIMS:
            raise CaseError(f"{self.name}: aim must be one of {', '.join(AIMS)}")
        self.builder.aim = aim
        self.run_one(step)
        self.builder.aim = outer

    def run_one(self, step):
        b = self.builder
        model = b.model
        op = step["op"]
        if op == "beats":
            indices = []
            for idle in self.gaps(int(step["count"]), step):
                indices.append(self.next_beat(idle, step.get("input")))
            if "label" in step:
                self.labels[step["label"]] = indices
        elif op == "write":
            b.write(step["reg"], self.n(step["data"]), self.n(step.get("strb", 0xF)), step.get("err"))
        elif op == "read":
            b.read(step["reg"], self.n(step["expect"]) if "expect" in step else None,
                   self.n(step.get("mask", 0xFFFF_FFFF)), step.get("err"))
        elif op == "command":
            b.command(step.get("apply"), step.get("generate"), step.get("clear"), self.n(step.get("strb", 0xF)),
                      step.get("err"))
        elif op == "idle":
            b.idle(self.n(step["cycles"]))
        elif op == "reset":
            cycles = self.n(step.get("cycles", 4))
            hold = step.get("hold", 0)
            hold = int(self.hold_rng.integers(1, cycles + 1)) if hold == "random" else self.n(hold)
            b.reset(cycles, step.get("drain", True), hold, step.get("span", False))
            if "accesses" in step:
                b.set_mode(step["accesses"])
        elif op == "drain":
            b.drain()
        elif op == "comment":
            b.stim.append(f"# {step['text']}")
        elif op == "generate":
            b.write(cm.ADDR_CHIRP, self.n(step["chirp"]) & 0xFFFF_FFFF)
            b.write(cm.ADDR_EDGE, self.n(step["edge"]))
            b.command(generate=True, expect_err=0)
            if step.get("wait", True):
                b.idle(model.points + cm.GENERATE_EXTRA)
            if step.get("check", True):
                self.check_shadow(ca.generate(self.n(step["chirp"]), self.n(step["edge"]), model.points,
                                              model.history))
        elif op == "apply":
            b.command(apply=True, expect_err=step.get("err", 0))
            if step.get("wait", False):
                b.idle(model.load_delay)
        elif op == "coef_write":
            values = self.bank_values(step)
            start = self.n(step.get("start", 0))
            errors = b.coef_write(values, start)
            if "err" in step and any(e != step["err"] for e in errors):
                raise CaseError(f"{self.name}: a coefficient write answered other than {step['err']}")
            if step.get("readback"):
                for offset, (data, err, _) in enumerate(b.coef_read(0, len(values), start)):
                    if err or data != cm.pack_coef(*values[offset]):
                        raise CaseError(f"{self.name}: shadow bin {start + offset} reads {data:08x}")
            self.written = (start, values)
        elif op == "coef_read":
            start = self.n(step.get("start", 0))
            reads = b.coef_read(step.get("active", 0), step.get("count"), start)
            if step.get("expect_written"):
                first, values = self.written
                for offset, (data, err, _) in enumerate(reads):
                    re, im = values[(start + offset - first) % len(values)]
                    if err or data != cm.pack_coef(re, im):
                        raise CaseError(f"{self.name}: bin {start + offset} reads {data:08x}, written "
                                        f"{cm.pack_coef(re, im):08x}")
        elif op == "check_shadow":
            self.check_shadow(None)
        elif op == "poll":
            for _ in range(int(step["reads"])):
                b.read(step["reg"])
                if step.get("every", 2) > 2:
                    b.idle(step["every"] - 2)
        elif op == "sweep":
            self.sweep(step["what"])
        elif op in ("impulse_check", "delay_check"):
            self.checks.append(dict(step))
        elif op == "repeat":
            for _ in range(int(step["times"])):
                for inner in step["steps"]:
                    self.run_step(inner)
        else:
            raise CaseError(f"{self.name}: unknown step {op}")

    def bank_values(self, step):
        kind = step.get("bank", "random")
        n = self.builder.model.points
        if kind == "random":
            return [tuple(v) for v in self.rng.integers(-1024, 1025, (n, 2))]
        if kind == "extreme":
            return [tuple(v) for v in self.rng.choice([-1024, 1024], (n, 2))]
        if kind == "values":
            return [tuple(self.n(p) for p in v) for v in step["values"]]
        if kind == "delay":
            re, im = ca.delay_bank(n)
            return list(zip(re.tolist(), im.tolist()))
        raise CaseError(f"{self.name}: unknown bank {kind}")

    def check_shadow(self, expected):
        """Reads the whole shadow bank back and checks it against the model (and a reference bank)."""
        b = self.builder
        if expected is not None:
            model_bank = b.model.shadow
            if not (np.array_equal(model_bank[0], expected[0]) and np.array_equal(model_bank[1], expected[1])):
                raise CaseError(f"{self.name}: the model's shadow bank differs from the generator's")
        for index, (data, err, certain) in enumerate(b.coef_read(0)):
            if err or certain != 0xFFFF_FFFF:
                raise CaseError(f"{self.name}: shadow read of bin {index} not certain or refused")
            if expected is not None and data != cm.pack_coef(expected[0][index], expected[1][index]):
                raise CaseError(f"{self.name}: shadow bin {index} reads {data:08x}")

    # Register sweeps

    def sweep(self, what):
        b = self.builder
        model = b.model
        settings = [cm.ADDR_CHIRP, cm.ADDR_EDGE, cm.ADDR_POWER_WINDOW, cm.ADDR_COEF_INDEX]
        if what == "reset_values":
            expected = {cm.ADDR_ID: cm.ID_VALUE, cm.ADDR_COMMAND: 0, cm.ADDR_CHIRP: 0, cm.ADDR_EDGE: model.points // 2,
                        cm.ADDR_POWER_WINDOW: 10, cm.ADDR_COEF_INDEX: 0, cm.ADDR_STATUS: 0, cm.ADDR_BEAT_COUNT: 0,
                        cm.ADDR_SAT_COUNT: 0, cm.ADDR_POWER_X: 0, cm.ADDR_POWER_Y: 0, cm.ADDR_POWER_COUNT: 0}
            for addr, value in expected.items():
                b.read(addr, value)
            delay = ca.delay_bank(model.points)
            for active in (0, 1):
                for index, (data, _, _) in enumerate(b.coef_read(active)):
                    if data != cm.pack_coef(delay[0][index], delay[1][index]):
                        raise CaseError(f"{self.name}: reset bank bin {index} reads {data:08x}")
            b.write(cm.ADDR_COEF_INDEX, 0)
        elif what == "readback":
            values = {cm.ADDR_CHIRP: 0xA5C3_5A3C, cm.ADDR_EDGE: 0x5A, cm.ADDR_POWER_WINDOW: 0x7,
                      cm.ADDR_COEF_INDEX: 0x1_0025}
            for addr, value in values.items():
                b.write(addr, 0xFFFF_FFFF)
                b.read(addr, cm.FIELD_MASK[addr])
                b.write(addr, value)
            for addr, value in values.items():
                b.read(addr, value)
            for addr in settings:
                b.write(addr, 0)
                b.read(addr, 0)
        elif what == "strobes":
            for addr in settings:
                for lane in range(4):
                    b.write(addr, 0xFFFF_FFFF)
                    b.write(addr + lane, 0, 1 << lane)
                    b.read(addr, cm.FIELD_MASK[addr] & ~(0xFF << (8 * lane)))
                    b.write(addr, 0)
                    b.write(addr, 0xFFFF_FFFF, 1 << lane)
                    b.read(addr + 3 - lane, cm.FIELD_MASK[addr] & (0xFF << (8 * lane)))
                b.write(addr, 0)
                b.write(addr, 0x1234_5678, 0)
                b.read(addr, 0)
            b.write(cm.ADDR_EDGE, model.points // 2)
            b.write(cm.ADDR_POWER_WINDOW, 10)
            # COMMAND acts only with PSTRB[0], whatever the other lanes hold
            b.write(cm.ADDR_COMMAND, 0x3, 0xE, 0)
            b.read(cm.ADDR_STATUS, 0, 0x3)
        elif what == "errors":
            for addr in UNMAPPED:
                b.read(addr, 0, expect_err=1)
                b.write(addr, 0xFFFF_FFFF, 0xF, 1)
                b.write(addr + 2, 0, 0x1, 1)
            for addr in cm.READ_ONLY:
                b.write(addr, 0xFFFF_FFFF, 0xF, 1)
                b.write(addr, 0, 0x3, 1)
                b.write(addr, 0, 0x0, 1)
            b.read(cm.ADDR_COMMAND, 0)
            b.command(apply=True, generate=True, expect_err=1)
            b.command(apply=True, generate=True, clear=True, expect_err=1)
            for index in (model.points, model.points + 1, 0xFF):
                b.write(cm.ADDR_COEF_INDEX, index)
                b.read(cm.ADDR_COEF_INDEX, index)
                b.read(cm.ADDR_COEF_DATA, 0, expect_err=1)
                b.write(cm.ADDR_COEF_DATA, 0, 0xF, 1)
                b.read(cm.ADDR_COEF_INDEX, index)
                b.write(cm.ADDR_COEF_INDEX, index | 1 << 16)
                b.read(cm.ADDR_COEF_DATA, 0, expect_err=1)
            b.write(cm.ADDR_COEF_INDEX, 1 << 16 | 5)
            b.write(cm.ADDR_COEF_DATA, 0x0000_0400, 0xF, 1)
            b.read(cm.ADDR_COEF_INDEX, 1 << 16 | 5)
            b.write(cm.ADDR_COEF_INDEX, 5)
            for strb in (0x0, 0x1, 0x3, 0x7, 0xE, 0xC):
                b.write(cm.ADDR_COEF_DATA, 0x0000_0400, strb, 1)
            for re, im in ((1025, 0), (0, 1025), (-1025, 0), (0, -1025), (0x7FFF, 0), (0x8000, 0x8000),
                           (0x0400, 0x1400)):
                b.write(cm.ADDR_COEF_DATA, (im & 0xFFFF) << 16 | (re & 0xFFFF), 0xF, 1)
            b.read(cm.ADDR_COEF_INDEX, 5)
            for re, im in ((1024, -1024), (-1024, 1024)):
                b.write(cm.ADDR_COEF_DATA, cm.pack_coef(re, im), 0xF, 0)
            b.write(cm.ADDR_COEF_INDEX, 5)
            b.read(cm.ADDR_COEF_DATA, cm.pack_coef(1024, -1024))
            b.read(cm.ADDR_COEF_DATA, cm.pack_coef(-1024, 1024))
            b.read(cm.ADDR_COEF_INDEX, 7)
            b.write(cm.ADDR_COEF_INDEX, model.points - 1)
            b.read(cm.ADDR_COEF_DATA)
            b.read(cm.ADDR_COEF_INDEX, 0)
        else:
            raise CaseError(f"{self.name}: unknown sweep {what}")

    def run(self):
        script = self.definition.get("script")
        if script is None:
            script = self.channel_script()
        for step in script:
            self.run_step(step)
        return self.builder.finish()

    def channel_script(self):
        """A target case without a script: its bank from the generator, then every beat of the channel."""
        if self.source.channel is None:
            raise CaseError(f"{self.name}: a definition without a script needs a channel")
        setup = self.definition.get("setup", {"chirp": 0, "edge": "N/2"})
        return [{"op": "generate", "chirp": setup["chirp"], "edge": setup["edge"]}, {"op": "apply", "wait": True},
                {"op": "beats", "count": int(self.definition["beats"])}]

    # Impulse response

    def model_checks(self):
        """Checks of the model output that a case states: the impulse response kept to its P + 1 taps,
        and the reset bank as a delay of P/2 samples. Each gives a result line and whether it passed."""
        model = self.builder.model
        m, p = model.samples, model.history
        results = []
        for check in self.checks:
            if self.build not in check.get("builds", list(ca.BUILDS)):
                results.append((check.get("name", check["label"]), f"not made in the {self.build} build", None))
                continue
            if check["op"] == "delay_check":
                results.append(self.delay_check(check))
                continue
            beat_index = self.labels[check["label"]][0]
            lane = m - 1 if check["lane"] == "last" else int(check["lane"])
            pol = 0 if check.get("pol", "x") == "x" else 1
            bound = float(check["bound"])
            start = beat_index * m + lane
            beats = range(max(beat_index - 1, 0), min(beat_index + 3, len(model.blocks)))
            worst = 0.0
            inside = 0.0
            for index in beats:
                out = model.output(index)[pol]
                for j in range(m):
                    offset = index * m + j - start
                    value = max(abs(out[j].real), abs(out[j].imag))
                    if 0 <= offset <= p:
                        inside = max(inside, value)
                    else:
                        worst = max(worst, value)
            results.append((check.get("name", check["label"]), f"response peak {inside:g} LSB, {worst:g} LSB "
                            f"outside the {p + 1} taps, bound {bound:g}", worst <= bound))
        return results

    def delay_check(self, check):
        model = self.builder.model
        m, p = model.samples, model.history
        indices = self.labels[check["label"]]
        worst = 0
        differ = 0
        for index in indices:
            for pol in (0, 1):
                delta = model.output(index)[pol] - model.blocks[index][pol][p // 2:p // 2 + m]
                worst = max(worst, np.abs(delta.real).max(), np.abs(delta.imag).max())
                differ += int(np.count_nonzero(delta.real) + np.count_nonzero(delta.imag))
        total = 4 * m * len(indices)
        return (check.get("name", check["label"]), f"output against the input delayed by {p // 2}, largest "
                f"difference {worst:g} LSB, {differ} of {total} components differ", worst <= 1)


# Soak

SOAK_GAPS = ((0.55, 0, 0), (0.25, 1, 3), (0.14, 4, 12), (0.05, 13, 60), (0.01, 61, 300))


class Soak(Runner):
    """A long run from one seed that mixes gaps, backpressure, APPLY, GENERATE, direct coefficient writes,
    refused accesses and resets. Reset segments alternate between accesses between beats and during traffic.
    Requests whose refusal depends on timing that the stimulus does not fix are made only where the model
    knows the outcome, and the rest of the stimulus is drawn freely."""

    def refuse_now(self):
        """Right after a GENERATE or APPLY between beats, BUSY or PENDING is certain, and so is the refusal of
        another request."""
        b = self.builder
        if b.traffic or self.rng.random() < 0.5:
            return
        kind = int(self.rng.integers(0, 3))
        if kind == 0:
            b.command(apply=True, expect_err=1)
        elif kind == 1:
            b.command(generate=True, expect_err=1)
        else:
            b.write(cm.ADDR_COEF_DATA, 0, 0xF, 1)
        b.count("refused_timed")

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
        b.random_aims = True
        model = b.model
        rng = self.rng
        beats = int(soak["beats"])
        resets = set(int(v) for v in rng.integers(200, beats - 200, int(soak.get("resets", 6))))
        modes = ["between_beats", "during_traffic"]
        segment = 0
        chirps = [0, CHIRP_PLUS_5000[self.build], -CHIRP_PLUS_5000[self.build], CHIRP_PLUS_5000[self.build] // 3]
        for m in range(beats):
            if m in resets:
                segment += 1
                b.reset(int(rng.integers(2, 7)))
                b.set_mode(modes[segment % 2])
                if rng.random() < 0.5:
                    b.read(int(rng.choice([cm.ADDR_STATUS, cm.ADDR_BEAT_COUNT, cm.ADDR_ID])))
                else:
                    b.command(apply=True, expect_err=0)
                self.next_beat()
                continue
            busy, pending = model.timed_state()
            free = busy == 0 and pending == 0
            r = rng.random()
            if r < 0.004 and free:
                b.write(cm.ADDR_CHIRP, int(rng.choice(chirps)) & 0xFFFF_FFFF)
                b.write(cm.ADDR_EDGE, int(rng.integers(model.points // 4, model.points // 2 + 3)))
                b.command(generate=True, clear=rng.random() < 0.2, expect_err=0)
                b.count("generate")
                self.refuse_now()
            elif r < 0.012 and free:
                b.command(apply=True, clear=rng.random() < 0.2, expect_err=0)
                b.count("apply")
                self.refuse_now()
            elif r < 0.016 and free:
                start = int(rng.integers(0, model.points))
                count = int(rng.integers(1, 5))
                values = [tuple(v) for v in rng.integers(-1024, 1025, (count, 2))]
                b.coef_write(values, start)
                b.count("coef_write")
            elif r < 0.024:
                start = int(rng.integers(0, model.points))
                active = int(rng.integers(0, 2)) if busy == 0 else 1
                b.coef_read(active, int(rng.integers(1, 4)), start)
                b.count("coef_read")
            elif r < 0.034:
                b.read(int(rng.choice([cm.ADDR_STATUS, cm.ADDR_BEAT_COUNT, cm.ADDR_SAT_COUNT, cm.ADDR_POWER_X,
                                       cm.ADDR_POWER_Y, cm.ADDR_POWER_COUNT, cm.ADDR_CHIRP, cm.ADDR_EDGE])))
            elif r < 0.036:
                b.write(cm.ADDR_POWER_WINDOW, int(rng.integers(0, 16)))
            elif r < 0.038:
                b.command(clear=True)
            elif r < 0.040:
                kind = int(rng.integers(0, 4))
                if kind == 0:
                    b.write(int(rng.choice(cm.READ_ONLY)), int(rng.integers(0, 1 << 32)), 0xF, 1)
                elif kind == 1:
                    b.read(int(rng.choice(UNMAPPED)), expect_err=1)
                elif kind == 2:
                    b.command(apply=True, generate=True, expect_err=1)
                else:
                    b.write(cm.ADDR_COEF_INDEX, (1 << 16) | int(rng.integers(0, model.points)))
                    b.write(cm.ADDR_COEF_DATA, 0, 0xF, 1)
                b.count("refused")
            self.next_beat(self.gap())
        return b.finish()


def build(definition, build_name):
    runner = Soak(definition, build_name) if "soak" in definition else Runner(definition, build_name)
    runner.labels = {}
    expect = runner.run()
    return runner, expect, runner.model_checks()


def write_case(definition, out_dir, build_name):
    runner, expect, checks = build(definition, build_name)
    b = runner.builder
    folder = pathlib.Path(out_dir) / definition["name"]
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "stim.txt").write_text("\n".join(b.stim) + "\n")
    (folder / "expect.txt").write_text("\n".join(expect) + "\n")
    cfg = runner.cfg
    lines = [f"# {definition['name']}, written by dv/cd/model/make_cases.py"] + [f"{k}={v}" for k, v in cfg.items()]
    (folder / "case.cfg").write_text("\n".join(lines) + "\n")
    if runner.source.channel is not None:
        # The target check reads the input samples with their meta and the whole definition
        x, y, meta = runner.source.channel
        importlib.import_module("cd_channel").write_inputs(folder / "inputs.npz", x, y, meta)
        (folder / "targets.json").write_text(json.dumps(definition, indent=1) + "\n")
    beats = len(b.model.blocks)
    (folder / "model_checks.txt").write_text(
        "".join(f"{VERDICT[ok]} {label}: {text}\n" for label, text, ok in checks))
    return folder, beats, b.counts, checks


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
    definition, out, build_name = args
    try:
        folder, beats, counts, checks = write_case(definition, out, build_name)
    except CaseError as error:
        return definition["name"], None, str(error), {}, []
    return definition["name"], beats, str(folder), counts, checks


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", nargs="*", help="case names, all when none are given")
    parser.add_argument("-o", "--out", default=str(DEFAULT_OUT))
    parser.add_argument("-j", "--jobs", type=int, default=2)
    args = parser.parse_args()
    build_name = cm.BUILD
    if build_name not in ca.BUILDS:
        sys.exit(f"CPR_CD_BUILD must be one of {', '.join(ca.BUILDS)}")
    definitions = load_definitions(args.cases)
    if args.cases and len(definitions) != len(args.cases):
        found = {d["name"] for d in definitions}
        sys.exit(f"unknown case: {', '.join(c for c in args.cases if c not in found)}")
    for definition in [d for d in definitions if d.get("build", build_name) != build_name]:
        print(f"{definition['name']}: not written, a case of the {definition['build']} build only")
        definitions.remove(definition)
    definitions.sort(key=lambda d: -count_beats(d))
    failed = []
    check_failed = []
    jobs = [(d, args.out, build_name) for d in definitions]
    with multiprocessing.Pool(max(1, min(args.jobs, len(jobs)))) as pool:
        for name, beats, text, counts, checks in pool.imap_unordered(_job, jobs):
            if beats is None:
                print(f"{name}: FAILED {text}", flush=True)
                failed.append(name)
                continue
            extra = f" ({', '.join(f'{k} {v}' for k, v in sorted(counts.items()))})" if counts else ""
            print(f"{name}: {beats} beats -> {text}{extra}", flush=True)
            for label, line, ok in checks:
                print(f"  {name} model check {label} {VERDICT[ok]}: {line}", flush=True)
                if ok is False:
                    check_failed.append(f"cd_model/{name}/{label}")
    for definition in definitions:
        other = definition.get("expect_same_as")
        if other and definition["name"] not in failed:
            mine = (pathlib.Path(args.out) / definition["name"] / "expect.txt").read_text()
            path = pathlib.Path(args.out) / other / "expect.txt"
            if not path.exists() or path.read_text() != mine:
                print(f"{definition['name']}: FAILED expect.txt differs from {other}", flush=True)
                failed.append(definition["name"])
    if failed:
        sys.exit(f"cases not written: {', '.join(failed)}")
    # A failed model check leaves its case folder in place, because the stimulus and expected output stay
    # valid, and fails the run unless the known-issues list names it
    known = known_issues()
    unknown = sorted(n for n in check_failed if n not in known)
    for name in sorted(set(check_failed) - set(unknown)):
        print(f"{name}: failed, a known issue")
    if unknown:
        sys.exit(f"model checks failed: {', '.join(unknown)}")


def known_issues():
    path = ROOT / "dv" / "cd" / "known_issues.txt"
    if not path.exists():
        return set()
    return {line.split()[0] for line in path.read_text().splitlines() if line.strip() and not line.startswith("#")}


if __name__ == "__main__":
    main()
