"""Transaction-level reference model of the butterfly equalizer, bit-true and float64."""
import math
import os
import pathlib
import sys
from dataclasses import dataclass

import numpy as np

sys.path.append(str(pathlib.Path(__file__).resolve().parents[2] / "model"))
from cpr_model import ATAN_TABLE, cordic_z, rnd, sat, trig  # noqa: E402,F401

# Builds, picked by CPR_EQ_BUILD in the environment
BUILDS = {"full": 48, "layout": 12}
BUILD = os.environ.get("CPR_EQ_BUILD", "full")
if BUILD not in BUILDS:
    raise ValueError(f"CPR_EQ_BUILD={BUILD} is not one of {', '.join(BUILDS)}")
LANES = BUILDS[BUILD]
TAPS = 11
K_UPDATE = 56
LATENCY = 7
CENTRE_DELAY = 2
# Row centring's smoothing kernel, with the shift of the bit-true form and the gain of the float form
SMOOTHING = (1, 4, 6, 4, 1)
SMOOTHING_SHIFT = 8
SMOOTHING_GAIN = 16.0

# Register map
ADDR_ID = 0x000
ADDR_CTRL = 0x004
ADDR_COMMAND = 0x008
ADDR_R2 = 0x00C
ADDR_DD_LEVEL = 0x010
ADDR_STEP = 0x014
ADDR_WINDOW = 0x018
ADDR_TRACK = 0x01C
ADDR_TRACK_THRESHOLD = 0x020
ADDR_RING = 0x024
ADDR_LOS = 0x028
ADDR_FLOOR = 0x02C
ADDR_RHO = 0x030
ADDR_CENTRE = 0x034
ADDR_TAP_INDEX = 0x040
ADDR_TAP_RE = 0x044
ADDR_TAP_IM = 0x048
ADDR_STATUS = 0x050
ADDR_BEAT_COUNT = 0x054
ADDR_ERROR_POWER = 0x058
ADDR_DEGEN_COUNT = 0x05C
ADDR_LOS_COUNT = 0x060
ADDR_RELOAD_COUNT = 0x064
ADDR_OMEGA = 0x068
ADDR_WINDOW_COUNT = 0x06C
ADDR_SHIFT_COUNT = 0x070
ADDR_CENTROID = 0x074

ID_VALUE = 0x4551_5510

# Settings registers: writable bits and reset value
SETTINGS = {
    ADDR_CTRL: (0x3F, 0x30),
    ADDR_R2: (0xFFFF_FFFF, (2970 << 16) | 4050),
    ADDR_DD_LEVEL: (0xFFFF, (15 << 8) | 45),
    ADDR_STEP: (0x0F1F_1F1F, (2 << 24) | (4 << 8) | 4),
    ADDR_WINDOW: (0xFF07, 16 << 8),
    ADDR_TRACK: (0x1F0F, (16 << 8) | 4),
    ADDR_TRACK_THRESHOLD: (0xF_FFFF, 64),
    ADDR_RING: (0xFFFF_FFFF, (3100 << 16) | 1100),
    ADDR_LOS: (0xF_FFFF, 16),
    ADDR_FLOOR: (0xF_FFFF, 64),
    ADDR_RHO: (0xFF, 128),
    ADDR_CENTRE: (0x3F3F, (4 << 8) | 6),
}
TAP_INDEX_MASK = 0x7F
READ_ONLY = (ADDR_ID, ADDR_STATUS, ADDR_BEAT_COUNT, ADDR_ERROR_POWER, ADDR_DEGEN_COUNT, ADDR_LOS_COUNT,
             ADDR_RELOAD_COUNT, ADDR_OMEGA, ADDR_WINDOW_COUNT, ADDR_SHIFT_COUNT, ADDR_CENTROID)
NAMES = {
    "ID": ADDR_ID, "CTRL": ADDR_CTRL, "COMMAND": ADDR_COMMAND, "R2": ADDR_R2, "DD_LEVEL": ADDR_DD_LEVEL,
    "STEP": ADDR_STEP, "WINDOW": ADDR_WINDOW, "TRACK": ADDR_TRACK, "TRACK_THRESHOLD": ADDR_TRACK_THRESHOLD,
    "RING": ADDR_RING, "LOS": ADDR_LOS, "FLOOR": ADDR_FLOOR, "RHO": ADDR_RHO, "CENTRE": ADDR_CENTRE,
    "TAP_INDEX": ADDR_TAP_INDEX,
    "TAP_RE": ADDR_TAP_RE, "TAP_IM": ADDR_TAP_IM, "STATUS": ADDR_STATUS, "BEAT_COUNT": ADDR_BEAT_COUNT,
    "ERROR_POWER": ADDR_ERROR_POWER, "DEGEN_COUNT": ADDR_DEGEN_COUNT, "LOS_COUNT": ADDR_LOS_COUNT,
    "RELOAD_COUNT": ADDR_RELOAD_COUNT, "OMEGA": ADDR_OMEGA, "WINDOW_COUNT": ADDR_WINDOW_COUNT,
    "SHIFT_COUNT": ADDR_SHIFT_COUNT, "CENTROID": ADDR_CENTROID,
}

MODE_CMA, MODE_DD, MODE_AUTO, MODE_DD3 = 0, 1, 2, 3
COMMAND_TAP_RESET = 1
COMMAND_CLEAR = 2
COUNT_MAX = 0xFFFF
WINDOW_COUNT_MOD = 1 << 32

ACC_WIDTH = 24
ACC_UNITY = 1 << 22
PHASE_MOD = 1 << 18
# Step normalization: r = round(768 / (16.5 + f)) for the four bits f below the leading one of the input power
STEP_TABLE = tuple((2 * 1536 + 33 + 2 * f) // (2 * (33 + 2 * f)) for f in range(16))
STEP_GAIN = 1.5 * (1 << 22)
INPUT_POWER_MAX = (1 << 20) - 1
TRIG_COS, TRIG_SIN = (v.astype(float) for v in trig(np.arange(1024)))


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def cordic_angle(x0, y0):
    """Angle of a vector by the engine's vectoring CORDIC, its full z read as a signed 16-bit number."""
    if x0 == 0 and y0 == 0:
        return 0
    if x0 < 0:
        x, y, z = -x0, -y0, 1 << 15
    else:
        x, y, z = x0, y0, 0
    for i, a in enumerate(ATAN_TABLE):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + a
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - a
    return signed(z, 16)


def _word(value):
    """Low 32 bits of a register value. The float form floors it and gives 0 for a value that has diverged."""
    value = float(value) if not isinstance(value, int) else value
    if isinstance(value, float):
        value = int(math.floor(value)) if math.isfinite(value) else 0
    return value & 0xFFFF_FFFF


def merge_bytes(old, data, strb, mask):
    lanes = 0
    for lane in range(4):
        if (strb >> lane) & 1:
            lanes |= 0xFF << (8 * lane)
    return ((old & ~lanes) | (data & lanes)) & mask


@dataclass
class WindowSettings:
    ctrl: int
    r2: int
    dd_level: int
    step: int
    window: int
    track: int
    track_threshold: int
    ring: int
    los: int
    floor: int
    rho: int
    centre: int
    dd: bool

    @property
    def mode(self):
        return self.ctrl & 3

    @property
    def qam16(self):
        return bool(self.ctrl & 4)

    @property
    def freeze(self):
        return bool(self.ctrl & 8)

    @property
    def xy_align(self):
        return bool(self.ctrl & 16)

    @property
    def centring(self):
        return bool(self.ctrl & 32)

    @property
    def centre_tc(self):
        return self.centre & 0x3F

    @property
    def centre_td(self):
        return (self.centre >> 8) & 0x3F

    @property
    def window_log(self):
        return 6 + min(self.window & 7, 4)

    @property
    def auto_windows(self):
        return (self.window >> 8) & 0xFF


@dataclass
class Report:
    """A window's results, waiting for its report beat."""
    los: bool
    reload: bool
    reinit: bool
    error_power: int
    omega: int
    update: object  # accumulators to load at the report beat, None for a frozen window
    move: object = None  # row move of row centring, ("xy" or "y", +1 for h(k + 2) or -1 for h(k - 2))
    centroid: object = None  # (X, Y) for CENTROID, None for a frozen window


class Equalizer:
    def __init__(self, lanes=LANES, taps=TAPS, k_update=K_UPDATE, float_mode=False):
        if taps % 4 != 3:
            raise ValueError("taps mod 4 must be 3")
        if lanes % 6:
            raise ValueError("lanes must be a multiple of 6")
        self.lanes = lanes
        self.taps = taps
        self.k_update = k_update
        self.float_mode = float_mode
        n = np.arange(lanes)[:, None]
        k = np.arange(taps)[None, :]
        self.window_index = 2 * n + taps - 1 - k
        index = np.arange(lanes // 3)
        self.subset = 6 * (index // 2) + index % 2
        self.reset()

    # Arithmetic of the two forms

    def _rnd(self, v, s):
        if self.float_mode:
            return v * (1.0 / (1 << s))
        if s == 0:
            return v
        return self._parts(v, lambda f: np.floor((f + float(1 << (s - 1))) * (1.0 / (1 << s))))

    def _shr(self, v, s):
        if self.float_mode:
            return v * (1.0 / (1 << s))
        return self._parts(v, lambda f: np.floor(f * (1.0 / (1 << s))))

    def _sat(self, v, width):
        if self.float_mode:
            return v
        top = float((1 << (width - 1)) - 1)
        return self._parts(v, lambda f: np.minimum(np.maximum(f, -top - 1), top))

    @staticmethod
    def _parts(v, op):
        """Applies op to the real and imaginary parts of a complex value at once."""
        a = np.asarray(v)
        if a.dtype == np.complex128:
            shape = a.shape
            a = np.ascontiguousarray(a)
            return op(a.reshape(-1).view(np.float64)).view(np.complex128).reshape(shape)
        return op(a)

    def _pow4(self, v):
        a = v * v
        w = self._sat(self._rnd(a, 7), 12)
        return self._rnd(w * w, 8)

    def _angle(self, re, im):
        """ω or θ in 2^-18 turn from a vector, a quarter of its angle."""
        if self.float_mode:
            return math.atan2(im, re) / (2 * math.pi) * 65536.0
        return cordic_angle(int(re), int(im))

    def _wrap16(self, v):
        if self.float_mode:
            return (v + 32768.0) % 65536.0 - 32768.0
        return signed(int(v), 16)

    def _trig(self, phase):
        """(c, s) of phases in 2^-18 turn, amplitude 2047 from the table, or 2048 in float."""
        if self.float_mode:
            angle = 2 * math.pi * phase / PHASE_MOD
            return 2048.0 * np.cos(angle), 2048.0 * np.sin(angle)
        index = (np.floor((phase + 128.0) / 256.0).astype(np.int64)) & 1023
        return TRIG_COS[index], TRIG_SIN[index]

    def spike(self):
        h = np.zeros((4, self.taps), dtype=complex)
        h[0, (self.taps - 1) // 2] = ACC_UNITY
        h[3, (self.taps - 1) // 2] = ACC_UNITY
        return h

    # Reset

    def reset(self):
        self.regs = {addr: reset for addr, (_, reset) in SETTINGS.items()}
        self.tap_index = 0
        self.H = self.spike()
        self.history_x = np.zeros(self.taps - 2, dtype=complex)
        self.history_y = np.zeros(self.taps - 2, dtype=complex)
        self.started = False
        self.beat_count = 0
        self.window_position = 0
        self.window_number = 0
        self.settings = None
        self.auto_count = 0
        self.previous_mode = None
        self.restart = False
        self.skip_degeneracy = False
        self.report = None
        # tracker
        self.F = 0j
        self.omega = 0
        self.Phi = 0
        self.theta = [0, 0]
        # monitors
        self.error_power = 0
        self.omega_report = 0
        self.status_los = False
        self.degen_count = 0
        self.los_count = 0
        self.reload_count = 0
        self.window_count = 0
        self.shift_count = 0
        self.centroid = (0, 0)
        self.trace = []

    # Status

    @property
    def pending(self):
        return self.report is not None and self.report.update is not None

    def _settings_now(self):
        regs = self.regs
        ctrl = regs[ADDR_CTRL]
        mode = ctrl & 3
        dd = mode in (MODE_DD, MODE_DD3) or (mode == MODE_AUTO and ((regs[ADDR_WINDOW] >> 8) & 0xFF) == 0)
        return WindowSettings(ctrl, regs[ADDR_R2], regs[ADDR_DD_LEVEL], regs[ADDR_STEP], regs[ADDR_WINDOW],
                              regs[ADDR_TRACK], regs[ADDR_TRACK_THRESHOLD], regs[ADDR_RING], regs[ADDR_LOS],
                              regs[ADDR_FLOOR], regs[ADDR_RHO], regs[ADDR_CENTRE], dd)

    def window_in_progress(self):
        """Settings of the window in progress. Before the first beat they are the registers, and after it the
        copy taken at the first beat of the window."""
        return self.settings if self.started else self._settings_now()

    def status(self):
        settings = self.window_in_progress()
        return (settings.mode | (int(settings.dd) << 2) | (int(settings.freeze) << 3) | (int(self.pending) << 4)
                | (int(self.status_los) << 5) | (int(self.started) << 6))

    def tap_writable(self):
        return self.window_in_progress().freeze and not self.pending

    # Register port

    def _tap_value(self, part):
        h = self.H.reshape(-1)[self.tap_index]
        return _word(h.real if part == 0 else h.imag)

    def read(self, addr):
        addr &= 0xFFC
        if addr in SETTINGS:
            return self.regs[addr], 0
        if addr == ADDR_ID:
            return ID_VALUE, 0
        if addr == ADDR_COMMAND:
            return 0, 0
        if addr == ADDR_TAP_INDEX:
            return self.tap_index, 0
        if addr in (ADDR_TAP_RE, ADDR_TAP_IM):
            if self.tap_index >= 4 * self.taps:
                return 0, 1
            value = self._tap_value(0 if addr == ADDR_TAP_RE else 1)
            return signed(value, ACC_WIDTH) & 0xFFFF_FFFF, 0
        if addr == ADDR_STATUS:
            return self.status(), 0
        if addr == ADDR_BEAT_COUNT:
            return self.beat_count & 0xFFFF_FFFF, 0
        if addr == ADDR_ERROR_POWER:
            return _word(self.error_power), 0
        if addr == ADDR_DEGEN_COUNT:
            return self.degen_count, 0
        if addr == ADDR_LOS_COUNT:
            return self.los_count, 0
        if addr == ADDR_RELOAD_COUNT:
            return self.reload_count, 0
        if addr == ADDR_OMEGA:
            return _word(self.omega_report), 0
        if addr == ADDR_WINDOW_COUNT:
            return self.window_count, 0
        if addr == ADDR_SHIFT_COUNT:
            return self.shift_count, 0
        if addr == ADDR_CENTROID:
            x, y = (_word(v) & 0xFFFF for v in self.centroid)
            return (y << 16) | x, 0
        return 0, 1

    def write(self, addr, data, strb=0xF):
        addr &= 0xFFC
        data &= 0xFFFF_FFFF
        if addr in SETTINGS:
            mask = SETTINGS[addr][0]
            self.regs[addr] = merge_bytes(self.regs[addr], data, strb, mask)
            return 0
        if addr == ADDR_TAP_INDEX:
            self.tap_index = merge_bytes(self.tap_index, data, strb, TAP_INDEX_MASK)
            return 0
        if addr in (ADDR_TAP_RE, ADDR_TAP_IM):
            if self.tap_index >= 4 * self.taps or not self.tap_writable():
                return 1
            part = 0 if addr == ADDR_TAP_RE else 1
            old = self._tap_value(part) & 0xFF_FFFF
            value = signed(merge_bytes(old, data, strb, 0xFF_FFFF), ACC_WIDTH)
            filter_index, k = divmod(self.tap_index, self.taps)
            h = self.H[filter_index, k]
            self.H[filter_index, k] = complex(value, h.imag) if part == 0 else complex(h.real, value)
            return 0
        if addr == ADDR_COMMAND:
            if strb & 1:
                if data & COMMAND_CLEAR:
                    self.degen_count = self.los_count = self.reload_count = self.window_count = 0
                    self.shift_count = 0
                if data & COMMAND_TAP_RESET:
                    self.tap_reset()
            return 0
        return 1

    def tap_reset(self):
        if self.pending:
            self.report.update = self.spike()
        else:
            self.H = self.spike()
        self.restart = True

    # Beats

    def _start_window(self):
        settings = self._settings_now()
        mode = settings.mode
        if mode == MODE_AUTO:
            if self.previous_mode != MODE_AUTO or self.restart:
                self.auto_count = 0
            settings.dd = self.auto_count >= settings.auto_windows
            if not settings.freeze:
                self.auto_count = min(self.auto_count + 1, 255)
        else:
            settings.dd = mode in (MODE_DD, MODE_DD3)
        self.previous_mode = mode
        self.restart = False
        self.settings = settings
        self.sums = {"g": np.zeros((4, self.taps), dtype=complex), "we": 0.0, "pin": 0.0, "px": 0.0,
                     "py": 0.0, "c": np.zeros(3, dtype=complex), "delta": 0.0, "omega": 0}

    def _report_beat(self):
        report = self.report
        self.report = None
        if report.update is not None:
            self.H = report.update
        if report.reload or report.reinit or report.los:
            self.restart = True
        self.error_power = report.error_power
        self.omega_report = report.omega
        self.status_los = report.los
        self.los_count = min(self.los_count + int(report.los), COUNT_MAX)
        self.reload_count = min(self.reload_count + int(report.reload), COUNT_MAX)
        self.degen_count = min(self.degen_count + int(report.reinit), COUNT_MAX)
        self.shift_count = min(self.shift_count + int(report.move is not None), COUNT_MAX)
        self.window_count = (self.window_count + 1) % WINDOW_COUNT_MOD
        if report.centroid is not None:
            self.centroid = report.centroid

    def taps_in_use(self):
        if self.float_mode:
            return self.H / 4096.0
        return self._sat(self._rnd(self.H, 12), 12)

    def beat(self, x, y):
        with np.errstate(over="ignore", invalid="ignore"):
            return self._beat(x, y)

    def _beat(self, x, y):
        x = np.asarray(x, dtype=complex).reshape(-1)
        y = np.asarray(y, dtype=complex).reshape(-1)
        if x.size != 2 * self.lanes or y.size != 2 * self.lanes:
            raise ValueError("a beat has 2L samples of each polarization")
        if self.window_position == 0:
            self._start_window()
        if self.window_position == self.k_update and self.report is not None:
            self._report_beat()
        self.started = True

        # Butterfly FIR
        xs = np.concatenate((self.history_x, x))
        ys = np.concatenate((self.history_y, y))
        wx = xs[self.window_index]
        wy = ys[self.window_index]
        t = self.taps_in_use()
        full_x = wx @ t[0] + wy @ t[1]
        full_y = wx @ t[2] + wy @ t[3]
        self.history_x = xs[2 * self.lanes:]
        self.history_y = ys[2 * self.lanes:]
        if self.float_mode:
            out_x, out_y = full_x / 1024.0, full_y / 1024.0
        else:
            out_x = self._sat(self._rnd(full_x, 10), 8)
            out_y = self._sat(self._rnd(full_y, 10), 8)

        self._adapt(wx[self.subset], wy[self.subset], full_x[self.subset], full_y[self.subset],
                    out_x[self.subset], out_y[self.subset])

        self.beat_count += 1
        self.window_position += 1
        if self.window_position == 1 << self.settings.window_log:
            self._end_window()
            self.window_position = 0
            self.window_number += 1
        return out_x, out_y

    def _adapt(self, wx, wy, full_x, full_y, out_x, out_y):
        settings = self.settings
        sums = self.sums
        threshold = settings.track_threshold
        p = self._sat(self._rnd(np.stack((full_x, full_y)), 8), 10)  # (2, S)
        power = p.real ** 2 + p.imag ** 2
        if settings.qam16:
            part = (power < 16 * (settings.ring & 0xFFFF)) | (power >= 16 * (settings.ring >> 16))
        else:
            part = np.ones(p.shape, dtype=bool)

        # frequency
        d = p[:, 1::2] * np.conj(p[:, 0::2])
        u = self._sat(self._rnd(d, 8), 10)
        pair = part[:, 0::2] & part[:, 1::2]
        e_sum = self._sat(np.sum(self._pow4(u)[pair]), 20)
        smooth = settings.track & 0xF
        self.F = self.F + self._shr(e_sum * 256.0 - self.F, smooth)
        fr = self._shr(self.F, 8)
        if abs(fr.real) + abs(fr.imag) >= threshold:
            self.omega = self._angle(fr.real, fr.imag)

        # phase
        lane = self.subset.astype(float)
        if self.float_mode:
            phi0 = (self.Phi + lane * self.omega) % PHASE_MOD
            self.Phi = (self.Phi + self.lanes * self.omega) % PHASE_MOD
        else:
            phi0 = (self.Phi + self.subset * self.omega) % PHASE_MOD
            self.Phi = (self.Phi + self.lanes * self.omega) % PHASE_MOD
        c0, s0 = self._trig(phi0)
        r = self._rnd(p * (c0 - 1j * s0), 11)
        fourth = self._pow4(self._sat(r, 10))
        for pol in range(2):
            total = self._sat(np.sum(fourth[pol][part[pol]]), 20)
            if abs(total.real) + abs(total.imag) >= threshold:
                self.theta[pol] = self._angle(-total.real, -total.imag)
        delta = self._wrap16(self.theta[0] - self.theta[1])

        # error
        if settings.dd:
            phi = np.stack([(phi0 + self.theta[0]) % PHASE_MOD, (phi0 + self.theta[1]) % PHASE_MOD])
            c, s = self._trig(phi)
            z = self._rnd(p * (c - 1j * s), 11)
            if settings.qam16:
                level = 4.0 * ((settings.dd_level >> 8) & 0xFF)

                def slice_axis(a):
                    sign = np.where(a >= 0, 1.0, -1.0)
                    return sign * np.where(np.abs(a) < 2 * level, level, 3 * level)
            else:
                level = 4.0 * (settings.dd_level & 0xFF)

                def slice_axis(a):
                    return np.where(a >= 0, level, -level)
            decision = slice_axis(z.real) + 1j * slice_axis(z.imag)
            turned = self._rnd(decision * (c + 1j * s), 11)
            error = self._sat(p - turned, 8)
        else:
            r2 = (settings.r2 >> 16) if settings.qam16 else (settings.r2 & 0xFFFF)
            e = p * (power - 16.0 * r2)
            error = self._sat(self._rnd(e, (settings.track >> 8) & 0x1F), 8)

        # correlator
        g = sums["g"]
        g[0] += error[0] @ np.conj(wx)
        g[1] += error[0] @ np.conj(wy)
        g[2] += error[1] @ np.conj(wx)
        g[3] += error[1] @ np.conj(wy)
        sums["we"] += float(np.sum(error.real ** 2 + error.imag ** 2))
        sums["pin"] += float(np.sum(np.abs(wx[:, 0]) ** 2 + np.abs(wy[:, 0]) ** 2)) if self.float_mode else \
            float(np.sum(wx[:, 0].real ** 2 + wx[:, 0].imag ** 2 + wy[:, 0].real ** 2 + wy[:, 0].imag ** 2))
        sums["px"] += float(np.sum(out_x.real ** 2 + out_x.imag ** 2))
        sums["py"] += float(np.sum(out_y.real ** 2 + out_y.imag ** 2))
        c_sum = sums["c"]
        c_sum[0] += np.sum(out_x * np.conj(out_y))
        c_sum[1] += np.sum(out_x[1::2] * np.conj(out_y[0::2]))
        c_sum[2] += np.sum(out_x[0::2] * np.conj(out_y[1::2]))
        sums["delta"] += delta
        sums["omega"] = self.omega
        self.last_error = error
        self.last_delta = delta

    def _mean(self, value, log):
        if self.float_mode:
            return value / float(1 << log)
        return int(value) >> log

    def _end_window(self):
        settings = self.settings
        sums = self.sums
        log = settings.window_log
        pin = self._mean(sums["pin"], log)
        px = self._mean(sums["px"], log)
        py = self._mean(sums["py"], log)
        los = pin < settings.los
        reload = reinit = False
        update = move = centroid = None
        self._reinit_flag = False
        if not settings.freeze:
            rows = self.row_energy()
            centroid = self._centroid(rows)
            if los:
                update = self.H.copy()
            elif settings.mode in (MODE_CMA, MODE_AUTO) and (px < settings.floor or py < settings.floor):
                update = self.spike()
                reload = True
            else:
                update = self._step(settings, sums, log, px, py)
                reinit = self._reinit_flag
                if not reinit and settings.centring:
                    move = self._centre_move(settings, rows)
                    if move is not None:
                        update = self._shift_rows(update, move)
        self.skip_degeneracy = reinit or move is not None
        error_power = sums["we"] if self.float_mode else int(sums["we"])
        self.report = Report(los, reload, reinit, error_power, sums["omega"], update, move, centroid)
        self.trace.append({"window": self.window_number, "beat": self.beat_count, "los": los, "reload": reload,
                           "reinit": reinit, "error_power": sums["we"], "omega": sums["omega"],
                           "dd": settings.dd, "frozen": settings.freeze, "delta": self._mean_delta(sums, log),
                           "move": move, "centroid": centroid})

    def _mean_delta(self, sums, log):
        if self.float_mode:
            return sums["delta"] / float(1 << log)
        return signed(int(sums["delta"]) >> log, 16)

    def _degenerate(self, settings, sums, log, px, py):
        if settings.dd or settings.rho == 0 or self.skip_degeneracy:
            return False
        # Lag sums doubled, because they have one term a pair where the powers have two
        for lag, c in enumerate(sums["c"]):
            scale = 1 if lag == 0 else 2
            if self.float_mode:
                cr, ci = scale * c.real / (1 << log), scale * c.imag / (1 << log)
            else:
                cr, ci = (scale * int(c.real)) >> log, (scale * int(c.imag)) >> log
            if 256 * (cr * cr + ci * ci) > settings.rho * px * py:
                return True
        return False

    def _step(self, settings, sums, log, px, py):
        mu = ((settings.step >> 8) & 0x1F) if settings.dd else (settings.step & 0x1F)
        lam = (settings.step >> 16) & 0x1F
        h = self.H
        leak = self._rnd(h, lam) if lam else 0
        h = self._sat(h - self._normalized_step(sums["g"], self._mean(sums["pin"], log), mu, log)
                      - self._rnd(leak, mu), ACC_WIDTH)
        self._reinit_flag = self._degenerate(settings, sums, log, px, py)
        n = self.taps
        if self._reinit_flag:
            h[3] = self._sat(np.conj(h[0][::-1]), ACC_WIDTH)
            h[2] = self._sat(-np.conj(h[1][::-1]), ACC_WIDTH)
        elif settings.xy_align:
            d = self._mean_delta(sums, log)
            shift = 15 + max((settings.step >> 24) & 0xF, 1)
            row = h[2:4]
            re = self._sat(row.real - self._rnd(d * row.imag, shift), ACC_WIDTH)
            im = self._sat(row.imag + self._rnd(d * row.real, shift), ACC_WIDTH)
            h[2:4] = re + 1j * im
        assert h.shape == (4, n)
        return h

    def _normalized_step(self, g, power, mu, log):
        """rnd(r g, s) for a window of 2^log beats and input power P per beat, or 1.5 2^(22 - mu) g / (G P)."""
        if self.float_mode:
            return g * (STEP_GAIN / (1 << (mu + log)) / (power if power > 0 else 1.0))
        power = min(max(int(power), 1), INPUT_POWER_MAX)
        n = power.bit_length() - 1
        f = ((power << 4) >> n) & 15
        return self._rnd(g * float(STEP_TABLE[f]), max(n + mu + log - 17, 0))

    # Row centring

    def row_energy(self):
        """(E, M) of the X and Y rows on the smoothed taps in use, with M the energy moment about the centre tap.
        The bit-true form gives integers on q = trunc(g / 256), and the float form gives floats on the smoothed
        unrounded taps over 16."""
        taps = self.taps_in_use()
        n = self.taps
        # Binomial smoothing 1 4 6 4 1, zero outside the span
        padded = np.zeros((4, n + 4), dtype=complex)
        padded[:, 2:2 + n] = taps
        t = sum(weight * padded[:, index:index + n] for index, weight in enumerate(SMOOTHING))
        if self.float_mode:
            t = t / SMOOTHING_GAIN
        else:
            # Rounded towards zero, so that a row and its negation measure alike
            t = np.trunc(t.real / float(1 << SMOOTHING_SHIFT)) + 1j * np.trunc(t.imag / float(1 << SMOOTHING_SHIFT))
        energy = t.real ** 2 + t.imag ** 2
        lever = np.arange(self.taps) - (self.taps - 1) // 2
        rows = []
        for first in (0, 2):
            e = energy[first] + energy[first + 1]
            if self.float_mode:
                rows.append((float(np.sum(e)), float(lever @ e)))
            else:
                e = [int(v) for v in e]
                rows.append((sum(e), sum(int(k) * v for k, v in zip(lever, e))))
        return rows

    def _centroid(self, rows):
        """CENTROID's fields, 256 M / E rounded towards zero, 0 for a row without energy. The float form also
        gives 0 once its taps have diverged."""
        fields = []
        for energy, moment in rows:
            if energy == 0:
                fields.append(0)
            elif self.float_mode:
                value = 256.0 * moment / energy
                fields.append(math.trunc(value) if math.isfinite(value) else 0)
            else:
                value = abs(256 * moment) // energy
                fields.append(value if moment >= 0 else -value)
        return tuple(fields)

    def _centre_move(self, settings, rows):
        (ex, mx), (ey, my) = rows
        # Limits below one tap act as one tap
        tc, td = max(settings.centre_tc, 4), max(settings.centre_td, 4)
        if self.float_mode:
            if ex == 0:
                return None
            cx = mx / ex
            if abs(cx) > tc / 4.0:
                return ("xy", 1 if cx > 0 else -1)
            if ey == 0:
                return None
            apart = my / ey - cx
            if abs(apart) > td / 4.0:
                return ("y", 1 if apart > 0 else -1)
            return None
        if 4 * abs(mx) > tc * ex:
            return ("xy", 1 if mx > 0 else -1)
        d = my * ex - mx * ey
        if 4 * abs(d) > td * ex * ey:
            return ("y", 1 if d > 0 else -1)
        return None

    def _shift_rows(self, h, move):
        """Moves whole rows by two taps: +1 gives h(k) = h(k + 2), -1 gives h(k) = h(k - 2), zeros shifted in."""
        rows, direction = move
        h = h.copy()
        for f in ((0, 1, 2, 3) if rows == "xy" else (2, 3)):
            moved = np.zeros(self.taps, dtype=complex)
            if direction > 0:
                moved[:-2] = h[f, 2:]
            else:
                moved[2:] = h[f, :-2]
            h[f] = moved
        return h


# Beat packing

def pack_in_beat(x, y):
    """Hex of in_beat_t from 2L complex samples of each polarization."""
    def part(v):
        v = np.asarray(v)
        pairs = np.stack((np.rint(v.real), np.rint(v.imag)), axis=1).astype(np.int64)[::-1]
        return (pairs & 0xFF).astype(np.uint8).tobytes().hex()
    return part(y) + part(x)


def pack_out_beat(ox, oy):
    return pack_in_beat(ox, oy)


def unpack_beat(text, lanes):
    """x, y complex samples of a packed beat of `lanes` elements per polarization."""
    raw = np.frombuffer(bytes.fromhex(text.strip()), dtype=np.uint8).astype(np.int64)
    raw = np.where(raw >= 128, raw - 256, raw).reshape(2, lanes, 2)
    y = raw[0, ::-1]
    x = raw[1, ::-1]
    return x[:, 0] + 1j * x[:, 1], y[:, 0] + 1j * y[:, 1]
