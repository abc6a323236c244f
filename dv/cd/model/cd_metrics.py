"""Ideal compensation, matched filter, BER-derived Q and fixed-point error of compensator outputs."""
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import cd_arith as ca  # noqa: E402
import cd_channel as ch  # noqa: E402

# Blocks of the jackknife estimate of the penalty's standard error
JACKKNIFE_BLOCKS = 20

# Zero padding of the long transforms, longer than the dispersion's spread and the pulse's tails, so that
# nothing wraps from one end of the record to the other
PAD = 2048


def db(ratio):
    return 10.0 * math.log10(ratio) if ratio > 0 else -math.inf


def q_from_ber(ber):
    """Q in dB with BER = erfc(Q / sqrt(2)) / 2."""
    from scipy.special import erfcinv
    if ber <= 0:
        return math.inf
    if ber >= 0.5:
        return -math.inf
    return 20.0 * math.log10(math.sqrt(2.0) * float(erfcinv(2.0 * ber)))


# Compensator references

def float_output(samples, chirp, edge, build):
    """Float64 overlap-save of one polarization with the exact chirp of the CHIRP value and the window."""
    config = ch.build_of(build)
    coef = ca.coef_float(ca.signed32(chirp) / 2.0 ** 32, edge, config["points"], config["history"])
    blocks = ch.beat_blocks(np.asarray(samples, dtype=complex), build)
    return ca.filter_block_float(blocks, coef, config["points"], config["history"]).reshape(-1)


def model_output(samples, chirp, edge, build):
    """Bit-true output of one polarization with the generator's bank, and the saturated component count."""
    config = ch.build_of(build)
    coef_re, coef_im = ca.generate(chirp, edge, config["points"], config["history"])
    blocks = ch.beat_blocks(np.asarray(samples, dtype=complex), build)
    re, im, saturated = ca.filter_block(np.rint(blocks.real).astype(np.int64),
                                        np.rint(blocks.imag).astype(np.int64),
                                        coef_re, coef_im, config["points"], config["history"])
    return (re + 1j * im).reshape(-1), int(np.sum(saturated))


def ideal_output(samples, dl_ps_nm, build):
    """The exact inverse of the fibre over one long transform, delayed by P/2 samples."""
    history = ch.build_of(build)["history"]
    samples = np.asarray(samples, dtype=complex)
    length = ch.fft_length(len(samples) + PAD)
    frequency = np.fft.fftfreq(length, d=1.0 / ch.SAMPLE_RATE)
    delay = np.exp(-2j * math.pi * np.fft.fftfreq(length) * (history // 2))
    inverse = np.conj(ch.fibre_response(frequency, dl_ps_nm)) * delay
    return np.fft.ifft(np.fft.fft(samples, length) * inverse)[:len(samples)]


def error_ratio_db(outputs, references):
    """Reference power over the power of the output's error against it, over all given pairs."""
    signal = sum(float(np.sum(np.abs(r) ** 2)) for r in references)
    error = sum(float(np.sum(np.abs(np.asarray(o) - r) ** 2)) for o, r in zip(outputs, references))
    return db(signal / error) if error > 0 else math.inf


# Receiver

def matched_filter(samples, rolloff):
    samples = np.asarray(samples, dtype=complex)
    length = ch.fft_length(len(samples) + PAD)
    return np.fft.ifft(np.fft.fft(samples, length) * ch.root_raised_cosine(length, rolloff))[:len(samples)]


def symbol_range(measure, build):
    """Symbols whose sample after the compensator's delay lies in the output beats [first, end)."""
    config = ch.build_of(build)
    delay = config["history"] // 2
    first, end = measure
    lo = -(-(first * config["samples"] - delay) // 2)
    hi = -(-(end * config["samples"] - delay) // 2)
    return max(lo, 0), hi


def sample_symbols(filtered, build, lo, hi):
    """Matched filter output at the centre of symbols lo to hi - 1, symbol k at sample 2 k + P/2."""
    delay = ch.build_of(build)["history"] // 2
    return np.asarray(filtered)[ch.SAMPLES_PER_SYMBOL * np.arange(lo, hi) + delay]


def fit_gain(received, sent):
    """The receiver's complex gain, one phase and scale for the whole range, least squares against the
    sent symbols."""
    return np.sum(received * np.conj(sent)) / np.sum(np.abs(sent) ** 2)


def axis_bits(values, modulation):
    """Gray bits per axis, (count, bits): the sign, and for 16QAM whether the level is the inner one."""
    if modulation == "qpsk":
        return (values > 0)[:, None]
    return np.stack([values > 0, np.abs(values) < 2.0], axis=-1)


def bit_errors(received, sent, modulation):
    """Bit errors per symbol after the fitted gain, both axes."""
    z = received / fit_gain(received, sent)
    errors = np.zeros(len(sent), dtype=np.int64)
    for part in (np.real, np.imag):
        errors += np.sum(axis_bits(part(z), modulation) != axis_bits(part(sent), modulation), axis=-1)
    return errors


def bits_per_symbol(modulation):
    return 4 if modulation == "16qam" else 2


def error_counts(outputs, meta, measure):
    """Bit errors per symbol of X and Y, concatenated, over the measured range."""
    build, rolloff, modulation = meta["build"], float(meta["rolloff"]), meta["modulation"]
    lo, hi = symbol_range(measure, build)
    if hi - lo <= 0 or hi > len(meta["sym_x"]):
        raise ValueError(f"measure range {measure} holds no symbols of the record")
    counts = []
    for out, sent in zip(outputs, (meta["sym_x"], meta["sym_y"])):
        filtered = matched_filter(out, rolloff)
        counts.append(bit_errors(sample_symbols(filtered, build, lo, hi), np.asarray(sent)[lo:hi], modulation))
    return np.stack(counts)


def ber_q(counts, modulation):
    bits = counts.size * bits_per_symbol(modulation)
    ber = float(counts.sum()) / bits
    return ber, q_from_ber(ber)


def penalty(counts, ideal_counts, modulation):
    """Q of the ideal less that of the output, and its jackknife standard error over blocks of the same
    symbols. The two share their noise, so the error reflects only the symbols whose decisions differ."""
    _, q_out = ber_q(counts, modulation)
    _, q_ideal = ber_q(ideal_counts, modulation)
    bits_per = bits_per_symbol(modulation)
    blocks = np.array_split(np.arange(counts.shape[1]), JACKKNIFE_BLOCKS)
    out_sums = np.array([counts[:, b].sum() for b in blocks], dtype=float)
    ideal_sums = np.array([ideal_counts[:, b].sum() for b in blocks], dtype=float)
    sizes = np.array([counts.shape[0] * len(b) * bits_per for b in blocks], dtype=float)
    leave = []
    for i in range(len(blocks)):
        bits = sizes.sum() - sizes[i]
        leave.append(q_from_ber((ideal_sums.sum() - ideal_sums[i]) / bits) -
                     q_from_ber((out_sums.sum() - out_sums[i]) / bits))
    leave = np.array(leave)
    spread = math.sqrt((len(leave) - 1) / len(leave) * np.sum((leave - leave.mean()) ** 2))
    return q_ideal - q_out, spread


def measure(out_x, out_y, x, y, meta, targets):
    """Every figure of one case for a given output (the RTL's or the bit-true model's), with the limits of
    targets."""
    build = meta["build"]
    chirp, edge = int(meta["chirp"]), int(meta["edge"])
    count = min(len(out_x), len(out_y), len(x), len(y))
    if count == 0:
        raise ValueError("no output to measure")
    out = [np.asarray(out_x)[:count], np.asarray(out_y)[:count]]
    references = [float_output(s, chirp, edge, build)[:count] for s in (x, y)]
    ideal = [ideal_output(s, float(meta["dispersion_ps_nm"]), build)[:count] for s in (x, y)]

    modulation = meta["modulation"]
    counts = error_counts(out, meta, targets["measure"])
    ideal_counts = error_counts(ideal, meta, targets["measure"])
    ber_out, q_out = ber_q(counts, modulation)
    ber_ideal, q_ideal = ber_q(ideal_counts, modulation)
    loss, spread = penalty(counts, ideal_counts, modulation)
    result = {
        "error_ratio_db": error_ratio_db(out, references),
        "ber": ber_out, "q_db": q_out, "ber_ideal": ber_ideal, "q_ideal_db": q_ideal,
        "penalty_db": loss, "penalty_se_db": spread,
        "bits": int(counts.size * bits_per_symbol(modulation)),
        "differing_symbols": int(np.sum(counts != ideal_counts)),
    }
    result["misses"] = misses(result, targets)
    return result


def misses(result, targets):
    found = []
    if "error_ratio_db_min" in targets and not result["error_ratio_db"] >= targets["error_ratio_db_min"]:
        found.append(f"error ratio {result['error_ratio_db']:.2f} dB below {targets['error_ratio_db_min']} dB")
    if "penalty_db_max" in targets and not abs(result["penalty_db"]) <= targets["penalty_db_max"]:
        found.append(f"penalty {result['penalty_db']:+.3f} dB beyond ± {targets['penalty_db_max']} dB")
    return found
