"""Self-checks of the equalizer model (pytest)."""
import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import make_cases as mc  # noqa: E402
import eq_channel as ch  # noqa: E402
import eq_model as em  # noqa: E402
import eq_targets as et  # noqa: E402

N = em.TAPS
CENTRE = (N - 1) // 2


def random_beat(rng, lanes, amplitude=127):
    def one():
        return rng.integers(-amplitude - 1, amplitude + 1, 2 * lanes) + 1j * rng.integers(
            -amplitude - 1, amplitude + 1, 2 * lanes)
    return one(), one()


def run_beats(eq, rng, count, amplitude=60):
    for _ in range(count):
        eq.beat(*random_beat(rng, eq.lanes, amplitude))


# Data path

@pytest.mark.parametrize("lanes", [12, 48])
def test_centre_spike_passes_input_two_symbols_late(lanes):
    rng = np.random.default_rng(1)
    eq = em.Equalizer(lanes)
    assert eq.write(em.ADDR_CTRL, 0x18) == 0
    xs, ys, outs = [], [], []
    for _ in range(300):
        x, y = random_beat(rng, lanes)
        xs.append(x)
        ys.append(y)
        outs.append(eq.beat(x, y))
    x = np.concatenate(xs)
    y = np.concatenate(ys)
    for m, (ox, oy) in enumerate(outs):
        for n in range(lanes):
            sample = 2 * (lanes * m + n) - 4
            want_x = x[sample] if sample >= 0 else 0
            want_y = y[sample] if sample >= 0 else 0
            assert ox[n] == want_x and oy[n] == want_y, (m, n)
    assert np.array_equal(eq.H, eq.spike())


def test_float_form_passes_the_spike_too():
    rng = np.random.default_rng(2)
    eq = em.Equalizer(12, float_mode=True)
    eq.write(em.ADDR_CTRL, 0x18)
    x0, y0 = random_beat(rng, 12)
    eq.beat(x0, y0)
    x1, y1 = random_beat(rng, 12)
    ox, oy = eq.beat(x1, y1)
    x = np.concatenate((x0, x1))
    assert np.allclose(ox, x[2 * (12 + np.arange(12)) - 4])


def test_cordic_matches_the_engine():
    rng = np.random.default_rng(3)
    xs = rng.integers(-(1 << 19), 1 << 19, 400)
    ys = rng.integers(-(1 << 19), 1 << 19, 400)
    xs[:4] = [0, 0, 5, -5]
    ys[:4] = [0, 7, 0, 0]
    z = em.cordic_z(xs, ys)
    for x, y, want in zip(xs, ys, z):
        assert em.cordic_angle(int(x), int(y)) == em.signed(int(want), 16)


def scalar_beat_check(eq, x, y):
    """Recomputes the frequency sum, ω and the CMA errors of one beat with Python integers, from the
    model's state before the beat, and compares them with the model after it."""
    lanes = eq.lanes

    def rnd(v, s):
        return v if s == 0 else (v + (1 << (s - 1))) >> s

    def sat(v, w):
        return max(-(1 << (w - 1)), min((1 << (w - 1)) - 1, v))

    def crnd(v, s):
        return (rnd(v[0], s), rnd(v[1], s))

    def csat(v, w):
        return (sat(v[0], w), sat(v[1], w))

    def mul(a, b):
        return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])

    def pow4(v):
        w = csat(crnd(mul(v, v), 7), 12)
        return crnd(mul(w, w), 8)

    acc = eq.H
    if eq.window_position == eq.k_update and eq.report is not None and eq.report.update is not None:
        acc = eq.report.update
    acc = np.clip(np.floor((acc.real + 2048) / 4096), -2048, 2047) + 1j * np.clip(
        np.floor((acc.imag + 2048) / 4096), -2048, 2047)
    taps = [[(int(v.real), int(v.imag)) for v in row] for row in acc]
    xs = [(int(v.real), int(v.imag)) for v in np.concatenate((eq.history_x, x))]
    ys = [(int(v.real), int(v.imag)) for v in np.concatenate((eq.history_y, y))]
    F = (int(eq.F.real), int(eq.F.imag))
    omega = eq.omega
    settings = eq.settings if eq.window_position else eq._settings_now()
    p = {}
    for n in eq.subset:
        for pol, (fa, fb) in enumerate(((0, 1), (2, 3))):
            total = [0, 0]
            for k in range(N):
                j = 2 * n + N - 1 - k
                for f, s in ((fa, xs[j]), (fb, ys[j])):
                    prod = mul(taps[f][k], s)
                    total[0] += prod[0]
                    total[1] += prod[1]
            p[(pol, n)] = csat(crnd(tuple(total), 8), 10)
    e_sum = [0, 0]
    for pol in range(2):
        for i in range(lanes // 6):
            a = p[(pol, 6 * i)]
            b = p[(pol, 6 * i + 1)]
            u = csat(crnd(mul(b, (a[0], -a[1])), 8), 10)
            q = pow4(u)
            e_sum[0] += q[0]
            e_sum[1] += q[1]
    e_sum = csat(tuple(e_sum), 20)
    a = settings.track & 0xF
    F = (F[0] + (((e_sum[0] << 8) - F[0]) >> a), F[1] + (((e_sum[1] << 8) - F[1]) >> a))
    fr = (F[0] >> 8, F[1] >> 8)
    if abs(fr[0]) + abs(fr[1]) >= settings.track_threshold:
        omega = em.signed(int(em.cordic_z(fr[0], fr[1])), 16)

    def table(phase):
        c, s = em.trig(rnd(phase, 8) % 1024)
        return int(c), int(s)

    def rot(v, c, s):
        return (rnd(v[0] * c + v[1] * s, 11), rnd(v[1] * c - v[0] * s, 11))

    phi0 = {n: (eq.Phi + int(n) * omega) % (1 << 18) for n in eq.subset}
    theta = list(eq.theta)
    for pol in range(2):
        total = [0, 0]
        for n in eq.subset:
            q = pow4(csat(rot(p[(pol, n)], *table(phi0[n])), 10))
            total[0] += q[0]
            total[1] += q[1]
        total = csat(tuple(total), 20)
        if abs(total[0]) + abs(total[1]) >= settings.track_threshold:
            theta[pol] = em.signed(int(em.cordic_z(-total[0], -total[1])), 16)
    errors = []
    r2 = settings.r2 & 0xFFFF
    level = 4 * (settings.dd_level & 0xFF)
    for pol in range(2):
        for n in eq.subset:
            v = p[(pol, n)]
            if settings.dd:
                c, s = table((phi0[n] + theta[pol]) % (1 << 18))
                z = rot(v, c, s)
                d = (level if z[0] >= 0 else -level, level if z[1] >= 0 else -level)
                t = (rnd(d[0] * c - d[1] * s, 11), rnd(d[0] * s + d[1] * c, 11))
                errors.append(csat((v[0] - t[0], v[1] - t[1]), 8))
            else:
                power = v[0] ** 2 + v[1] ** 2
                e = (v[0] * (power - 16 * r2), v[1] * (power - 16 * r2))
                errors.append(csat(crnd(e, (settings.track >> 8) & 0x1F), 8))
    eq.beat(x, y)
    assert eq.theta == theta
    assert (int(eq.F.real), int(eq.F.imag)) == F
    assert eq.omega == omega
    got = [(int(v.real), int(v.imag)) for v in eq.last_error.reshape(-1)]
    assert got == errors


def test_tracker_and_cma_error_against_scalar_integers():
    chan = ch.generate(200, 12, 5, modulation="qpsk", snr_db=18.0, freq_offset=0.01, linewidth_t=1e-5)
    eq = em.Equalizer(12)
    eq.write(em.ADDR_TRACK, (12 << 8) | 2)
    eq.write(em.ADDR_TRACK_THRESHOLD, 0)
    for m in range(200):
        if m == 100:
            eq.write(em.ADDR_CTRL, 0x11)
        x = chan["x"][24 * m:24 * (m + 1)]
        y = chan["y"][24 * m:24 * (m + 1)]
        scalar_beat_check(eq, x, y)
    assert eq.omega != 0 and eq.settings.dd


# Registers

def test_register_reset_values():
    eq = em.Equalizer(12)
    want = {em.ADDR_ID: 0x4551_5510, em.ADDR_CTRL: 0x30, em.ADDR_COMMAND: 0, em.ADDR_R2: (2970 << 16) | 4050,
            em.ADDR_DD_LEVEL: (15 << 8) | 45, em.ADDR_STEP: 0x0200_0404, em.ADDR_WINDOW: 0x1000,
            em.ADDR_TRACK: 0x1004, em.ADDR_TRACK_THRESHOLD: 64, em.ADDR_RING: (3100 << 16) | 1100,
            em.ADDR_LOS: 16, em.ADDR_FLOOR: 64, em.ADDR_RHO: 128, em.ADDR_CENTRE: 0x0406, em.ADDR_TAP_INDEX: 0,
            em.ADDR_TAP_RE: 0, em.ADDR_TAP_IM: 0, em.ADDR_STATUS: 0, em.ADDR_BEAT_COUNT: 0,
            em.ADDR_ERROR_POWER: 0, em.ADDR_DEGEN_COUNT: 0, em.ADDR_LOS_COUNT: 0, em.ADDR_RELOAD_COUNT: 0,
            em.ADDR_OMEGA: 0, em.ADDR_WINDOW_COUNT: 0, em.ADDR_SHIFT_COUNT: 0, em.ADDR_CENTROID: 0}
    for addr, value in want.items():
        assert eq.read(addr) == (value, 0), hex(addr)
    eq.write(em.ADDR_TAP_INDEX, CENTRE)
    assert eq.read(em.ADDR_TAP_RE) == (1 << 22, 0)
    eq.write(em.ADDR_TAP_INDEX, 3 * N + CENTRE)
    assert eq.read(em.ADDR_TAP_RE) == (1 << 22, 0)


def test_pslverr_rules():
    eq = em.Equalizer(12)
    for addr in (0x038, 0x03C, 0x04C, 0x078, 0x07C, 0x080, 0x0FC, 0x100, 0xFFC):
        assert eq.read(addr)[1] == 1
        assert eq.write(addr, 0xFFFF_FFFF) == 1
    for addr in em.READ_ONLY:
        before = eq.read(addr)
        assert eq.write(addr, 0xFFFF_FFFF) == 1
        assert eq.read(addr) == before
    assert eq.write(em.ADDR_COMMAND, 0) == 0
    assert eq.read(em.ADDR_COMMAND) == (0, 0)
    eq.write(em.ADDR_TAP_INDEX, 4 * N)
    assert eq.read(em.ADDR_TAP_RE)[1] == 1
    assert eq.write(em.ADDR_TAP_IM, 1) == 1
    eq.write(em.ADDR_TAP_INDEX, 0xFF)
    assert eq.read(em.ADDR_TAP_INDEX) == (0x7F, 0)
    assert eq.write(em.ADDR_CENTRE, 0xFFFF_FFFF) == 0
    assert eq.read(em.ADDR_CENTRE) == (0x3F3F, 0)
    assert em.ADDR_SHIFT_COUNT in em.READ_ONLY and em.ADDR_CENTROID in em.READ_ONLY


def test_strobes_masks_and_low_address_bits():
    eq = em.Equalizer(12)
    eq.write(em.ADDR_STEP, 0xFFFF_FFFF)
    assert eq.read(em.ADDR_STEP)[0] == 0x0F1F_1F1F
    eq.write(em.ADDR_STEP + 3, 0, 0x2)
    assert eq.read(em.ADDR_STEP)[0] == 0x0F1F_001F
    eq.write(em.ADDR_CTRL, 0xFFFF_FFFF, 0)
    assert eq.read(em.ADDR_CTRL)[0] == 0x30
    eq.write(em.ADDR_CTRL, 0xFFFF_FFFF, 0x1)
    assert eq.read(em.ADDR_CTRL)[0] == 0x3F
    eq.write(em.ADDR_CTRL, 0x30)
    eq.write(em.ADDR_COMMAND, 0x3, 0x2)
    eq.write(em.ADDR_CTRL, 0x18)
    eq.write(em.ADDR_TAP_INDEX, 2)
    assert eq.write(em.ADDR_TAP_RE, 0xFF80_0001, 0xC) == 0
    assert eq.read(em.ADDR_TAP_RE)[0] == 0xFF80_0000
    assert eq.write(em.ADDR_TAP_RE, 0x0000_0123, 0x1) == 0
    assert eq.read(em.ADDR_TAP_RE)[0] == 0xFF80_0023


# Windows, pending span and taps

def test_pending_span_and_report_beat():
    rng = np.random.default_rng(6)
    eq = em.Equalizer(12)
    eq.write(em.ADDR_STEP, 0x0200_0404)
    run_beats(eq, rng, 63)
    assert not eq.pending and not eq.read(em.ADDR_STATUS)[0] & 0x10
    run_beats(eq, rng, 1)
    assert eq.pending and eq.read(em.ADDR_STATUS)[0] & 0x10
    before = eq.H.copy()
    update = eq.report.update.copy()
    assert not np.array_equal(before, update)
    run_beats(eq, rng, em.K_UPDATE)
    assert eq.pending and np.array_equal(eq.H, before)
    assert eq.read(em.ADDR_WINDOW_COUNT) == (0, 0)
    # the report beat is filtered with the new taps
    x, y = random_beat(rng, 12, 60)
    taps = (np.clip(np.floor((update.real + 2048) / 4096), -2048, 2047)
            + 1j * np.clip(np.floor((update.imag + 2048) / 4096), -2048, 2047))
    xs = np.concatenate((eq.history_x, x))
    ys = np.concatenate((eq.history_y, y))
    ox, _ = eq.beat(x, y)
    full = xs[eq.window_index] @ taps[0] + ys[eq.window_index] @ taps[1]
    assert np.array_equal(ox.real, np.clip(np.floor((full.real + 512) / 1024), -128, 127))
    assert np.array_equal(ox.imag, np.clip(np.floor((full.imag + 512) / 1024), -128, 127))
    assert not eq.pending and np.array_equal(eq.H, update)
    assert eq.read(em.ADDR_WINDOW_COUNT) == (1, 0)
    assert eq.read(em.ADDR_BEAT_COUNT) == (64 + em.K_UPDATE + 1, 0)


def test_tap_write_refusal():
    rng = np.random.default_rng(7)
    eq = em.Equalizer(12)
    eq.write(em.ADDR_TAP_INDEX, 3)
    assert eq.write(em.ADDR_TAP_RE, 5) == 1
    eq.write(em.ADDR_CTRL, 0x18)
    assert eq.write(em.ADDR_TAP_RE, 5) == 0
    assert eq.read(em.ADDR_TAP_RE) == (5, 0)
    eq.write(em.ADDR_CTRL, 0x10)
    assert eq.write(em.ADDR_TAP_RE, 6) == 1
    run_beats(eq, rng, 30)
    eq.write(em.ADDR_CTRL, 0x18)
    # freeze takes effect at the next window
    assert eq.write(em.ADDR_TAP_RE, 6) == 1
    run_beats(eq, rng, 34)
    assert eq.pending
    assert eq.write(em.ADDR_TAP_RE, 6) == 1
    run_beats(eq, rng, 1)
    assert eq.read(em.ADDR_STATUS)[0] & 0x18 == 0x18
    assert eq.write(em.ADDR_TAP_RE, 6) == 1
    run_beats(eq, rng, em.K_UPDATE)
    assert eq.write(em.ADDR_TAP_RE, 6) == 0
    assert eq.read(em.ADDR_TAP_RE) == (6, 0)
    # a frozen window opens no pending span
    run_beats(eq, rng, 64 - em.K_UPDATE - 1)
    assert not eq.pending and eq.write(em.ADDR_TAP_RE, 7) == 0


def test_tap_reset_inside_and_outside_the_pending_span():
    rng = np.random.default_rng(8)
    eq = em.Equalizer(12)
    eq.write(em.ADDR_STEP, 0x0200_0404)
    run_beats(eq, rng, 64)
    assert eq.pending
    before = eq.H.copy()
    eq.write(em.ADDR_COMMAND, 1)
    eq.write(em.ADDR_COMMAND, 1)
    assert np.array_equal(eq.H, before)
    run_beats(eq, rng, em.K_UPDATE + 1)
    assert np.array_equal(eq.H, eq.spike())
    run_beats(eq, rng, 64)
    assert not eq.pending and not np.array_equal(eq.H, eq.spike())
    eq.write(em.ADDR_COMMAND, 1)
    assert np.array_equal(eq.H, eq.spike())


def test_settings_at_window_boundaries_and_auto():
    rng = np.random.default_rng(9)
    eq = em.Equalizer(12)
    eq.write(em.ADDR_WINDOW, (2 << 8) | 1)
    eq.write(em.ADDR_CTRL, 0x12)
    assert eq.read(em.ADDR_STATUS)[0] & 0x7 == 0x2
    run_beats(eq, rng, 1)
    assert eq.settings.window_log == 7
    eq.write(em.ADDR_WINDOW, 2 << 8)
    run_beats(eq, rng, 127)
    assert eq.window_number == 1 and eq.settings.window_log == 7
    run_beats(eq, rng, 1)
    assert eq.settings.window_log == 6 and not eq.settings.dd
    run_beats(eq, rng, 64)
    assert eq.settings.dd and eq.read(em.ADDR_STATUS)[0] & 0x4
    eq.write(em.ADDR_COMMAND, 1)
    run_beats(eq, rng, 64)
    assert not eq.settings.dd


def test_reset_returns_everything():
    rng = np.random.default_rng(10)
    eq = em.Equalizer(12)
    eq.write(em.ADDR_STEP, 0x0200_0404)
    run_beats(eq, rng, 200)
    eq.reset()
    fresh = em.Equalizer(12)
    for addr in list(em.NAMES.values()):
        assert eq.read(addr) == fresh.read(addr)
    assert np.array_equal(eq.H, fresh.H) and not eq.history_x.any()


def test_los_holds_the_taps():
    rng = np.random.default_rng(11)
    eq = em.Equalizer(12)
    eq.write(em.ADDR_STEP, 0x0210_0404)
    run_beats(eq, rng, 64 + em.K_UPDATE + 1)
    zero = np.zeros(24, dtype=complex)
    for _ in range(3 * 64):
        eq.beat(zero, zero)
    assert eq.los_count >= 2 and eq.reload_count == 0
    assert eq.read(em.ADDR_STATUS)[0] & 0x20
    # a whole zero window leaves the taps exactly as the window before left them
    held = eq.H.copy()
    for _ in range(64):
        eq.beat(zero, zero)
    assert np.array_equal(eq.H, held)


# Normalized step

# Window input powers per beat: zero, the shift's knee and a power next to it for each mu up to 11, both
# ends of the table, the specified input range and the largest sums
STEP_POWERS = (0, 1, 2, 3, 15, 16, 17, 31, 127, 128, 129, 255, 2047, 2048, 3071, 65535, 65536, 100000, 262144,
               (1 << 20) - 1, 1 << 20)


def test_step_table_ends():
    assert em.STEP_TABLE[0] == 47 and em.STEP_TABLE[15] == 24
    assert all(a > b for a, b in zip(em.STEP_TABLE, em.STEP_TABLE[1:]))


def scalar_step(h, g, power, mu, lam):
    """One part of one tap stepped with Python integers."""
    def rnd_int(v, s):
        return (v + (1 << (s - 1))) >> s if s else v

    p = min(max(power, 1), (1 << 20) - 1)
    n = p.bit_length() - 1
    f = ((p << 4) >> n) & 15
    r = (2 * 1536 + 33 + 2 * f) // (2 * (33 + 2 * f))  # round(768 / (16.5 + f))
    leak = rnd_int(h, lam) if lam else 0
    value = h - rnd_int(r * g, max(n + mu - 11, 0)) - rnd_int(leak, mu)
    return max(-(1 << 23), min((1 << 23) - 1, value))


def step_window(float_mode, rng, power, mu, lam, dd, log=6):
    """Taps, gradient and the update of one CMA or DD window of the given input power, with no turn."""
    eq = em.Equalizer(12, float_mode=float_mode)
    settings = eq._settings_now()
    settings.ctrl = em.MODE_DD if dd else em.MODE_CMA
    settings.dd = dd
    settings.rho = 0
    settings.step = (lam << 16) | ((mu if dd else 31 - mu) << 8) | (31 - mu if dd else mu)
    h = rng.integers(-(1 << 23), 1 << 23, (4, em.TAPS, 2)).astype(float)
    g = rng.integers(-(1 << 31), 1 << 31, (4, em.TAPS, 2)).astype(float)
    eq.H = h[..., 0] + 1j * h[..., 1]
    sums = {"g": g[..., 0] + 1j * g[..., 1], "pin": float((power << log) + rng.integers(0, 1 << log)),
            "delta": 0.0, "c": np.zeros(3, dtype=complex)}
    return eq, sums, eq._step(settings, sums, log, 1000, 1000)


@pytest.mark.parametrize("dd", (False, True))
def test_normalized_step_against_scalar_integers(dd):
    rng = np.random.default_rng(31 + dd)
    for power in STEP_POWERS:
        for mu, lam in ((0, 0), (4, 0), (4, 9), (7, 1), (11, 0), (20, 31), (31, 0)):
            eq, sums, stepped = step_window(False, rng, power, mu, lam, dd)
            for f in range(4):
                for k in range(em.TAPS):
                    h, g = eq.H[f, k], sums["g"][f, k]
                    want = complex(scalar_step(int(h.real), int(g.real), power, mu, lam),
                                   scalar_step(int(h.imag), int(g.imag), power, mu, lam))
                    assert stepped[f, k] == want, (power, mu, lam, f, k)


def test_float_step_divides_by_the_input_power():
    rng = np.random.default_rng(33)
    for power in STEP_POWERS:
        for mu, lam in ((4, 0), (4, 9), (11, 2)):
            eq, sums, stepped = step_window(True, rng, power, mu, lam, False)
            mean = sums["pin"] / 64 or 1.0
            want = eq.H - sums["g"] * 1.5 * 2.0 ** (16 - mu) / mean - (eq.H / 2.0 ** lam if lam else 0) / 2.0 ** mu
            assert np.allclose(stepped, want, rtol=1e-12, atol=1e-6)


# Float and bit-true forms

def snr_db(out, sym):
    gain = np.vdot(sym, out) / np.vdot(sym, sym)
    return 10 * np.log10(np.mean(np.abs(gain * sym) ** 2) / np.mean(np.abs(out - gain * sym) ** 2))


def test_float_and_bit_true_agree_on_a_noise_free_channel():
    lanes = 12
    beats = 2500
    chan = ch.generate(beats, lanes, 21, modulation="qpsk", snr_db=None, dgd=0.2, cd=0.3, freq_offset=0.0,
                       linewidth_t=0.0)
    results = []
    for float_mode in (False, True):
        eq = em.Equalizer(lanes, float_mode=float_mode)
        eq.write(em.ADDR_STEP, 0x0200_0404)
        outs = []
        for m in range(beats):
            span = slice(2 * lanes * m, 2 * lanes * (m + 1))
            outs.append(eq.beat(chan["x"][span], chan["y"][span]))
        results.append((np.array([o[0] for o in outs]), np.array([o[1] for o in outs]), eq))
    (bx, by, beq), (fx, fy, feq) = results
    tail = slice(beats - 500, beats)
    for b, f in ((bx, fx), (by, fy)):
        diff = np.mean(np.abs(b[tail] - f[tail]) ** 2) / np.mean(np.abs(f[tail]) ** 2)
        assert 10 * np.log10(diff) < -20
    assert beq.degen_count == feq.degen_count
    assert beq.reload_count == feq.reload_count == 0
    assert np.max(np.abs(beq.H - feq.H)) < 0.05 * (1 << 22)


# Row centring

CTRL_XY_ALIGN = 0x10
CTRL_FREEZE = 0x08
CTRL_CENTRE = 0x20
STEP_STILL = 0x0000_1F1F  # steps of 1.5 2^-15 g / P round to zero, so only centring moves the taps
XX, XY, YX, YY = range(4)


def q_tap(q):
    """Accumulator whose 12-bit tap is 16 q. Away from the edges its smoothed q is q (1 4 6 4 1) / 16, which is
    exact for q a multiple of 16."""
    return complex(q) * (1 << 16)


def tap(value):
    """Accumulator whose 12-bit tap is exactly value."""
    return complex(value) * (1 << 12)


def loaded(taps, ctrl=CTRL_CENTRE, float_mode=False, **regs):
    """A 12-lane model with its taps written while frozen, released under ctrl before the first beat."""
    eq = em.Equalizer(12, float_mode=float_mode)
    eq.write(em.ADDR_STEP, STEP_STILL)
    eq.write(em.ADDR_RHO, 0)
    for name, value in regs.items():
        eq.write(em.NAMES[name], value)
    eq.write(em.ADDR_CTRL, ctrl | CTRL_FREEZE)
    for index in range(4 * N):
        value = taps.get(divmod(index, N), 0)
        eq.write(em.ADDR_TAP_INDEX, index)
        assert eq.write(em.ADDR_TAP_RE, int(value.real)) == 0
        assert eq.write(em.ADDR_TAP_IM, int(value.imag)) == 0
    eq.write(em.ADDR_CTRL, ctrl)
    return eq


def spikes(x_at, y_at, y_filter=YY, gain=64):
    return {(XX, x_at): q_tap(gain), (y_filter, y_at): q_tap(gain)}


def moved(h, filters, direction):
    h = h.copy()
    for f in filters:
        row = np.zeros(N, dtype=complex)
        if direction > 0:
            row[:-2] = h[f, 2:]
        else:
            row[2:] = h[f, :-2]
        h[f] = row
    return h


def to_report(eq, rng, windows=1):
    """Runs `windows` windows of 64 beats and the next window up to, not including, its report beat."""
    run_beats(eq, rng, 64 * windows + em.K_UPDATE, 40)


@pytest.mark.parametrize("direction", [1, -1])
def test_centring_moves_both_rows_for_the_x_row(direction):
    rng = np.random.default_rng(30)
    eq = loaded(spikes(CENTRE + 2 * direction, CENTRE))
    before = eq.H.copy()
    to_report(eq, rng)
    assert eq.report.move == ("xy", direction)
    assert np.array_equal(eq.H, before) and eq.read(em.ADDR_SHIFT_COUNT) == (0, 0)
    run_beats(eq, rng, 1, 40)
    assert np.array_equal(eq.H, moved(before, (XX, XY, YX, YY), direction))
    assert eq.read(em.ADDR_SHIFT_COUNT) == (1, 0)
    assert eq.read(em.ADDR_CENTROID) == ((512 * direction) & 0xFFFF, 0)


@pytest.mark.parametrize("direction", [1, -1])
@pytest.mark.parametrize("float_mode", [False, True])
def test_centring_moves_the_y_row_towards_the_x_row(direction, float_mode):
    rng = np.random.default_rng(31)
    eq = loaded(spikes(CENTRE, CENTRE + 2 * direction, YX), float_mode=float_mode)
    before = eq.H.copy()
    to_report(eq, rng)
    run_beats(eq, rng, 1, 40)
    assert eq.trace[0]["move"] == ("y", direction)
    # the float form's step of 1.5 2^-15 g / P is not rounded away
    assert np.allclose(eq.H, moved(before, (YX, YY), direction), rtol=0, atol=1e-2)
    assert eq.read(em.ADDR_SHIFT_COUNT) == (1, 0)
    assert eq.read(em.ADDR_CENTROID) == (((512 * direction) & 0xFFFF) << 16, 0)
    # in line now, so the next window keeps the rows
    to_report(eq, rng)
    run_beats(eq, rng, 1, 40)
    assert eq.trace[1]["move"] is None and eq.read(em.ADDR_SHIFT_COUNT) == (1, 0)


def test_centring_leaves_rows_without_energy():
    rng = np.random.default_rng(32)
    # DD, so that a dead output is not reloaded
    ctrl = CTRL_CENTRE | em.MODE_DD
    cases = [
        ({(YY, CENTRE + 3): q_tap(64)}, (0, 768)),  # X row empty
        ({(XX, CENTRE + 3): q_tap(64)}, None),  # Y row empty, the X row still moves
        ({}, (0, 0)),  # both empty
        # g of a lone tap of 42 peaks at 252, so q is 0 and the Y row has no energy although its taps are not zero
        ({(XX, CENTRE): q_tap(64), (YY, CENTRE + 3): tap(42 + 42j)}, (0, 0)),
    ]
    for taps, centroid in cases:
        eq = loaded(taps, ctrl)
        to_report(eq, rng)
        run_beats(eq, rng, 1, 40)
        rows = eq.trace[0]["move"]
        if centroid is None:
            assert rows == ("xy", 1)
            continue
        assert rows is None and eq.read(em.ADDR_SHIFT_COUNT) == (0, 0), taps
        x, y = centroid
        assert eq.read(em.ADDR_CENTROID) == (((y & 0xFFFF) << 16) | (x & 0xFFFF), 0)


@pytest.mark.parametrize("float_mode", [False, True])
def test_centring_thresholds_at_equality(float_mode):
    rng = np.random.default_rng(33)
    # Taps of 256 give q = 1 4 6 4 1 and energies 1 16 36 16 1, 70 in all, centred on the tap.
    # X row: a spike at the centre (XX) and one two taps later (XY), so E = 140 and M = 140, 4 M = 4 E exactly
    x_row = {(XX, CENTRE): tap(256), (XY, CENTRE + 2): tap(256j)}
    # g peaks at 258 for an imaginary part of 43, one more unit of energy two taps late: M = 142 and E = 141
    x_beyond = {(XX, CENTRE): tap(256), (XY, CENTRE + 2): tap(256 + 43j)}
    # X row a tap and a half late, one quarter tap beyond a limit of 5, with the Y row half a tap from it
    x_late = {(XX, CENTRE + 1): tap(256), (XY, CENTRE + 2): tap(256j), (YY, CENTRE + 1): tap(256)}
    y_centred = {(YY, CENTRE): tap(256)}
    # Y row: the same shapes, exactly one tap and just over one tap after an X row at the centre
    x_centred = {(XX, CENTRE): tap(256)}
    y_row = {(YX, CENTRE): tap(256), (YY, CENTRE + 2): tap(-256)}
    y_beyond = {(YX, CENTRE): tap(256), (YY, CENTRE + 2): tap(-256 + 43j)}
    cases = [
        ({**x_row, **y_centred}, 0x0404, None),
        ({**x_row, **y_centred}, 0x0403, None),
        ({**x_row, **y_centred}, 0x0400, None),
        ({**x_beyond, **y_centred}, 0x0404, ("xy", 1)),
        (x_late, 0x0406, None),
        (x_late, 0x0405, ("xy", 1)),
        ({**x_centred, **y_row}, 0x0404, None),
        ({**x_centred, **y_row}, 0x0304, None),
        ({**x_centred, **y_row}, 0x0004, None),
        ({**x_centred, **y_beyond}, 0x0404, ("y", 1)),
    ]
    for taps, centre, move in cases:
        eq = loaded(taps, CENTRE=centre, float_mode=float_mode)
        to_report(eq, rng)
        assert eq.report.move == move, (taps, hex(centre))


def test_centring_limits_in_quarter_taps():
    rng = np.random.default_rng(34)
    # Y row centroid 1.5 taps after the X row's: moves for TD below 6 quarter taps only
    taps = {(XX, CENTRE): q_tap(64), (YY, CENTRE + 1): q_tap(32), (YX, CENTRE + 2): q_tap(32j)}
    for td, move in ((5, ("y", 1)), (6, None), (7, None)):
        eq = loaded(taps, CENTRE=(td << 8) | 63)
        to_report(eq, rng)
        assert eq.report.move == move, td
    assert eq.report.centroid == (0, 384)


def test_centring_move_lands_at_the_report_beat():
    rng = np.random.default_rng(35)
    eq = loaded(spikes(CENTRE, CENTRE + 2))
    before = eq.H.copy()
    run_beats(eq, rng, 64, 40)
    assert eq.pending and eq.report.move == ("y", 1)
    run_beats(eq, rng, em.K_UPDATE, 40)
    assert np.array_equal(eq.H, before) and eq.read(em.ADDR_CENTROID) == (0, 0)
    # beat K of the next window: the Y output takes sample 2k - 4 again, not 2k - 6
    x, y = random_beat(rng, 12, 40)
    previous_y = eq.history_y.copy()
    _, oy = eq.beat(x, y)
    samples = np.concatenate((previous_y, y))
    assert np.array_equal(oy, samples[2 * np.arange(12) + N - 1 - CENTRE])
    assert np.array_equal(eq.H, moved(before, (YX, YY), 1))
    assert eq.read(em.ADDR_SHIFT_COUNT) == (1, 0)
    assert eq.read(em.ADDR_CENTROID) == (512 << 16, 0)


def test_centring_move_replaced_by_tap_reset_is_counted():
    rng = np.random.default_rng(36)
    eq = loaded(spikes(CENTRE - 2, CENTRE - 2))
    run_beats(eq, rng, 70, 40)
    assert eq.pending and eq.report.move == ("xy", -1)
    eq.write(em.ADDR_COMMAND, em.COMMAND_TAP_RESET)
    run_beats(eq, rng, em.K_UPDATE - 6 + 1, 40)
    assert np.array_equal(eq.H, eq.spike())
    assert eq.read(em.ADDR_SHIFT_COUNT) == (1, 0)


def test_centring_count_saturates_and_clears():
    rng = np.random.default_rng(37)
    eq = loaded(spikes(CENTRE, CENTRE + 2))
    eq.shift_count = em.COUNT_MAX - 1
    to_report(eq, rng)
    run_beats(eq, rng, 1, 40)
    assert eq.read(em.ADDR_SHIFT_COUNT) == (em.COUNT_MAX, 0)
    eq.H = moved(eq.H, (YX, YY), -1)
    to_report(eq, rng)
    run_beats(eq, rng, 1, 40)
    assert eq.read(em.ADDR_SHIFT_COUNT) == (em.COUNT_MAX, 0)
    centroid = eq.read(em.ADDR_CENTROID)
    eq.write(em.ADDR_COMMAND, em.COMMAND_CLEAR)
    assert eq.read(em.ADDR_SHIFT_COUNT) == (0, 0) and eq.read(em.ADDR_CENTROID) == centroid != (0, 0)


def test_no_move_in_frozen_los_reload_or_reinit_windows():
    rng = np.random.default_rng(38)
    zero = np.zeros(24, dtype=complex)

    # frozen: neither a move nor a centroid
    eq = loaded(spikes(CENTRE, CENTRE + 2), CTRL_CENTRE | CTRL_FREEZE)
    run_beats(eq, rng, 3 * 64, 40)
    assert eq.read(em.ADDR_SHIFT_COUNT) == (0, 0) and eq.read(em.ADDR_CENTROID) == (0, 0)
    assert np.array_equal(eq.H, loaded(spikes(CENTRE, CENTRE + 2)).H)

    # centring off: the centroid is reported, the rows stay
    eq = loaded(spikes(CENTRE, CENTRE + 2), em.MODE_CMA)
    to_report(eq, rng)
    run_beats(eq, rng, 1, 40)
    assert eq.trace[0]["move"] is None and eq.read(em.ADDR_CENTROID) == (512 << 16, 0)

    # loss of signal
    eq = loaded(spikes(CENTRE, CENTRE + 2))
    for _ in range(64 + em.K_UPDATE + 1):
        eq.beat(zero, zero)
    assert eq.los_count == 1 and eq.trace[0]["move"] is None and eq.read(em.ADDR_SHIFT_COUNT) == (0, 0)
    assert eq.read(em.ADDR_CENTROID) == (512 << 16, 0)

    # reload: a floor that every output misses
    eq = loaded(spikes(CENTRE, CENTRE + 2), FLOOR=0xF_FFFF)
    to_report(eq, rng)
    run_beats(eq, rng, 1, 40)
    assert eq.reload_count == 1 and eq.trace[0]["move"] is None and np.array_equal(eq.H, eq.spike())

    # reinitialization: the Y output is the X input a symbol late, a lag-one degeneracy
    eq = loaded(spikes(CENTRE, CENTRE + 2, YX), RHO=128)
    to_report(eq, rng)
    run_beats(eq, rng, 1, 40)
    assert eq.degen_count == 1 and eq.trace[0]["move"] is None and eq.read(em.ADDR_SHIFT_COUNT) == (0, 0)


def test_degeneracy_skipped_in_the_window_after_a_move():
    """Y row a copy of the X row, both two taps early. Window 0 tests no degeneracy (RHO 0) and moves both
    rows, window 1 is degenerate at lag 0 all through but skipped, window 2 reinitializes."""
    for centring, reinit_window in ((True, 2), (False, 1)):
        rng = np.random.default_rng(39)
        ctrl = CTRL_CENTRE if centring else em.MODE_CMA
        eq = loaded({(XX, CENTRE - 2): q_tap(64), (YX, CENTRE - 2): q_tap(64)}, ctrl)
        run_beats(eq, rng, 1, 40)
        eq.write(em.ADDR_RHO, 128)
        run_beats(eq, rng, 3 * 64 - 1, 40)
        flags = [(t["move"], t["reinit"]) for t in eq.trace]
        assert flags[0] == ((("xy", -1) if centring else None), False)
        assert [t["reinit"] for t in eq.trace].index(True) == reinit_window, flags


def test_centroid_rounds_towards_zero():
    rng = np.random.default_rng(40)
    # X row: a spike at the centre with four times the energy of one a tap early, so E = 280 + 70 and M = -70,
    # 256 (-70 / 350) = -51.2. The Y row is the mirror image.
    taps = {(XX, CENTRE): tap(512), (XY, CENTRE - 1): tap(256j),
            (YY, CENTRE): tap(-512j), (YX, CENTRE + 1): tap(256)}
    for float_mode in (False, True):
        eq = loaded(taps, float_mode=float_mode)
        to_report(eq, rng)
        run_beats(eq, rng, 1, 40)
        assert eq.trace[0]["move"] is None
        assert eq.centroid == (-51, 51)
        assert eq.read(em.ADDR_CENTROID) == ((51 << 16) | (-51 & 0xFFFF), 0)


def test_centring_q_rounds_towards_zero():
    """g / 256 rounds towards zero. A tap of -1 gives g = -1 -4 -6 -4 -1 and q = 0 on all five taps, as a tap
    of 42 (g up to 252) does, so the row has no energy."""
    eq = loaded({(XX, CENTRE + 1): tap(-1 + 42j)}, em.MODE_DD)
    assert eq.row_energy() == [(0, 0), (0, 0)]

    # -43: g = -43 -172 -258 -172 -43 and q = 0 0 -1 0 0. 43j: q = 1 at the tap alone.
    eq = loaded({(YY, CENTRE - 1): tap(-43 + 43j)}, em.MODE_DD)
    assert eq.row_energy() == [(0, 0), (2, -2)]

    # A row and its negation measure alike
    row = {(XX, CENTRE + 1): tap(300 - 700j), (XY, CENTRE + 2): tap(-517 + 95j), (XX, CENTRE - 3): tap(129 + 1j)}
    negated = {key: -value for key, value in row.items()}
    assert loaded(row, em.MODE_DD).row_energy() == loaded(negated, em.MODE_DD).row_energy()


@pytest.mark.parametrize("float_mode", [False, True])
def test_centroid_of_a_spike_at_every_tap(float_mode):
    """A spike at tap p keeps its centroid at p where the whole kernel fits. Nearer an edge the kernel loses
    its outer weights, so the centroid is pulled inwards, by 18 / 53 tap at the outer tap and 2 / 69 tap at
    the next one."""
    rng = np.random.default_rng(42)
    weights = (1, 4, 6, 4, 1)
    edges = {0: -1193, 1: -1016, N - 2: 1016, N - 1: 1193}
    for position in range(N):
        energy = moment = 0
        for offset, weight in zip(range(-2, 3), weights):
            if 0 <= position + offset < N:
                energy += weight ** 2
                moment += (position + offset - CENTRE) * weight ** 2
        want = (256 * abs(moment) // energy) * (1 if moment >= 0 else -1)
        assert want == edges.get(position, 256 * (position - CENTRE))

        eq = loaded({(XX, position): tap(256), (YX, position): tap(-256j)}, em.MODE_DD, float_mode=float_mode)
        to_report(eq, rng)
        run_beats(eq, rng, 1, 40)
        assert eq.read(em.ADDR_CENTROID) == (((want & 0xFFFF) << 16) | (want & 0xFFFF), 0), position


def test_centre_settings_take_effect_at_the_next_window():
    rng = np.random.default_rng(41)
    eq = loaded(spikes(CENTRE, CENTRE + 2), CENTRE=0x0C04)
    run_beats(eq, rng, 10, 40)
    eq.write(em.ADDR_CENTRE, 0x0404)
    eq.write(em.ADDR_CTRL, em.MODE_CMA)
    run_beats(eq, rng, 64 - 10 + 20, 40)
    assert eq.trace[0]["move"] is None
    eq.write(em.ADDR_CTRL, CTRL_CENTRE)
    run_beats(eq, rng, 64 - 20, 40)
    assert eq.trace[1]["move"] is None
    run_beats(eq, rng, 64, 40)
    assert eq.trace[2]["move"] == ("y", 1)


def test_float_centroid_of_diverged_taps_is_zero():
    eq = em.Equalizer(12, float_mode=True)
    eq.H[0, CENTRE] = complex(np.inf, 0)
    eq.H[2, CENTRE + 1] = complex(np.nan, 1)
    with np.errstate(over="ignore", invalid="ignore"):
        assert eq._centroid(eq.row_energy()) == (0, 0)


# Case expectations

@pytest.mark.parametrize("build", sorted(em.BUILDS))
def test_cma_unity_gain_case_keeps_its_cost(build, monkeypatch):
    # The case's expected file comes from this run, so the model must not drift off the spike either
    monkeypatch.setattr(em, "BUILD", build)
    monkeypatch.setattr(em, "LANES", em.BUILDS[build])
    definition = mc.load_definitions(["cma_unity_gain"])[0]
    targets = definition["targets"]
    runner, _ = mc.build(definition)
    b = runner.builder
    rows = np.flatnonzero(b.delivered)[-targets["cost_beats"]:]
    r2 = et.cost_radius(targets)
    for name, out_x, out_y in (("bit-true", b.out_x, b.out_y), ("float64", b.float_x, b.float_y)):
        costs = et.last_beats_cost(np.array(out_x), np.array(out_y), rows, r2)
        assert costs is not None and max(costs) < targets["cost_max"], (build, name, costs)
