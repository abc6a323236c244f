"""Dual-polarization QPSK and 16QAM channel with pilots, laser phase noise, AWGN, frequency offset and slips."""
import math
from dataclasses import dataclass, field

import numpy as np

from cpr_model import LANES
PILOT_DEPTH = 64
COEF_BITS = 20
AMPLITUDE = 45.0  # per-axis amplitude of a noise-free symbol, in input LSB

# Q is the ratio of the per-axis distance to the decision threshold to the per-axis noise deviation,
# so the QPSK bit error rate is erfc(Q / sqrt(2)) / 2 and Q in dB is 20 log10 Q. A channel that carries
# any 16QAM takes that distance from the 16QAM levels (AMPLITUDE / 3 from the inner level to its threshold),
# and the noise is the same for every symbol of the channel.


def q_linear(q_db):
    return 10.0 ** (q_db / 20.0)


def ber_from_q(q_db):
    return 0.5 * math.erfc(q_linear(q_db) / math.sqrt(2.0))


def beta_from(linewidth_t, q_db, polarizations=2):
    """Pole of the Wiener filter for the joint fourth-power term, from eq. (12) of Taylor, "Phase Estimation
    Methods for Optical Coherent Detection Using Digital Signal Processing"."""
    if q_db is None:
        return 0.0
    noise = 1.0 / q_linear(q_db) ** 2  # complex noise variance for a unit-power symbol
    # Phase variance of the fourth power per symbol, high-order noise terms included, over M^2
    phase_var = (16 * noise + 72 * noise ** 2 + 96 * noise ** 3 + 24 * noise ** 4) / 32.0
    phase_var /= polarizations
    walk_var = 2.0 * math.pi * linewidth_t
    ratio = walk_var / phase_var
    half = 1.0 + ratio / 2.0
    return half - math.sqrt(half * half - 1.0)


def beta_table(beta, depth=LANES, clamp=True):
    """BETA register values round(2^20 beta^j), with the pole limited to 255/256 unless clamp is off."""
    if clamp:
        beta = min(beta, 255.0 / 256.0)
    top = (1 << COEF_BITS) - 1
    return [min(int(math.floor((1 << COEF_BITS) * beta ** j + 0.5)), top) for j in range(1, depth + 1)]


def pilot_table(seed):
    return [int(v) for v in np.random.default_rng(seed).integers(0, 16, PILOT_DEPTH)]


VALUE_BITS = ((0, 0), (1, 0), (1, 1), (0, 1))  # pilot value v is the symbol at 45 + 90 v degrees


def symbols_from_bits(bits):
    return ((1 - 2 * bits[..., 0]) + 1j * (1 - 2 * bits[..., 1])) / math.sqrt(2.0)


def quadrant_of_bits(bits):
    """Quadrant number {bit 1, bit 0 xor bit 1} of sign bits, which is also the difference a Gray pair codes."""
    return (bits[..., 1] << 1) | (bits[..., 0] ^ bits[..., 1])


def bits_of_quadrant(q):
    q = np.asarray(q)
    return np.stack([((q >> 1) ^ q) & 1, (q >> 1) & 1], axis=-1)


def precode(bits, pilot):
    """Differential precoding of the sign bits: data symbol n is sent at quadrant q(n - 1) + d(n), where d
    is the quadrant difference that its data bits code in Gray, and q(n - 1) the quadrant of the symbol sent
    before it, pilots included. Returns the sign bits sent."""
    d = quadrant_of_bits(bits).tolist()
    pilot = pilot.tolist()
    sent = np.zeros(len(d), dtype=np.int64)
    q = 0
    for i, value in enumerate(d):
        q = value if pilot[i] else (q + value) & 3
        sent[i] = q
    return bits_of_quadrant(sent)


@dataclass
class FrameRun:
    start: int  # symbol index of the first frame start
    period: int  # symbols between frame starts, 0 for a single frame
    spacing: int = 32
    pilot_seed: int = 1


@dataclass
class Channel:
    nbeats: int
    bits_x: np.ndarray  # (symbols, 2) transmitted bits, bit 0 in-phase sign, bit 1 quadrature sign
    bits_y: np.ndarray
    x: np.ndarray  # (beats, LANES, 2) quantized received samples
    y: np.ndarray
    frame_start: list  # lane mask per beat
    pilot: np.ndarray  # (symbols,) bool, symbol is a pilot
    phase: np.ndarray  # carrier phase per symbol, radians
    x_float: np.ndarray = field(default=None)  # (beats, LANES) complex, unquantized, same scale
    y_float: np.ndarray = field(default=None)
    qam: np.ndarray = field(default=None)  # (symbols,) bool, symbol is 16QAM
    diff: bool = False

    @property
    def bits_per_symbol(self):
        """Data bits a symbol carries: 2 for QPSK and 4 for 16QAM."""
        if self.qam is None:
            return np.full(len(self.pilot), 2)
        return np.where(self.qam, 4, 2)

    def beat(self, m):
        return self.x[m], self.y[m], self.frame_start[m]


def generate(nbeats, seed, q_db=None, linewidth_t=0.0, freq=0.0, phase0=0.0, runs=(), extra_marks=(),
             amplitude=AMPLITUDE, slips=(), pol_rotations=(), phase=None, zero=(), mods=(), diff=False,
             quiet=()):
    """Builds a channel of nbeats beats.

    freq is the frequency offset in turns per symbol, slips is a list of (symbol, quarter turns) applied
    to both polarizations from that symbol on, pol_rotations a list of (symbol, 'x' or 'y', quarter turns),
    phase an optional array overriding the carrier phase, zero a list of (first beat, end beat) of all-zero
    input, quiet a list of (first beat, end beat) without noise. mods is a list of (symbol, 'qpsk' or
    '16qam') from which the modulation holds (QPSK before the first). 16QAM uses the levels amplitude / 3
    and amplitude per axis, Gray per axis with bit 0 (bit 1) the in-phase (quadrature) sign and bit 2
    (bit 3) set for the outer level. Pilots stay QPSK at the outer corner. With diff the data quadrants are
    precoded (see precode), and bits_x and bits_y hold the data bits the decoder gives back, except at
    pilots, which hold the pilot's own bits.
    """
    rng = np.random.default_rng(seed)
    n = nbeats * LANES
    bits_x = rng.integers(0, 2, (n, 2))
    bits_y = rng.integers(0, 2, (n, 2))
    pilot = np.zeros(n, dtype=bool)
    marks = np.zeros(n, dtype=bool)

    starts = []
    runs = sorted(runs, key=lambda r: r.start)
    for i, run in enumerate(runs):
        end = runs[i + 1].start if i + 1 < len(runs) else n
        s = run.start
        while s < end:
            starts.append((s, min(end, s + run.period) if run.period else end, run))
            if not run.period:
                break
            s += run.period
    for s, e, run in starts:
        marks[s] = True
        table = pilot_table(run.pilot_seed)
        for j, pos in enumerate(range(s, e, run.spacing)):
            entry = table[j % PILOT_DEPTH]
            pilot[pos] = True
            bits_x[pos] = VALUE_BITS[entry & 3]
            bits_y[pos] = VALUE_BITS[(entry >> 2) & 3]
    for s in extra_marks:
        marks[s] = True

    qam = np.zeros(n, dtype=bool)
    for s, kind in sorted(mods):
        qam[s:] = kind.lower() == "16qam"
    if qam.any():
        # Outer-level bits from their own generator, so that QPSK channels keep their draws
        extra = np.random.default_rng([seed, 16]).integers(0, 2, (2, n, 2))
        extra[:, ~qam] = 0
        extra[:, pilot & qam] = 1
        bits_x = np.concatenate([bits_x, extra[0]], axis=1)
        bits_y = np.concatenate([bits_y, extra[1]], axis=1)
    sent_x = precode(bits_x[:, :2], pilot) if diff else bits_x[:, :2]
    sent_y = precode(bits_y[:, :2], pilot) if diff else bits_y[:, :2]

    if phase is None:
        steps = rng.normal(0.0, math.sqrt(2 * math.pi * linewidth_t), n) if linewidth_t > 0 else np.zeros(n)
        phase = phase0 + 2 * math.pi * freq * np.arange(n) + np.cumsum(steps)
    phase = np.asarray(phase, dtype=float).copy()
    common = phase.copy()
    for s, quarters in slips:
        common[s:] += quarters * math.pi / 2
    phase_x = common.copy()
    phase_y = common.copy()
    for s, pol, quarters in pol_rotations:
        (phase_x if pol == "x" else phase_y)[s:] += quarters * math.pi / 2

    scale = amplitude * math.sqrt(2.0)

    def constellation(sent, bits):
        sym = symbols_from_bits(sent)
        if qam.any():
            sym = sym.real * np.where(bits[:, 2] == 1, 1.0, 1.0 / 3.0) + \
                1j * sym.imag * np.where(bits[:, 3] == 1, 1.0, 1.0 / 3.0)
            sym = np.where(qam, sym, symbols_from_bits(sent))
        return sym

    tx_x = constellation(sent_x, bits_x) * np.exp(1j * phase_x) * scale
    tx_y = constellation(sent_y, bits_y) * np.exp(1j * phase_y) * scale
    if q_db is not None:
        sigma = amplitude / q_linear(q_db) / (3.0 if qam.any() else 1.0)
        gate = np.ones(n)
        for first, end in quiet:
            gate[first * LANES:end * LANES] = 0.0
        tx_x = tx_x + gate * sigma * (rng.normal(size=n) + 1j * rng.normal(size=n))
        tx_y = tx_y + gate * sigma * (rng.normal(size=n) + 1j * rng.normal(size=n))
    for first, end in zero:
        tx_x[first * LANES:end * LANES] = 0
        tx_y[first * LANES:end * LANES] = 0

    def quantize(v):
        q = np.stack([np.rint(v.real), np.rint(v.imag)], axis=-1)
        return np.clip(q, -128, 127).astype(np.int64).reshape(nbeats, LANES, 2)

    fs = []
    for m in range(nbeats):
        mask = 0
        for lane in np.flatnonzero(marks[m * LANES:(m + 1) * LANES]):
            mask |= 1 << int(lane)
        fs.append(mask)
    return Channel(nbeats, bits_x, bits_y, quantize(tx_x), quantize(tx_y), fs, pilot, common,
                   tx_x.reshape(nbeats, LANES), tx_y.reshape(nbeats, LANES), qam, diff)


def gap_pattern(nbeats, pattern=(0,), seed=None, random_range=None):
    """Idle counts per beat: a repeated pattern, or uniform in random_range with a seed."""
    if random_range is not None:
        lo, hi = random_range
        return [int(v) for v in np.random.default_rng(seed).integers(lo, hi + 1, nbeats)]
    return [int(pattern[i % len(pattern)]) for i in range(nbeats)]


def serial_wiener(u, beta, lag):
    """Serial direct-form finite-lag Wiener filter of eq. (13), scaled by 1/g so it matches S.

    u is a complex sequence, lag a scalar or one lag per symbol. Symbols whose window runs past the end
    of u use the samples available.
    """
    u = np.asarray(u, dtype=complex)
    n = len(u)
    lag = np.broadcast_to(np.asarray(lag, dtype=np.int64), (n,))
    w = np.zeros(n, dtype=complex)
    acc = 0j
    for i in range(n):
        acc = beta * acc + (1 - beta) * u[i]
        w[i] = acc
    gain = (1 - beta) / (1 + beta)
    index = np.arange(n)
    total = beta ** lag * w[np.minimum(index + lag, n - 1)]
    for k in range(int(lag.max(initial=0))):
        use = (k < lag) & (index + k < n)
        total[use] += (1 - beta) * beta ** k * w[index[use] + k]
    return total / gain
