"""Self-tests of the bit-true arithmetic."""
import math
import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import cd_arith as ca  # noqa: E402

BUILD_NAMES = list(ca.BUILDS)
CHIRP_5000_FULL = 5378022  # 5,000 ps/nm at 1550 nm and 32 GS/s, N = 128


def sizes(build):
    b = ca.BUILDS[build]
    return b["points"], b["history"], b["samples"]


def rounding_bounds(points, inverse):
    """Worst-case and rms error of the transform's roundings, in output units.

    Each twiddle layer rounds by at most half an LSB per part, and that error passes through the rest of the
    transform, which sums up to L_rest of them and scales them by the later twiddle shifts. The twiddles'
    quantization (at most 0.35 LSB of 1024) adds an error proportional to the signal, so the bounds take the
    largest value of each layer from the data."""
    shifts = ca.SHIFTS[(points, inverse)]
    worst = 0.0
    variance = 0.0
    rest = points
    for step, shift in enumerate(shifts):
        rest //= 4
        later = sum(10 - s for s in shifts[step + 1:])
        scale = 2.0 ** later
        worst += math.sqrt(0.5) * 2 * rest * scale
        variance += (2 / 12) * 2 * rest * scale ** 2
    return worst, math.sqrt(variance)


def float_transform(re, im, points, inverse):
    value = np.asarray(re, dtype=float) + 1j * np.asarray(im, dtype=float)
    if inverse:
        gain = 2.0 ** sum(10 - s for s in ca.SHIFTS[(points, True)])
        return np.fft.ifft(value, axis=-1) * points * gain
    return np.fft.fft(value, axis=-1)


def twiddle_error(points, inverse, peak):
    """Bound of the error from the 10-bit twiddles for a transform whose values stay below peak (in the output
    units of the layer that uses them), one term per twiddle layer."""
    shifts = ca.SHIFTS[(points, inverse)]
    total = 0.0
    rest = points
    for step, shift in enumerate(shifts):
        rest //= 4
        later = sum(10 - s for s in shifts[step + 1:])
        total += peak[step] * (math.sqrt(0.5) / 1024) * 2 * rest * 2.0 ** later
    return total


@pytest.mark.parametrize("build", BUILD_NAMES)
def test_forward_against_numpy(build):
    points, history, _ = sizes(build)
    rng = np.random.default_rng([11, points])
    re = rng.integers(-128, 128, (400, points))
    im = rng.integers(-128, 128, (400, points))
    out_re, out_im = ca.fft(re, im, points, False)
    error = np.abs(out_re + 1j * out_im - float_transform(re, im, points, False))
    worst, rms = rounding_bounds(points, False)
    # Twiddle layer s holds at most 4^(s+1) inputs of 181 times its gain so far
    peak = [181 * 4 ** (s + 1) * 2.0 ** sum(10 - t for t in ca.SHIFTS[(points, False)][:s + 1])
            for s in range(len(ca.SHIFTS[(points, False)]))]
    assert error.max() <= worst + twiddle_error(points, False, peak)
    assert math.sqrt((error ** 2).mean()) <= 2.0 * rms


@pytest.mark.parametrize("build", BUILD_NAMES)
def test_inverse_against_numpy(build):
    points, history, _ = sizes(build)
    rng = np.random.default_rng([12, points])
    re = rng.integers(-128, 128, (400, points))
    im = rng.integers(-128, 128, (400, points))
    spec_re, spec_im = ca.fft(re, im, points, False)
    coef_re = rng.integers(-1024, 1025, (400, points))
    coef_im = rng.integers(-1024, 1025, (400, points))
    prod_re, prod_im = ca.multiply(spec_re, spec_im, coef_re, coef_im)
    out_re, out_im = ca.fft(prod_re, prod_im, points, True)
    error = np.abs(out_re + 1j * out_im - float_transform(prod_re, prod_im, points, True))
    worst, rms = rounding_bounds(points, True)
    top = np.abs(prod_re + 1j * prod_im).max()
    peak = [top * 4 ** (s + 1) * 2.0 ** sum(10 - t for t in ca.SHIFTS[(points, True)][:s + 1])
            for s in range(len(ca.SHIFTS[(points, True)]))]
    assert error.max() <= worst + twiddle_error(points, True, peak)
    assert math.sqrt((error ** 2).mean()) <= 2.0 * rms


def test_multiply_and_output_rounding():
    # Halves round up, so 512/1024 gives 1 and -512/1024 gives 0
    re, im = ca.multiply(np.array([3, -3, 512, -512]), np.array([0, 0, 0, 0]), np.array([171, 171, 1, 1]),
                         np.array([0, 0, 0, 0]))
    assert list(re) == [1, -1, 1, 0]
    out_re, out_im, saturated = ca.output(np.array([[4, -4, -5, 1019, 1020, -1028, -1029]]),
                                          np.zeros((1, 7), dtype=np.int64))
    assert list(out_re[0]) == [1, 0, -1, 127, 127, -128, -128]
    assert list(saturated) == [2]


def extreme_inputs(points):
    """Full-scale patterns aligned to a bin (every corner of the box that the bin's phase selects) and
    impulses of both extremes."""
    n = np.arange(points)
    blocks = []
    for k in range(points):
        for rotation in range(4):
            angle = 2 * np.pi * k * n / points + rotation * np.pi / 4
            blocks.append((np.where(np.cos(angle) >= 0, 127, -128), np.where(np.sin(angle) >= 0, 127, -128)))
    for value in (127, -128):
        for position in (0, 1, points // 2, points - 1):
            impulse = np.zeros(points, dtype=np.int64)
            impulse[position] = value
            blocks.append((impulse, impulse))
            blocks.append((impulse, np.zeros(points, dtype=np.int64)))
    blocks.append((np.full(points, 127), np.full(points, -128)))
    blocks.append((np.full(points, -128), np.full(points, -128)))
    re = np.array([b[0] for b in blocks], dtype=np.int64)
    im = np.array([b[1] for b in blocks], dtype=np.int64)
    return re, im


def extreme_banks(spec_re, spec_im, points, history):
    """Banks with parts of ±1024 that line up every bin's product with one output position, which is what
    drives the inverse transform to its largest values, plus the constant corners."""
    spectrum = spec_re + 1j * spec_im
    banks = []
    for position in (history, points - 1, 0, points // 2):
        steer = np.exp(-2j * np.pi * np.arange(points) * position / points)
        target = np.conj(spectrum) * np.conj(steer) / np.maximum(np.abs(spectrum), 1)
        for rotation in (1, 1j):
            t = target * rotation
            banks.append((np.where(t.real >= 0, 1024, -1024), np.where(t.imag >= 0, 1024, -1024)))
    for re, im in ((1024, 1024), (-1024, 1024), (1024, -1024), (-1024, -1024)):
        banks.append((np.full(spectrum.shape, re), np.full(spectrum.shape, im)))
    return banks


@pytest.mark.parametrize("build", BUILD_NAMES)
def test_widths_at_extremes(build):
    points, history, _ = sizes(build)
    re, im = extreme_inputs(points)
    spec_re, spec_im = ca.fft(re, im, points, False)
    for coef_re, coef_im in extreme_banks(spec_re, spec_im, points, history):
        ca.filter_block(re, im, coef_re, coef_im, points, history)

    rng = np.random.default_rng([13, points])
    re = rng.choice([-128, 127], (200, points))
    im = rng.choice([-128, 127], (200, points))
    spec_re, spec_im = ca.fft(re, im, points, False)
    for coef_re, coef_im in extreme_banks(spec_re, spec_im, points, history):
        ca.filter_block(re, im, coef_re, coef_im, points, history)


def test_width_check_raises():
    with pytest.raises(ValueError):
        ca.fft(np.full((1, 32), 128), np.zeros((1, 32)), 32, False)
    with pytest.raises(ValueError):
        ca.fft(np.full((1, 128), 1 << 16), np.zeros((1, 128)), 128, True)


@pytest.mark.parametrize("build", BUILD_NAMES)
def test_reset_bank_is_delay(build):
    points, history, samples = sizes(build)
    rng = np.random.default_rng([14, points])
    re = rng.integers(-128, 128, (500, points))
    im = rng.integers(-128, 128, (500, points))
    coef_re, coef_im = ca.delay_bank(points)
    out_re, out_im, saturated = ca.filter_block(re, im, coef_re, coef_im, points, history)
    delayed = slice(history - history // 2, points - history // 2)
    assert np.abs(out_re - re[:, delayed]).max() <= 1
    assert np.abs(out_im - im[:, delayed]).max() <= 1
    assert saturated.sum() == 0


@pytest.mark.parametrize("build", BUILD_NAMES)
def test_generate_without_chirp_is_delay_bank(build):
    points, history, _ = sizes(build)
    for edge in (points // 2, points // 2 + 1, 255):
        coef = ca.generate(0, edge, points, history)
        bank = ca.delay_bank(points)
        assert np.array_equal(coef[0], bank[0]) and np.array_equal(coef[1], bank[1])


@pytest.mark.parametrize("build", BUILD_NAMES)
def test_generator_phase_recursion(build):
    points, history, _ = sizes(build)
    f = np.arange(-points // 2, points // 2)
    for chirp in (0, 1, -1, CHIRP_5000_FULL, -CHIRP_5000_FULL, 0x7FFF_FFFF, -0x8000_0000, 0x9E37_79B9):
        a = ca.signed32(chirp)
        b = -(1 << 29)
        exact = np.array([(a * int(v) * int(v) + b * int(v)) % (1 << 32) for v in f], dtype=np.int64)
        assert np.array_equal(ca.generator_phases(chirp, points, history), exact)
        assert np.array_equal(ca.generator_phases(chirp & 0xFFFF_FFFF, points, history), exact)


@pytest.mark.parametrize("build", BUILD_NAMES)
def test_generate_against_float(build):
    points, history, _ = sizes(build)
    scale = 1 if build == "full" else 16
    # Phase index error of half a table step, the table's rounding, and rnd9
    bound = 1024 * math.pi / 1024 + 1024 * 0.5 / 2047 * math.sqrt(2) + 0.5 * math.sqrt(2)
    for chirp in (0, CHIRP_5000_FULL * scale, -CHIRP_5000_FULL * scale, 12345678, -0x8000_0000):
        for edge in (0, 5, 36, 39, points // 2 - 3, points // 2, 255):
            re, im = ca.generate(chirp, edge, points, history)
            exact = 1024 * ca.coef_float(ca.signed32(chirp) / 2.0 ** 32, edge, points, history)
            assert np.abs(re + 1j * im - exact).max() <= bound
            assert np.abs(re).max() <= 1024 and np.abs(im).max() <= 1024


def test_window_weights():
    weight = ca.window_weights(36, 128)
    f = np.arange(-64, 64)
    assert list(weight[np.isin(f, [36, 37, 38, 39, 40])]) == [256, 219, 128, 37, 0]
    assert list(weight[np.isin(f, [-36, -37, -38, -39, -40])]) == [0, 37, 128, 219, 256]


@pytest.mark.parametrize("build", BUILD_NAMES)
def test_filter_block_against_float(build):
    points, history, _ = sizes(build)
    rng = np.random.default_rng([15, points])
    re = np.clip(np.round(rng.normal(0, 32, (200, points))), -128, 127).astype(np.int64)
    im = np.clip(np.round(rng.normal(0, 32, (200, points))), -128, 127).astype(np.int64)
    chirp = CHIRP_5000_FULL * (1 if build == "full" else 16)
    coef_re, coef_im = ca.generate(chirp, points // 2 - 25 if build == "full" else 10, points, history)
    out_re, out_im, _ = ca.filter_block(re, im, coef_re, coef_im, points, history)
    exact = ca.filter_block_float(re + 1j * im, (coef_re + 1j * coef_im) / 1024, points, history)
    error = out_re + 1j * out_im - exact
    assert math.sqrt((np.abs(error) ** 2).mean()) < 1.0
