"""Dual-polarization channel with chromatic dispersion at two samples per symbol for the compensator."""
import hashlib
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import cd_arith as ca  # noqa: E402

# Link and sampling of the specified range
BAUD = 16e9
SAMPLES_PER_SYMBOL = 2
SAMPLE_RATE = BAUD * SAMPLES_PER_SYMBOL
WAVELENGTH_NM = 1550.0
LIGHT_SPEED = 299792458.0

FULL_SCALE = 128.0

# Symbols simulated beyond both ends of the record, which is then cut from a running stream.
# The dispersion spreads a symbol over about 25 samples at 5,000 ps/nm and the pulse's tails reach further.
GUARD = 512

QAM16_LEVELS = (-3.0, -1.0, 1.0, 3.0)

PARAMS_REQUIRED = {"modulation", "dispersion_ps_nm", "rolloff", "rms"}
PARAMS_NOISE = {"q_db", "ber", "es_n0_db"}


def build_of(build):
    if build not in ca.BUILDS:
        raise ValueError(f"unknown build {build}")
    return ca.BUILDS[build]


def seed_value(seed):
    """Integer seed of a readable name, or the integer itself."""
    if isinstance(seed, (int, np.integer)):
        return int(seed)
    return int.from_bytes(hashlib.sha256(str(seed).encode()).digest()[:8], "little")


# Dispersion and the register values that compensate it

def dispersion_phase(frequency_hz, dl_ps_nm, wavelength_nm=WAVELENGTH_NM):
    """Phase in radians that the fibre adds at baseband frequency f, pi D L lambda^2 f^2 / c."""
    dl = dl_ps_nm * 1e-3  # ps/nm to s/m
    wavelength = wavelength_nm * 1e-9
    return math.pi * dl * wavelength ** 2 * np.asarray(frequency_hz, dtype=float) ** 2 / LIGHT_SPEED


def fibre_response(frequency_hz, dl_ps_nm, wavelength_nm=WAVELENGTH_NM):
    return np.exp(1j * dispersion_phase(frequency_hz, dl_ps_nm, wavelength_nm))


def chirp_turns(dl_ps_nm, build, sample_rate=SAMPLE_RATE, wavelength_nm=WAVELENGTH_NM):
    """a = -D L lambda^2 fs^2 / (2 c N^2) in turns per squared bin."""
    points = build_of(build)["points"]
    dl = dl_ps_nm * 1e-3
    wavelength = wavelength_nm * 1e-9
    return -dl * wavelength ** 2 * sample_rate ** 2 / (2.0 * LIGHT_SPEED * points ** 2)


def chirp_register(dl_ps_nm, build, sample_rate=SAMPLE_RATE, wavelength_nm=WAVELENGTH_NM):
    """The 32-bit CHIRP value, a in 2^-32 turn rounded to the nearest, negative values in two's complement."""
    value = int(round(chirp_turns(dl_ps_nm, build, sample_rate, wavelength_nm) * 2.0 ** 32))
    if not -(1 << 31) <= value < (1 << 31):
        raise ValueError(f"{dl_ps_nm} ps/nm is beyond the CHIRP register")
    return value & 0xFFFFFFFF


def band_edge(rolloff, build, baud=BAUD, sample_rate=SAMPLE_RATE):
    """E, the first bin at or beyond the edge of the signal band, ceil((1 + rho) Rs / 2 / (fs / N))."""
    points = build_of(build)["points"]
    # Rounded first, so that a band edge on a bin is not pushed to the next by the float error
    edge = round((1.0 + rolloff) * baud / 2.0 / (sample_rate / points), 9)
    return int(math.ceil(edge))


# Noise level

def qam16_bit_error_rate(q):
    """Mean bit error rate of 16QAM, Gray coded per axis, at per-axis Q (distance to the nearest threshold
    over the per-axis noise deviation)."""
    def tail(v):
        return 0.5 * math.erfc(v / math.sqrt(2.0))

    sign = (tail(q) + tail(3 * q)) / 2
    level = tail(q) + (tail(3 * q) - tail(5 * q)) / 2
    return (sign + level) / 2


def qpsk_bit_error_rate(q):
    return 0.5 * math.erfc(q / math.sqrt(2.0))


def es_n0_db(params):
    """Symbol energy over the complex noise variance at the matched filter's output, from q_db (QPSK) or
    ber (16QAM)."""
    modulation = params["modulation"]
    if "es_n0_db" in params:
        return float(params["es_n0_db"])
    if modulation == "qpsk":
        if "q_db" in params:
            return float(params["q_db"])
        q = _q_of_ber(float(params["ber"]), qpsk_bit_error_rate)
        return 20.0 * math.log10(q)
    if modulation == "16qam":
        if "ber" in params:
            q = _q_of_ber(float(params["ber"]), qam16_bit_error_rate)
        else:
            q = 10.0 ** (float(params["q_db"]) / 20.0)
        # Levels +-1 and +-3 carry 10 per symbol, and the per-axis noise is 1 / q
        return 10.0 * math.log10(5.0 * q * q)
    raise ValueError(f"unknown modulation {modulation}")


def _q_of_ber(ber, rate):
    from scipy.optimize import brentq
    if not 0.0 < ber < 0.5:
        raise ValueError(f"bit error rate {ber} is outside (0, 0.5)")
    return brentq(lambda q: rate(q) - ber, 1e-3, 40.0, xtol=1e-12)


# Pulses

def raised_cosine(f, rolloff):
    """Raised-cosine spectrum at frequency f in units of the symbol rate, unity in the pass band."""
    f = np.abs(f)
    low = (1 - rolloff) / 2
    high = (1 + rolloff) / 2
    h = np.where(f <= low, 1.0, 0.0)
    edge = (f > low) & (f < high)
    return np.where(edge, 0.5 * (1 + np.cos(math.pi / rolloff * (f - low))), h)


def root_raised_cosine(length, rolloff):
    """Transmit and matched filter on a grid of `length` samples at two samples per symbol. Each has unit
    energy, and the two together are a raised cosine that passes through each symbol at its sample."""
    f = np.fft.fftfreq(length, d=1.0 / SAMPLES_PER_SYMBOL)  # in units of the symbol rate
    return np.sqrt(SAMPLES_PER_SYMBOL * raised_cosine(f, rolloff))


def fft_length(samples):
    return 1 << int(math.ceil(math.log2(samples)))


# Symbols and bits

def draw_levels(rng, count, modulation):
    """Per-axis level indices and symbols of count symbols for each polarization, shape (2, count). QPSK
    has levels +-1 and 16QAM +-1 and +-3."""
    if modulation == "qpsk":
        levels = np.array([-1.0, 1.0])
    elif modulation == "16qam":
        levels = np.array(QAM16_LEVELS)
    else:
        raise ValueError(f"unknown modulation {modulation}")
    index = rng.integers(0, len(levels), (2, 2, count))
    return levels[index[:, 0]] + 1j * levels[index[:, 1]]


# Channel

def generate(params, beats, build, seed):
    """Samples of X and Y, integer I and Q in [-128, 127], for `beats` beats of the build.

    params holds modulation ("qpsk" or "16qam"), dispersion_ps_nm, rolloff, rms (of each I and Q component
    against full scale 128) and the noise as one of q_db, ber or es_n0_db. Symbol k of either polarization
    has its centre at sample 2 k. The pulse is root-raised-cosine, so that the receiver's matched filter of
    the same shape makes the whole a raised cosine. White noise is added after the fibre, with variance
    Es / (Es/N0) per sample, which gives that ratio at the matched filter's output.
    """
    missing = PARAMS_REQUIRED - set(params)
    unknown = set(params) - PARAMS_REQUIRED - PARAMS_NOISE
    if missing or unknown or len(set(params) & PARAMS_NOISE) != 1:
        raise ValueError(f"channel parameters {sorted(params)} need {sorted(PARAMS_REQUIRED)} and one of "
                         f"{sorted(PARAMS_NOISE)}")
    samples_per_beat = build_of(build)["samples"]
    modulation = params["modulation"]
    rolloff = float(params["rolloff"])
    dl = float(params["dispersion_ps_nm"])
    rms = float(params["rms"])
    snr_db = es_n0_db(params)

    # Separate streams for symbols and noise, so that a longer record of the same seed starts the same
    base = seed_value(seed)
    rng_symbols, rng_noise = (np.random.default_rng([base, stream]) for stream in (1, 2))

    symbols = beats * samples_per_beat // SAMPLES_PER_SYMBOL
    total = symbols + 2 * GUARD
    sym = draw_levels(rng_symbols, total, modulation)

    # Pulse and fibre over one long transform
    length = fft_length(SAMPLES_PER_SYMBOL * total)
    up = np.zeros((2, length), dtype=complex)
    up[:, 0:SAMPLES_PER_SYMBOL * total:SAMPLES_PER_SYMBOL] = sym
    frequency = np.fft.fftfreq(length, d=1.0 / SAMPLE_RATE)
    shaping = root_raised_cosine(length, rolloff) * fibre_response(frequency, dl)
    signal = np.fft.ifft(np.fft.fft(up, axis=1) * shaping, axis=1)

    # Noise
    first = SAMPLES_PER_SYMBOL * GUARD
    count = beats * samples_per_beat
    signal = signal[:, first:first + count]
    es = 2.0 if modulation == "qpsk" else 10.0
    variance = es / 10.0 ** (snr_db / 10.0)
    noise = (rng_noise.normal(size=(2, count)) + 1j * rng_noise.normal(size=(2, count))) * math.sqrt(variance / 2)
    field = signal + noise

    # Scale to the stated level and quantize
    measured = math.sqrt(np.mean(field.real ** 2 + field.imag ** 2) / 2.0)
    scale = rms * FULL_SCALE / measured
    field = field * scale
    quantized = np.clip(np.rint(field.real), -128, 127) + 1j * np.clip(np.rint(field.imag), -128, 127)
    clipped = np.mean((np.abs(field.real) > 127.5) | (np.abs(field.imag) > 127.5))

    meta = {
        "modulation": modulation,
        "dispersion_ps_nm": dl,
        "rolloff": rolloff,
        "rms": rms,
        "es_n0_db": snr_db,
        "scale": scale,
        "clip_fraction": float(clipped),
        "build": build,
        "points": build_of(build)["points"],
        "history": build_of(build)["history"],
        "samples": samples_per_beat,
        "beats": beats,
        "chirp": chirp_register(dl, build),
        "edge": band_edge(rolloff, build),
        "sym_x": sym[0, GUARD:GUARD + symbols],
        "sym_y": sym[1, GUARD:GUARD + symbols],
    }
    return quantized[0], quantized[1], meta


def write_inputs(path, x, y, meta):
    """The inputs.npz of a case folder, with the samples and each meta entry under its name."""
    np.savez(path, x=x, y=y, **meta)


def read_inputs(path):
    """(x, y, meta) of an inputs.npz, with meta's scalars as Python values."""
    with np.load(path, allow_pickle=False) as data:
        content = {key: data[key] for key in data.files}
    x = content.pop("x")
    y = content.pop("y")
    meta = {key: (value.item() if value.ndim == 0 else value) for key, value in content.items()}
    return x, y, meta


def beat_blocks(samples, build):
    """Overlap-save blocks of one polarization, shape (beats, N): the last P samples of the previous beat,
    zero before the first, then the beat's M samples."""
    config = build_of(build)
    samples_per_beat, history = config["samples"], config["history"]
    samples = np.asarray(samples)
    beats = len(samples) // samples_per_beat
    padded = np.concatenate([np.zeros(history, dtype=samples.dtype), samples[:beats * samples_per_beat]])
    index = np.arange(beats)[:, None] * samples_per_beat + np.arange(history + samples_per_beat)[None, :]
    return padded[index]
