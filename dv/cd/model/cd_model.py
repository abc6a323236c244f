"""Transaction-level model of the dispersion compensator: stream, banks, registers and monitors."""
import collections
import os
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import cd_arith as ca  # noqa: E402

BUILD = os.environ.get("CPR_CD_BUILD", "full")

# Register map
ADDR_ID = 0x000
ADDR_COMMAND = 0x004
ADDR_CHIRP = 0x008
ADDR_EDGE = 0x00C
ADDR_POWER_WINDOW = 0x010
ADDR_COEF_INDEX = 0x020
ADDR_COEF_DATA = 0x024
ADDR_STATUS = 0x030
ADDR_BEAT_COUNT = 0x034
ADDR_SAT_COUNT = 0x038
ADDR_POWER_X = 0x040
ADDR_POWER_Y = 0x044
ADDR_POWER_COUNT = 0x048

NAMES = {
    "ID": ADDR_ID, "COMMAND": ADDR_COMMAND, "CHIRP": ADDR_CHIRP, "EDGE": ADDR_EDGE,
    "POWER_WINDOW": ADDR_POWER_WINDOW, "COEF_INDEX": ADDR_COEF_INDEX, "COEF_DATA": ADDR_COEF_DATA,
    "STATUS": ADDR_STATUS, "BEAT_COUNT": ADDR_BEAT_COUNT, "SAT_COUNT": ADDR_SAT_COUNT,
    "POWER_X": ADDR_POWER_X, "POWER_Y": ADDR_POWER_Y, "POWER_COUNT": ADDR_POWER_COUNT,
}
READ_ONLY = (ADDR_ID, ADDR_STATUS, ADDR_BEAT_COUNT, ADDR_SAT_COUNT, ADDR_POWER_X, ADDR_POWER_Y, ADDR_POWER_COUNT)
ID_VALUE = 0x4344_4310

# Writable bits of the settings registers
FIELD_MASK = {ADDR_CHIRP: 0xFFFF_FFFF, ADDR_EDGE: 0xFF, ADDR_POWER_WINDOW: 0xF, ADDR_COEF_INDEX: 0x1_00FF}

APPLY = 1
GENERATE = 2
CLEAR = 4

STATUS_BUSY = 1
STATUS_PENDING = 2
STATUS_STARTED = 4

POWER_LOG_MAX = 10
POWER_DELAY = 3
GENERATE_EXTRA = 4
MASK32 = 0xFFFF_FFFF
COUNT_MAX = MASK32


def latency(points):
    steps = len(ca.SHIFTS[(points, False)])
    return 1 + 2 * (2 * steps) + 2 + 2


def load_delay(points):
    steps = len(ca.SHIFTS[(points, False)])
    return 1 + 2 * steps + 1


def strobe_mask(strb):
    mask = 0
    for lane in range(4):
        if strb >> lane & 1:
            mask |= 0xFF << (8 * lane)
    return mask


def signed16(value):
    value &= 0xFFFF
    return value - 0x1_0000 if value & 0x8000 else value


def pack_coef(re, im):
    return ((int(im) & 0xFFFF) << 16) | (int(re) & 0xFFFF)


def pack_beat(x, y):
    """Hex of beat_t from M complex samples of each polarization, sample 0 in the low bits."""
    def part(v):
        v = np.asarray(v)
        pairs = np.stack((np.real(v), np.imag(v)), axis=1).astype(np.int64)[::-1]
        return (pairs & 0xFF).astype(np.uint8).tobytes().hex()
    return part(y) + part(x)


def unpack_beat(text, samples):
    raw = np.frombuffer(bytes.fromhex(text.strip()), dtype=np.uint8).astype(np.int64)
    raw = np.where(raw >= 128, raw - 256, raw).reshape(2, samples, 2)
    y = raw[0, ::-1]
    x = raw[1, ::-1]
    return x[:, 0] + 1j * x[:, 1], y[:, 0] + 1j * y[:, 1]


class Uncertain(Exception):
    """An outcome that depends on cycle timing that the stimulus does not fix."""


class Event:
    """Time of an event, given by the earliest cycle on the model's timeline, the epoch of exact timing that
    it belongs to and, for an access during traffic, the beat that it is placed before (its latest cycle is
    that beat's acceptance)."""

    def __init__(self, cycle, epoch, placed=None):
        self.cycle = cycle
        self.epoch = epoch
        self.placed = placed


class Compensator:
    """Beats and register accesses in stimulus order.

    The model keeps a timeline on which each line takes its shortest time and the pipeline advances in each
    cycle. Between beats under an always-ready sink this timeline is the real one, and all register outcomes
    are exact. Otherwise a B line may wait for in_ready_o, an access during traffic may complete anywhere in
    its span, and the pipeline may stop. The model then gives an outcome only where it is certain, after
    enough accepted beats (each is an advancing cycle) or enough cycles (the timeline's distances are lower
    bounds). A read whose outcome is not certain gets a mask, and an access whose refusal is not certain
    raises Uncertain."""

    def __init__(self, build=None):
        self.build = build or BUILD
        cfg = ca.BUILDS[self.build]
        self.samples, self.points, self.history = cfg["samples"], cfg["points"], cfg["history"]
        self.latency = latency(self.points)
        self.load_delay = load_delay(self.points)
        self.delay_bank = np.stack(ca.delay_bank(self.points))
        self.banks = []  # banks that filtered beats, by id
        self.blocks = []  # per accepted beat: (x block, y block) as complex int
        self.beat_bank = []  # bank id per accepted beat
        self.results = []  # per computed beat: (x, y, saturated)
        self.sink_always = True
        self.traffic = False
        self.cycle = -1
        self.epoch = 0
        self.reset(first=True)

    # Timing

    def set_timing(self, sink_always=None, traffic=None):
        if sink_always is not None:
            self.sink_always = bool(sink_always)
        if traffic is not None:
            self.traffic = bool(traffic)

    def _uncertain_line(self):
        if self.traffic or not self.sink_always:
            self.epoch += 1

    def _access_event(self):
        if self.traffic:
            if self.after_reset:
                cycle = self.segment_start
            else:
                cycle = max(self.cycle + 1, self.queue_cycle + 2) if self.queue_cycle is not None else self.cycle + 1
            self.queue_cycle = cycle
            self.epoch += 1
            return Event(cycle, self.epoch, placed=self.accepted)
        if self.after_reset:
            cycle = self.segment_start
        else:
            cycle = self.cycle + 2
        self.cycle = cycle
        self.after_reset = False
        return Event(cycle, self.epoch)

    def _latest(self, event):
        """Latest cycle of an event on the timeline, as far as later events can tell."""
        if event.placed is not None and event.placed < len(self.accept_cycles):
            return self.accept_cycles[event.placed]
        return event.cycle

    def _exact(self, event, now):
        return event.epoch == now.epoch and not self.traffic

    def _advancing_exact(self, event, now):
        return self._exact(event, now) and self.sink_always

    def _least_elapsed(self, event, now):
        if self._exact(event, now):
            return now.cycle - event.cycle
        return now.cycle - self._latest(event)

    def idle(self, cycles):
        if self.traffic:
            raise ValueError("idle cycles are a between-beat line")
        self.after_reset = False
        self.cycle += int(cycles)

    # Reset

    def reset(self, first=False):
        self.chirp = 0
        self.edge = self.points // 2
        self.power_log = POWER_LOG_MAX
        self.coef_index = 0
        self.shadow = self.delay_bank.copy()
        self.active = self.delay_bank.copy()
        self.next_bank = self._bank_id(self.delay_bank)
        self.pending = None  # (apply event, bank, beats accepted since)
        self.generating = None  # generate event
        self.started = False
        self.beat_count = 0
        self.sat_value = 0
        self.sat_known = True
        self.sat_waiting = []  # [beat index, acceptance event]
        self.history_x = np.zeros(self.history, dtype=complex)
        self.history_y = np.zeros(self.history, dtype=complex)
        self.window_position = 0
        self.window_size = 0
        self.window_sum = [0, 0]
        self.windows = collections.deque()  # complete windows: (last beat's event, power x, power y, count)
        self.window_count = 0
        self.power_visible = (0, 0, 0)
        self.accept_cycles = []  # timeline cycle of each beat of the segment
        self.segment_beats = []  # global beat index of each beat of the segment
        self.accepted = 0
        self.queue_cycle = None
        self.epoch += 1
        # The first line after a reset starts in the first cycle with in_ready_o high, and an access there
        # completes in that cycle
        self.segment_start = self.cycle + 1 if not first else 0
        if first:
            self.cycle = -1
        self.after_reset = True

    def reset_line(self, cycles):
        """An X line. The reset starts in the cycle after the last line, and the beats not yet delivered are
        lost. Returns the global indices of the segment's beats that were delivered before it, when the timing
        is exact, and None otherwise."""
        start = self.cycle + 1
        delivered = None
        if self.sink_always and not self.traffic:
            delivered = [index for index, cycle in zip(self.segment_beats, self.accept_cycles)
                         if cycle + self.latency < start]
        self.cycle = start + int(cycles) - 1
        self.reset()
        return delivered

    # Banks

    def _bank_id(self, bank):
        self.banks.append(np.array(bank, dtype=np.int64))
        return len(self.banks) - 1

    # Stream

    def beat(self, x, y, idle=0):
        """An accepted beat of M X and M Y samples. Returns its global index."""
        x = np.asarray(x, dtype=complex)
        y = np.asarray(y, dtype=complex)
        if x.shape != (self.samples,) or y.shape != (self.samples,):
            raise ValueError(f"a beat has {self.samples} samples per polarization")
        for part in (x.real, x.imag, y.real, y.imag):
            if part.min() < -128 or part.max() > 127 or np.any(part != np.round(part)):
                raise ValueError("samples are signed 8-bit integers")
        if self.after_reset:
            cycle = self.segment_start + int(idle)
        elif self.traffic:
            cycle = self.cycle + 1 + int(idle)
            if self.queue_cycle is not None:
                cycle = max(cycle, self.queue_cycle)
        else:
            cycle = self.cycle + 1 + int(idle)
        self.cycle = cycle
        self.queue_cycle = None
        self.after_reset = False
        self._uncertain_line()
        event = Event(cycle, self.epoch)

        index = len(self.blocks)
        self.blocks.append((np.concatenate([self.history_x, x]), np.concatenate([self.history_y, y])))
        self.history_x = x[-self.history:].copy()
        self.history_y = y[-self.history:].copy()
        self.beat_bank.append(self.next_bank)
        self.accept_cycles.append(cycle)
        self.segment_beats.append(index)
        self.accepted += 1
        self.beat_count = (self.beat_count + 1) & MASK32
        self.started = True
        if self.pending is not None:
            self.pending[2] += 1
        self.sat_waiting.append((index, event, len(self.segment_beats) - 1))

        # Input power
        if self.window_position == 0:
            self.window_size = 1 << min(self.power_log, POWER_LOG_MAX)
            self.window_sum = [0, 0]
        self.window_sum[0] += int(np.sum(x.real ** 2 + x.imag ** 2))
        self.window_sum[1] += int(np.sum(y.real ** 2 + y.imag ** 2))
        self.window_position += 1
        if self.window_position == self.window_size:
            self.window_count = (self.window_count + 1) & MASK32
            self.windows.append((event, self.window_sum[0] & MASK32, self.window_sum[1] & MASK32,
                                 self.window_count))
            self.window_position = 0
        return index

    def compute(self):
        """Filters every accepted beat not yet filtered."""
        while len(self.results) < len(self.blocks):
            self._compute_chunk(len(self.results), min(len(self.blocks), len(self.results) + 2048))

    def _compute_chunk(self, start, end):
        blocks = self.blocks[start:end]
        bx = np.array([b[0] for b in blocks])
        by = np.array([b[1] for b in blocks])
        coef = np.array([self.banks[i] for i in self.beat_bank[start:end]])
        args = (coef[:, 0], coef[:, 1], self.points, self.history)
        xr, xi, xs = ca.filter_block(bx.real.astype(np.int64), bx.imag.astype(np.int64), *args)
        yr, yi, ys = ca.filter_block(by.real.astype(np.int64), by.imag.astype(np.int64), *args)
        for i in range(len(blocks)):
            self.results.append((xr[i] + 1j * xi[i], yr[i] + 1j * yi[i], int(xs[i] + ys[i])))

    def output(self, index):
        self.compute()
        return self.results[index]

    def bank_of(self, index):
        return self.banks[self.beat_bank[index]]

    # Timed state

    def _pending_state(self, now):
        """PENDING as a read at now sees it: 0, 1 or None when not certain. Loads the bank once it is certain."""
        if self.pending is None:
            return 0
        event, bank, since = self.pending
        if self._advancing_exact(event, now):
            if now.cycle <= event.cycle + self.load_delay - 1:
                return 1
        elif since < self.load_delay:
            if self._exact(event, now) and now.cycle <= event.cycle + self.load_delay - 1:
                return 1
            return None
        self.active = bank.copy()
        self.pending = None
        return 0

    def _busy_state(self, now):
        if self.generating is None:
            return 0
        event = self.generating
        if self._exact(event, now):
            if now.cycle <= event.cycle + self.points + GENERATE_EXTRA:
                return 1
        elif self._least_elapsed(event, now) < self.points + GENERATE_EXTRA + 1:
            return None
        self.generating = None
        return 0

    def _sat_state(self, now):
        """Folds every count that a read at now certainly sees, and tells whether any count is uncertain."""
        uncertain = False
        keep = []
        self.compute()
        for item in self.sat_waiting:
            index, event, position = item
            saturated = self.results[index][2]
            if not saturated:
                continue
            if self._advancing_exact(event, now):
                seen = now.cycle >= event.cycle + self.latency
            elif self.accepted - 1 - position >= self.latency - 1:
                seen = True
            elif self._exact(event, now) and now.cycle <= event.cycle + self.latency - 1:
                seen = False
            else:
                seen = None
            if seen:
                self.sat_value = min(self.sat_value + saturated, COUNT_MAX)
            else:
                uncertain = uncertain or seen is None
                keep.append(item)
        self.sat_waiting = keep
        return uncertain

    def _power_state(self, now):
        """Registers of the newest window a read at now certainly sees, and whether a newer one may show."""
        while self.windows:
            event, px, py, count = self.windows[0]
            if self._exact(event, now):
                seen = now.cycle >= event.cycle + POWER_DELAY
            else:
                seen = True if self._least_elapsed(event, now) >= POWER_DELAY else None
            if not seen:
                return seen is None
            self.power_visible = (px, py, count)
            self.windows.popleft()
        return False

    def _certain(self, value, what):
        if value is None:
            raise Uncertain(f"{what} is not certain at this point of the stimulus")
        return value

    def timed_state(self):
        """BUSY and PENDING as an access now would see them (None where not certain), without making an
        access. The stimulus writers use it to place refusals only where they are certain."""
        now = Event(self._peek_access_cycle(), self.epoch + (1 if self.traffic else 0))
        return self._busy_state(now), self._pending_state(now)

    def _peek_access_cycle(self):
        if self.after_reset:
            return self.segment_start
        if self.traffic:
            return max(self.cycle + 1, self.queue_cycle + 2) if self.queue_cycle is not None else self.cycle + 1
        return self.cycle + 2

    # Registers

    def write(self, addr, data, strb=0xF):
        """A write. Returns PSLVERR."""
        now = self._access_event()
        return self._write(addr & 0xFFC, data & MASK32, strb & 0xF, now)

    def _write(self, addr, data, strb, now):
        if addr in FIELD_MASK:
            mask = strobe_mask(strb) & FIELD_MASK[addr]
            old = {ADDR_CHIRP: self.chirp, ADDR_EDGE: self.edge, ADDR_POWER_WINDOW: self.power_log,
                   ADDR_COEF_INDEX: self.coef_index}[addr]
            value = (old & ~mask) | (data & mask)
            if addr == ADDR_CHIRP:
                self.chirp = value
            elif addr == ADDR_EDGE:
                self.edge = value
            elif addr == ADDR_POWER_WINDOW:
                self.power_log = value
            else:
                self.coef_index = value
            return 0
        if addr == ADDR_COMMAND:
            if not strb & 1:
                return 0
            command = data & (APPLY | GENERATE | CLEAR)
            if command & APPLY and command & GENERATE:
                return 1
            if command & (APPLY | GENERATE):
                busy = self._certain(self._busy_state(now), "BUSY")
                pending = self._certain(self._pending_state(now), "PENDING")
                if busy or pending:
                    return 1
            if command & CLEAR:
                if self._sat_state(now):
                    self.sat_known = False
                else:
                    self.sat_known = True
                self.sat_value = 0
            if command & APPLY:
                self.pending = [now, self.shadow.copy(), 0]
                self.next_bank = self._bank_id(self.shadow)
            if command & GENERATE:
                self.generating = now
                self.shadow = np.stack(ca.generate(self.chirp, self.edge, self.points, self.history))
            return 0
        if addr == ADDR_COEF_DATA:
            index, active = self.coef_index & 0xFF, self.coef_index >> 16 & 1
            if index >= self.points or active or strb != 0xF:
                return 1
            re, im = signed16(data), signed16(data >> 16)
            if not (-ca.COEF_LIMIT <= re <= ca.COEF_LIMIT and -ca.COEF_LIMIT <= im <= ca.COEF_LIMIT):
                return 1
            busy = self._certain(self._busy_state(now), "BUSY")
            pending = self._certain(self._pending_state(now), "PENDING")
            if busy or pending:
                return 1
            self.shadow[:, index] = (re, im)
            self._step_index()
            return 0
        return 1

    def _step_index(self):
        index = self.coef_index & 0xFF
        self.coef_index = (self.coef_index & ~0xFF) | ((index + 1) % self.points)

    def read(self, addr):
        """A read. Returns data, PSLVERR and the mask of the bits that are certain."""
        now = self._access_event()
        return self._read(addr & 0xFFC, now)

    def _read(self, addr, now):
        if addr == ADDR_ID:
            return ID_VALUE, 0, MASK32
        if addr == ADDR_COMMAND:
            return 0, 0, MASK32
        if addr == ADDR_CHIRP:
            return self.chirp, 0, MASK32
        if addr == ADDR_EDGE:
            return self.edge, 0, MASK32
        if addr == ADDR_POWER_WINDOW:
            return self.power_log, 0, MASK32
        if addr == ADDR_COEF_INDEX:
            return self.coef_index, 0, MASK32
        if addr == ADDR_COEF_DATA:
            index, active = self.coef_index & 0xFF, self.coef_index >> 16 & 1
            if index >= self.points:
                return 0, 1, MASK32
            if active:
                pending = self._pending_state(now)
                mask = MASK32
                if pending is None:
                    # The load may fall either side of the read
                    old, new = self.active[:, index], self.pending[1][:, index]
                    mask = 0 if np.any(old != new) else MASK32
                data = pack_coef(*self.active[:, index])
                self._step_index()
                return data, 0, mask
            if self._certain(self._busy_state(now), "BUSY"):
                return 0, 1, MASK32
            data = pack_coef(*self.shadow[:, index])
            self._step_index()
            return data, 0, MASK32
        if addr == ADDR_STATUS:
            busy, pending = self._busy_state(now), self._pending_state(now)
            mask = MASK32
            if busy is None:
                mask &= ~STATUS_BUSY
            if pending is None:
                mask &= ~STATUS_PENDING
            data = (busy or 0) * STATUS_BUSY | (pending or 0) * STATUS_PENDING | self.started * STATUS_STARTED
            return data, 0, mask
        if addr == ADDR_BEAT_COUNT:
            return self.beat_count, 0, MASK32
        if addr == ADDR_SAT_COUNT:
            uncertain = self._sat_state(now)
            return self.sat_value, 0, 0 if uncertain or not self.sat_known else MASK32
        if addr in (ADDR_POWER_X, ADDR_POWER_Y, ADDR_POWER_COUNT):
            uncertain = self._power_state(now)
            value = self.power_visible[(ADDR_POWER_X, ADDR_POWER_Y, ADDR_POWER_COUNT).index(addr)]
            return value, 0, 0 if uncertain else MASK32
        return 0, 1, MASK32
