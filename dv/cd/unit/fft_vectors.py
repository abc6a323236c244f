#!/usr/bin/env python3
"""Writes transform inputs and expected outputs of the four cpr_cd_fft configurations for tb_cpr_cd_fft."""
import argparse
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import cd_arith  # noqa: E402

# Name, points, kept outputs, inverse
CONFIGS = (
    ("fft128_forward", 128, 128, False),
    ("fft128_inverse", 128, 96, True),
    ("fft32_forward", 32, 32, False),
    ("fft32_inverse", 32, 24, True),
)

SAMPLE_MIN = -128
SAMPLE_MAX = 127
EXTREMES = (SAMPLE_MIN, SAMPLE_MAX, -SAMPLE_MAX, 0, -1, 1)

FORWARD_KINDS = ("random", "random", "random", "gauss", "small", "extreme", "aligned", "tone", "impulse",
                 "constant", "zero")
INVERSE_KINDS = ("chain", "chain", "chain", "delay", "adversarial", "adversarial", "single", "single")


def pack_complex(re, im, width):
    """Packs elements as {re, im} fields of 2 width bits, element 0 in the least significant position."""
    mask = (1 << width) - 1
    word = 0
    for index, (part_re, part_im) in enumerate(zip(re, im)):
        element = ((int(part_re) & mask) << width) | (int(part_im) & mask)
        word |= element << (index * 2 * width)
    return "%0*x" % ((2 * width * len(re) + 3) // 4, word)


def sign_pattern(values):
    """Full scale with the sign of each value, the input that drives one output to its maximum."""
    return np.where(values >= 0, SAMPLE_MAX, SAMPLE_MIN)


def forward_block(rng, kind, points):
    n = np.arange(points)
    if kind == "random":
        return rng.integers(SAMPLE_MIN, SAMPLE_MAX + 1, (2, points))
    if kind == "gauss":
        rms = rng.choice([16, 32, 64])
        return np.clip(np.round(rng.normal(0, rms, (2, points))), SAMPLE_MIN, SAMPLE_MAX).astype(np.int64)
    if kind == "small":
        return rng.integers(-8, 9, (2, points))
    if kind == "extreme":
        return rng.choice(EXTREMES[:3], (2, points))
    if kind == "aligned":
        # Signs matched to bin k of the forward transform, exp(-j 2 pi n k / N), for the largest |X(k)|
        angle = 2 * math.pi * n * rng.integers(points) / points
        flip = rng.choice([1, -1], 2)
        return np.stack([sign_pattern(flip[0] * np.cos(angle)), sign_pattern(flip[1] * np.sin(angle))])
    if kind == "tone":
        angle = 2 * math.pi * n * rng.integers(points) / points + rng.uniform(0, 2 * math.pi)
        return np.stack([np.round(SAMPLE_MAX * np.cos(angle)), np.round(SAMPLE_MAX * np.sin(angle))]).astype(
            np.int64)
    if kind == "impulse":
        block = np.zeros((2, points), dtype=np.int64)
        block[:, rng.integers(points)] = rng.choice(EXTREMES[:3], 2)
        return block
    if kind == "constant":
        return np.repeat(rng.choice(EXTREMES, (2, 1)), points, axis=1)
    return np.zeros((2, points), dtype=np.int64)


def inverse_block(rng, kind, points, width):
    if kind == "single":
        # One bin at the extremes of the input word, which no sum can push past the layer widths
        block = np.zeros((2, points), dtype=np.int64)
        top = 1 << (width - 1)
        block[:, rng.integers(points)] = rng.choice([-top, top - 1, -top + 1], 2)
        return block
    source = forward_block(rng, rng.choice(FORWARD_KINDS), points)
    spec_re, spec_im = cd_arith.fft(source[0], source[1], points, False)
    if kind == "delay":
        coef_re, coef_im = cd_arith.delay_bank(points)
    elif kind == "adversarial":
        # Corner coefficients of the bank range whose phases line the products up on one output sample
        target = rng.integers(points)
        k = np.arange(points)
        aim = np.conj(spec_re + 1j * spec_im) * np.exp(-2j * math.pi * k * target / points)
        coef_re = np.where(aim.real >= 0, cd_arith.COEF_LIMIT, -cd_arith.COEF_LIMIT)
        coef_im = np.where(aim.imag >= 0, cd_arith.COEF_LIMIT, -cd_arith.COEF_LIMIT)
    else:
        coef_re = rng.integers(-cd_arith.COEF_LIMIT, cd_arith.COEF_LIMIT + 1, points)
        coef_im = rng.integers(-cd_arith.COEF_LIMIT, cd_arith.COEF_LIMIT + 1, points)
    product_re, product_im = cd_arith.multiply(spec_re, spec_im, coef_re, coef_im)
    return np.stack([product_re, product_im])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="folder for the NAME_stimulus.hex and NAME_expected.hex files")
    parser.add_argument("--count", type=int, default=0, help="vectors per configuration, 0 picks one by size")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    for name, points, kept, inverse in CONFIGS:
        widths = cd_arith.WIDTHS[(points, inverse)]
        in_width, out_width = widths[0], widths[-1]
        count = args.count or (240 if points == 128 else 400)
        kinds = INVERSE_KINDS if inverse else FORWARD_KINDS
        stimulus_lines = []
        expected_lines = []
        for index in range(count):
            # The first vectors go through each kind once
            kind = kinds[index] if index < len(kinds) else rng.choice(kinds)
            if inverse:
                block = inverse_block(rng, kind, points, in_width)
            else:
                block = forward_block(rng, kind, points)
            result_re, result_im = cd_arith.fft(block[0], block[1], points, inverse)
            stimulus_lines.append(pack_complex(block[0], block[1], in_width))
            expected_lines.append(pack_complex(result_re[points - kept:], result_im[points - kept:], out_width))
        (out / f"{name}_stimulus.hex").write_text("\n".join(stimulus_lines) + "\n")
        (out / f"{name}_expected.hex").write_text("\n".join(expected_lines) + "\n")


if __name__ == "__main__":
    main()
