"""Output SNR, X-Y phase difference and convergence time of equalizer outputs against the sent symbols."""
import math

import numpy as np

BLOCK = 1024  # symbols of one block of the SNR trace
HALF_WINDOW = 32  # half width of the smoothed carrier estimate, in symbols
DELAYS = range(-3, 4)
SETTLE_DB = 1.0


def db(v):
    return 10.0 * math.log10(v) if v > 0 else -math.inf


def carrier_gain(out, sym, half=HALF_WINDOW, block=None):
    """Data-aided complex gain of every output symbol.

    The frequency is taken out first from the lag-one product of out conj(sym). Then the gain is either
    the mean over blocks of `block` symbols or, by default, a moving mean over 2 half + 1 symbols that
    leaves the symbol itself out, so the noise of a symbol does not fit itself.
    """
    out = np.asarray(out, dtype=complex)
    sym = np.asarray(sym, dtype=complex)
    z = out * sym.conj()
    power = np.abs(sym) ** 2
    lag = np.sum(z[1:] * z[:-1].conj())
    freq = np.angle(lag) / (2 * math.pi) if abs(lag) > 0 else 0.0
    turn = np.exp(-2j * math.pi * freq * np.arange(len(z)))
    z = z * turn
    if block:
        count = len(z) // block * block
        gain = np.empty(len(z), dtype=complex)
        zb = z[:count].reshape(-1, block).sum(axis=1) / np.maximum(power[:count].reshape(-1, block).sum(axis=1),
                                                                     1e-30)
        gain[:count] = np.repeat(zb, block)
        if count < len(z):
            gain[count:] = z[count:].sum() / max(power[count:].sum(), 1e-30)
    else:
        cz = np.concatenate([[0], np.cumsum(z)])
        cp = np.concatenate([[0], np.cumsum(power)])
        index = np.arange(len(z))
        lo = np.maximum(index - half, 0)
        hi = np.minimum(index + half + 1, len(z))
        gain = (cz[hi] - cz[lo] - z) / np.maximum(cp[hi] - cp[lo] - power, 1e-30)
    return gain / turn


def error_terms(out, sym, **kw):
    """(signal power, error power) per symbol against the fitted gain."""
    gain = carrier_gain(out, sym, **kw)
    ref = gain * sym
    return np.abs(ref) ** 2, np.abs(out - ref) ** 2


def snr_db(out, sym, **kw):
    signal, error = error_terms(out, sym, **kw)
    return db(signal.sum() / max(error.sum(), 1e-30))


def shifted(out, sym, delay):
    """Pairs out[k] with sym[k + delay] where both exist."""
    n = min(len(out), len(sym))
    if delay >= 0:
        return out[:n - delay], sym[delay:n]
    return out[-delay:n], sym[:n + delay]


def assign(out_x, out_y, sym_x, sym_y, start=0, **kw):
    """Best source polarization and delay of each output, judged from symbol start on."""
    sources = {"x": np.asarray(sym_x)[start:], "y": np.asarray(sym_y)[start:]}
    result = {}
    for name, out in (("x", np.asarray(out_x)[start:]), ("y", np.asarray(out_y)[start:])):
        best = None
        for source, sym in sources.items():
            for delay in DELAYS:
                o, s = shifted(out, sym, delay)
                value = snr_db(o, s, **kw)
                if best is None or value > best[2]:
                    best = (source, delay, value)
        result[name] = best
    return result


def xy_phase_deg(out_x, out_y):
    """X-Y phase difference of simultaneous outputs, modulo a quarter turn, from their fourth powers."""
    ox = np.asarray(out_x, dtype=complex)
    oy = np.asarray(out_y, dtype=complex)
    total = np.sum(ox ** 4 * np.conj(oy ** 4))
    return math.degrees(np.angle(total) / 4.0)


def block_snr(out, sym, block=BLOCK, **kw):
    signal, error = error_terms(out, sym, **kw)
    count = len(signal) // block
    s = signal[:count * block].reshape(count, block).sum(axis=1)
    e = error[:count * block].reshape(count, block).sum(axis=1)
    return np.array([db(a / max(b, 1e-30)) for a, b in zip(s, e)])


def settle_block(trace, tail=None, margin=SETTLE_DB):
    """First block from which every block stays within margin dB of the final value, the mean over the
    last quarter of the trace. Returns (block, final dB)."""
    trace = np.asarray(trace)
    tail = tail or max(4, len(trace) // 4)
    final = db(np.mean(10 ** (trace[-tail:] / 10)))
    outside = np.flatnonzero(np.abs(trace - final) > margin)
    first = int(outside[-1]) + 1 if len(outside) else 0
    return first, final


def measure(out_x, out_y, sym_x, sym_y, start=None, block=BLOCK, **kw):
    """Everything about one run. Outputs and symbols are aligned so that index k is symbol k. SNR and the
    X-Y phase are taken from symbol start on (default the second half), after the search of assignment and
    delay. The per-block trace covers the whole run with that assignment."""
    out_x = np.asarray(out_x, dtype=complex)
    out_y = np.asarray(out_y, dtype=complex)
    sym = {"x": np.asarray(sym_x, dtype=complex), "y": np.asarray(sym_y, dtype=complex)}
    n = min(len(out_x), len(out_y), len(sym_x), len(sym_y))
    if start is None:
        start = n // 2
    found = assign(out_x[:n], out_y[:n], sym["x"][:n], sym["y"][:n], start, **kw)
    result = {"assignment": found, "degenerate": found["x"][0] == found["y"][0],
              "swapped": found["x"][0] == "y" and found["y"][0] == "x"}
    signal = 0.0
    error = 0.0
    traces = {}
    for name, out in (("x", out_x[:n]), ("y", out_y[:n])):
        source, delay, _ = found[name]
        o, s = shifted(out, sym[source][:n], delay)
        p, e = error_terms(o, s, **kw)
        begin = max(start - max(-delay, 0), 0)
        signal += p[begin:].sum()
        error += e[begin:].sum()
        result[f"snr_{name}"] = db(p[begin:].sum() / max(e[begin:].sum(), 1e-30))
        traces[name] = block_snr(o, s, block, **kw)
    result["snr"] = db(signal / max(error, 1e-30))
    count = min(len(traces["x"]), len(traces["y"]))
    trace = np.array([db((10 ** (a / 10) + 10 ** (b / 10)) / 2) for a, b in
                      zip(traces["x"][:count], traces["y"][:count])])
    result["trace"] = trace
    result["settle_block"], result["final_db"] = settle_block(trace)
    result["xy_deg"] = xy_phase_deg(out_x[start:n], out_y[start:n])
    return result
