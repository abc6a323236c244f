"""Self-test of the reference model, run with pytest or as a plain script."""
import dataclasses
import functools
import math
import pathlib
import re
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import channel as ch  # noqa: E402
import cpr_model as cm  # noqa: E402
import make_cases  # noqa: E402
import metrics  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]


def run_channel(chan, beta, lag, delta=0, u_shift=8, spacing=32, pilot_seed=1, gaps=None, skip_program=False,
                mode=0, freq=0, window=None):
    engine = cm.Engine()
    if window is not None:
        engine.write(cm.ADDR_MSPE_WINDOW, window)
    if not skip_program:
        engine.write(cm.ADDR_FREQ, freq)
        for j, value in enumerate(ch.beta_table(beta)):
            engine.write(cm.ADDR_BETA + 4 * j, value)
        for i, value in enumerate(ch.pilot_table(pilot_seed)):
            engine.write(cm.ADDR_PILOT + 4 * i, value)
        engine.write(cm.ADDR_EST, lag | (u_shift << 8))
        engine.write(cm.ADDR_DELTA, delta & cm.DELTA_MASK)
        engine.write(cm.ADDR_MODE, (0x10 if spacing == 64 else 0) | mode)
        engine.write(cm.ADDR_CTRL, 1)
    for m in range(chan.nbeats):
        engine.beat(gaps[m] if gaps else 0, *chan.beat(m))
    return engine


def bit_errors(out, chan):
    return metrics.measure(out["hard_x"], out["hard_y"], chan.bits_x, chan.bits_y)


def test_latency_matches_package():
    text = (ROOT / "rtl" / "cpr_pkg.sv").read_text()
    parts = {name: int(value) for name, value in re.findall(r"Latency(\w+) = (\d+);", text)}
    assert sum(parts.values()) == cm.LATENCY


def test_cos_table_matches_generator():
    sys.path.insert(0, str(ROOT / "scripts"))
    import gen_cos_table
    assert list(cm.COS_TABLE) == gen_cos_table.table()


def test_noise_free_decodes_error_free():
    for lag, delta, phase0, spacing in ((0, 0, 0.2, 32), (8, 40000, -0.6, 32), (16, -200000, 2.5, 64)):
        run = ch.FrameRun(start=7, period=2048, spacing=spacing, pilot_seed=3)
        chan = ch.generate(300, lag + 1, freq=delta / float(1 << 24), phase0=phase0, runs=[run])
        engine = run_channel(chan, ch.beta_from(2e-4, 12), lag, delta, spacing=spacing, pilot_seed=3,
                             gaps=ch.gap_pattern(300, (0, 0, 1, 3)))
        out = cm.run_bittrue(engine.records)
        flt = cm.run_float(engine.records)
        # The first pilot may fix the start-up quadrant, so count from the second frame on
        skip = 2048 // cm.LANES + 1
        keep = np.zeros(chan.nbeats * cm.LANES, dtype=bool)
        keep[skip * cm.LANES:] = True
        for result in (out, flt):
            errors = metrics.measure(result["hard_x"], result["hard_y"], chan.bits_x, chan.bits_y, keep)
            assert errors["errors"] == 0, (lag, errors)
        assert not out["pilot_error_x"].any() and not out["pilot_error_y"].any()


def test_bittrue_against_float_at_q9():
    run = ch.FrameRun(start=0, period=2048, spacing=32, pilot_seed=2)
    delta = int(round(1e-4 * (1 << 24)))
    chan = ch.generate(3000, 5, q_db=9, linewidth_t=4e-4, freq=delta / float(1 << 24), phase0=0.4, runs=[run])
    engine = run_channel(chan, ch.beta_from(4e-4, 9), 8, delta, pilot_seed=2,
                         gaps=ch.gap_pattern(3000, (0,) * 13 + (1,)))
    start = time.time()
    out = cm.run_bittrue(engine.records)
    elapsed = time.time() - start
    flt = cm.run_float(engine.records)
    differ = np.mean(np.r_[(out["hard_x"] != flt["hard_x"]).ravel(), (out["hard_y"] != flt["hard_y"]).ravel()])
    a = bit_errors(out, chan)
    b = bit_errors(flt, chan)
    print(f"q9: bit-true ber {a['ber']:.3e}, float ber {b['ber']:.3e}, symbols differing {differ:.2e}, "
          f"bursts {a['bursts']} / {b['bursts']}, bit-true time {elapsed:.2f} s for 3000 beats")
    assert differ < 2e-3
    assert abs(a["ber"] - b["ber"]) < 0.15 * b["ber"]
    assert elapsed < 10


# Filter grid of poles from eq. (12) up to the 255/256 clamp, every lag and three gap patterns
FILTER_POLES = (ch.beta_from(4e-4, 9), ch.beta_from(1e-4, 12), 0.5, 0.9, 0.95, 0.98, 0.99, 0.993, 0.995, 0.9955,
                0.996, 255 / 256)
FILTER_GAPS = {"no gaps": (0,), "near gaps": (0, 1, 2), "far gaps": (0, 0, 4)}

# Poles beyond the clamp, which the registers accept: the largest whose state holds a constant full-scale U
# (511/512), and the largest register value
BEYOND_CLAMP = (1 - 2.0 ** (11 + cm.GUARD_BITS - (cm.STATE_BITS - 1)), 1 - 2.0 ** -cm.COEF_BITS)


def filter_input(nbeats, gaps, q_db, seed=3):
    """Beat records and filter input u of a channel whose beats come with the given repeating gaps."""
    chan = ch.generate(nbeats, seed, q_db=q_db, linewidth_t=4e-4 if q_db else 0.0, phase0=0.3)
    engine = run_channel(chan, 0.9, 0, gaps=[gaps[m % len(gaps)] for m in range(nbeats)])
    return engine.records, cm.run_bittrue(engine.records, trace=True)["u"]


def constant_input(records, value):
    u = np.zeros((len(records), 2, cm.LANES), dtype=np.int64)
    u[:, 0, :] = value << cm.GUARD_BITS
    u[:, 1, :] = (-value - (value > 0)) << cm.GUARD_BITS
    return u


def filter_error(records, u, beta, lag):
    """Largest difference, in output LSB, of the bit-true estimate from the serial direct form."""
    table = tuple(ch.beta_table(beta, clamp=False))
    records = [dataclasses.replace(r, est=dataclasses.replace(r.est, beta=table, lag=lag)) for r in records]
    arr = cm._Arrays(records)
    est = cm.wiener_estimate(cm.wiener_bittrue(arr, u))
    lane = np.arange(cm.LANES)
    lags = np.where(arr.look_ahead[:, None], lag, np.minimum(lag, cm.LANES - 1 - lane[None, :])).reshape(-1)
    terms = (u[:, 0, :] + 1j * u[:, 1, :]).reshape(-1) / 2.0 ** cm.GUARD_BITS
    direct = ch.serial_wiener(terms, beta, lags) / 2.0 ** (cm.ESTIMATE_SHIFT - cm.GUARD_BITS)
    est = (est[:, 0, :] + 1j * est[:, 1, :]).reshape(-1)
    return max(np.max(np.abs(est.real - direct.real)), np.max(np.abs(est.imag - direct.imag)))


def filter_grid(inputs, poles):
    """Worst error and where it was, per input and pole, over every lag and gap pattern."""
    worst = {}
    for (name, gaps), (records, u) in inputs.items():
        for beta in poles:
            for lag in range(cm.D_MAX + 1):
                error = filter_error(records, u, beta, lag)
                key = (name, beta)
                if error > worst.get(key, (-1.0,))[0]:
                    worst[key] = (error, lag, gaps)
    for (name, beta), (error, lag, gaps) in worst.items():
        print(f"{name}, beta {beta:.6f}: worst {error:.3f} output LSB (D = {lag}, {gaps})")
    return worst


def check_grid(worst):
    bad = {key: value for key, value in worst.items() if key[1] <= 255 / 256 and value[0] > 1.0}
    assert not bad, f"more than one output LSB from the direct form: {bad}"


def channel_inputs(q_db, nbeats):
    name = f"Q = {q_db} dB" if q_db else "noise-free"
    return {(name, gaps): filter_input(nbeats, pattern, q_db) for gaps, pattern in FILTER_GAPS.items()}


def test_filter_within_one_lsb_of_direct_form():
    noisy = filter_grid(channel_inputs(9, 120), FILTER_POLES + BEYOND_CLAMP)
    quiet = filter_grid(channel_inputs(None, 200), FILTER_POLES[:-1])
    check_grid(noisy)
    check_grid(quiet)


def test_filter_within_one_lsb_noise_free_largest_pole():
    # Constant input makes every scan rounding error the same sign, the worst case for the direct form
    worst = filter_grid(channel_inputs(None, 200), (255 / 256,) + BEYOND_CLAMP[:1])
    check_grid(worst)


def test_filter_within_one_lsb_noise_free_largest_pole_full_scale():
    # Beyond the clamp the figures are only printed, because software keeps the pole at 255/256 or below.
    # At 511/512 a constant full-scale U comes out 1.3 to 1.5 LSB from the direct form.
    inputs = {}
    for gaps, pattern in FILTER_GAPS.items():
        records, _ = filter_input(200, pattern, None)
        for value in (2047, 1500, -2048):
            inputs[(f"constant U = {value}", gaps)] = (records, constant_input(records, value))
    worst = filter_grid(inputs, (0.99, 0.996, 255 / 256) + BEYOND_CLAMP[:1])
    check_grid(worst)


def filter_states(arr, u):
    """State of the beat loop before each beat's restart or rescale, from step 4 of the Wiener filter arithmetic."""
    prefix = cm.bk_scan(u, arr.beta[:, None, :])
    states = np.zeros((arr.n, 2), dtype=np.int64)
    state = np.zeros(2, dtype=np.int64)
    for m in range(arr.n):
        states[m] = state
        if arr.est_start[m]:
            state = np.zeros(2, dtype=np.int64)
        elif arr.est_switch[m]:
            shift = int(arr.u_shift[m] - arr.u_shift[m - 1])
            state = cm.rnd(state, shift) if shift >= 0 else cm.sat(state << -shift, cm.STATE_BITS)
        state = cm.sat(cm.mulr(state, arr.beta[m, cm.LANES]) + prefix[m, :, cm.LANES - 1], cm.STATE_BITS)
    return states


def shift_switches(name):
    """(U shift change, restart, idle cycles before, largest state magnitude) at each beat changing the U shift."""
    builder = make_cases.build(make_cases.load_definitions([name])[0])[0]
    arr = cm._Arrays(builder.engine.records)
    states = filter_states(arr, cm.run_bittrue(builder.engine.records, trace=True)["u"])
    idle = [int(line.split()[1]) for line in builder.stim if line.startswith("B ")]
    return [(int(arr.u_shift[m] - arr.u_shift[m - 1]), bool(arr.restart[m]), idle[m], int(np.abs(states[m]).max()))
            for m in range(1, arr.n) if arr.est_switch[m] and arr.u_shift[m] != arr.u_shift[m - 1]]


def test_filter_cases_reach_their_corners():
    # A restart and a U-shift change on one beat, both ways, right after the accesses and after a long gap
    restarts = [(shift > 0, idle > cm.GAP_SLACK + 3) for shift, restart, idle, _ in
                shift_switches("restart_on_shift_switch") if restart]
    assert sorted(restarts) == [(False, False), (False, True), (True, False), (True, True)], restarts
    # The largest coefficients saturate the state before a larger shift, and a smaller shift saturates the copy
    top = (1 << (cm.STATE_BITS - 1)) - 1
    switches = shift_switches("beta_max_shift_rescale")
    assert any(shift > 0 and not restart and idle == 0 and state >= top for shift, restart, idle, state in switches)
    assert any(shift < 0 and not restart and state << -shift > top for shift, restart, _, state in switches)


def test_float_filter_is_the_finite_lag_filter():
    chan = ch.generate(40, 9, q_db=9, linewidth_t=4e-4)
    beta = 0.9
    for lag in (0, 5, 16):
        engine = run_channel(chan, beta, lag)
        flt = cm.run_float(engine.records, beta=beta, trace=True)
        u = flt["u"].reshape(-1)
        lane = np.arange(cm.LANES)
        lags = np.where(flt["look_ahead"][:, None], lag, np.minimum(lag, cm.LANES - 1 - lane[None, :])).reshape(-1)
        direct = ch.serial_wiener(u, beta, lags)
        assert np.max(np.abs(flt["s"].reshape(-1) - direct)) < 1e-9 * np.max(np.abs(direct))


def test_quadrants_change_only_at_pilots():
    run = ch.FrameRun(start=3, period=2048, spacing=32, pilot_seed=4)
    chan = ch.generate(400, 12, q_db=11, linewidth_t=2e-4, runs=[run],
                       slips=[(5000, 1), (9000, 2)], pol_rotations=[(13000, "y", 1)])
    engine = run_channel(chan, ch.beta_from(2e-4, 11), 8, pilot_seed=4)
    out = cm.run_bittrue(engine.records, trace=True)
    for q in (out["quadrant_x"], out["quadrant_y"]):
        flat = q.reshape(-1)
        changes = np.flatnonzero(flat[1:] != flat[:-1]) + 1
        mask = np.array([(out["pilot_mask"][n // cm.LANES] >> (n % cm.LANES)) & 1 for n in changes])
        assert mask.all() if len(mask) else True
    assert out["slip"].sum() >= 3


def test_negative_axis_crossing_between_beats():
    definition = make_cases.load_definitions(["negative_axis_crossing"])[0]
    builder, chan, out, _ = make_cases.build(definition)
    trace = cm.run_bittrue(builder.engine.records, trace=True)
    count = trace["count"][:240].reshape(-1)
    changes = np.flatnonzero(count[1:] != count[:-1]) + 1
    assert len(changes) >= 6
    assert np.all(changes % cm.LANES == 0)
    up = np.sum((count[changes] - count[changes - 1]) % 4 == 1)
    assert 0 < up < len(changes)
    assert bit_errors(out, chan)["errors"] == 0


def test_pack_roundtrip():
    rng = np.random.default_rng(1)
    x = rng.integers(-128, 128, (cm.LANES, 2))
    y = rng.integers(-128, 128, (cm.LANES, 2))
    text = cm.pack_in_beat(x, y, 0x800000000101)
    assert len(text) == 396
    x2, y2, fs = cm.unpack_in_beat(text)
    assert (x2 == x).all() and (y2 == y).all() and fs == 0x800000000101


def test_cases_reproduce_from_stimulus():
    for definition in make_cases.load_definitions():
        builder, _, _, expect = make_cases.build(definition)
        _, _, again, checks = cm.run_stim(builder.stim, builder.engine.sink_always)
        assert again == expect, definition["name"]
        for check in checks:
            if check[0] == "W":
                assert check[3] == check[4], (definition["name"], check)
            else:
                _, addr, data, mask, err, want, want_mask, want_err = check
                assert (data, mask, err) == (want, want_mask, want_err), (definition["name"], check)
        if definition["name"] == "gaps_0_to_4":
            stalled = make_cases.load_definitions(["gaps_stalled"])[0]
            assert make_cases.build(stalled)[3] == expect
        assert make_cases.same_expect_holds(definition), definition["name"]


def test_gaps_change_output_only_through_near():
    run = ch.FrameRun(start=0, period=2048, spacing=32, pilot_seed=1)
    chan = ch.generate(200, 4, q_db=10, linewidth_t=3e-4, runs=[run])
    beta = ch.beta_from(3e-4, 10)
    a = cm.run_bittrue(run_channel(chan, beta, 8, gaps=ch.gap_pattern(200, (0, 1, 2))).records)
    b = cm.run_bittrue(run_channel(chan, beta, 8, gaps=ch.gap_pattern(200, (2, 0, 1))).records)
    c = cm.run_bittrue(run_channel(chan, beta, 8, gaps=ch.gap_pattern(200, (0, 3))).records)
    assert cm.pack_out_beats(a) == cm.pack_out_beats(b)
    assert cm.pack_out_beats(a) != cm.pack_out_beats(c)


# Pilot judgement, Monte Carlo

PILOT_Q_DB = 9
PILOT_LINEWIDTH = 1e-4
PILOT_EVENTS = 40_000  # the rule sits within a few tenths of a percent of its limits, so 10,000 is too few
PILOT_BEFORE = 4  # pilots judged before the event, so that pending differences start as noise left them
PILOT_AFTER = 8  # pilots judged from the event on
PILOT_WATCH = 4  # pilots from the offset on over which the other polarization must stay put
PILOT_SETTLE = 16  # first pilots of the run, left out while the estimator settles

# Targets at Q = 9 dB and P = 32
COMMON_MISSED_LIMIT = 1e-3  # common slips not corrected at the first pilot
DISTURBED_LIMIT = 0.02  # single-polarization offsets that move the other polarization's quadrant
BY_SECOND_GOAL = 0.95  # single-polarization offsets corrected by the second pilot
BY_FOURTH_GOAL = 0.999  # and by the fourth


@functools.lru_cache(maxsize=None)
def pilot_pool(seed=61):
    """Pilot vectors the engine sees at Q = 9 dB, P = 32, D = 16, with the table values removed.

    The run carries no slip or offset. Returns (pilots, 2, 2) integers: X and Y, re and im. An offset of k
    quarter turns is later put on by turning these vectors, because the fourth-power estimator cannot see a
    quarter turn, so the engine's own values would differ only where a rounding tie breaks the other way.
    """
    spacing = 32
    beats = -(-(PILOT_EVENTS + PILOT_BEFORE + PILOT_AFTER + PILOT_SETTLE) * spacing // cm.LANES) + 2
    run = ch.FrameRun(start=5, period=0, spacing=spacing, pilot_seed=9)
    chan = ch.generate(beats, seed, q_db=PILOT_Q_DB, linewidth_t=PILOT_LINEWIDTH, phase0=0.3, runs=[run])
    engine = run_channel(chan, ch.beta_from(PILOT_LINEWIDTH, PILOT_Q_DB), 16, spacing=spacing, pilot_seed=9)
    out = cm.run_bittrue(engine.records, trace=True)

    # Soft values before the slip quadrant, and the carrier error of the estimate
    soft = {"x": (out["soft_x"], out["quadrant_x"]), "y": (out["soft_y"], out["quadrant_y"])}
    y = {pol: cm.rotate_quadrant(s[..., 0], s[..., 1], (-q) & 3) for pol, (s, q) in soft.items()}
    error = np.angle(np.exp(1j * (out["theta"] * 2 * np.pi / (1 << 14) - chan.phase.reshape(beats, cm.LANES))))
    rows = []
    for m, record in enumerate(engine.records):
        for lane, px, py in record.pilots:
            assert abs(error[m, lane]) < np.pi / 4, "the estimator slipped within the pool"
            a = cm.turn((y["x"][0][m, lane], y["x"][1][m, lane]), px)
            b = cm.turn((y["y"][0][m, lane], y["y"][1][m, lane]), py)
            rows.append([a, b])
    pool = np.array(rows, dtype=np.int64)[PILOT_SETTLE:]
    assert len(pool) >= PILOT_EVENTS + PILOT_BEFORE + PILOT_AFTER
    return pool


def pilot_events(offset_x, offset_y, pending=None):
    """Runs the judgement over PILOT_EVENTS windows of the pool, event i starting at pilot i. From pilot
    PILOT_BEFORE on, X is turned by offset_x and Y by offset_y quarter turns (counter-clockwise). pending
    optionally sets the pending differences (X, Y) just ahead of that pilot. Returns the quadrants after
    every pilot, (events, pilots) for X and for Y."""
    pool = pilot_pool()
    width = PILOT_BEFORE + PILOT_AFTER
    state = cm.PilotState(*(np.zeros(PILOT_EVENTS, dtype=np.int64) for _ in range(4)))
    q_x = np.zeros((PILOT_EVENTS, width), dtype=np.int64)
    q_y = np.zeros((PILOT_EVENTS, width), dtype=np.int64)
    for j in range(width):
        vectors = pool[j:j + PILOT_EVENTS]
        a = (vectors[:, 0, 0], vectors[:, 0, 1])
        b = (vectors[:, 1, 0], vectors[:, 1, 1])
        if j == PILOT_BEFORE and pending is not None:
            state = cm.PilotState(state.q_x, state.q_y, np.full(PILOT_EVENTS, pending[0]),
                                  np.full(PILOT_EVENTS, pending[1]))
        if j >= PILOT_BEFORE:
            a = cm.turn(a, -offset_x & 3)
            b = cm.turn(b, -offset_y & 3)
        state, _ = cm.judge_pilot(a, b, state)
        q_x[:, j] = state.q_x
        q_y[:, j] = state.q_y
    return q_x, q_y


def corrected_at(quadrants, right):
    """Pilot (1 for the first from the event on) after which the quadrant is right to the end of the window,
    or PILOT_AFTER + 1 when it is wrong at the end."""
    after = quadrants[:, PILOT_BEFORE:] == right
    wrong = np.where(~after, np.arange(1, PILOT_AFTER + 1), 0).max(axis=1)
    return wrong + 1


def test_pilot_judgement_common_slips_monte_carlo():
    # The slips with a pending difference set equal to them, as one noisy pilot just before would leave it,
    # are printed for information. They are part of the first row in the share that noise gives them.
    rows = []
    for pending in (None, "x", "y"):
        for quarters in (1, 2, 3):
            q_x, q_y = pilot_events(quarters, quarters, None if pending is None else
                                    (quarters if pending == "x" else 0, quarters if pending == "y" else 0))
            first = PILOT_BEFORE
            missed = np.mean((q_x[:, first] != quarters) | (q_y[:, first] != quarters))
            rows.append((pending, quarters, missed))
    print(f"common slips at Q = {PILOT_Q_DB} dB, P = 32, {PILOT_EVENTS} events each, not corrected at the "
          f"first pilot (limit {COMMON_MISSED_LIMIT:.1%}):")
    for pending in (None, "x", "y"):
        label = "as noise leaves the pending differences" if pending is None else \
            f"{pending.upper()} pending difference equal to the slip (information)"
        print(f"  {label}: " + ", ".join(f"{k} quarter(s) {v:.3%}" for p, k, v in rows if p == pending))
    assert all(v < COMMON_MISSED_LIMIT for p, _, v in rows if p is None), rows


def test_pilot_judgement_single_polarization_monte_carlo():
    rows = []
    for pol in ("x", "y"):
        for quarters in (1, 2, 3):
            q_x, q_y = pilot_events(quarters if pol == "x" else 0, quarters if pol == "y" else 0)
            own, other = (q_x, q_y) if pol == "x" else (q_y, q_x)
            at = corrected_at(own, quarters)
            moved = other[:, PILOT_BEFORE:] != 0
            disturbed = np.mean(moved[:, :PILOT_WATCH].any(axis=1))
            rows.append((pol.upper(), quarters, np.mean(at <= 2), np.mean(at <= 4), disturbed,
                         np.mean(moved.any(axis=1))))
    print(f"single-polarization offsets at Q = {PILOT_Q_DB} dB, P = 32, {PILOT_EVENTS} events each "
          f"(goals: by the second pilot {BY_SECOND_GOAL:.0%}, by the fourth {BY_FOURTH_GOAL:.1%}, other "
          f"polarization moved at one of the first {PILOT_WATCH} pilots at most {DISTURBED_LIMIT:.0%}):")
    for pol, quarters, second, fourth, disturbed, later in rows:
        print(f"  {pol} {quarters}: by the second pilot {second:.3%}, by the fourth {fourth:.3%}, "
              f"other moved {disturbed:.3%} (within {PILOT_AFTER} pilots {later:.3%})")
    # Without any offset, printed for information. The design expects about one move in 10^4 to 10^5
    # judged pilots.
    q_x, q_y = pilot_events(0, 0)
    moved = np.diff(np.c_[np.zeros(PILOT_EVENTS, np.int64), q_x], axis=1) != 0
    moved |= np.diff(np.c_[np.zeros(PILOT_EVENTS, np.int64), q_y], axis=1) != 0
    moves = int(moved.sum())
    print(f"  without offset: {moves} of {moved.size} judged pilots move a quadrant ({moves / moved.size:.1e})")
    bad = [row for row in rows if row[2] < BY_SECOND_GOAL or row[3] < BY_FOURTH_GOAL or row[4] > DISTURBED_LIMIT]
    assert not bad, bad


# 16QAM, differential decoding and the frequency loop

RS8 = 1 << 21  # Rs/8 in units of 2^-24 turn per symbol


def skip_keep(chan, skip, data_only=False):
    keep = np.zeros(chan.nbeats * cm.LANES, dtype=bool)
    keep[skip * cm.LANES:] = True
    if data_only:
        keep &= ~chan.pilot
    return keep


def test_differential_ber_about_twice_coherent():
    # Same noise and zero linewidth, with and without precoding, and pilots left out of both counts
    run = ch.FrameRun(start=0, period=2048, spacing=32, pilot_seed=5)
    results = {}
    for diff in (False, True):
        chan = ch.generate(1500, 17, q_db=8, freq=3000 / float(1 << 24), phase0=0.7, runs=[run], diff=diff)
        engine = run_channel(chan, ch.beta_from(1e-5, 8), 8, 3000, pilot_seed=5, mode=2 if diff else 0)
        out = cm.run_bittrue(engine.records)
        results[diff] = metrics.measure(out["hard_x"], out["hard_y"], chan.bits_x, chan.bits_y,
                                        skip_keep(chan, 50, data_only=True))
    coherent, differential = results[False]["errors"], results[True]["errors"]
    ratio = differential / coherent
    # Poisson spread of the ratio from both counts, with 4 sigma either side of 2
    sigma = ratio * math.sqrt(1 / coherent + 1 / differential)
    print(f"differential: coherent errors {coherent}, differential errors {differential}, ratio {ratio:.3f}, "
          f"tolerance 2 +- {4 * sigma:.3f} (4 sigma), theory per bit {ch.ber_from_q(8):.3e}")
    assert abs(ratio - 2) < 4 * sigma
    assert abs(results[False]["ber"] - ch.ber_from_q(8)) < 0.15 * ch.ber_from_q(8)


def loop_run(nbeats, seed, freq_rs8, gain, delta=0, q_db=10, linewidth_t=1e-4, keep_delta=0):
    run = ch.FrameRun(start=0, period=2048, spacing=32, pilot_seed=6)
    chan = ch.generate(nbeats, seed, q_db=q_db, linewidth_t=linewidth_t, freq=freq_rs8 / 8, phase0=0.3, runs=[run])
    engine = run_channel(chan, ch.beta_from(max(linewidth_t, 1e-5), q_db), 8, delta, pilot_seed=6,
                         freq=1 | (gain << 4) | (keep_delta << 8))
    return chan, engine


def settle_beat(delta, target, tolerance):
    """First beat from which delta stays within tolerance of target, modulo a quarter turn."""
    error = (np.asarray(delta) - target + (1 << 21)) % (1 << 22) - (1 << 21)
    outside = np.flatnonzero(np.abs(error) >= tolerance)
    return 0 if len(outside) == 0 else int(outside[-1]) + 1


def test_freq_loop_acquires_within_bound():
    summary = []
    for gain, freq_rs8, seed in ((0, 0.6, 31), (0, -0.9, 32), (2, 0.6, 33), (2, -0.95, 34)):
        bound = 40 * 2 ** (5 + gain)
        chan, engine = loop_run(bound + 200, seed, freq_rs8, gain)
        out = cm.run_bittrue(engine.records)
        flt = cm.run_float(engine.records, chan.x_float, chan.y_float)
        target = freq_rs8 * RS8
        # The band is wide enough for the loop's own noise at mu = 2^-5 and Q = 10 dB
        settled = settle_beat(out["delta"], target, 0.05 * RS8)
        settled_float = settle_beat(flt["delta"] * (1 << 24), target, 0.05 * RS8)
        summary.append(f"gain {gain} offset {freq_rs8} Rs/8: settled at beat {settled} (float {settled_float}), "
                       f"bound {bound}")
        assert settled <= bound and settled_float <= bound, summary[-1]
        keep = skip_keep(chan, bound)
        ber = metrics.measure(out["hard_x"], out["hard_y"], chan.bits_x, chan.bits_y, keep)["ber"]
        assert ber < 3 * ch.ber_from_q(10), (summary[-1], ber)
    print("frequency loop acquisition (within 5% of Rs/8 from then on): " + "; ".join(summary))


def test_freq_loop_never_settles_outside_range():
    # Offsets at the edge of the range, and loads at the far edge that pull across the wrap
    summary = []
    for freq_rs8, delta, seed in ((0.98, 0, 41), (-0.98, 0, 42), (0.98, -RS8, 43), (-0.98, RS8 - 1, 44),
                                  (0.99, -RS8 + 1000, 45)):
        chan, engine = loop_run(1200, seed, freq_rs8, 0, delta=delta, q_db=11)
        out = cm.run_bittrue(engine.records)
        flt = cm.run_float(engine.records, chan.x_float, chan.y_float)
        assert out["delta"].min() >= -RS8 and out["delta"].max() < RS8
        assert flt["delta"].min() >= -0.125 and flt["delta"].max() < 0.125
        target = freq_rs8 * RS8
        tail = out["delta"][-300:]
        summary.append(f"{freq_rs8} Rs/8 from {delta}: last 300 beats {tail.min()}..{tail.max()}, target {target:.0f}")
        # f - Rs/4 would be 200% of Rs/8 away, so 5% tells the two apart with room for the loop noise
        assert np.all(np.abs(tail - target) < 0.05 * RS8), summary[-1]
        assert np.all(np.abs(flt["delta"][-300:] * (1 << 24) - target) < 0.05 * RS8), summary[-1]
    print("frequency loop at the edge: " + "; ".join(summary))


def test_freq_loop_update_lands_k_plus_one_beats_later():
    chan, engine = loop_run(200, 51, 0.3, 0)
    out = cm.run_bittrue(engine.records, trace=True)
    step = np.diff(out["delta"])
    expected = cm.wrap_delta(out["update"][:-1 - cm.K_DELAY].astype(np.int64))
    assert np.array_equal(step[cm.K_DELAY:], expected)
    assert not step[:cm.K_DELAY].any()


def test_freq_loop_gap_cases_are_sensitive_to_near():
    definition = make_cases.load_definitions(["freq_loop_gaps_a"])[0]
    base = make_cases.build(definition)[3]
    far = dict(definition, gaps=[0, 3])
    assert make_cases.build(far)[3] != base


def test_zero_input_holds_delta_and_counts_no_slip():
    definition = make_cases.load_definitions(["freq_loop_zero_input"])[0]
    builder, chan, out, _ = make_cases.build(definition)
    first, end = definition["channel"]["zero"][0]
    delta = out["delta"]
    held = delta[first + cm.K_DELAY:end + cm.K_DELAY + 1]
    assert np.all(held == held[0]), "delta moved without signal"
    assert not out["signal"][first:end].any()
    assert not out["slip"][first:].any()
    assert not (out["pilot_error_x"][first:] | out["pilot_error_y"][first:]).any()
    keep = skip_keep(chan, end + 5)
    errors = metrics.measure(out["hard_x"], out["hard_y"], chan.bits_x, chan.bits_y, keep)
    print(f"zero input: delta held at {held[0]} over beats {first + cm.K_DELAY}..{end + cm.K_DELAY}, "
          f"errors after recovery {errors['errors']} of {errors['bits']}")
    assert errors["ber"] < 1e-4


def ideal_16qam_bits(chan):
    """Slices the unquantized received symbols derotated by the true carrier phase."""
    rows = []
    for sym in (chan.x_float.reshape(-1), chan.y_float.reshape(-1)):
        sym = sym * np.exp(-1j * chan.phase)
        level = ch.AMPLITUDE * 2 / 3
        rows.append(np.stack([sym.real < 0, sym.imag < 0, np.abs(sym.real) > level,
                              np.abs(sym.imag) > level], axis=-1).astype(np.int64))
    return rows


def test_16qam_noise_free_and_against_float_at_q11():
    definition = make_cases.load_definitions(["qam16_basic"])[0]
    builder, chan, out, _ = make_cases.build(definition)
    quiet_end = definition["channel"]["quiet"][0][1]
    quiet = np.zeros(chan.nbeats * cm.LANES, dtype=bool)
    quiet[50 * cm.LANES:quiet_end * cm.LANES] = True
    clean = metrics.measure(out["hard_x"], out["hard_y"], chan.bits_x, chan.bits_y, quiet)
    assert clean["errors"] == 0, clean
    noisy = skip_keep(chan, quiet_end + 20, data_only=True)
    got = metrics.measure(out["hard_x"], out["hard_y"], chan.bits_x, chan.bits_y, noisy)
    flt = cm.run_float(builder.engine.records, chan.x_float, chan.y_float)
    ref = metrics.measure(flt["hard_x"], flt["hard_y"], chan.bits_x, chan.bits_y, noisy)
    ideal_x, ideal_y = ideal_16qam_bits(chan)
    ideal = sum(int((i != t)[noisy].sum()) for i, t in ((ideal_x, chan.bits_x), (ideal_y, chan.bits_y)))
    print(f"16QAM at Q 11 dB: bit-true errors {got['errors']}, float {ref['errors']}, known-phase slicer {ideal}, "
          f"of {got['bits']} bits")
    assert ideal > 20
    assert got["errors"] < 1.3 * ref["errors"] + 10
    assert ref["errors"] < 5 * ideal


def test_mode_switch_decodes_across_switches():
    definition = make_cases.load_definitions(["mode_switch"])[0]
    builder, chan, out, _ = make_cases.build(definition)
    lanes = {r.symbol_lane for r in builder.engine.records if r.symbol_lane < cm.LANES}
    assert {0, 1, 20} <= lanes
    keep = skip_keep(chan, 10, data_only=True)
    errors = metrics.measure(out["hard_x"], out["hard_y"], chan.bits_x, chan.bits_y, keep, chan.bits_per_symbol)
    print(f"mode switch: errors {errors['errors']} of {errors['bits']}, slips {int(out['slip'].sum())}")
    assert errors["ber"] < 1e-4 and not out["slip"][10:].any()


def test_larger_u_shift_after_a_switch_above_lane_0():
    definition = make_cases.load_definitions(["mode_switch"])[0]
    builder, _, _, _ = make_cases.build(definition)
    arr = cm._Arrays(builder.engine.records)
    for m, r in enumerate(builder.engine.records):
        if 0 < r.symbol_lane < cm.LANES:
            expect = np.where(arr.lane < r.symbol_lane, r.est.u_shift, max(r.est.u_shift, r.symbol_new.u_shift))
            assert np.array_equal(arr.shift_lane[m], expect)
            assert arr.u_shift[m + 1] == r.symbol_new.u_shift


class _LaneSettings:
    """Stands in for the per-lane settings of one beat in hard_decisions."""

    def __init__(self, lanes, mod, diff):
        self.mod = np.full((1, lanes), mod)
        self.diff = np.full((1, lanes), diff)
        self.slice_level = np.full((1, lanes), 30)

    @staticmethod
    def previous_lane(values):
        return np.concatenate([np.zeros((1, 1), dtype=values.dtype), values[:, :-1]], axis=1)


def test_hard_decision_mapping():
    re = np.array([[-45, -15, 15, 45]])
    im = np.array([[45, -45, 15, -15]])
    hard = cm.hard_decisions(re, im, _LaneSettings(4, True, False))[0]
    # Levels -3, -1, +1, +3 give bits 2 and 0 of 11, 01, 00, 10
    assert [(h >> 2 & 1, h & 1) for h in hard] == [(1, 1), (0, 1), (0, 0), (1, 0)]
    assert [(h >> 3 & 1, h >> 1 & 1) for h in hard] == [(1, 0), (1, 1), (0, 0), (0, 1)]
    assert list(cm.hard_decisions(re, im, _LaneSettings(4, False, False))[0]) == [1, 3, 0, 2]
    # Quadrants 1, 2, 0, 3 after 0 differ by 1, 1, 2, 3, which Gray gives as 01, 01, 11, 10
    assert list(cm.hard_decisions(re, im, _LaneSettings(4, False, True))[0]) == [1, 1, 3, 2]
    assert list(cm.hard_decisions(re, im, _LaneSettings(4, True, True))[0] & 0xC) == list(hard & 0xC)


def test_status_signal_readback():
    engine = cm.Engine()
    assert engine.read(cm.ADDR_STATUS).data == 0
    chan = ch.generate(60, 3, q_db=12, zero=[(30, 60)])
    for m in range(25):
        engine.beat(0, *chan.beat(m))
    assert engine.read(cm.ADDR_STATUS).data & 8 and engine.read(cm.ADDR_STATUS).mask & 8
    for m in range(25, 40):
        engine.beat(0, *chan.beat(m))
    assert not engine.read(cm.ADDR_STATUS).mask & 8
    for m in range(40, 60):
        engine.beat(0, *chan.beat(m))
    status = engine.read(cm.ADDR_STATUS)
    assert status.mask & 8 and not status.data & 8


# Restart and monitors

def restart_run(restart_at, nbeats=260, gaps=None, freq=1 | (2 << 4), extra=None):
    """Programmed run with RESTART written just before beat restart_at (None for no restart)."""
    run = ch.FrameRun(start=12, period=2048, spacing=32, pilot_seed=8)
    chan = ch.generate(nbeats, 71, q_db=11, linewidth_t=1e-4, freq=15000 / float(1 << 24), phase0=0.9, runs=[run],
                       slips=[(150 * cm.LANES + 3, 1)])
    engine = cm.Engine()
    engine.write(cm.ADDR_FREQ, freq)
    for j, value in enumerate(ch.beta_table(ch.beta_from(1e-4, 11))):
        engine.write(cm.ADDR_BETA + 4 * j, value)
    for i, value in enumerate(ch.pilot_table(8)):
        engine.write(cm.ADDR_PILOT + 4 * i, value)
    engine.write(cm.ADDR_EST, 8 | (8 << 8))
    engine.write(cm.ADDR_DELTA, 12000)
    engine.write(cm.ADDR_CTRL, cm.CTRL_APPLY)
    gaps = gaps or [0] * nbeats
    for m in range(nbeats):
        if m == restart_at:
            if extra:
                extra(engine)
            engine.write(cm.ADDR_CTRL, cm.CTRL_RESTART)
        engine.beat(gaps[m], *chan.beat(m))
    return chan, engine


def test_restart_equals_a_fresh_start():
    # A near tagged beat, so the beat before also loses its look-ahead, with the loop and a slip in play
    at = 170
    _, restarted = restart_run(at)
    _, plain = restart_run(None)
    chan, _ = restart_run(None)
    fresh = cm.Engine()
    fresh.write(cm.ADDR_FREQ, 1 | (2 << 4))
    for j, value in enumerate(ch.beta_table(ch.beta_from(1e-4, 11))):
        fresh.write(cm.ADDR_BETA + 4 * j, value)
    for i, value in enumerate(ch.pilot_table(8)):
        fresh.write(cm.ADDR_PILOT + 4 * i, value)
    fresh.write(cm.ADDR_EST, 8 | (8 << 8))
    fresh.write(cm.ADDR_DELTA, 12000)
    fresh.write(cm.ADDR_CTRL, cm.CTRL_APPLY)
    for m in range(at, chan.nbeats):
        fresh.beat(0, *chan.beat(m))
    a = cm.run_bittrue(restarted.records, trace=True)
    b = cm.run_bittrue(fresh.records)
    c = cm.run_bittrue(plain.records, trace=True)
    assert cm.pack_out_beats(a)[at:] == cm.pack_out_beats(b)
    assert cm.pack_out_beats(a)[:at - 1] == cm.pack_out_beats(c)[:at - 1]
    assert c["look_ahead"][at - 1] and not a["look_ahead"][at - 1]
    assert a["delta"][at] == 12000 and np.all(a["delta"][at:at + cm.K_DELAY + 1] == 12000)
    assert a["accumulator"][at] == 0
    assert a["slip"][at:].any()
    fa = cm.run_float(restarted.records)
    fb = cm.run_float(fresh.records)
    assert np.allclose(fa["soft_x"][at:], fb["soft_x"]) and np.allclose(fa["delta"][at:], fb["delta"])


def test_restart_with_apply_loads_delta_despite_keep_delta():
    def apply_too(engine):
        engine.write(cm.ADDR_FREQ, 1 | (2 << 4) | (1 << 8))
        engine.write(cm.ADDR_DELTA, 14000)
        engine.write(cm.ADDR_EST, 12 | (7 << 8))
        engine.write(cm.ADDR_CTRL, cm.CTRL_APPLY | cm.CTRL_RESTART)
        assert engine.read(cm.ADDR_STATUS).data & 0x12 == 0x12
    _, engine = restart_run(100, extra=apply_too)
    record = engine.records[100]
    assert record.restart and record.est_switch and record.symbol_lane == 0
    out = cm.run_bittrue(engine.records, trace=True)
    assert out["delta"][100] == 14000 and out["accumulator"][100] == 0


def test_restart_pending_status_and_second_write():
    _, engine = restart_run(None, nbeats=60)
    engine.write(cm.ADDR_CTRL, cm.CTRL_RESTART, 0xE)
    assert not engine.read(cm.ADDR_STATUS).data & cm.STATUS_RESTART_PENDING
    engine.write(cm.ADDR_CTRL, cm.CTRL_RESTART)
    engine.write(cm.ADDR_CTRL, cm.CTRL_RESTART)
    assert engine.read(cm.ADDR_STATUS).data & cm.STATUS_RESTART_PENDING
    x, y, _ = unpack_zero()
    engine.beat(5, x, y, 0)
    engine.beat(5, x, y, 0)
    assert [r.restart for r in engine.records[-2:]] == [True, False]
    status = engine.read(cm.ADDR_STATUS)
    assert not status.data & cm.STATUS_RESTART_PENDING and status.mask & cm.STATUS_RESTART_PENDING
    assert not status.data & cm.STATUS_SYNC and status.mask & cm.STATUS_SYNC


def test_sync_follows_frame_starts_and_restart_beats():
    x, y, _ = unpack_zero()
    engine = cm.Engine()
    engine.beat(0, x, y, 0)
    assert engine.read(cm.ADDR_STATUS).data & cm.STATUS_SYNC == 0
    engine.beat(0, x, y, 1 << 5)
    assert engine.read(cm.ADDR_STATUS).data & cm.STATUS_SYNC
    engine.write(cm.ADDR_CTRL, cm.CTRL_RESTART)
    assert engine.read(cm.ADDR_STATUS).data & cm.STATUS_SYNC
    engine.beat(0, x, y, 0)
    assert engine.read(cm.ADDR_STATUS).data & cm.STATUS_SYNC == 0

    # A frame start in the tagged beat counts as seen after it
    engine.beat(0, x, y, 1)
    engine.write(cm.ADDR_CTRL, cm.CTRL_RESTART)
    engine.beat(0, x, y, 1 << 40)
    status = engine.read(cm.ADDR_STATUS)
    assert status.data & cm.STATUS_SYNC and status.mask & cm.STATUS_SYNC
    engine.reset()
    assert engine.read(cm.ADDR_STATUS).data & cm.STATUS_SYNC == 0


def unpack_zero():
    return np.zeros((cm.LANES, 2), np.int64), np.zeros((cm.LANES, 2), np.int64), 0


def test_monitor_counts_follow_the_beat_flags():
    _, engine = restart_run(130)
    out = cm.run_bittrue(engine.records)
    mon = out["monitor"]
    assert np.array_equal(mon["corrected"] > 0, out["slip"])
    assert np.array_equal(mon["errors"] > 0, out["pilot_error_x"] | out["pilot_error_y"])
    pilots = np.array([bin(int(v)).count("1") for v in out["pilot_mask"]])
    assert np.array_equal(mon["judged"], np.where(out["signal"], pilots, 0))
    assert mon["num"].max() < 1 << 20 and mon["den"].max() < 1 << 20


def test_mspe_estimates_the_residual_phase_variance():
    # W = 10, and the last closed window is compared with the exact residual angle of its pilots
    run = ch.FrameRun(start=0, period=2048, spacing=32, pilot_seed=9)
    summary = []
    for q_db, linewidth in ((10, 1e-4), (14, 4e-4)):
        chan = ch.generate(1500, 23, q_db=q_db, linewidth_t=linewidth, freq=2000 / float(1 << 24), phase0=0.2,
                           runs=[run])
        engine = run_channel(chan, ch.beta_from(linewidth, q_db), 8, 2000, pilot_seed=9, window=10)
        out = cm.run_bittrue(engine.records, trace=True)
        for _ in range(cm.SETTLED_ACCESS):
            engine.read(cm.ADDR_ID)
        num = engine.read(cm.ADDR_MSPE_NUM)
        den = engine.read(cm.ADDR_MSPE_DEN)
        count = engine.read(cm.ADDR_MSPE_PILOTS)
        assert num.mask == den.mask == count.mask == 0xFFFF_FFFF
        assert count.data >= 1 << 10
        measured = num.data / den.data
        freq_phase = (out["accumulator"][:, None] + np.arange(cm.LANES)[None, :] * out["delta"][:, None]) % (1 << 24)
        theta = (out["theta"] * 2 * np.pi / (1 << 14) + freq_phase * 2 * np.pi / (1 << 24)).reshape(-1)
        lanes = np.flatnonzero(chan.pilot[:chan.nbeats * cm.LANES])
        # Beats of the last closed window
        total, first, window = 0, 0, None
        for m, judged in enumerate(out["monitor"]["judged"]):
            total += int(judged)
            if total >= 1 << 10:
                window, first, total = (first, m + 1), m + 1, 0
        last = lanes[(lanes >= window[0] * cm.LANES) & (lanes < window[1] * cm.LANES)]
        assert len(last) == count.data
        # The truth is the exact angle of each unquantized pilot after the derotation, from its diagonal
        rot = np.exp(-1j * theta[last])
        err = np.concatenate([np.angle(-(sym.reshape(-1)[last] * rot) ** 4) / 4
                              for sym in (chan.x_float, chan.y_float)])
        carrier = np.angle(np.exp(4j * (theta[last] - chan.phase[last]))) / 4
        truth = float(np.mean(err ** 2))
        summary.append(f"Q {q_db} dB, linewidth {linewidth}: MSPE {measured:.4f} rad^2 over {count.data} pilots, "
                       f"true {truth:.4f} (carrier estimate alone {np.mean(carrier ** 2):.4f})")
        # NUM / DEN is a ratio of sums taken to first order, so it reads low by about 2 MSPE relative
        assert abs(measured - truth) < (0.05 + 3 * truth) * truth, summary[-1]
    print("residual pilot error: " + "; ".join(summary))


def test_monitor_window_clear_and_saturation():
    engine = cm.Engine()
    n = 12
    stats = {"judged": np.array([1, 2, 0, 3, 1, 1, 2, 2, 0, 1, 3, 1]),
             "corrected": np.array([0, 1, 0, 1, 0, 0, 0, 1, 0, 0, 1, 0]) * 40000,
             "errors": np.array([0, 2, 0, 1, 0, 0, 1, 0, 0, 0, 2, 0]),
             "num": np.arange(n) * 10, "den": np.arange(n) * 100 + 7}
    engine.records = [None] * n
    engine._stats = lambda: stats
    engine.mspe_window = 2
    engine.monitor_events = [(0, "window", 2), (6, "clear", None)]
    v = engine.monitor_values(5)
    # Windows of 4, where beats 0-3 close with 6 pilots and beat 4 holds 1
    assert v[cm.ADDR_MSPE_PILOTS] == 6 and v[cm.ADDR_MSPE_NUM] == 60 and v[cm.ADDR_MSPE_DEN] == 628
    assert v["window_count"] == 1 and v[cm.ADDR_SLIP_COUNT] == cm.COUNT_MAX and v[cm.ADDR_PILOT_ERRORS] == 3
    assert not any(engine.monitor_values(6)[reg] for reg in cm.MONITORS)
    v = engine.monitor_values(12)
    # Cleared after beat 5, then beats 6-7 close a window of 4, beats 8-10 another, and beat 11 holds 1
    assert v[cm.ADDR_MSPE_PILOTS] == 4 and v[cm.ADDR_MSPE_NUM] == 10 * (8 + 9 + 10)
    assert v[cm.ADDR_MSPE_DEN] == 100 * (8 + 9 + 10) + 21 and v["window_count"] == 1
    assert v[cm.ADDR_SLIP_COUNT] == cm.COUNT_MAX and v[cm.ADDR_PILOT_ERRORS] == 3


def test_monitor_reads_need_a_drained_pipeline():
    _, engine = restart_run(None, nbeats=200)
    early = engine.read(cm.ADDR_MSPE_PILOTS)
    values = engine.monitor_values(engine.segment_beats())
    for _ in range(cm.SETTLED_ACCESS - 1):
        engine.read(cm.ADDR_ID)
    late = engine.read(cm.ADDR_PILOT_ERRORS)
    assert late.mask == 0xFFFF_FFFF and late.data == values[cm.ADDR_PILOT_ERRORS]
    assert engine.read(cm.ADDR_DELTA_NOW).data == engine._front()["delta"][-1] & cm.DELTA_MASK
    assert early.data == values[cm.ADDR_MSPE_PILOTS]
    other = cm.Engine(sink_always=False)
    other.records, other.segment_first, other.segment = engine.records, 0, 0
    other._stats_cache = None
    for _ in range(30):
        other.read(cm.ADDR_ID)
    # With a sink that may stall, the count of the last window may still be short of the last beats
    assert not other.monitors_settled()
    # A CLEAR that may split the beats in flight leaves the counters unknown until a drained one
    engine.beat(0, *unpack_zero())
    engine.write(cm.ADDR_CTRL, cm.CTRL_CLEAR)
    assert engine.read(cm.ADDR_SLIP_COUNT).mask == 0
    for _ in range(cm.SETTLED_ACCESS):
        engine.read(cm.ADDR_ID)
    engine.write(cm.ADDR_CTRL, cm.CTRL_CLEAR)
    assert engine.read(cm.ADDR_SLIP_COUNT).mask == 0xFFFF_FFFF


def test_new_register_rules():
    engine = cm.Engine()
    assert engine.read(cm.ADDR_MSPE_WINDOW).data == cm.WINDOW_RESET
    for addr in cm.MONITORS + (cm.ADDR_DELTA_NOW,):
        assert (engine.read(addr).data, engine.read(addr).err) == (0, 0)
        assert engine.write(addr, 0xFFFF_FFFF) == 0 and engine.read(addr).data == 0
    for addr in (0x034, 0x038, 0x03C, 0x058, 0x0FC):
        assert engine.write(addr, 1) == 1 and engine.read(addr).err == 1
    assert engine.write(cm.ADDR_MSPE_WINDOW, 0xFFFF_FFF3, 0x1) == 0
    assert engine.read(cm.ADDR_MSPE_WINDOW).data == 3
    engine.write(cm.ADDR_CTRL, cm.CTRL_APPLY)
    assert engine.write(cm.ADDR_MSPE_WINDOW, 5) == 0 and engine.read(cm.ADDR_MSPE_WINDOW).data == 5
    assert engine.write(cm.ADDR_EST, 5) == 1
    assert engine.read(cm.ADDR_STATUS).data == 2


def test_window_write_without_low_strobe_restarts_the_window():
    _, engine = restart_run(None, nbeats=200)
    for _ in range(cm.SETTLED_ACCESS):
        engine.read(cm.ADDR_ID)
    assert engine.monitor_values(engine.segment_beats())["window_count"]
    assert engine.write(cm.ADDR_MSPE_WINDOW, 0xFFFF_FFF2, 0xE) == 0
    assert engine.read(cm.ADDR_MSPE_WINDOW).data == cm.WINDOW_RESET
    assert engine.monitor_values(engine.segment_beats())["window_count"] == 0
    assert all(engine.read(addr).mask == 0xFFFF_FFFF for addr in cm.WINDOW_MONITORS)


def main():
    failed = 0
    for name, fn in sorted(globals().items()):
        if name.startswith("test_") and callable(fn):
            try:
                fn()
                print(f"PASS {name}")
            except Exception as error:  # noqa: BLE001
                failed += 1
                print(f"FAIL {name}: {type(error).__name__}: {error}")
    print(f"{failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
