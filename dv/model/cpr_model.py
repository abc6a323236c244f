"""Transaction-level reference model of the Alterf-CPR engine, bit-true and float64."""
import math
import os
from dataclasses import dataclass

import numpy as np

# Lanes and largest filter lag of each shipped build, picked by CPR_BUILD in the environment
BUILDS = {"full": (48, 16), "layout": (12, 11)}
BUILD = os.environ.get("CPR_BUILD", "full")
if BUILD not in BUILDS:
    raise ValueError(f"CPR_BUILD={BUILD} is not one of {', '.join(BUILDS)}")
LANES, D_MAX = BUILDS[BUILD]
GAP_SLACK = 2
LATENCY = 38
HEAD = D_MAX + 1
PILOT_DEPTH = 64
BETA_DEPTH = LANES
# Hex digits of the packed beat fields above the symbols
IN_TOP_DIGITS = -(-LANES // 4)
OUT_TOP_DIGITS = -(-(3 + 2 * LANES) // 4)

ID_VALUE = 0x4350_5210
ADDR_ID = 0x000
ADDR_CTRL = 0x004
ADDR_STATUS = 0x008
ADDR_MODE = 0x010
ADDR_EST = 0x014
ADDR_DELTA = 0x018
ADDR_FREQ = 0x01C
ADDR_RING_INNER = 0x020
ADDR_RING_OUTER = 0x024
ADDR_QAM = 0x028
ADDR_SIGNAL = 0x02C
ADDR_MSPE_WINDOW = 0x030
ADDR_SLIP_COUNT = 0x040
ADDR_PILOT_ERRORS = 0x044
ADDR_MSPE_NUM = 0x048
ADDR_MSPE_DEN = 0x04C
ADDR_MSPE_PILOTS = 0x050
ADDR_DELTA_NOW = 0x054
ADDR_BETA = 0x100
ADDR_PILOT = 0x200

MODE_MASK = 0x13
EST_MASK = 0xF1F
DELTA_MASK = (1 << 22) - 1
FREQ_MASK = 0x171
RING_MASK = (1 << 17) - 1
QAM_MASK = 0x7F07
SIGNAL_MASK = 0xFFFF
COEF_BITS = 20
BETA_MASK = (1 << COEF_BITS) - 1
PILOT_MASK = 0xF
EST_RESET = 8 << 8
RING_INNER_RESET = 5400
RING_OUTER_RESET = 12600
QAM_RESET = (30 << 8) | 6
SIGNAL_RESET = 16
WINDOW_MASK = 0xF
WINDOW_RESET = 8

CTRL_APPLY = 1
CTRL_CANCEL = 2
CTRL_RESTART = 4
CTRL_CLEAR = 8
STATUS_SYNC = 1
STATUS_RESTART_PENDING = 0x10

COUNT_MAX = 0xFFFF  # saturating slip and pilot-error counters
MSPE_MASK = 0xFFFF_FFFF
MONITORS = (ADDR_SLIP_COUNT, ADDR_PILOT_ERRORS, ADDR_MSPE_NUM, ADDR_MSPE_DEN, ADDR_MSPE_PILOTS)
WINDOW_MONITORS = (ADDR_MSPE_NUM, ADDR_MSPE_DEN, ADDR_MSPE_PILOTS)
# A monitor access is predictable once every accepted beat has left the unwrap unit. With an always-ready
# sink nothing stalls, so that holds MONITOR_SETTLE cycles after the last accepted beat. Accesses of one idle
# period take at least APB_CYCLES each, so access j of the period (from 0) is late enough when
# APB_CYCLES * j >= MONITOR_SETTLE.
MONITOR_SETTLE = LATENCY + 4
APB_CYCLES = 2
SETTLED_ACCESS = -(-MONITOR_SETTLE // APB_CYCLES)
UNCOUNTED_MAX = LATENCY + 2  # beats that may not have been counted yet when nothing is known of the timing
# DELTA_NOW follows the last accepted beat once it has entered the frequency unit
DELTA_NOW_ACCESS = 3

K_DELAY = 18  # beats between a frequency-loop update and the beat before the one it reaches
SIGNAL_WINDOW = 20  # beats over which STATUS.SIGNAL is taken as unpredictable after a change

ATAN_TABLE = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5)


def cos_table():
    return np.array([math.floor(2047 * math.cos(2 * math.pi * i / 1024) + 0.5) for i in range(257)],
                    dtype=np.int64)


COS_TABLE = cos_table()


# Integer helpers

def rnd(v, s):
    v = np.asarray(v, dtype=np.int64)
    s = np.asarray(s, dtype=np.int64)
    half = np.where(s > 0, np.left_shift(np.int64(1), np.maximum(s - 1, 0)), 0)
    return (v + half) >> s


def sat(v, width):
    top = (1 << (width - 1)) - 1
    return np.clip(v, -top - 1, top)


def sat_sym(v, width):
    top = (1 << (width - 1)) - 1
    return np.clip(v, -top, top)


def mulr(a, b):
    return rnd(np.asarray(a, dtype=np.int64) * np.asarray(b, dtype=np.int64), COEF_BITS)


def trig(index):
    index = np.asarray(index, dtype=np.int64) & 1023
    quad = index >> 8
    r = index & 255
    t_r = COS_TABLE[r]
    t_c = COS_TABLE[256 - r]
    cos = np.select([quad == 0, quad == 1, quad == 2], [t_r, -t_c, -t_r], t_c)
    sin = np.select([quad == 0, quad == 1, quad == 2], [t_c, t_r, -t_c], -t_r)
    return cos, sin


def rotate_quadrant(re, im, q):
    """Multiplies (re, im) by (-j)^q, elementwise."""
    q = np.asarray(q) & 3
    out_re = np.select([q == 0, q == 1, q == 2], [re, im, -re], -im)
    out_im = np.select([q == 0, q == 1, q == 2], [im, -re, -im], re)
    return out_re, out_im


def quadrant(re, im):
    if re >= 0 and im >= 0:
        return 0
    if re < 0 and im >= 0:
        return 1
    if re < 0:
        return 2
    return 3


def rot1(v, q):
    re, im = v
    q &= 3
    if q == 0:
        return re, im
    if q == 1:
        return im, -re
    if q == 2:
        return -re, -im
    return -im, re


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# Settings and the control path

@dataclass(frozen=True)
class Settings:
    spacing64: int = 0
    pilot: tuple = (0,) * PILOT_DEPTH
    lag: int = 0
    u_shift: int = 8
    delta: int = 0
    beta: tuple = (0,) * BETA_DEPTH
    mod: int = 0
    diff: int = 0
    ring_inner: int = RING_INNER_RESET
    ring_outer: int = RING_OUTER_RESET
    outer_shift: int = QAM_RESET & 7
    slice_level: int = QAM_RESET >> 8
    loop: int = 0
    gain: int = 0
    keep_delta: int = 0
    signal: int = SIGNAL_RESET

    @property
    def spacing(self):
        return 64 if self.spacing64 else 32

    @property
    def lag_used(self):
        return min(self.lag, D_MAX)

    def est_key(self):
        return (self.lag, self.u_shift, self.delta, self.beta, self.loop, self.gain, self.keep_delta, self.signal)


@dataclass
class BeatRecord:
    x: np.ndarray  # (LANES, 2) int, re and im
    y: np.ndarray
    frame_start: int
    segment: int
    near: bool
    est: Settings
    est_switch: bool
    pilots: list  # (lane, value_x, value_y) in lane order
    symbol: Settings = None  # symbol settings of lanes below symbol_lane
    symbol_new: Settings = None  # symbol settings from symbol_lane on, the whole applied set
    symbol_lane: int = LANES
    restart: bool = False  # first beat processed from the cleared estimator state


class UncertainOutcome(Exception):
    """Raised when the outcome of an access depends on pipeline timing the model does not know."""


class ApbResult:
    def __init__(self, data=0, mask=0xFFFF_FFFF, err=0):
        self.data = data
        self.mask = mask
        self.err = err


@dataclass
class _Apply:
    settings: Settings
    tagged: bool = False
    switch_seen: bool = False
    beats_after: int = 0
    est_next: bool = False


class Engine:
    """Control path: registers, APPLY, near tags, pilot counter. Collects beat records for the datapath."""

    def __init__(self, sink_always=True):
        self.records = []
        self.segment = -1
        # With any other sink the pipeline may stall, so monitor reads are checked only where every
        # possible count of uncounted beats gives the same bits
        self.sink_always = sink_always
        self.reset()

    def reset(self):
        self.segment += 1
        self.segment_first = len(self.records)
        self._signal_cache = None
        self._front_cache = None
        self._stats_cache = None
        self.mspe_window = WINDOW_RESET
        self.restart_pending = False
        self.access_index = 0
        self.last_restart = False
        self.monitor_events = []  # (beats of the segment counted, 'clear' or 'window')
        self.counters_unknown = False
        self.window_unknown = False
        self.shadow_mode = 0
        self.shadow_est = EST_RESET
        self.shadow_delta = 0
        self.shadow_freq = 0
        self.shadow_ring_inner = RING_INNER_RESET
        self.shadow_ring_outer = RING_OUTER_RESET
        self.shadow_qam = QAM_RESET
        self.shadow_signal = SIGNAL_RESET
        self.shadow_beta = [0] * BETA_DEPTH
        self.shadow_pilot = [0] * PILOT_DEPTH
        self.active = Settings()
        self.est_active = Settings()
        self.pending = None
        self.sync = False
        self.position = 0
        self.first = True

    # Registers

    def shadow_settings(self):
        return Settings(
            spacing64=(self.shadow_mode >> 4) & 1,
            pilot=tuple(self.shadow_pilot),
            lag=self.shadow_est & 0x1F,
            u_shift=(self.shadow_est >> 8) & 0xF,
            delta=signed(self.shadow_delta, 22),
            beta=tuple(self.shadow_beta),
            mod=self.shadow_mode & 1,
            diff=(self.shadow_mode >> 1) & 1,
            ring_inner=self.shadow_ring_inner,
            ring_outer=self.shadow_ring_outer,
            outer_shift=self.shadow_qam & 7,
            slice_level=(self.shadow_qam >> 8) & 0x7F,
            loop=self.shadow_freq & 1,
            gain=(self.shadow_freq >> 4) & 7,
            keep_delta=(self.shadow_freq >> 8) & 1,
            signal=self.shadow_signal,
        )

    def _pending_state(self):
        """Returns 'none', 'pending' or 'unknown' for APPLY_PENDING as an access would see it."""
        if self.pending is None:
            return "none"
        if self.pending.switch_seen:
            return "unknown"
        return "pending"

    # Shadow register attribute and writable bits, by offset
    _SHADOW = {
        ADDR_MODE: ("shadow_mode", MODE_MASK),
        ADDR_EST: ("shadow_est", EST_MASK),
        ADDR_DELTA: ("shadow_delta", DELTA_MASK),
        ADDR_FREQ: ("shadow_freq", FREQ_MASK),
        ADDR_RING_INNER: ("shadow_ring_inner", RING_MASK),
        ADDR_RING_OUTER: ("shadow_ring_outer", RING_MASK),
        ADDR_QAM: ("shadow_qam", QAM_MASK),
        ADDR_SIGNAL: ("shadow_signal", SIGNAL_MASK),
    }

    @staticmethod
    def _register(addr):
        offset = addr & 0xFFC
        if offset in (ADDR_ID, ADDR_CTRL, ADDR_STATUS, ADDR_MSPE_WINDOW, ADDR_DELTA_NOW) or offset in MONITORS \
                or offset in Engine._SHADOW:
            return offset, None
        if ADDR_BETA <= offset < ADDR_BETA + 4 * BETA_DEPTH:
            return ADDR_BETA, (offset - ADDR_BETA) >> 2
        if ADDR_PILOT <= offset < ADDR_PILOT + 4 * PILOT_DEPTH:
            return ADDR_PILOT, (offset - ADDR_PILOT) >> 2
        return None, None

    def write(self, addr, data, strb=0xF):
        settled = self.monitors_settled()
        self.access_index += 1
        reg, index = self._register(addr)
        if reg is None:
            return 1
        if reg in (ADDR_ID, ADDR_STATUS, ADDR_DELTA_NOW) or reg in MONITORS:
            return 0
        if reg == ADDR_MSPE_WINDOW:
            self._write_window(data, strb, settled)
            return 0
        state = self._pending_state()
        if reg == ADDR_CTRL:
            if not strb & 1:
                return 0
            # RESTART and CLEAR act alongside APPLY or CANCEL as if written alone
            if data & CTRL_RESTART:
                self.restart_pending = True
            if data & CTRL_CLEAR:
                self._monitor_event("clear", settled)
            if data & 2:
                if state == "unknown":
                    raise UncertainOutcome("CANCEL while the apply may be finishing")
                if state == "pending":
                    if self.pending.tagged:
                        return 1
                    self.pending = None
                return 0
            if data & 1:
                if state == "unknown":
                    raise UncertainOutcome("APPLY while the previous apply may be finishing")
                if state == "none":
                    self.pending = _Apply(self.shadow_settings())
            return 0
        if state == "unknown":
            raise UncertainOutcome("shadow write while the apply may be finishing")
        if state == "pending":
            return 1
        mask = 0
        for lane in range(4):
            if strb >> lane & 1:
                mask |= 0xFF << (8 * lane)

        def merge(old, field_mask):
            return ((old & ~mask) | (data & mask)) & field_mask

        if reg in self._SHADOW:
            name, field_mask = self._SHADOW[reg]
            setattr(self, name, merge(getattr(self, name), field_mask))
        elif reg == ADDR_BETA:
            self.shadow_beta[index] = merge(self.shadow_beta[index], BETA_MASK)
        else:
            self.shadow_pilot[index] = merge(self.shadow_pilot[index], PILOT_MASK)
        return 0

    def read(self, addr):
        first_access = self.access_index == 0
        settled = self.monitors_settled()
        self.access_index += 1
        reg, index = self._register(addr)
        if reg is None:
            return ApbResult(0, 0, 1)
        if reg == ADDR_ID:
            return ApbResult(ID_VALUE)
        if reg == ADDR_CTRL:
            return ApbResult(0)
        if reg == ADDR_MSPE_WINDOW:
            return ApbResult(self.mspe_window)
        if reg in MONITORS:
            return self._read_monitor(reg, settled)
        if reg == ADDR_DELTA_NOW:
            return self._read_delta_now()
        if reg == ADDR_STATUS:
            state = self._pending_state()
            value = int(self.sync)
            mask = 0xFFFF_FFFF
            if self.restart_pending:
                value |= STATUS_RESTART_PENDING
            elif self.last_restart and first_access:
                # The tagging beat was accepted just before this access
                mask &= ~STATUS_RESTART_PENDING
            if state == "pending":
                value |= 2 | (4 if self.pending.tagged else 0)
            elif state == "unknown":
                mask &= ~0x6
            signal = self.signal_status()
            if signal is None:
                mask &= ~0x8
            elif signal:
                value |= 8
            return ApbResult(value, mask)
        if reg in self._SHADOW:
            return ApbResult(getattr(self, self._SHADOW[reg][0]))
        if reg == ADDR_BETA:
            return ApbResult(self.shadow_beta[index])
        return ApbResult(self.shadow_pilot[index])

    def peek(self, addr):
        """Register value as a read would give it now, without counting as an access."""
        index = self.access_index
        result = self.read(addr)
        self.access_index = index
        return result

    def pending_certain(self):
        return self._pending_state() != "unknown"

    # Monitors

    def segment_beats(self):
        return len(self.records) - self.segment_first

    def monitors_settled(self):
        """True when every beat accepted so far has been counted by the time the next access completes."""
        if self.segment_beats() == 0:
            return True
        return self.sink_always and self.access_index >= SETTLED_ACCESS

    def _front(self):
        count = self.segment_beats()
        if self._front_cache is None or self._front_cache[0] != count:
            if count == 0:
                front = {"signal": np.zeros(0, dtype=bool), "delta": np.zeros(0, dtype=np.int64)}
            else:
                front = front_end_bittrue(_Arrays(self.records[self.segment_first:]))
            self._front_cache = (count, front)
        return self._front_cache[1]

    def _stats(self):
        count = self.segment_beats()
        if self._stats_cache is None or self._stats_cache[0] != count:
            stats = None
            if count:
                stats = run_bittrue(self.records[self.segment_first:])["monitor"]
            self._stats_cache = (count, stats)
        return self._stats_cache[1]

    def _monitor_event(self, kind, settled, value=None):
        if not settled:
            # The event splits the beats in flight at a point the model does not know
            if kind == "clear":
                self.counters_unknown = True
            self.window_unknown = True
            if kind == "window":
                self.monitor_events.append((self.segment_beats(), "window_only", value))
            return
        self.monitor_events.append((self.segment_beats(), kind, value))
        if kind == "clear":
            self.counters_unknown = False
            self.window_unknown = False

    def _write_window(self, data, strb, settled):
        if strb & 1:
            self.mspe_window = data & WINDOW_MASK
        self._monitor_event("window", settled, self.mspe_window)

    def monitor_values(self, counted):
        """Monitor registers after the first `counted` beats of the segment, with the events so far.

        An event recorded after n beats acts before beat n is counted. A "window_only" event changes W
        without a known restart point (its window sums are marked unknown elsewhere).
        """
        stats = self._stats()
        slips = errors = num = den = pilots = 0
        w_num = w_den = w_count = 0
        window = WINDOW_RESET
        by_beat = {}
        for n, kind, value in self.monitor_events:
            by_beat.setdefault(n, []).append((kind, value))
        for m in range(counted + 1):
            for kind, value in by_beat.get(m, ()):
                if kind == "clear":
                    slips = errors = num = den = pilots = 0
                if kind != "window_only":
                    w_num = w_den = w_count = 0
                if value is not None:
                    window = value
            if m == counted:
                break
            slips = min(slips + int(stats["corrected"][m]), COUNT_MAX)
            errors = min(errors + int(stats["errors"][m]), COUNT_MAX)
            w_num += int(stats["num"][m])
            w_den += int(stats["den"][m])
            w_count += int(stats["judged"][m])
            if w_count >= 1 << window:
                num, den, pilots = w_num & MSPE_MASK, w_den & MSPE_MASK, w_count
                w_num = w_den = w_count = 0
        return {ADDR_SLIP_COUNT: slips, ADDR_PILOT_ERRORS: errors, ADDR_MSPE_NUM: num, ADDR_MSPE_DEN: den,
                ADDR_MSPE_PILOTS: pilots, "window_count": w_count}

    def _read_monitor(self, reg, settled):
        unknown = self.counters_unknown if reg in (ADDR_SLIP_COUNT, ADDR_PILOT_ERRORS) else self.window_unknown
        if unknown:
            return ApbResult(0, 0)
        total = self.segment_beats()
        if settled:
            return ApbResult(self.monitor_values(total)[reg])
        # Every beat before the last event was counted before that event was accepted
        low = max(total - UNCOUNTED_MAX, 0, *(n for n, kind, _ in self.monitor_events if kind != "window_only"))
        values = [self.monitor_values(n)[reg] for n in range(low, total + 1)]
        mask = MSPE_MASK
        for v in values[1:]:
            mask &= ~(v ^ values[0])
        return ApbResult(values[-1], mask)

    def _read_delta_now(self):
        delta = self._front()["delta"]
        if len(delta) == 0:
            return ApbResult(0)
        last = int(delta[-1]) & DELTA_MASK
        if self.sink_always and self.access_index > DELTA_NOW_ACCESS:
            return ApbResult(last)
        before = int(delta[-2]) & DELTA_MASK if len(delta) > 1 else 0
        return ApbResult(last, ~(last ^ before) & MSPE_MASK)

    def signal_flags(self):
        """Signal flag of every beat accepted since the last reset."""
        return self._front()["signal"]

    def signal_status(self):
        """STATUS.SIGNAL as a read would see it: True or False, or None when it may still be changing.

        The flag belongs to the last beat through the frequency estimator, which is one of the last few
        accepted beats, so the value is taken as known only when every beat of the last SIGNAL_WINDOW (and
        the reset value 0 while fewer have been accepted) agrees.
        """
        flags = self.signal_flags()
        window = set(bool(v) for v in flags[-SIGNAL_WINDOW:])
        if len(flags) < SIGNAL_WINDOW:
            window.add(False)
        return window.pop() if len(window) == 1 else None

    # Beats

    def beat(self, idle, x, y, frame_start):
        """Accepts one beat. x and y are (LANES, 2) integer arrays of (re, im); frame_start a lane mask."""
        near = (idle <= GAP_SLACK) and not self.first
        self.first = False
        fs_lane = (frame_start & -frame_start).bit_length() - 1 if frame_start else None
        self.access_index = 0

        # A pending RESTART tags this beat, which then starts unsynchronized
        restart = self.restart_pending
        self.restart_pending = False
        self.last_restart = restart
        if restart:
            self.sync = False

        old_symbol = self.active
        new_symbol = self.active
        sym_switch_lane = None
        est_switch = False
        apply = self.pending

        if apply is not None and apply.est_next:
            self.est_active = apply.settings
            est_switch = True
            apply.est_next = False
            apply.switch_seen = True
        elif apply is not None and not apply.tagged:
            if not self.sync:
                apply.tagged = True
                sym_switch_lane = 0
                est_switch = True
                apply.switch_seen = True
            elif fs_lane is not None:
                apply.tagged = True
                sym_switch_lane = fs_lane
                if fs_lane == 0:
                    est_switch = True
                    apply.switch_seen = True
                else:
                    apply.est_next = True
            if sym_switch_lane is not None:
                new_symbol = apply.settings
                self.active = new_symbol
                if est_switch:
                    self.est_active = apply.settings
        elif apply is not None and apply.switch_seen:
            apply.beats_after += 1
            if apply.beats_after >= LATENCY + 1:
                self.pending = None

        def settings_at(lane):
            if sym_switch_lane is not None and lane >= sym_switch_lane:
                return new_symbol
            return old_symbol

        # Pilot counter
        pilots = []
        limit = fs_lane if fs_lane is not None else LANES
        if self.sync:
            spacing = old_symbol.spacing
            for lane in range(limit):
                pos = self.position + lane
                if pos % spacing == 0:
                    entry = settings_at(lane).pilot[(pos // spacing) % PILOT_DEPTH]
                    pilots.append((lane, entry & 3, (entry >> 2) & 3))
        if fs_lane is not None:
            symbol = settings_at(fs_lane)
            spacing = symbol.spacing
            for lane in range(fs_lane, LANES, spacing):
                entry = symbol.pilot[((lane - fs_lane) // spacing) % PILOT_DEPTH]
                pilots.append((lane, entry & 3, (entry >> 2) & 3))
            self.sync = True
            self.position = (LANES - fs_lane) % (PILOT_DEPTH * spacing)
        elif self.sync:
            self.position = (self.position + LANES) % (PILOT_DEPTH * old_symbol.spacing)

        self.records.append(BeatRecord(
            x=np.asarray(x, dtype=np.int64).reshape(LANES, 2),
            y=np.asarray(y, dtype=np.int64).reshape(LANES, 2),
            frame_start=int(frame_start),
            segment=self.segment,
            near=near,
            est=self.est_active,
            est_switch=est_switch,
            pilots=pilots,
            symbol=old_symbol,
            symbol_new=new_symbol,
            symbol_lane=LANES if sym_switch_lane is None else sym_switch_lane,
            restart=restart,
        ))
        return len(self.records) - 1


# Shared beat arrays

class _Arrays:
    def __init__(self, records):
        self.n = len(records)
        self.x = np.stack([r.x for r in records]) if records else np.zeros((0, LANES, 2), np.int64)
        self.y = np.stack([r.y for r in records]) if records else np.zeros((0, LANES, 2), np.int64)
        self.segment = np.array([r.segment for r in records], dtype=np.int64)
        self.near = np.array([r.near for r in records], dtype=bool)
        self.est_switch = np.array([r.est_switch for r in records], dtype=bool)
        self.frame_start = [r.frame_start for r in records]
        self.delta = np.array([r.est.delta for r in records], dtype=np.int64)
        self.u_shift = np.array([r.est.u_shift for r in records], dtype=np.int64)
        self.lag = np.array([r.est.lag_used for r in records], dtype=np.int64)
        self.beta = np.array([(0,) + r.est.beta for r in records], dtype=np.int64).reshape(self.n, BETA_DEPTH + 1)
        self.pilots = [r.pilots for r in records]
        seg_start = np.ones(self.n, dtype=bool)
        seg_start[1:] = self.segment[1:] != self.segment[:-1]
        self.seg_start = seg_start
        # Estimator state restarts at a reset and at a RESTART-tagged beat
        self.restart = np.array([r.restart for r in records], dtype=bool)
        self.est_start = seg_start | self.restart
        look = np.zeros(self.n, dtype=bool)
        if self.n > 1:
            look[:-1] = (self.near[1:] & ~self.est_switch[1:] & ~self.est_start[1:])
        self.look_ahead = look
        self.lane = np.arange(LANES)

        # Frequency loop settings of each beat
        self.loop = np.array([r.est.loop for r in records], dtype=bool)
        self.gain = np.array([r.est.gain for r in records], dtype=np.int64)
        self.keep_delta = np.array([r.est.keep_delta for r in records], dtype=bool)
        self.signal_level = np.array([r.est.signal for r in records], dtype=np.int64)

        # Symbol settings of each lane
        default = Settings()
        old = [r.symbol if r.symbol is not None else default for r in records]
        new = [r.symbol_new if r.symbol_new is not None else o for r, o in zip(records, old)]
        switch_lane = np.array([r.symbol_lane for r in records], dtype=np.int64).reshape(-1, 1)
        after = self.lane[None, :] >= switch_lane

        def per_lane(attr):
            a = np.array([getattr(o, attr) for o in old], dtype=np.int64).reshape(-1, 1)
            b = np.array([getattr(o, attr) for o in new], dtype=np.int64).reshape(-1, 1)
            return np.where(after, b, a)

        self.mod = per_lane("mod").astype(bool)
        self.diff = per_lane("diff").astype(bool)
        self.ring_inner = per_lane("ring_inner")
        self.ring_outer = per_lane("ring_outer")
        self.outer_shift = per_lane("outer_shift")
        self.slice_level = per_lane("slice_level")
        new_shift = np.array([o.u_shift for o in new], dtype=np.int64).reshape(-1, 1)
        larger = after & (switch_lane > 0)
        self.shift_lane = np.where(larger, np.maximum(self.u_shift[:, None], new_shift), self.u_shift[:, None])

    def lag_index(self):
        lag = self.lag[:, None]
        d = np.where(self.look_ahead[:, None], lag, np.minimum(lag, LANES - 1 - self.lane[None, :]))
        return d

    def cycle_count(self, inc):
        """Prefix sum of the crossing increments from each reset or restart."""
        flat = inc.reshape(-1)
        total = np.cumsum(flat)
        starts = np.flatnonzero(self.est_start) * LANES
        base = np.zeros(len(flat), dtype=np.int64)
        for i, s in enumerate(starts):
            end = starts[i + 1] if i + 1 < len(starts) else len(flat)
            base[s:end] = total[s - 1] if s > 0 else 0
        return (total - base).reshape(inc.shape)

    def previous_lane(self, values):
        """Value of the previous symbol, with 0 at each reset and each restart."""
        flat = values.reshape(-1)
        prev = np.zeros_like(flat)
        prev[1:] = flat[:-1]
        prev[np.flatnonzero(self.est_start) * LANES] = 0
        return prev.reshape(values.shape)


def quadrant_of(v):
    """Quadrant of (re, im), elementwise."""
    neg_re = v[0] < 0
    neg_im = v[1] < 0
    return 2 * neg_im + (neg_re ^ neg_im)


# (-j)^q as a cosine and a sine
_TURN_COS = (1, 0, -1, 0)
_TURN_SIN = (0, -1, 0, 1)


def turn(v, q):
    """(re, im) times (-j)^q, elementwise and exact."""
    if np.ndim(q):
        c = np.take(_TURN_COS, q)
        s = np.take(_TURN_SIN, q)
    else:
        c = _TURN_COS[q]
        s = _TURN_SIN[q]
    return v[0] * c - v[1] * s, v[0] * s + v[1] * c


def pick(condition, yes, no):
    """np.where, with plain values kept plain so that the engine's pilot-by-pilot loop stays fast."""
    if np.ndim(condition):
        return np.where(condition, yes, no)
    return yes if condition else no


@dataclass
class PilotState:
    """Quadrants and pending differences of the pilot judgement, scalars or arrays of any shape."""
    q_x: object = 0
    q_y: object = 0
    pend_x: object = 0
    pend_y: object = 0


def judge_pilot(a0, b0, state):
    """Judges one pilot, elementwise over any number of independent streams.

    a0 and b0 are the (re, im) pilot vectors of X and Y with the table values removed. Returns the state after
    the pilot and a dict of the pilot's outcome: corrected (a quadrant moved), err_x, err_y, and the corrected
    vectors a and b for the residual sums.
    """
    a = turn(a0, state.q_x)
    b = turn(b0, state.q_y)
    r_x = quadrant_of(a)
    r_y = quadrant_of(b)
    r_s = quadrant_of((a[0] + b[0], a[1] + b[1]))

    # The pair of own rotations against the common one
    margin = abs(a[0]) + abs(a[1]) + abs(b[0]) + abs(b[1]) - abs(a[0] + b[0]) - abs(a[1] + b[1])
    power = a[0] * a[0] + a[1] * a[1] + b[0] * b[0] + b[1] * b[1]
    weight = pick((r_x == 0) | (r_y == 0), 16, 2)
    confirm_x = (r_x != 0) & (r_x == state.pend_x)
    confirm_y = (r_y != 0) & (r_y == state.pend_y)
    common = (r_x == r_y) | ((confirm_x == 0) & (confirm_y == 0) & (weight * margin * margin <= power))

    turn_x = pick(common, r_s, pick(confirm_x, r_x, 0))
    turn_y = pick(common, r_s, pick(confirm_y, r_y, 0))
    a1 = turn(a, turn_x)
    b1 = turn(b, turn_y)
    after = PilotState(
        q_x=(state.q_x + turn_x) & 3,
        q_y=(state.q_y + turn_y) & 3,
        pend_x=quadrant_of(a1),
        pend_y=quadrant_of(b1))
    outcome = {
        "corrected": (turn_x != 0) | (turn_y != 0),
        "err_x": pick(common, r_x != r_s, r_x != 0),
        "err_y": pick(common, r_y != r_s, r_y != 0),
        "a": a1,
        "b": b1,
    }
    return after, outcome


def _judge_pilots(arr, yx, yy, signal=None, dtype=np.int64):
    """Runs the pilot judgement in symbol order. Returns per-lane quadrants, per-beat flags and the per-beat
    monitor counts and residual sums.

    Pilots of a beat without signal are left unjudged but stay in the pilot mask.
    """
    judged = np.zeros(arr.n, dtype=np.int64)
    corrected = np.zeros(arr.n, dtype=np.int64)
    errors = np.zeros(arr.n, dtype=np.int64)
    res_num = np.zeros(arr.n, dtype=dtype)
    res_den = np.zeros(arr.n, dtype=dtype)
    qx_lane = np.zeros((arr.n, LANES), dtype=np.int64)
    qy_lane = np.zeros((arr.n, LANES), dtype=np.int64)
    slip = np.zeros(arr.n, dtype=bool)
    err_x = np.zeros(arr.n, dtype=bool)
    err_y = np.zeros(arr.n, dtype=bool)
    mask = np.zeros(arr.n, dtype=object)
    state = PilotState()
    for m in range(arr.n):
        if arr.est_start[m]:
            state = PilotState()
        qx_lane[m, :] = state.q_x
        qy_lane[m, :] = state.q_y
        bits = 0
        for lane, px, py in arr.pilots[m]:
            bits |= 1 << lane
            if signal is not None and not signal[m]:
                continue
            state, outcome = judge_pilot(rot1(yx(m, lane), px), rot1(yy(m, lane), py), state)
            judged[m] += 1
            corrected[m] += int(outcome["corrected"])
            slip[m] |= bool(outcome["corrected"])
            err_x[m] |= bool(outcome["err_x"])
            err_y[m] |= bool(outcome["err_y"])
            errors[m] += int(outcome["err_x"]) + int(outcome["err_y"])
            a, b = outcome["a"], outcome["b"]
            res_num[m] += (a[1] - a[0]) ** 2 + (b[1] - b[0]) ** 2
            res_den[m] += (a[0] + a[1]) ** 2 + (b[0] + b[1]) ** 2
            qx_lane[m, lane:] = state.q_x
            qy_lane[m, lane:] = state.q_y
        mask[m] = bits
    monitor = {"judged": judged, "corrected": corrected, "errors": errors, "num": res_num, "den": res_den}
    return qx_lane, qy_lane, slip, err_x, err_y, mask, monitor


# Bit-true datapath

GUARD_BITS = 6
STATE_BITS = 27
ESTIMATE_BITS = 20
ESTIMATE_SHIFT = GUARD_BITS + 3  # the estimate LSB is 8 U LSB


def bk_scan(x, b):
    """Brent-Kung scan along the last axis. x (beats, 2, n); b (beats, 1, 49) coefficient tables."""
    x = x.copy()
    n = x.shape[-1]
    levels = []
    s = 0
    while (1 << (s + 1)) <= n:
        step = 1 << s
        k = np.arange((1 << (s + 1)) - 1, n, 1 << (s + 1))
        x[..., k] += mulr(x[..., k - step], b[..., step][..., None])
        levels.append(s)
        s += 1
    for s in reversed(levels):
        step = 1 << s
        k = np.arange((1 << (s + 1)) + step - 1, n, 1 << (s + 1))
        if k.size:
            x[..., k] += mulr(x[..., k - step], b[..., step][..., None])
    return x


def wiener_bittrue(arr, u):
    """Filters u (beats, 2, LANES) in units of 2^-GUARD_BITS U LSB. Returns S (beats, 2, LANES)."""
    n = arr.n
    b = arr.beta[:, None, :]
    prefix = bk_scan(u, b)
    suffix = bk_scan(u[..., ::-1], b)[..., ::-1]
    head = bk_scan(u[..., HEAD - 1::-1], b)[..., ::-1]

    # Beat loop, with the restart clear ahead of a U-shift rescale on the same beat
    state_before = np.zeros((n, 2), dtype=np.int64)
    p47 = prefix[:, :, LANES - 1].tolist()
    top = (1 << (STATE_BITS - 1)) - 1
    half = 1 << (COEF_BITS - 1)
    f = [0, 0]
    for m in range(n):
        if arr.est_start[m]:
            f = [0, 0]
        elif arr.est_switch[m] and arr.u_shift[m] != arr.u_shift[m - 1]:
            diff = int(arr.u_shift[m] - arr.u_shift[m - 1])
            if diff > 0:
                f = [(v + (1 << (diff - 1))) >> diff for v in f]
            else:
                f = [min(max(v << -diff, -top - 1), top) for v in f]
        state_before[m] = f
        b48 = int(arr.beta[m, LANES])
        f = [min(max(((f[c] * b48 + half) >> COEF_BITS) + p47[m][c], -top - 1), top) for c in range(2)]
    forward = sat(mulr(state_before[:, :, None], arr.beta[:, None, 1:LANES + 1]) + prefix, STATE_BITS)

    look = arr.look_ahead[:, None, None]
    next_head = np.zeros_like(head)
    next_forward = np.zeros((n, 2, D_MAX), dtype=np.int64)
    if n > 1:
        next_head[:-1] = head[1:]
        next_forward[:-1] = forward[1:, :, :D_MAX]
    next_head = np.where(look, next_head, 0)
    next_forward = np.where(look, next_forward, 0)
    backward = suffix + mulr(next_head[:, :, :1], arr.beta[:, None, LANES:0:-1])
    f_ext = np.concatenate([forward, next_forward], axis=2)
    b_ext = np.concatenate([backward, next_head], axis=2)

    d = arr.lag_index()
    idx_f = (arr.lane[None, :] + d)[:, None, :].repeat(2, axis=1)
    f_d = np.take_along_axis(f_ext, idx_f, axis=2)
    b_d = np.take_along_axis(b_ext, idx_f + 1, axis=2)
    coef = np.take_along_axis(arr.beta, d + 1, axis=1)[:, None, :]
    return forward + backward - u + mulr(f_d - b_d, coef)


def wiener_estimate(s):
    return sat(rnd(s, ESTIMATE_SHIFT), ESTIMATE_BITS)


def cordic_z(x0, y0):
    """Vectoring CORDIC. Returns the raw angle z in 2^-16 turn, 0 to 65535, and 0 for a zero input."""
    x0 = np.asarray(x0, dtype=np.int64)
    y0 = np.asarray(y0, dtype=np.int64)
    neg = x0 < 0
    x = np.where(neg, -x0, x0)
    y = np.where(neg, -y0, y0)
    z = np.where(neg, 1 << 15, 0).astype(np.int64)
    for i, a in enumerate(ATAN_TABLE):
        up = y >= 0
        x, y = np.where(up, x + (y >> i), x - (y >> i)), np.where(up, y - (x >> i), y + (x >> i))
        z = np.where(up, z + a, z - a) & 0xFFFF
    return np.where((x0 == 0) & (y0 == 0), 0, z)


def cordic(x0, y0):
    """Vectoring CORDIC. Returns the angle in 2^-12 turn as a signed 12-bit value."""
    x0 = np.asarray(x0, dtype=np.int64)
    y0 = np.asarray(y0, dtype=np.int64)
    phi = rnd(cordic_z(x0, y0), 4) & 4095
    phi = np.where(phi >= 2048, phi - 4096, phi)
    return np.where((x0 == 0) & (y0 == 0), 0, phi)


def wrap_delta(value):
    """Wraps a frequency offset to the signed 22-bit range."""
    return ((value + (1 << 21)) & ((1 << 22) - 1)) - (1 << 21)


def fourth_power(a, b):
    tr = rnd(a * a - b * b, 6)
    ti = rnd(2 * a * b, 6)
    return tr * tr - ti * ti, 2 * tr * ti


def ring_weight(a, b, vr, vi, arr, rows):
    """16QAM ring rule: outer fourth powers rounded by OUTER_SHIFT, middle ones zero, inner kept."""
    mod = arr.mod[rows]
    if not mod.any():
        return vr, vi
    power = a * a + b * b
    outer = mod & (power >= arr.ring_outer[rows])
    middle = mod & ~outer & (power >= arr.ring_inner[rows])
    shift = np.where(outer, arr.outer_shift[rows], 0)
    vr = np.where(middle, 0, rnd(vr, shift))
    vi = np.where(middle, 0, rnd(vi, shift))
    return vr, vi


def loop_update(e, gain):
    """mu e / 4 in 2^-24 turn per symbol, with mu = 2^-(5 + gain)."""
    e = np.asarray(e, dtype=np.int64)
    gain = np.asarray(gain, dtype=np.int64)
    return np.where(gain == 0, 2 * e, rnd(e, np.maximum(gain - 1, 0)))


def _blocks(arr):
    """Runs of at most K_DELAY + 1 beats within one reset segment, so a block never needs its own updates."""
    m = 0
    while m < arr.n:
        end = m + 1
        while end < arr.n and end - m < K_DELAY + 1 and not arr.est_start[end]:
            end += 1
        yield m, end
        m = end


def front_end_bittrue(arr, x=None, y=None):
    """Frequency derotation, modulation removal and the frequency loop, bit-true, beat by beat.

    Returns per-beat delta and accumulator, the derotated symbols, the joint term U (12-bit), the
    differential sum, the signal flag, the measured angle e and the loop update.
    """
    n = arr.n
    x = arr.x if x is None else x
    y = arr.y if y is None else y
    lane = arr.lane
    delta = np.zeros(n, dtype=np.int64)
    phi = np.zeros(n, dtype=np.int64)
    derot = np.zeros((4, n, LANES), dtype=np.int64)
    u_re = np.zeros((n, LANES), dtype=np.int64)
    u_im = np.zeros((n, LANES), dtype=np.int64)
    e_sum = np.zeros((n, 2), dtype=np.int64)
    signal = np.zeros(n, dtype=bool)
    angle = np.zeros(n, dtype=np.int64)
    update = np.zeros(n, dtype=np.int64)
    first = 0
    delta_prev = 0
    phi_next = 0
    last_u = (0, 0)
    for m, end in _blocks(arr):
        for j in range(m, end):
            if arr.est_start[j]:
                # A restart also drops the queued updates and the pairing of lane 0
                first, delta_prev, phi_next, last_u = j, 0, 0, (0, 0)
            source = j - K_DELAY - 1
            step = int(update[source]) if source >= first else 0
            if arr.restart[j] or (arr.est_switch[j] and not arr.keep_delta[j]):
                d = int(arr.delta[j])
            else:
                d = wrap_delta(delta_prev + step)
            delta[j] = d
            phi[j] = phi_next
            phi_next = (phi_next + LANES * d) % (1 << 24)
            delta_prev = d
        rows = slice(m, end)

        # Frequency derotation
        phase = (phi[rows, None] + lane[None, :] * delta[rows, None]) % (1 << 24)
        cos, sin = trig(rnd(phase, 14) & 1023)
        xr = rnd(x[rows, :, 0] * cos + x[rows, :, 1] * sin, 10)
        xi = rnd(x[rows, :, 1] * cos - x[rows, :, 0] * sin, 10)
        yr = rnd(y[rows, :, 0] * cos + y[rows, :, 1] * sin, 10)
        yi = rnd(y[rows, :, 1] * cos - y[rows, :, 0] * sin, 10)
        derot[0, rows], derot[1, rows], derot[2, rows], derot[3, rows] = xr, xi, yr, yi

        # Modulation removal
        vxr, vxi = ring_weight(xr, xi, *fourth_power(xr, xi), arr, rows)
        vyr, vyi = ring_weight(yr, yi, *fourth_power(yr, yi), arr, rows)
        shift = arr.shift_lane[rows]
        ur = sat(rnd(-(vxr + vyr), shift), 12)
        ui = sat(rnd(-(vxi + vyi), shift), 12)
        u_re[rows], u_im[rows] = ur, ui

        # Differential sum and loop update
        pr = np.concatenate([[last_u[0]], ur.reshape(-1)[:-1]]).reshape(ur.shape)
        pi = np.concatenate([[last_u[1]], ui.reshape(-1)[:-1]]).reshape(ui.shape)
        er = np.sum(ur * pr + ui * pi, axis=1)
        ei = np.sum(ui * pr - ur * pi, axis=1)
        last_u = (int(ur[-1, -1]), int(ui[-1, -1]))
        e_sum[rows, 0], e_sum[rows, 1] = er, ei
        sig = np.abs(er) + np.abs(ei) >= (arr.signal_level[rows] << 12)
        signal[rows] = sig
        top = np.maximum(np.abs(er), np.abs(ei))
        norm = np.zeros_like(top)
        for t in range(16):
            norm += top >= (1 << (19 + t))
        z = cordic_z(er >> norm, ei >> norm)
        e = np.where(z >= 1 << 15, z - (1 << 16), z)
        angle[rows] = e
        update[rows] = np.where(arr.loop[rows] & sig, loop_update(e, arr.gain[rows]), 0)
    return {"delta": delta, "phi": phi, "derot": derot, "u_re": u_re, "u_im": u_im, "e_sum": e_sum,
            "signal": signal, "angle": angle, "update": update}


def hard_decisions(soft_re, soft_im, arr):
    """Sign bits, 16QAM magnitude bits and differential decoding of the quadrant bits."""
    neg_re = (soft_re < 0).astype(np.int64)
    neg_im = (soft_im < 0).astype(np.int64)
    hard = neg_re | (neg_im << 1)
    level = arr.slice_level
    outer = ((np.abs(soft_re) > level).astype(np.int64) << 2) | ((np.abs(soft_im) > level).astype(np.int64) << 3)
    hard = np.where(arr.mod, hard | outer, hard)
    quad = (neg_im << 1) | (neg_re ^ neg_im)
    d = (quad - arr.previous_lane(quad)) & 3
    gray = ((d >> 1) ^ (d & 1)) | ((d >> 1) << 1)
    return np.where(arr.diff, (hard & 0xC) | gray, hard)


def run_bittrue(records, trace=False):
    arr = _Arrays(records)
    out = {"n": arr.n}
    if arr.n == 0:
        return out

    # Frequency derotation, modulation removal and frequency loop
    front = front_end_bittrue(arr)
    xr, xi, yr, yi = front["derot"]
    u = np.stack([front["u_re"], front["u_im"]], axis=1) << GUARD_BITS

    # Filter and root
    s = wiener_bittrue(arr, u)
    est = wiener_estimate(s)
    phi = cordic(est[:, 0, :], est[:, 1, :])
    diff = phi - arr.previous_lane(phi)
    inc = np.where(diff < -2048, 1, np.where(diff > 2048, -1, 0))
    count = arr.cycle_count(inc) & 3
    theta = (phi + 4096 * count) & 0x3FFF

    # Final derotation
    c2, s2 = trig(rnd(theta, 4) & 1023)
    dxr = sat_sym(rnd(xr * c2 + xi * s2, 12), 8)
    dxi = sat_sym(rnd(xi * c2 - xr * s2, 12), 8)
    dyr = sat_sym(rnd(yr * c2 + yi * s2, 12), 8)
    dyi = sat_sym(rnd(yi * c2 - yr * s2, 12), 8)

    qx, qy, slip, err_x, err_y, mask, monitor = _judge_pilots(
        arr,
        lambda m, k: (int(dxr[m, k]), int(dxi[m, k])),
        lambda m, k: (int(dyr[m, k]), int(dyi[m, k])),
        front["signal"])

    sxr, sxi = rotate_quadrant(dxr, dxi, qx)
    syr, syi = rotate_quadrant(dyr, dyi, qy)
    out.update(
        soft_x=np.stack([sxr, sxi], axis=-1), soft_y=np.stack([syr, syi], axis=-1),
        hard_x=hard_decisions(sxr, sxi, arr),
        hard_y=hard_decisions(syr, syi, arr),
        slip=slip, pilot_error_x=err_x, pilot_error_y=err_y,
        pilot_mask=mask, frame_start=arr.frame_start, segment=arr.segment,
        delta=front["delta"], signal=front["signal"], monitor=monitor, restart=arr.restart)
    if trace:
        out.update(u=u, s=s, est=est, phi=phi, count=count, theta=theta, look_ahead=arr.look_ahead,
                   quadrant_x=qx, quadrant_y=qy, derot_x=np.stack([xr, xi], -1), derot_y=np.stack([yr, yi], -1),
                   accumulator=front["phi"], e_sum=front["e_sum"], angle=front["angle"], update=front["update"])
    return out


# Float64 datapath

def _beta_powers(beta):
    return beta ** np.arange(LANES + 2)


def front_end_float(arr, x, y):
    """Double-precision frequency derotation, modulation removal and frequency loop.

    Angles are exact, the update is mu e / 4 without rounding, delta is in turns per symbol and wraps only
    modulo a quarter turn. U is kept in the units of the bit-true joint term, so the ring thresholds and
    the signal threshold compare alike.
    """
    n = arr.n
    lane = arr.lane
    delta = np.zeros(n)
    phi = np.zeros(n)
    xd = np.zeros((n, LANES), dtype=complex)
    yd = np.zeros((n, LANES), dtype=complex)
    u = np.zeros((n, LANES), dtype=complex)
    e_sum = np.zeros(n, dtype=complex)
    signal = np.zeros(n, dtype=bool)
    angle = np.zeros(n)
    update = np.zeros(n)
    first = 0
    delta_prev = 0.0
    phi_next = 0.0
    last_u = 0j
    for m, end in _blocks(arr):
        for j in range(m, end):
            if arr.est_start[j]:
                first, delta_prev, phi_next, last_u = j, 0.0, 0.0, 0j
            source = j - K_DELAY - 1
            step = update[source] if source >= first else 0.0
            if arr.restart[j] or (arr.est_switch[j] and not arr.keep_delta[j]):
                d = arr.delta[j] / float(1 << 24)
            else:
                d = (delta_prev + step + 0.125) % 0.25 - 0.125
            delta[j] = d
            phi[j] = phi_next
            phi_next = (phi_next + LANES * d) % 1.0
            delta_prev = d
        rows = slice(m, end)
        rot = np.exp(-2j * np.pi * (phi[rows, None] + lane[None, :] * delta[rows, None]))
        xd[rows] = x[rows] * rot
        yd[rows] = y[rows] * rot

        def term(sym):
            v = sym ** 4 / 256.0
            mod = arr.mod[rows]
            if mod.any():
                power = 4.0 * np.abs(sym) ** 2
                outer = mod & (power >= arr.ring_outer[rows])
                middle = mod & ~outer & (power >= arr.ring_inner[rows])
                v = np.where(middle, 0.0, np.where(outer, v * 2.0 ** -arr.outer_shift[rows], v))
            return v

        uu = -(term(xd[rows]) + term(yd[rows])) * 2.0 ** -arr.shift_lane[rows]
        u[rows] = uu
        prev = np.concatenate([[last_u], uu.reshape(-1)[:-1]]).reshape(uu.shape)
        last_u = uu[-1, -1]
        e = np.sum(uu * np.conj(prev), axis=1)
        e_sum[rows] = e
        sig = np.abs(e.real) + np.abs(e.imag) >= arr.signal_level[rows] * 4096.0
        signal[rows] = sig
        turns = np.angle(e) / (2 * np.pi)
        angle[rows] = turns
        mu = 2.0 ** -(5 + arr.gain[rows])
        update[rows] = np.where(arr.loop[rows] & sig, mu * turns / 4.0, 0.0)
    return {"delta": delta, "phi": phi, "xd": xd, "yd": yd, "u": u, "e_sum": e_sum, "signal": signal,
            "angle": angle, "update": update}


def wiener_float(arr, u, beta):
    """Exact two-sided finite-lag filter of u (beats, LANES) complex, per-beat pole beta, same look-ahead."""
    n = arr.n
    prefix = np.zeros_like(u)
    suffix = np.zeros_like(u)
    head = np.zeros((n, HEAD), dtype=complex)
    k = np.arange(LANES)
    for value in np.unique(beta):
        rows = beta == value
        pw = _beta_powers(value)
        diff = k[None, :] - k[:, None]
        w_prefix = np.where(diff >= 0, pw[np.clip(diff, 0, LANES)], 0.0)
        w_suffix = w_prefix.T
        w_head = w_suffix[:HEAD, :HEAD]
        prefix[rows] = u[rows] @ w_prefix
        suffix[rows] = u[rows] @ w_suffix
        head[rows] = u[rows, :HEAD] @ w_head
    powers = beta[:, None] ** np.arange(LANES + 2)[None, :]

    state_before = np.zeros(n, dtype=complex)
    f = 0j
    for m in range(n):
        if arr.est_start[m]:
            f = 0j
        elif arr.est_switch[m]:
            f *= 2.0 ** float(arr.u_shift[m - 1] - arr.u_shift[m])
        state_before[m] = f
        f = powers[m, LANES] * f + prefix[m, LANES - 1]
    forward = powers[:, 1:LANES + 1] * state_before[:, None] + prefix

    look = arr.look_ahead[:, None]
    next_head = np.zeros_like(head)
    next_forward = np.zeros((n, D_MAX), dtype=complex)
    if n > 1:
        next_head[:-1] = head[1:]
        next_forward[:-1] = forward[1:, :D_MAX]
    next_head = np.where(look, next_head, 0)
    next_forward = np.where(look, next_forward, 0)
    backward = suffix + next_head[:, :1] * powers[:, LANES:0:-1]
    f_ext = np.concatenate([forward, next_forward], axis=1)
    b_ext = np.concatenate([backward, next_head], axis=1)
    d = arr.lag_index()
    f_d = np.take_along_axis(f_ext, k[None, :] + d, axis=1)
    b_d = np.take_along_axis(b_ext, k[None, :] + d + 1, axis=1)
    coef = np.take_along_axis(powers, d + 1, axis=1)
    return forward + backward - u + coef * (f_d - b_d)


def run_float(records, x=None, y=None, beta=None, trace=False):
    """Double-precision model. x, y optionally override the inputs (beats, LANES) complex; beta the pole."""
    arr = _Arrays(records)
    out = {"n": arr.n}
    if arr.n == 0:
        return out
    if x is None:
        x = arr.x[..., 0] + 1j * arr.x[..., 1]
    if y is None:
        y = arr.y[..., 0] + 1j * arr.y[..., 1]
    if beta is None:
        beta = arr.beta[:, 1] / float(1 << COEF_BITS)
    else:
        beta = np.broadcast_to(np.asarray(beta, dtype=float), (arr.n,)).copy()

    front = front_end_float(arr, x, y)
    xd, yd, u = front["xd"], front["yd"], front["u"]

    s = wiener_float(arr, u, beta)
    phi = np.angle(s)
    diff = phi - arr.previous_lane(phi)
    inc = np.where(diff < -np.pi, 1, np.where(diff > np.pi, -1, 0))
    count = arr.cycle_count(inc)
    theta = (phi + 2 * np.pi * count) / 4
    back = np.exp(-1j * theta)
    ox = xd * back
    oy = yd * back

    qx, qy, slip, err_x, err_y, mask, monitor = _judge_pilots(
        arr,
        lambda m, k: (ox[m, k].real, ox[m, k].imag),
        lambda m, k: (oy[m, k].real, oy[m, k].imag),
        front["signal"], dtype=float)
    soft_x = ox * (-1j) ** qx
    soft_y = oy * (-1j) ** qy
    out.update(
        soft_x=soft_x, soft_y=soft_y,
        hard_x=hard_decisions(soft_x.real, soft_x.imag, arr),
        hard_y=hard_decisions(soft_y.real, soft_y.imag, arr),
        slip=slip, pilot_error_x=err_x, pilot_error_y=err_y,
        pilot_mask=mask, frame_start=arr.frame_start, segment=arr.segment,
        delta=front["delta"], signal=front["signal"], monitor=monitor, restart=arr.restart)
    if trace:
        out.update(u=u, s=s, phi=phi, count=count, theta=theta, look_ahead=arr.look_ahead,
                   accumulator=front["phi"], e_sum=front["e_sum"], angle=front["angle"], update=front["update"])
    return out


# Beat packing

def pack_in_beat(x, y, frame_start):
    """Hex of in_beat_t. x, y (LANES, 2) integer (re, im)."""
    def lanes_hex(sym):
        data = (np.asarray(sym, dtype=np.int64)[::-1] & 0xFF).astype(np.uint8)
        return data.tobytes().hex()
    return f"{frame_start:0{IN_TOP_DIGITS}x}" + lanes_hex(y) + lanes_hex(x)


def unpack_in_beat(text):
    text = text.strip()
    frame_start = int(text[:IN_TOP_DIGITS], 16)
    raw = np.frombuffer(bytes.fromhex(text[IN_TOP_DIGITS:]), dtype=np.uint8).astype(np.int64)
    raw = np.where(raw >= 128, raw - 256, raw).reshape(2, LANES, 2)
    y = raw[0, ::-1]
    x = raw[1, ::-1]
    return x, y, frame_start


def pack_out_beats(out):
    """Hex lines of out_beat_t for every beat of a bit-true result."""
    lines = []
    for m in range(out["n"]):
        top = int(out["slip"][m])
        top = (top << 1) | int(out["pilot_error_y"][m])
        top = (top << 1) | int(out["pilot_error_x"][m])
        top = (top << LANES) | int(out["pilot_mask"][m])
        top = (top << LANES) | int(out["frame_start"][m])
        hard = "".join(f"{v:x}" for v in out["hard_y"][m][::-1]) + \
            "".join(f"{v:x}" for v in out["hard_x"][m][::-1])
        soft = (out["soft_y"][m][::-1] & 0xFF).astype(np.uint8).tobytes().hex() + \
            (out["soft_x"][m][::-1] & 0xFF).astype(np.uint8).tobytes().hex()
        lines.append(f"{top:0{OUT_TOP_DIGITS}x}" + hard + soft)
    return lines


def unpack_out_beat(text):
    text = text.strip()
    top = int(text[:OUT_TOP_DIGITS], 16)
    hard = text[OUT_TOP_DIGITS:OUT_TOP_DIGITS + 2 * LANES]
    soft = np.frombuffer(bytes.fromhex(text[OUT_TOP_DIGITS + 2 * LANES:]), dtype=np.uint8).astype(np.int64)
    soft = np.where(soft >= 128, soft - 256, soft).reshape(2, LANES, 2)
    return {
        "slip": (top >> (2 + 2 * LANES)) & 1,
        "pilot_error_y": (top >> (1 + 2 * LANES)) & 1,
        "pilot_error_x": (top >> (2 * LANES)) & 1,
        "pilot_mask": (top >> LANES) & ((1 << LANES) - 1),
        "frame_start": top & ((1 << LANES) - 1),
        "hard_y": np.array([int(c, 16) for c in hard[:LANES]][::-1]),
        "hard_x": np.array([int(c, 16) for c in hard[LANES:]][::-1]),
        "soft_y": soft[0, ::-1],
        "soft_x": soft[1, ::-1],
    }


# Stimulus files

def run_stim(lines, sink_always=True):
    """Runs stim.txt lines through the model. Returns (engine, bit-true result, expect lines, apb checks).

    sink_always tells whether case.cfg gives an always-ready sink, which makes drained monitor reads exact.
    """
    engine = Engine(sink_always)
    segments = [[]]
    checks = []
    deferred = []
    after_reset = False
    for raw in lines:
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split()
        op = parts[0]
        if op == "B":
            x, y, fs = unpack_in_beat(parts[2])
            engine.beat(int(parts[1]), x, y, fs)
            segments[-1].append(len(engine.records) - 1)
            for item in deferred:
                checks.append(_apb(engine, item))
            deferred = []
            after_reset = False
        elif op in ("W", "R"):
            if after_reset and op == "W":
                if deferred:
                    raise ValueError("more than one access between X and the next beat")
                deferred.append(parts)
            else:
                checks.append(_apb(engine, parts))
        elif op == "X":
            # a third field holds the next beat and access across the fall, which changes nothing here
            if len(parts) not in (2, 3):
                raise ValueError(f"unparsed stimulus line: {line}")
            engine.reset()
            segments.append([])
            after_reset = True
        elif op == "E":
            break
        else:
            raise ValueError(f"unparsed stimulus line: {line}")
    out = run_bittrue(engine.records)
    beats = pack_out_beats(out)
    expect = []
    for i, seg in enumerate(segments):
        if i:
            expect.append("X")
        expect.extend(beats[j] for j in seg)
    return engine, out, expect, checks


def _apb(engine, parts):
    addr = int(parts[1], 16)
    data = int(parts[2], 16)
    if parts[0] == "W":
        err = engine.write(addr, data, int(parts[3], 16))
        return ("W", addr, data, err, int(parts[4]))
    result = engine.read(addr)
    return ("R", addr, result.data, result.mask, result.err, data, int(parts[3], 16), int(parts[4]))
