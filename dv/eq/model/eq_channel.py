"""Dual-polarization channel at two samples per symbol for the butterfly equalizer."""
import math

import numpy as np

# Output scale of the equalizer, in output LSB per axis
QPSK_LEVEL = 45
QAM16_LEVELS = (15, 45)
NOMINAL_RMS = {"qpsk": float(QPSK_LEVEL), "16qam": math.sqrt((15 ** 2 + 45 ** 2) / 2.0)}

DEFAULT_AMPLITUDE = NOMINAL_RMS["16qam"]

# Output lane n of beat m carries symbol L m + n - CENTRE_DELAY
CENTRE_DELAY = 2

# Ranges of the random draws
DGD_MAX = 0.5
CD_MAX = 1.5
ROLLOFF_RANGE = (0.1, 0.2)
BAUD = 16e9

# Symbols simulated before the first and after the last beat, so the filters start in a running stream
GUARD = 64


def haar_unitary(rng):
    z = (rng.normal(size=(2, 2)) + 1j * rng.normal(size=(2, 2))) / math.sqrt(2.0)
    q, r = np.linalg.qr(z)
    d = np.diag(r)
    return q * (d / np.abs(d))


def random_stokes_axis(rng):
    v = rng.normal(size=3)
    return v / np.linalg.norm(v)


def pauli_matrix(axis):
    """a . sigma in the Jones convention where S1 is the X-Y split."""
    a1, a2, a3 = axis
    return np.array([[a1, a2 - 1j * a3], [a2 + 1j * a3, -a1]])


def raised_cosine(f, rolloff):
    """Raised-cosine spectrum at frequency f in units of the symbol rate, unity in the pass band."""
    f = np.abs(f)
    low = (1 - rolloff) / 2
    high = (1 + rolloff) / 2
    h = np.where(f <= low, 1.0, 0.0)
    edge = (f > low) & (f < high)
    h = np.where(edge, 0.5 * (1 + np.cos(math.pi / rolloff * (f - low))), h)
    return h


def draw_symbols(rng, count, modulation):
    if modulation == "qpsk":
        levels = np.array([-QPSK_LEVEL, QPSK_LEVEL], dtype=float)
    elif modulation == "16qam":
        a, b = QAM16_LEVELS
        levels = np.array([-b, -a, a, b], dtype=float)
    else:
        raise ValueError(f"unknown modulation {modulation}")
    index = rng.integers(0, len(levels), (count, 2, 2)).transpose(1, 2, 0)
    return levels[index[:, 0]] + 1j * levels[index[:, 1]]


def _pick(rng, value, draw):
    return draw() if isinstance(value, str) and value == "random" else value


def generate(beats, lanes, seed, modulation="qpsk", snr_db=20.0, rotation="random", dgd="random",
             cd="random", rolloff="random", sampling_phase="random", linewidth_t=0.0, freq_offset=0.0,
             pol_rate=0.0, baud=BAUD, los=(), input_amplitude=None, phase0="random", noise_rms=None):
    """Builds 2 L beats samples of each polarization.

    A parameter given as 'random' is drawn from its range: a Haar-random Jones matrix, DGD uniform in
    [0, DGD_MAX] symbols with a random principal state, dispersion uniform in +-CD_MAX, roll-off uniform in
    ROLLOFF_RANGE and sampling phase uniform in [0, 1) sample.

    The overall pulse is raised-cosine, so the noise-free signal passes through each symbol at its sample.
    The AWGN is added before the receiver's matched root-raised-cosine filter, and snr_db is the symbol
    energy over the noise variance at the symbol instants (Es/N0). noise_rms, when given, replaces snr_db
    and is the noise per component at every sample in input LSB. Dispersion cd is the group delay
    difference in symbols between the frequencies -Rs/2 and +Rs/2, as the all-pass exp(j pi cd f^2).
    pol_rate is the angular speed of the Stokes vector on the Poincare sphere in rad/s, about a random
    axis, at baud symbols a second. linewidth_t is the combined linewidth times the symbol time, and the
    Wiener phase and freq_offset (in units of the symbol rate) are common to both polarizations.
    input_amplitude is the RMS per axis of the noise-free input at the symbol instants. NOMINAL_RMS of
    the modulation puts the symbols at the output scale with the centre spike. The default is the 16QAM
    one for both modulations, which keeps the peaks of either inside 8 bits and leaves QPSK needing a tap
    gain of about 1.34.
    """
    # Separate streams for the draws, the symbols, the noise and the phase, so that a longer channel of the
    # same seed starts with the shorter one
    rng = np.random.default_rng(seed)
    rng_symbols, rng_noise, rng_phase = (np.random.default_rng([seed, stream]) for stream in (1, 2, 3))
    rotation = _pick(rng, rotation, lambda: haar_unitary(rng))
    if rotation is None:
        rotation = np.eye(2)
    rotation = np.asarray(rotation, dtype=complex)
    dgd = float(_pick(rng, dgd, lambda: rng.uniform(0, DGD_MAX)))
    principal = haar_unitary(rng)
    cd = float(_pick(rng, cd, lambda: rng.uniform(-CD_MAX, CD_MAX)))
    rolloff = float(_pick(rng, rolloff, lambda: rng.uniform(*ROLLOFF_RANGE)))
    sampling_phase = float(_pick(rng, sampling_phase, lambda: rng.uniform(0, 1)))
    phase0 = float(_pick(rng, phase0, lambda: rng.uniform(0, 2 * math.pi)))
    pol_axis = random_stokes_axis(rng)
    if input_amplitude is None:
        input_amplitude = DEFAULT_AMPLITUDE
    params = {
        "modulation": modulation, "snr_db": snr_db, "rotation": rotation, "dgd": dgd,
        "principal_state": principal, "cd": cd, "rolloff": rolloff, "sampling_phase": sampling_phase,
        "linewidth_t": linewidth_t, "freq_offset": freq_offset, "pol_rate": pol_rate, "pol_axis": pol_axis,
        "baud": baud, "los": [tuple(r) for r in los], "beats": beats, "lanes": lanes,
        "input_amplitude": input_amplitude, "phase0": phase0, "noise_rms": noise_rms,
    }

    # Symbols, with a guard on either side
    symbols = lanes * beats
    total = symbols + 2 * GUARD
    sym = draw_symbols(rng_symbols, total, modulation)

    # Static filters in the frequency domain
    samples = 2 * total
    n_fft = 1 << int(math.ceil(math.log2(samples + 64)))
    f = np.fft.fftfreq(n_fft, d=0.5)  # in units of the symbol rate
    pulse = raised_cosine(f, rolloff) * 2.0  # impulses every second sample carry half the band
    matched = np.sqrt(raised_cosine(f, rolloff) * 2.0)
    delay = np.exp(-2j * math.pi * f * 0.5 * sampling_phase)
    disp = np.exp(1j * math.pi * cd * f ** 2)
    half = np.exp(1j * math.pi * f * dgd)
    pmd = np.zeros((2, 2, n_fft), dtype=complex)
    for i in range(2):
        for j in range(2):
            pmd[i, j] = principal[0, i].conj() * half * principal[0, j] + \
                principal[1, i].conj() * half.conj() * principal[1, j]

    up = np.zeros((2, n_fft), dtype=complex)
    up[:, 0:2 * total:2] = sym
    spectrum = np.fft.fft(up, axis=1) * (pulse * delay * disp)
    spectrum = np.einsum("ijf,jf->if", pmd, spectrum)
    signal = np.fft.ifft(spectrum, axis=1)[:, :samples]

    # Noise through the matched filter, variance Es / SNR at every sample
    scale = input_amplitude / NOMINAL_RMS[modulation]
    es = np.mean(np.abs(sym) ** 2)
    sigma2 = es / 10.0 ** (snr_db / 10.0) if snr_db is not None else 0.0
    if noise_rms is not None:
        sigma2 = 2.0 * (noise_rms / scale) ** 2
    if sigma2 > 0:
        white = (rng_noise.normal(size=(n_fft, 2, 2)) @ np.array([1, 1j])).T * math.sqrt(sigma2 / 2)
        # The matched filter has unit mean power gain on this grid
        noise = np.fft.ifft(np.fft.fft(white, axis=1) * matched, axis=1)[:, :samples]
    else:
        noise = np.zeros_like(signal)

    # Jones matrix, turning about pol_axis
    t = (np.arange(samples) - 2 * GUARD) * 0.5 / baud
    angle = pol_rate * t / 2.0
    spin = pauli_matrix(pol_axis)
    jones = np.cos(angle)[None, None, :] * np.eye(2)[:, :, None] - \
        1j * np.sin(angle)[None, None, :] * spin[:, :, None]
    jones = np.einsum("ij,jkn->ikn", rotation, jones)
    field = np.einsum("ikn,kn->in", jones, signal) + noise

    # Carrier: frequency offset and Wiener phase, common to both polarizations
    steps = rng_phase.normal(0.0, math.sqrt(2 * math.pi * linewidth_t * 0.5), samples) if linewidth_t > 0 \
        else np.zeros(samples)
    index = np.arange(samples) - 2 * GUARD
    phase = phase0 + 2 * math.pi * freq_offset * 0.5 * index + np.cumsum(steps)
    field = field * np.exp(1j * phase)[None, :]

    # Scale, keep the beats and zero the loss-of-signal ranges
    field = field[:, 2 * GUARD:2 * GUARD + 2 * symbols] * scale
    for first, end in los:
        field[:, 2 * lanes * first:2 * lanes * end] = 0
    quantized = np.clip(np.rint(field.real), -128, 127) + 1j * np.clip(np.rint(field.imag), -128, 127)
    clipped = np.mean((np.abs(field.real) > 127.5) | (np.abs(field.imag) > 127.5))

    return {
        "x": quantized[0], "y": quantized[1], "x_float": field[0], "y_float": field[1],
        "sym_x": sym[0, GUARD:GUARD + symbols], "sym_y": sym[1, GUARD:GUARD + symbols],
        "phase": phase[2 * GUARD:2 * GUARD + 2 * symbols:2],
        "params": params, "clip_fraction": float(clipped), "beats": beats, "lanes": lanes,
    }


def output_symbol(beat, lane, lanes):
    """Transmitted symbol index of output lane lane of beat beat."""
    return lanes * beat + lane - CENTRE_DELAY


def align_output(out):
    """Output symbols as (beats, lanes) or flat, shifted so that element k is the output of symbol k.
    The first CENTRE_DELAY outputs belong to symbols before the stream and are dropped."""
    return np.asarray(out).reshape(-1)[CENTRE_DELAY:]


def beat_samples(x, lanes):
    """Samples as (beats, 2 lanes) integer arrays of I and Q, sample 0 the oldest."""
    x = np.asarray(x).reshape(-1, 2 * lanes)
    return np.rint(x.real).astype(np.int64), np.rint(x.imag).astype(np.int64)
