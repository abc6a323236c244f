"""Bit-true arithmetic of the dispersion compensator, vectorized over leading axes."""
import math

import numpy as np

BUILDS = {
    "full": dict(samples=96, points=128, history=32),
    "layout": dict(samples=24, points=32, history=8),
}

TWIDDLE_FRAC = 10
COEF_FRAC = 10
COEF_LIMIT = 1 << COEF_FRAC
OUTPUT_SHIFT = 3
PHASE_BITS = 32
PHASE_MASK = (1 << PHASE_BITS) - 1
TABLE_AMPLITUDE = 2047
TABLE_QUARTER = 256
TAPER = (219, 128, 37)
WINDOW_ONE = 256

# Twiddle shift of each radix-4 step
SHIFTS = {
    (128, False): (8, 11, 11),
    (128, True): (12, 12, 10),
    (32, False): (8, 12),
    (32, True): (12, 10),
}

# Signed widths: input, then each step's butterfly and twiddle output, then the radix-2 output
WIDTHS = {
    (128, False): (8, 11, 13, 15, 14, 16, 15, 16),
    (128, True): (17, 18, 16, 17, 15, 16, 16, 16),
    (32, False): (8, 11, 13, 15, 13, 14),
    (32, True): (15, 16, 14, 15, 15, 15),
}


def build_of_points(points):
    for name, build in BUILDS.items():
        if build["points"] == points:
            return name
    raise ValueError(f"no build has {points} points")


def round_shift(value, shift):
    """floor((v + 2^(s-1)) / 2^s), the design's only rounding."""
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def check_width(re, im, width, what):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    for part in (re, im):
        if part.size and (part.min() < low or part.max() > high):
            raise ValueError(f"{what}: value {int(part.min())}..{int(part.max())} outside {width} bits")


def _twiddles(length, inverse):
    sigma = 1 if inverse else -1
    quarter = length // 4
    exponent = np.outer(np.arange(4), np.arange(quarter))
    angle = 2.0 * np.pi * exponent / length
    w_re = np.round(1024.0 * np.cos(angle)).astype(np.int64)
    w_im = sigma * np.round(1024.0 * np.sin(angle)).astype(np.int64)
    return w_re, w_im


def _bin_order(points):
    """Position in the transform's output of each bin k, natural order in, digit order out."""
    steps = len(SHIFTS[(points, False)])
    position = np.zeros(points, dtype=np.int64)
    for k in range(points):
        rest = k
        group = 0
        for _ in range(steps):
            group = group * 4 + rest % 4
            rest //= 4
        position[k] = group * 2 + rest
    return position


_ORDER = {points: _bin_order(points) for points in (32, 128)}
_TWIDDLES = {}


def fft(re, im, points, inverse):
    """Radix-4 decimation in frequency with a last radix-2 layer, natural bin order in and out."""
    key = (points, bool(inverse))
    if key not in SHIFTS:
        raise ValueError(f"no schedule for {points} points")
    shifts, widths = SHIFTS[key], WIDTHS[key]
    sigma = 1 if inverse else -1
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    if re.shape[-1] != points or im.shape != re.shape:
        raise ValueError("transform input must have the points along the last axis")
    lead = re.shape[:-1]
    direction = "inverse" if inverse else "forward"
    check_width(re, im, widths[0], f"{direction} input")

    groups, length = 1, points
    re = re.reshape(lead + (1, points))
    im = im.reshape(lead + (1, points))
    for step, shift in enumerate(shifts):
        quarter = length // 4
        re4 = re.reshape(lead + (groups, 4, quarter))
        im4 = im.reshape(lead + (groups, 4, quarter))
        a_re, b_re, c_re, d_re = (re4[..., i, :] for i in range(4))
        a_im, b_im, c_im, d_im = (im4[..., i, :] for i in range(4))

        # two butterfly layers
        t0_re, t0_im = a_re + c_re, a_im + c_im
        t1_re, t1_im = a_re - c_re, a_im - c_im
        t2_re, t2_im = b_re + d_re, b_im + d_im
        t3_re, t3_im = b_re - d_re, b_im - d_im
        y_re = np.stack([t0_re + t2_re, t1_re - sigma * t3_im, t0_re - t2_re, t1_re + sigma * t3_im], axis=-2)
        y_im = np.stack([t0_im + t2_im, t1_im + sigma * t3_re, t0_im - t2_im, t1_im - sigma * t3_re], axis=-2)
        check_width(y_re, y_im, widths[2 * step + 1], f"{direction} step {step} butterflies")

        # twiddle layer
        if (length, inverse) not in _TWIDDLES:
            _TWIDDLES[(length, inverse)] = _twiddles(length, inverse)
        w_re, w_im = _TWIDDLES[(length, inverse)]
        u_re = round_shift(y_re * w_re - y_im * w_im, shift)
        u_im = round_shift(y_re * w_im + y_im * w_re, shift)
        check_width(u_re, u_im, widths[2 * step + 2], f"{direction} step {step} twiddles")

        groups, length = groups * 4, quarter
        re = u_re.reshape(lead + (groups, length))
        im = u_im.reshape(lead + (groups, length))

    # radix-2 layer
    out_re = np.stack([re[..., 0] + re[..., 1], re[..., 0] - re[..., 1]], axis=-1)
    out_im = np.stack([im[..., 0] + im[..., 1], im[..., 0] - im[..., 1]], axis=-1)
    check_width(out_re, out_im, widths[-1], f"{direction} radix-2 layer")
    order = _ORDER[points]
    out_re = out_re.reshape(lead + (points,))[..., order]
    out_im = out_im.reshape(lead + (points,))[..., order]
    return out_re, out_im


def multiply(spec_re, spec_im, coef_re, coef_im):
    spec_re = np.asarray(spec_re, dtype=np.int64)
    spec_im = np.asarray(spec_im, dtype=np.int64)
    coef_re = np.asarray(coef_re, dtype=np.int64)
    coef_im = np.asarray(coef_im, dtype=np.int64)
    re = round_shift(spec_re * coef_re - spec_im * coef_im, COEF_FRAC)
    im = round_shift(spec_re * coef_im + spec_im * coef_re, COEF_FRAC)
    return re, im


def output(time_re, time_im):
    re = round_shift(np.asarray(time_re, dtype=np.int64), OUTPUT_SHIFT)
    im = round_shift(np.asarray(time_im, dtype=np.int64), OUTPUT_SHIFT)
    saturated = ((re < -128) | (re > 127)).sum(axis=-1) + ((im < -128) | (im > 127)).sum(axis=-1)
    return np.clip(re, -128, 127), np.clip(im, -128, 127), saturated


def filter_block(block_re, block_im, coef_re, coef_im, points, history):
    spec_re, spec_im = fft(block_re, block_im, points, False)
    prod_re, prod_im = multiply(spec_re, spec_im, coef_re, coef_im)
    time_re, time_im = fft(prod_re, prod_im, points, True)
    return output(time_re[..., history:], time_im[..., history:])


# Chirp generator

def signed32(value):
    value = int(value) & PHASE_MASK
    return value - (1 << PHASE_BITS) if value >> (PHASE_BITS - 1) else value


def cos_table():
    """The repository's quarter-wave table, round(2047 cos(2 pi i / 1024)) for i = 0 to 256."""
    return np.array([math.floor(TABLE_AMPLITUDE * math.cos(2.0 * math.pi * i / (4 * TABLE_QUARTER)) + 0.5)
                     for i in range(TABLE_QUARTER + 1)], dtype=np.int64)


def cos_sin(index):
    """Full-wave cosine and sine of the 10-bit index from the quarter-wave table."""
    table = cos_table()
    index = np.asarray(index, dtype=np.int64) % (4 * TABLE_QUARTER)

    def cosine(i):
        i = i % 1024
        return np.where(i <= 256, table[np.minimum(i, 256)],
               np.where(i <= 512, -table[np.clip(512 - i, 0, 256)],
               np.where(i <= 768, -table[np.clip(i - 512, 0, 256)], table[np.clip(1024 - i, 0, 256)])))

    return cosine(index), cosine(index - 256)


def generator_phases(chirp, points, history):
    """The phase of f = -N/2 to N/2 - 1 by the design's wrapping recursion, as unsigned 32-bit words."""
    a = signed32(chirp)
    b = signed32(-history * (1 << PHASE_BITS) // (2 * points))
    phase = (a * points * points // 4) & PHASE_MASK
    step = (a * (1 - points) + b) & PHASE_MASK
    phases = np.zeros(points, dtype=np.int64)
    for n in range(points):
        phases[n] = phase
        phase = (phase + step) & PHASE_MASK
        step = (step + 2 * a) & PHASE_MASK
    return phases


def window_weights(edge, points):
    """Weight of f = -N/2 to N/2 - 1 in 1/256."""
    edge = min(int(edge) & 0xFF, points // 2)
    magnitude = np.abs(np.arange(-points // 2, points // 2))
    weight = np.zeros(points, dtype=np.int64)
    weight[magnitude <= edge] = WINDOW_ONE
    for offset, value in enumerate(TAPER, start=1):
        weight[magnitude == edge + offset] = value
    return weight


def round_away(value, shift):
    """Divide by 2^shift, halves rounded away from zero."""
    half = 1 << (shift - 1)
    magnitude = (np.abs(value) + half) >> shift
    return np.where(value < 0, -magnitude, magnitude)


def generate(chirp, edge, points, history):
    phases = generator_phases(chirp, points, history)
    index = ((phases + (1 << 21)) >> 22) % 1024
    cosine, sine = cos_sin(index)
    weight = window_weights(edge, points)
    frequency = np.arange(-points // 2, points // 2)
    coef_re = np.zeros(points, dtype=np.int64)
    coef_im = np.zeros(points, dtype=np.int64)
    coef_re[frequency % points] = round_away(weight * cosine, 9)
    coef_im[frequency % points] = round_away(weight * sine, 9)
    return coef_re, coef_im


def delay_bank(points):
    eighth = np.arange(points) % 8
    diagonal = 724
    re = np.array([1024, diagonal, 0, -diagonal, -1024, -diagonal, 0, diagonal], dtype=np.int64)
    im = np.array([0, -diagonal, -1024, -diagonal, 0, diagonal, 1024, diagonal], dtype=np.int64)
    return re[eighth], im[eighth]


# Float64 forms

def bin_frequency(points):
    k = np.arange(points)
    return np.where(k < points // 2, k, k - points)


def coef_float(a, edge, points, history):
    """The chirp and window without quantization, unity 1.0, indexed by bin."""
    f = bin_frequency(points).astype(float)
    b = -history / (2.0 * points)
    edge = min(int(edge) & 0xFF, points // 2)
    weight = np.zeros(points)
    weight[np.abs(f) <= edge] = 1.0
    for offset, value in enumerate(TAPER, start=1):
        weight[np.abs(f) == edge + offset] = value / WINDOW_ONE
    return weight * np.exp(2j * np.pi * (a * f * f + b * f))


def filter_block_float(block, coef, points, history):
    """Overlap-save of blocks of N complex samples along the last axis, coef with unity 1.0."""
    spectrum = np.fft.fft(np.asarray(block, dtype=complex), axis=-1)
    return np.fft.ifft(spectrum * coef, axis=-1)[..., history:]
