"""Self-test of the reference model, run with pytest or as a plain script."""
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


def run_channel(chan, beta, lag, delta=0, u_shift=8, spacing=32, pilot_seed=1, gaps=None, skip_program=False):
    engine = cm.Engine()
    if not skip_program:
        for j, value in enumerate(ch.beta_table(beta)):
            engine.write(cm.ADDR_BETA + 4 * j, value)
        for i, value in enumerate(ch.pilot_table(pilot_seed)):
            engine.write(cm.ADDR_PILOT + 4 * i, value)
        engine.write(cm.ADDR_EST, lag | (u_shift << 8))
        engine.write(cm.ADDR_DELTA, delta & cm.DELTA_MASK)
        engine.write(cm.ADDR_MODE, 0x10 if spacing == 64 else 0)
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
        # the first pilot may fix the start-up quadrant, so count from the second frame on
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


def filter_against_direct_form(lag, beta, nbeats=120, seed=3, q_db=9):
    """Largest difference, in output LSB, of the bit-true estimate from the serial direct form."""
    chan = ch.generate(nbeats, seed, q_db=q_db, linewidth_t=4e-4 if q_db else 0.0, phase0=0.3)
    engine = run_channel(chan, beta, lag, skip_program=False)
    out = cm.run_bittrue(engine.records, trace=True)
    u = (out["u"][:, 0, :] + 1j * out["u"][:, 1, :]).reshape(-1) / 8.0
    look = out["look_ahead"]
    lane = np.arange(cm.LANES)
    lags = np.where(look[:, None], lag, np.minimum(lag, cm.LANES - 1 - lane[None, :])).reshape(-1)
    direct = ch.serial_wiener(u, min(beta, 255 / 256), lags) / 8.0
    est = (out["est"][:, 0, :] + 1j * out["est"][:, 1, :]).reshape(-1)
    return max(np.max(np.abs(est.real - direct.real)), np.max(np.abs(est.imag - direct.imag)))


def test_filter_within_one_lsb_of_direct_form():
    worst = {}
    for beta in (ch.beta_from(4e-4, 9), 255 / 256):
        for lag in range(cm.D_MAX + 1):
            worst[(round(beta, 4), lag)] = filter_against_direct_form(lag, beta)
    summary = ", ".join(f"b={b} D={d}: {v:.2f}" for (b, d), v in worst.items())
    print(f"filter against direct form, largest difference in output LSB: {summary}")
    bad = {k: v for k, v in worst.items() if v > 1.0}
    assert not bad, f"more than one output LSB from the direct form: {bad}"


def test_filter_within_one_lsb_noise_free_largest_pole():
    # constant input makes every scan rounding error the same sign, the worst case for the direct form
    worst = {lag: filter_against_direct_form(lag, 255 / 256, nbeats=200, q_db=None) for lag in (0, 4, 8, 12, 16)}
    print("noise-free, pole 255/256, largest difference in output LSB: "
          + ", ".join(f"D={d}: {v:.2f}" for d, v in worst.items()))
    bad = {k: v for k, v in worst.items() if v > 1.0}
    assert not bad, f"more than one output LSB from the direct form: {bad}"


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
        _, _, again, checks = cm.run_stim(builder.stim)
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


def test_gaps_change_output_only_through_near():
    run = ch.FrameRun(start=0, period=2048, spacing=32, pilot_seed=1)
    chan = ch.generate(200, 4, q_db=10, linewidth_t=3e-4, runs=[run])
    beta = ch.beta_from(3e-4, 10)
    a = cm.run_bittrue(run_channel(chan, beta, 8, gaps=ch.gap_pattern(200, (0, 1, 2))).records)
    b = cm.run_bittrue(run_channel(chan, beta, 8, gaps=ch.gap_pattern(200, (2, 0, 1))).records)
    c = cm.run_bittrue(run_channel(chan, beta, 8, gaps=ch.gap_pattern(200, (0, 3))).records)
    assert cm.pack_out_beats(a) == cm.pack_out_beats(b)
    assert cm.pack_out_beats(a) != cm.pack_out_beats(c)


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
