"""Targets of the equalizer's algorithm, met by the float64 and the bit-true model."""
import os

# One thread a process, because the runs are spread over a pool
for _name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import multiprocessing  # noqa: E402
import pathlib  # noqa: E402
import sys  # noqa: E402

import numpy as np  # noqa: E402
import pytest  # noqa: E402

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import eq_channel as ch  # noqa: E402
import eq_metrics as mt  # noqa: E402
import eq_model as em  # noqa: E402

LANES = 48  # the targets are those of the full build
JOBS = int(os.environ.get("CPR_EQ_TARGET_JOBS", "8"))
MODELS = {"float64": True, "bit-true": False}

# Register settings under which the targets are met: the reset values, with RHO lowered from 128, which
# catches only stronger correlations
STEP_RESET = em.SETTINGS[em.ADDR_STEP][1]
SETTINGS = {"STEP": STEP_RESET, "RHO": 32}
CTRL_CMA = 0x30  # X-Y alignment and row centring on, as after reset
CTRL_DD = 0x31
CTRL_AUTO = 0x32
QAM16 = 0x04

# Acquisition
CHANNELS = 100
ACQUIRED_MIN = 99
ACQUIRE_BEATS = 3840  # 60 windows
TAIL_BEATS = 1280
SNR_DB = 15.0
SNR_MARGIN_DB = 1.5  # converged SNR at least SNR_DB minus this, metric losses included
XY_BOUND_DEG = 3.0
# Input levels in LSB rms per axis at the symbol instants, QPSK: the project's level, and the ends of the
# range over which the reset step must adapt
ACQUIRE_LEVEL = ch.DEFAULT_AMPLITUDE
RANGE_LEVELS = (32.0, 48.0)
# The 12-lane build at the range's ends and at unity gain, measured against the same target
LAYOUT_LANES = 12
LAYOUT_LEVELS = (32.0, 45.0, 48.0)
LINEWIDTH_T = 1e-4
FREQ_MAX = 1 / 8

# Row centring, on separate channels with DGD up to the specified 0.3 symbol. A move made by a window that
# ends after the acquisition bound counts as a move after convergence.
CENTRING_SEEDS = range(1000, 1000 + CHANNELS)
CENTRING_DGD_MAX = 0.3
CONVERGED_BEATS = ACQUIRE_BEATS

# Tracking and DD
POL_RATE = 50e3
BAUD = 16e9
PENALTY_DB = 0.5
AUTO_WINDOWS = 40
QAM_SWITCH_BEAT = 3200  # CMA acquires, then DD from this beat, a window boundary
DD_BEATS = 5000
MEASURE_BEATS = 1000
DD_SETTLE_BEATS = 256
DD_MIN_BEATS = 500
DD_SEEDS = (11, 12, 13)
FREQ_SEEDS = (21, 22, 23, 24, 25)


def run_model(chan, float_mode, regs, writes=None, lanes=LANES):
    """Runs a channel through a model. writes maps a beat to the registers written before it."""
    eq = em.Equalizer(lanes, float_mode=float_mode)
    writes = dict(writes or {})
    writes.setdefault(0, {})
    writes[0] = dict(regs, **writes[0])
    x = chan["x"].reshape(-1, 2 * lanes)
    y = chan["y"].reshape(-1, 2 * lanes)
    beats = len(x)
    out_x = np.empty((beats, lanes), dtype=complex)
    out_y = np.empty((beats, lanes), dtype=complex)
    for m in range(beats):
        for name, value in writes.get(m, {}).items():
            eq.write(em.NAMES[name], value)
        out_x[m], out_y[m] = eq.beat(x[m], y[m])
    return ch.align_output(out_x), ch.align_output(out_y), eq


def dd_start(eq):
    """First beat of the first DD window, None when no window used DD. A restart during acquisition starts
    AUTO's count again, so this is later than AUTO_WINDOWS windows on some channels."""
    for index, window in enumerate(eq.trace):
        if window["dd"]:
            return eq.trace[index - 1]["beat"] if index else 0
    return None


def steady_dd(out_x, out_y, chan, eq):
    """Measure of the DD stretch over the last MEASURE_BEATS beats, or fewer when DD started late, leaving
    DD_SETTLE_BEATS after the switch. None when fewer than DD_MIN_BEATS remain."""
    start = dd_start(eq)
    total = len(out_x) // LANES
    if start is None or total - (start + DD_SETTLE_BEATS) < DD_MIN_BEATS:
        return None, start
    first = max(start + DD_SETTLE_BEATS, total - MEASURE_BEATS)
    lo = LANES * first
    return mt.measure(out_x[lo:], out_y[lo:], chan["sym_x"][lo:], chan["sym_y"][lo:], start=0), start


def moves_of(eq):
    """Row moves of a run: the window, the beats accepted at its end, the kind, such as y+1 for a Y row moved
    to h(k + 2), and the change of the moved row's centroid in taps from the window to the next one, whose
    taps the move has reached (None when the next window is frozen or missing)."""
    moves = []
    for index, t in enumerate(eq.trace):
        if not t["move"]:
            continue
        row = 0 if t["move"][0] == "xy" else 1
        after = eq.trace[index + 1]["centroid"] if index + 1 < len(eq.trace) else None
        change = None
        if t["centroid"] is not None and after is not None:
            change = (after[row] - t["centroid"][row]) / 256.0
        gap = None if t["centroid"] is None else (t["centroid"][1] - t["centroid"][0]) / 256.0
        moves.append({"window": t["window"], "end": t["beat"], "kind": f"{t['move'][0]}{t['move'][1]:+d}",
                      "change": change, "gap": gap})
    return moves


def skew_of(result):
    """X-Y delay in symbols, the X output's delay against the sent symbols less the Y output's."""
    return result["assignment"]["x"][1] - result["assignment"]["y"][1]


def centroid_gap(eq):
    """Y row's centroid less the X row's at the last window that was not frozen, in taps."""
    x, y = next(t["centroid"] for t in reversed(eq.trace) if t["centroid"] is not None)
    return (y - x) / 256.0


def show_gaps(runs):
    aligned = [abs(r["gap"]) for r in runs if not r["skew"]]
    skewed = [abs(r["gap"]) for r in runs if r["skew"]]
    text = f"|Y - X| centroid at the end, aligned pairs at most {max(aligned, default=0):.2f} taps"
    if skewed:
        text += f", skewed pairs {min(skewed):.2f} to {max(skewed):.2f} taps"
    return text


def late_moves(moves):
    return [m for m in moves if m["end"] > CONVERGED_BEATS]


def show_moves(moves):
    return ", ".join(f"{m['kind']} at {m['end']}" for m in moves) or "none"


def run_job(job):
    function, args = job
    return function(args)


# Groups of runs each test reads, so that a run of some tests (pytest -k) makes only their runs
NEEDS = {
    "test_cma_acquisition": ("acquisition",), "test_xy_phase": ("acquisition",),
    "test_cma_acquisition_range": ("range",), "test_cma_acquisition_layout": ("layout",),
    "test_row_centring": ("centring", "rotation"), "test_rotation_penalty": ("rotation",),
    "test_dd_above_cma_16qam": ("qam",), "test_dd_frequency_offset": ("frequency",),
}
_wanted = set()
_results = {}


@pytest.fixture(scope="session", autouse=True)
def wanted_groups(request):
    for item in request.session.items:
        _wanted.update(NEEDS.get(getattr(item, "originalname", item.name), ()))


def results(group):
    """The runs of every group the selected tests read go through one pool, longest first, the first time
    any group is asked for."""
    if group not in _results:
        groups = (_wanted | {group}) - set(_results)
        jobs = [(name, args, function) for name, function, arglist in plan() if name in groups
                for args in arglist]
        jobs.sort(key=lambda job: -job[2].__dict__.get("beats", 0))
        with multiprocessing.get_context("fork").Pool(JOBS) as pool:
            values = pool.map(run_job, [(function, args) for _, args, function in jobs], chunksize=1)
        for (name, args, _), value in zip(jobs, values):
            _results.setdefault(name, {})[args] = value
    return _results[group]


# Acquisition from the centre spike

def acquisition_channel(seed, beats, level=ACQUIRE_LEVEL, lanes=LANES):
    rng = np.random.default_rng([seed, 7])
    return ch.generate(beats, lanes, seed, snr_db=SNR_DB, linewidth_t=LINEWIDTH_T,
                       freq_offset=float(rng.uniform(-FREQ_MAX, FREQ_MAX)), input_amplitude=level)


def acquire_one(job):
    seed, float_mode, level, lanes = job
    beats = ACQUIRE_BEATS + TAIL_BEATS
    chan = acquisition_channel(seed, beats, level, lanes)
    out_x, out_y, eq = run_model(chan, float_mode, dict(SETTINGS, CTRL=CTRL_CMA), lanes=lanes)
    start = len(out_x) - lanes * TAIL_BEATS
    result = mt.measure(out_x, out_y, chan["sym_x"], chan["sym_y"], start=start)
    settle = result["settle_block"] * mt.BLOCK / lanes
    acquired = settle <= ACQUIRE_BEATS and result["final_db"] >= SNR_DB - SNR_MARGIN_DB and \
        not result["degenerate"]
    events = sum(1 for t in eq.trace if t["reload"] or t["reinit"])
    return {"seed": seed, "settle": settle, "final": result["final_db"], "snr": result["snr"],
            "degenerate": result["degenerate"], "xy": result["xy_deg"], "acquired": acquired, "events": events,
            "dgd": chan["params"]["dgd"], "cd": chan["params"]["cd"], "skew": skew_of(result),
            "moves": moves_of(eq), "gap": centroid_gap(eq), "clip": chan["clip_fraction"]}


def acquisition(model, group="acquisition", level=ACQUIRE_LEVEL, lanes=LANES):
    found = results(group)
    return [found[(seed, MODELS[model], level, lanes)] for seed in range(CHANNELS)]


def show_acquisition(model, level, results, lanes=LANES):
    acquired = sum(r["acquired"] for r in results)
    degenerate = [r["seed"] for r in results if r["degenerate"]]
    settle = np.array([r["settle"] for r in results])
    final = np.array([r["final"] for r in results])
    print(f"\n{model}, {lanes} lanes, at {level:.1f} LSB rms per axis: acquired within {ACQUIRE_BEATS} beats on {acquired} of "
          f"{CHANNELS} channels (at least {ACQUIRED_MIN}), degenerate {len(degenerate)} {degenerate}")
    print(f"  settle beats median {np.median(settle):.0f}, 99th {np.sort(settle)[-2]:.0f}, max {settle.max():.0f}; "
          f"final SNR min {final.min():.2f} median {np.median(final):.2f} dB at {SNR_DB} dB; "
          f"reloads and reinitializations {sum(r['events'] for r in results)}; "
          f"clipped input samples up to {max(r['clip'] for r in results):.2%}")
    return acquired, degenerate


@pytest.mark.parametrize("model", list(MODELS))
def test_cma_acquisition(model):
    results = acquisition(model)
    acquired, degenerate = show_acquisition(model, ACQUIRE_LEVEL, results)
    skewed = [r for r in results if r["skew"]]
    moves = [m for r in results for m in r["moves"]]
    print(f"  X and Y outputs a symbol or more apart at the end on {len(skewed)} channels, "
          f"{sum(r['dgd'] > CENTRING_DGD_MAX for r in skewed)} of them with DGD above {CENTRING_DGD_MAX} symbol; "
          f"row moves {len(moves)} on {sum(1 for r in results if r['moves'])} channels, "
          f"{len(late_moves(moves))} after beat {CONVERGED_BEATS}")
    print(f"  {show_gaps(results)}")
    for r in skewed:
        print(f"  skewed: seed {r['seed']} X-Y delay {r['skew']:+d} dgd {r['dgd']:.2f} moves {show_moves(r['moves'])}")
    for r in results:
        if r["moves"] and not r["skew"]:
            print(f"  moved: seed {r['seed']} dgd {r['dgd']:.2f} moves {show_moves(r['moves'])}")
    for r in results:
        if not r["acquired"]:
            print(f"  missed: seed {r['seed']} settle {r['settle']:.0f} final {r['final']:.2f} dB "
                  f"degenerate {r['degenerate']} dgd {r['dgd']:.2f} cd {r['cd']:.2f}")
    assert not degenerate
    assert acquired >= ACQUIRED_MIN


@pytest.mark.parametrize("level", RANGE_LEVELS, ids=lambda level: f"{level:g}lsb")
@pytest.mark.parametrize("model", list(MODELS))
def test_cma_acquisition_range(model, level):
    check_range(model, "range", level, LANES)


@pytest.mark.parametrize("level", LAYOUT_LEVELS, ids=lambda level: f"{level:g}lsb")
@pytest.mark.parametrize("model", list(MODELS))
def test_cma_acquisition_layout(model, level):
    check_range(model, "layout", level, LAYOUT_LANES)


def check_range(model, group, level, lanes):
    results = acquisition(model, group, level, lanes)
    acquired, degenerate = show_acquisition(model, level, results, lanes)
    xy = np.array([abs(r["xy"]) for r in results if not r["degenerate"]])
    print(f"  converged X-Y phase difference |max| {xy.max():.2f} deg, median {np.median(xy):.2f}")
    for r in results:
        if not r["acquired"]:
            print(f"  missed: seed {r['seed']} settle {r['settle']:.0f} final {r['final']:.2f} dB "
                  f"degenerate {r['degenerate']} dgd {r['dgd']:.2f} cd {r['cd']:.2f}")
    assert not degenerate
    assert acquired >= ACQUIRED_MIN


@pytest.mark.parametrize("model", list(MODELS))
def test_xy_phase(model):
    results = [r for r in acquisition(model) if not r["degenerate"]]
    xy = np.array([abs(r["xy"]) for r in results])
    worst = results[int(np.argmax(xy))]
    print(f"\n{model}: converged X-Y phase difference over the last {TAIL_BEATS} beats, |max| {xy.max():.2f} deg "
          f"(seed {worst['seed']}), 99th {np.sort(xy)[-2]:.2f}, median {np.median(xy):.2f} "
          f"(bound {XY_BOUND_DEG})")
    assert xy.max() <= XY_BOUND_DEG


# Row centring

def centring_channel(seed, beats):
    rng = np.random.default_rng([seed, 7])
    dgd = float(np.random.default_rng([seed, 8]).uniform(0, CENTRING_DGD_MAX))
    return ch.generate(beats, LANES, seed, snr_db=SNR_DB, linewidth_t=LINEWIDTH_T,
                       freq_offset=float(rng.uniform(-FREQ_MAX, FREQ_MAX)), dgd=dgd)


def centring_one(job):
    seed, float_mode = job
    chan = centring_channel(seed, ACQUIRE_BEATS + TAIL_BEATS)
    out_x, out_y, eq = run_model(chan, float_mode, dict(SETTINGS, CTRL=CTRL_CMA))
    start = len(out_x) - LANES * TAIL_BEATS
    result = mt.measure(out_x, out_y, chan["sym_x"], chan["sym_y"], start=start)
    return {"seed": seed, "dgd": chan["params"]["dgd"], "skew": skew_of(result), "moves": moves_of(eq),
            "degenerate": result["degenerate"], "final": result["final_db"],
            "centroid": eq.trace[-1]["centroid"], "gap": centroid_gap(eq)}


@pytest.mark.parametrize("model", list(MODELS))
def test_row_centring(model):
    found = results("centring")
    runs = [found[(seed, MODELS[model])] for seed in CENTRING_SEEDS]
    skewed = [r for r in runs if r["skew"]]
    moves = [m for r in runs for m in r["moves"]]
    late = [(r["seed"], m) for r in runs for m in late_moves(r["moves"])]
    print(f"\n{model}: {CHANNELS} channels with DGD up to {CENTRING_DGD_MAX} symbol, X-Y delay over the last "
          f"{TAIL_BEATS} beats of {ACQUIRE_BEATS + TAIL_BEATS}")
    print(f"  skewed at the end {len(skewed)} (limit 0), degenerate {sum(r['degenerate'] for r in runs)}; "
          f"row moves {len(moves)} on {sum(1 for r in runs if r['moves'])} channels, "
          f"{len(late)} after beat {CONVERGED_BEATS} (limit 0)")
    print(f"  {show_gaps(runs)}")
    if moves:
        ends = sorted(m["end"] for m in moves)
        print(f"  moves made by windows ending at beats {ends[0]} to {ends[-1]}, median {int(np.median(ends))}")
        changes = [abs(m["change"]) for m in moves if m["change"] is not None]
        if changes:
            print(f"  centroid change of the moved row over the window after a move {min(changes):.2f} to "
                  f"{max(changes):.2f} taps ({len(changes)} moves)")
        gaps = [abs(m["gap"]) for m in moves if m["kind"].startswith("y") and m["gap"] is not None]
        if gaps:
            print(f"  |Y - X| centroid of the windows that moved the Y row {min(gaps):.2f} to {max(gaps):.2f} taps")
    for r in runs:
        if r["skew"] or r["moves"]:
            x, y = (value / 256.0 for value in r["centroid"])
            print(f"  seed {r['seed']} dgd {r['dgd']:.2f} X-Y delay {r['skew']:+d} centroids X {x:+.2f} Y {y:+.2f} "
                  f"taps, moves {show_moves(r['moves'])}")
    tracking = results("rotation")
    late_tracking = []
    print(f"  tracking at {POL_RATE / 1e3:.0f} krad/s and still, {DD_BEATS} beats: moves and X-Y delay at the end")
    for seed in DD_SEEDS:
        for mode in ("cma", "dd"):
            for rate in (0.0, POL_RATE):
                run = tracking[(seed, MODELS[model], mode, rate)]
                late_tracking += late_moves(run["moves"])
                delay = "unmeasured" if run["skew"] is None else f"{run['skew']:+d}"
                print(f"    seed {seed} {mode} {rate / 1e3:.0f} krad/s: X-Y delay {delay}, "
                      f"moves {show_moves(run['moves'])}")
    print(f"  tracking moves after beat {CONVERGED_BEATS}: {len(late_tracking)} (limit 0)")
    assert not skewed
    assert not late
    assert not late_tracking


# Tracking of a turning polarization

def rotation_one(job):
    seed, float_mode, mode, pol_rate = job
    chan = ch.generate(DD_BEATS, LANES, seed, snr_db=20.0, pol_rate=pol_rate, baud=BAUD, freq_offset=0.002,
                       linewidth_t=1e-5)
    regs = dict(SETTINGS, CTRL=CTRL_CMA if mode == "cma" else CTRL_AUTO, WINDOW=AUTO_WINDOWS << 8)
    out_x, out_y, eq = run_model(chan, float_mode, regs)
    if mode == "dd":
        result, _ = steady_dd(out_x, out_y, chan, eq)
    else:
        start = len(out_x) - LANES * MEASURE_BEATS
        result = mt.measure(out_x, out_y, chan["sym_x"], chan["sym_y"], start=start)
    return {"snr": result["snr"] if result else float("nan"), "skew": skew_of(result) if result else None,
            "moves": moves_of(eq)}


@pytest.mark.parametrize("model", list(MODELS))
def test_rotation_penalty(model):
    snr = results("rotation")
    print(f"\n{model}: SNR over the last {MEASURE_BEATS} beats at 20 dB, {POL_RATE / 1e3:.0f} krad/s at "
          f"{BAUD / 1e9:.0f} GBd against a still polarization")
    worst = -np.inf
    for seed in DD_SEEDS:
        for mode in ("cma", "dd"):
            still = snr[(seed, MODELS[model], mode, 0.0)]["snr"]
            moving = snr[(seed, MODELS[model], mode, POL_RATE)]["snr"]
            worst = max(worst, still - moving if np.isfinite(still - moving) else np.inf)
            print(f"  seed {seed} {mode}: still {still:.2f} dB, turning {moving:.2f} dB, penalty "
                  f"{still - moving:+.2f} dB")
    print(f"  worst penalty {worst:+.2f} dB (limit {PENALTY_DB})")
    assert worst <= PENALTY_DB


# DD against CMA in 16QAM

def qam_one(job):
    seed, float_mode, mode = job
    chan = ch.generate(DD_BEATS, LANES, seed, modulation="16qam", snr_db=25.0, freq_offset=0.002,
                       linewidth_t=1e-5)
    regs = dict(SETTINGS, CTRL=CTRL_CMA | QAM16)
    writes = {QAM_SWITCH_BEAT: {"CTRL": CTRL_DD | QAM16}} if mode == "dd" else {}
    out_x, out_y, _ = run_model(chan, float_mode, regs, writes)
    start = len(out_x) - LANES * MEASURE_BEATS
    return mt.measure(out_x, out_y, chan["sym_x"], chan["sym_y"], start=start)["snr"]


@pytest.mark.parametrize("model", list(MODELS))
def test_dd_above_cma_16qam(model):
    snr = results("qam")
    print(f"\n{model}: 16QAM at 25 dB, MU_CMA {STEP_RESET & 0x1F}, MU_DD {(STEP_RESET >> 8) & 0x1F}, SNR over "
          f"the last {MEASURE_BEATS} beats")
    gaps = []
    for seed in DD_SEEDS:
        cma = snr[(seed, MODELS[model], "cma")]
        dd = snr[(seed, MODELS[model], "dd")]
        gaps.append(dd - cma)
        print(f"  seed {seed}: CMA {cma:.2f} dB, DD from beat {QAM_SWITCH_BEAT} {dd:.2f} dB, "
              f"DD - CMA {dd - cma:+.2f} dB")
    assert all(gap > 0 for gap in gaps)


# DD across frequency offset and phase noise

FREQ_OFFSETS = (-1 / 8, -1 / 16, 0.0, 1 / 16, 1 / 8)
DD_LOSS_DB = 0.3  # DD works when its SNR is at most this below CMA's on the same channel


def dd_freq_one(job):
    seed, float_mode, freq = job
    chan = ch.generate(DD_BEATS, LANES, seed, snr_db=SNR_DB, freq_offset=freq, linewidth_t=LINEWIDTH_T)
    regs = dict(SETTINGS, CTRL=CTRL_AUTO, WINDOW=AUTO_WINDOWS << 8)
    out_x, out_y, eq = run_model(chan, float_mode, regs)
    dd, switch = steady_dd(out_x, out_y, chan, eq)
    if dd is None:
        return float("nan"), float("nan"), switch, True
    lo, hi = LANES * max(switch - MEASURE_BEATS, 0), LANES * switch
    cma = mt.measure(out_x[lo:hi], out_y[lo:hi], chan["sym_x"][lo:hi], chan["sym_y"][lo:hi], start=0)
    return dd["snr"], cma["snr"], switch, dd["degenerate"]


@pytest.mark.parametrize("model", list(MODELS))
def test_dd_frequency_offset(model):
    found = results("frequency")
    jobs = [(seed, MODELS[model], freq) for seed, freq in zip(FREQ_SEEDS, FREQ_OFFSETS)]
    print(f"\n{model}: QPSK at {SNR_DB} dB, linewidth x T {LINEWIDTH_T:g}, AUTO after {AUTO_WINDOWS} CMA windows")
    ok = True
    for seed, _, freq in jobs:
        dd, cma, switch, degenerate = found[(seed, MODELS[model], freq)]
        good = dd >= cma - DD_LOSS_DB and dd >= SNR_DB - SNR_MARGIN_DB and not degenerate
        ok &= good
        print(f"  offset {freq:+.4f} Rs (seed {seed}): CMA {cma:.2f} dB before the switch at beat {switch}, "
              f"DD {dd:.2f} dB at the end, {'works' if good else 'FAILS'}")
    assert ok


# All runs of the file

acquire_one.beats = ACQUIRE_BEATS + TAIL_BEATS
centring_one.beats = ACQUIRE_BEATS + TAIL_BEATS
rotation_one.beats = DD_BEATS
qam_one.beats = DD_BEATS
dd_freq_one.beats = DD_BEATS


def plan():
    models = list(MODELS.values())
    return [
        ("acquisition", acquire_one, [(seed, f, ACQUIRE_LEVEL, LANES) for f in models for seed in range(CHANNELS)]),
        ("range", acquire_one, [(seed, f, level, LANES) for f in models for level in RANGE_LEVELS
                                for seed in range(CHANNELS)]),
        ("layout", acquire_one, [(seed, f, level, LAYOUT_LANES) for f in models for level in LAYOUT_LEVELS
                                 for seed in range(CHANNELS)]),
        ("centring", centring_one, [(seed, f) for f in models for seed in CENTRING_SEEDS]),
        ("rotation", rotation_one, [(seed, f, mode, rate) for f in models for seed in DD_SEEDS
                                    for mode in ("cma", "dd") for rate in (0.0, POL_RATE)]),
        ("qam", qam_one, [(seed, f, mode) for f in models for seed in DD_SEEDS for mode in ("cma", "dd")]),
        ("frequency", dd_freq_one, [(seed, f, freq) for f in models for seed, freq in zip(FREQ_SEEDS, FREQ_OFFSETS)]),
    ]
