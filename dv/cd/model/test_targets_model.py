"""Accuracy targets of the compensator, met by the bit-true model on each target case."""
import functools
import json
import math
import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import cd_arith as ca  # noqa: E402
import cd_channel as ch  # noqa: E402
import cd_metrics as mt  # noqa: E402
import cd_targets as ct  # noqa: E402

CASES = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"
DEFINITIONS = sorted(CASES.glob("target_*.json"))
BEATS_MAX = 2000
ERROR_RATIO_DB = 30.0
PENALTY_DB = 0.2
RANGE_PS_NM = 5000


def load(path):
    return json.loads(path.read_text())


def channel_of(definition):
    return ch.generate(definition["channel"], definition["beats"], definition["build"], definition["seed"])


@functools.lru_cache(maxsize=None)
def model_run(path):
    definition = load(path)
    x, y, meta = channel_of(definition)
    out_x, saturated_x = mt.model_output(x, meta["chirp"], meta["edge"], meta["build"])
    out_y, saturated_y = mt.model_output(y, meta["chirp"], meta["edge"], meta["build"])
    return mt.measure(out_x, out_y, x, y, meta, definition["targets"]), meta, saturated_x + saturated_y


def model_figures(definition):
    return model_run(CASES / f"{definition['name']}.json")


def test_definitions_found():
    assert len(DEFINITIONS) >= 10, f"target cases missing from {CASES}"


@pytest.mark.parametrize("path", DEFINITIONS, ids=lambda p: p.stem)
def test_definition(path):
    definition = load(path)
    assert definition["name"] == path.stem
    assert set(definition) == {"name", "description", "build", "beats", "seed", "channel", "setup", "targets"}
    assert definition["build"] == "full"
    assert isinstance(definition["seed"], str)
    assert definition["beats"] <= BEATS_MAX
    channel, setup, targets = definition["channel"], definition["setup"], definition["targets"]
    assert abs(channel["dispersion_ps_nm"]) <= RANGE_PS_NM
    assert 1 / 8 <= channel["rms"] <= 1 / 4
    assert setup["chirp"] == ch.chirp_register(channel["dispersion_ps_nm"], "full")
    assert setup["edge"] == ch.band_edge(channel["rolloff"], "full")
    assert targets["error_ratio_db_min"] == ERROR_RATIO_DB
    assert targets["penalty_db_max"] == PENALTY_DB
    first, end = targets["measure"]
    assert 0 < first < end <= definition["beats"]


def test_case_coverage():
    """Both modulations, both signs of the range's end and both roll-offs, each at both input levels, and
    the fixed-point cases without dispersion at either level."""
    seen = set()
    for path in DEFINITIONS:
        c = load(path)["channel"]
        seen.add((c["modulation"], c["dispersion_ps_nm"], c["rolloff"], c["rms"]))
    for modulation in ("qpsk", "16qam"):
        for dispersion in (RANGE_PS_NM, -RANGE_PS_NM):
            assert {c[2] for c in seen if c[:2] == (modulation, dispersion)} == {0.1, 0.2}
            assert {c[3] for c in seen if c[:2] == (modulation, dispersion)} == {0.125, 0.25}
    assert {c[3] for c in seen if c[1] == 0} == {0.125, 0.25}


@pytest.mark.parametrize("path", DEFINITIONS, ids=lambda p: p.stem)
def test_model_meets_targets(path):
    definition = load(path)
    result, meta, saturated = model_figures(definition)
    print(f"\n{definition['name']}: {meta['dispersion_ps_nm']:+.0f} ps/nm, roll-off {meta['rolloff']}, "
          f"rms 1/{1 / meta['rms']:.0f}, Es/N0 {meta['es_n0_db']:.2f} dB, input clipped "
          f"{meta['clip_fraction']:.1e}, output saturated {saturated}")
    print(f"  error ratio {result['error_ratio_db']:.2f} dB (at least {ERROR_RATIO_DB}), BER {result['ber']:.3e} "
          f"ideal {result['ber_ideal']:.3e}, Q {result['q_db']:.3f} dB ideal {result['q_ideal_db']:.3f} dB, "
          f"penalty {result['penalty_db']:+.3f} dB (at most {PENALTY_DB}, standard error "
          f"{result['penalty_se_db']:.3f}), {result['differing_symbols']} symbols decided differently "
          f"of {result['bits']} bits")
    assert not result["misses"], result["misses"]


@pytest.mark.parametrize("path", DEFINITIONS, ids=lambda p: p.stem)
def test_ideal_q_matches_channel(path):
    """The ideal compensation's Q lies near the channel's nominal one, which checks the noise level and the
    receiver. The nominal Q is 9 dB for QPSK and that of a BER of 2e-2 for 16QAM."""
    definition = load(path)
    result, meta, _ = model_figures(definition)
    channel = definition["channel"]
    nominal = channel["q_db"] if "q_db" in channel else mt.q_from_ber(channel["ber"])
    print(f"\n{definition['name']}: ideal Q {result['q_ideal_db']:.3f} dB, nominal {nominal:.3f} dB")
    assert abs(result["q_ideal_db"] - nominal) <= 0.15


# Range between the cases

SWEEP_DISPERSIONS = tuple(range(-RANGE_PS_NM, RANGE_PS_NM + 1, 1250))
SWEEP_BEATS = 600
SWEEP_LEVELS = (1 / 8, 3 / 16, 1 / 4)


def sweep_run(modulation, dispersion, rolloff, rms):
    params = {"modulation": modulation, "dispersion_ps_nm": dispersion, "rolloff": rolloff, "rms": rms}
    params.update({"q_db": 9.0} if modulation == "qpsk" else {"ber": 2e-2})
    x, y, meta = ch.generate(params, SWEEP_BEATS, "full", f"sweep {modulation} {dispersion} {rolloff} {rms}")
    out_x, _ = mt.model_output(x, meta["chirp"], meta["edge"], "full")
    out_y, _ = mt.model_output(y, meta["chirp"], meta["edge"], "full")
    targets = {"measure": [4, SWEEP_BEATS - 2], "error_ratio_db_min": ERROR_RATIO_DB, "penalty_db_max": PENALTY_DB}
    return mt.measure(out_x, out_y, x, y, meta, targets)


@pytest.mark.parametrize("modulation", ("qpsk", "16qam"))
def test_model_across_range(modulation):
    """Shorter runs at every 1,250 ps/nm of the range, both roll-offs and three input levels in turn."""
    print(f"\n{modulation}, {SWEEP_BEATS} beats a run: ps/nm, roll-off, rms, error ratio dB, penalty dB")
    misses = []
    for i, dispersion in enumerate(SWEEP_DISPERSIONS):
        for j, rolloff in enumerate((0.1, 0.2)):
            rms = SWEEP_LEVELS[(i + j) % len(SWEEP_LEVELS)]
            result = sweep_run(modulation, dispersion, rolloff, rms)
            print(f"  {dispersion:+6d}  {rolloff}  {rms:.4f}  {result['error_ratio_db']:.2f}  "
                  f"{result['penalty_db']:+.3f} ({result['penalty_se_db']:.3f})")
            misses += [f"{dispersion} ps/nm, roll-off {rolloff}, rms {rms}: {m}" for m in result["misses"]]
    assert not misses, misses


# Sign convention

def test_register_derivation():
    """The interface's example, 5,000 ps/nm in the full build, and E for both roll-offs."""
    assert ca.signed32(ch.chirp_register(5000, "full")) == -5378022
    assert ch.chirp_register(-5000, "full") == 5378022
    assert abs(ch.chirp_turns(5000, "full") + 1.2522e-3) < 1e-7
    assert abs(ch.chirp_turns(5000, "layout") / ch.chirp_turns(5000, "full") - 16.0) < 1e-12
    assert ch.band_edge(0.1, "full") == 36
    assert ch.band_edge(0.2, "full") == 39


def test_layout_channel():
    """The layout build's beats, chirp and band edge, N = 32 with bins of 1 GHz."""
    params = {"modulation": "qpsk", "dispersion_ps_nm": 1000, "rolloff": 0.1, "rms": 0.125, "q_db": 9.0}
    x, y, meta = ch.generate(params, 10, "layout", "layout channel")
    assert len(x) == len(y) == 10 * 24
    assert meta["chirp"] == ch.chirp_register(1000, "layout")
    assert abs(ch.chirp_turns(1000, "layout") - 16 * ch.chirp_turns(1000, "full")) < 1e-12
    assert meta["edge"] == 9


@pytest.mark.parametrize("dispersion", (RANGE_PS_NM, -RANGE_PS_NM, 1234.5))
def test_chirp_cancels_fibre(dispersion):
    """Fibre times compensator at every bin, float64 chirp of the CHIRP value and no window, is the pure
    delay of P/2 samples. Only the rounding of CHIRP is left."""
    config = ch.build_of("full")
    points, history = config["points"], config["history"]
    a = ca.signed32(ch.chirp_register(dispersion, "full")) / 2.0 ** 32
    coef = ca.coef_float(a, points // 2, points, history)
    frequency = ca.bin_frequency(points) * ch.SAMPLE_RATE / points
    delay = np.exp(-2j * math.pi * ca.bin_frequency(points) * (history // 2) / points)
    residual = np.max(np.abs(ch.fibre_response(frequency, dispersion) * coef - delay))
    print(f"\n{dispersion:+} ps/nm: largest residual {residual:.2e}")
    assert residual < 1e-5
    wrong = np.max(np.abs(ch.fibre_response(frequency, -dispersion) * coef - delay))
    assert wrong > 1.0


def test_fibre_delay_falls_with_frequency():
    """Standard fibre (positive D L) delays higher frequencies less, with optical f0 + f at baseband +f."""
    frequency = np.array([-4e9, 0.0, 4e9])
    step = 1e6
    phase = ch.dispersion_phase(frequency + step, 5000) - ch.dispersion_phase(frequency - step, 5000)
    delay = -phase / (2 * math.pi * 2 * step)
    assert delay[0] > delay[1] > delay[2]
    assert abs(delay[2] - delay[0] + 2 * 5.0 * (1550e-9) ** 2 * 4e9 / ch.LIGHT_SPEED) < 1e-13


def test_compensated_channel_is_undispersed():
    """A noise-free channel through the compensator's float64 chirp over a long transform, no window,
    matches the same channel without dispersion, delayed by P/2 samples."""
    params = {"modulation": "16qam", "dispersion_ps_nm": RANGE_PS_NM, "rolloff": 0.2, "rms": 0.25,
              "es_n0_db": 200.0}
    beats = 64
    config = ch.build_of("full")
    points, history = config["points"], config["history"]
    dispersed, _, meta = ch.generate(params, beats, "full", "undispersed reference")
    flat, _, _ = ch.generate(dict(params, dispersion_ps_nm=0.0), beats, "full", "undispersed reference")
    length = ch.fft_length(len(dispersed) + mt.PAD)
    bins = np.fft.fftfreq(length) * points  # in the compensator's bins of fs / N
    a = ca.signed32(meta["chirp"]) / 2.0 ** 32
    b = -history / (2.0 * points)
    compensated = np.fft.ifft(np.fft.fft(dispersed, length) * np.exp(2j * math.pi * (a * bins ** 2 + b * bins)))
    compensated = compensated[:len(dispersed)]
    delay = history // 2
    middle = slice(8 * config["samples"], (beats - 8) * config["samples"])
    want = np.roll(flat, delay)[middle]
    ratio = mt.error_ratio_db([compensated[middle]], [want])
    print(f"\nnoise-free channel compensated over a long transform: {ratio:.1f} dB below the signal")
    # Both channels are quantized to 8 bits, so the ratio stops near the quantization noise
    assert ratio > 30.0


# The target check on a folder

def write_folder(folder, definition, out_x=None, out_y=None):
    x, y, meta = channel_of(definition)
    ch.write_inputs(folder / "inputs.npz", x, y, meta)
    (folder / "targets.json").write_text(json.dumps(definition))
    if out_x is None:
        out_x, _ = mt.model_output(x, meta["chirp"], meta["edge"], meta["build"])
        out_y, _ = mt.model_output(y, meta["chirp"], meta["edge"], meta["build"])
    samples = meta["samples"]
    lines = ["X"] + [ct.pack_beat(out_x[i:i + samples], out_y[i:i + samples]) for i in range(0, len(out_x), samples)]
    (folder / "received.txt").write_text("\n".join(lines) + "\n")
    return x, y, meta


def small_definition():
    definition = load(CASES / "target_qpsk_plus5000_rolloff10.json")
    definition["beats"] = 200
    definition["targets"]["measure"] = [4, 198]
    return definition


def test_beat_packing():
    rng = np.random.default_rng(5)
    x = rng.integers(-128, 128, 96) + 1j * rng.integers(-128, 128, 96)
    y = rng.integers(-128, 128, 96) + 1j * rng.integers(-128, 128, 96)
    text = ct.pack_beat(x, y)
    assert len(text) == 768
    # Sample 0 of X in the least significant 16 bits, re above im
    assert text[-4:] == f"{int(x[0].real) & 0xFF:02x}{int(x[0].imag) & 0xFF:02x}"
    back_x, back_y = ct.unpack_beat(text, 96)
    assert np.array_equal(back_x, x) and np.array_equal(back_y, y)


def test_check_passes_model_output(tmp_path, capsys):
    write_folder(tmp_path, small_definition())
    sys.argv = ["cd_targets.py", str(tmp_path)]
    assert ct.main() == 0
    assert "PASSED" in capsys.readouterr().out


@pytest.mark.parametrize("fault", ["missing", "short", "bad_hex", "reset", "no_inputs", "delayed", "no_limit"])
def test_check_fails(tmp_path, capsys, fault):
    """A case that the check cannot measure, or that misses a target, fails."""
    definition = small_definition()
    x, y, meta = write_folder(tmp_path, definition)
    received = tmp_path / "received.txt"
    lines = received.read_text().splitlines()
    if fault == "missing":
        received.unlink()
    elif fault == "short":
        received.write_text("\n".join(lines[:-1]) + "\n")
    elif fault == "bad_hex":
        received.write_text("\n".join(lines[:5] + ["zz" + lines[5][2:]] + lines[6:]) + "\n")
    elif fault == "reset":
        received.write_text("\n".join(lines[:10] + ["X"] + lines[10:]) + "\n")
    elif fault == "no_inputs":
        (tmp_path / "inputs.npz").unlink()
    elif fault == "delayed":
        # One sample late on both polarizations, as a pipeline off by one would deliver
        out_x, _ = mt.model_output(x, meta["chirp"], meta["edge"], meta["build"])
        out_y, _ = mt.model_output(y, meta["chirp"], meta["edge"], meta["build"])
        write_folder(tmp_path, definition, np.roll(out_x, 1), np.roll(out_y, 1))
    elif fault == "no_limit":
        definition["targets"] = {"measure": [4, 198]}
        (tmp_path / "targets.json").write_text(json.dumps(definition))
    sys.argv = ["cd_targets.py", str(tmp_path)]
    assert ct.main() != 0
    assert "FAILED" in capsys.readouterr().out
