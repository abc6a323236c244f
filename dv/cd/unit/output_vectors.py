#!/usr/bin/env python3
"""Writes inverse transform outputs, expected beats and saturation counts for tb_cpr_cd_output."""
import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import cd_arith  # noqa: E402

SAMPLE_WIDTH = 8

# Slot kinds, as the testbench reads them
BUBBLE = 0
BEAT = 1
RESET = 2


def time_width(points):
    return cd_arith.WIDTHS[(points, True)][-1]


def pack_complex(re, im, width):
    """Packs {re, im} elements of 2 width bits, element 0 in the least significant position."""
    mask = (1 << width) - 1
    word = 0
    for index, (real, imag) in enumerate(zip(re, im)):
        word |= (((int(real) & mask) << width) | (int(imag) & mask)) << (2 * width * index)
    return word


def hex_of(word, bits):
    return format(word, "0{}x".format((bits + 3) // 4))


def edge_values(width):
    """Values around the rounding and saturation edges: -128.5, 127.5, halves and the word's ends."""
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    values = [-1030, -1029, -1028, -1027, -1024, -1021, -1020, 1016, 1018, 1019, 1020, 1021, 1023, 1024, 1027,
              1028, -13, -12, -11, -5, -4, -3, -1, 0, 1, 3, 4, 5, 11, 12, 13, low, low + 1, low + 4, high, high - 3,
              high - 4, -2048, 2047]
    return np.array([v for v in values if low <= v <= high], dtype=np.int64)


def draw_component(rng, kind, samples, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    if kind == "edge":
        return rng.choice(edge_values(width), samples)
    if kind == "near":
        return rng.integers(-1100, 1100, samples)
    if kind == "full":
        return rng.integers(low, high + 1, samples)
    if kind == "normal":
        return np.clip(np.round(rng.normal(0.0, 300.0, samples)), low, high).astype(np.int64)
    if kind == "saturated":
        return np.where(rng.random(samples) < 0.5, rng.integers(low, -1028, samples),
                        rng.integers(1020, high + 1, samples))
    if kind == "clean":
        return rng.integers(-1028, 1020, samples)
    return np.zeros(samples, dtype=np.int64)


KINDS = ["edge", "edge", "near", "full", "normal", "normal", "saturated", "clean", "zero"]


def slot_plan(rng, count):
    plan = []
    while len(plan) < count:
        roll = rng.random()
        if roll < 0.03 and plan:
            plan.append(RESET)
        elif roll < 0.25:
            plan.append(BUBBLE)
        else:
            plan.append(BEAT)
    return plan


def write_build(build, folder, rng, slots):
    points = cd_arith.BUILDS[build]["points"]
    samples = cd_arith.BUILDS[build]["samples"]
    width = time_width(points)
    time_bits = 2 * width * samples
    beat_bits = 2 * 2 * SAMPLE_WIDTH * samples

    lines = []
    for kind in slot_plan(rng, slots):
        if kind == RESET:
            lines.append(" ".join(["2", hex_of(0, time_bits), hex_of(0, time_bits), hex_of(0, beat_bits), "0"]))
            continue
        # One kind for the whole slot now and then, so that counts reach 0 and 4M
        whole = rng.choice(KINDS) if rng.random() < 0.3 else None
        times = []
        rounded = []
        total = 0
        for _ in ("x", "y"):
            re = draw_component(rng, whole or rng.choice(KINDS), samples, width)
            im = draw_component(rng, whole or rng.choice(KINDS), samples, width)
            re8, im8, saturated = cd_arith.output(re, im)
            times.append(pack_complex(re, im, width))
            rounded.append((re8, im8))
            total += int(saturated)
        # beat_t is {y, x}, so y takes the upper half
        beat = (pack_complex(*rounded[1], SAMPLE_WIDTH) << (beat_bits // 2)) | pack_complex(*rounded[0],
                                                                                             SAMPLE_WIDTH)
        lines.append(" ".join([str(kind), hex_of(times[0], time_bits), hex_of(times[1], time_bits),
                               hex_of(beat, beat_bits), str(total)]))

    with open(folder / f"{build}_slots.hex", "w") as out:
        out.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="folder for the vector files")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--slots-full", type=int, default=1500)
    parser.add_argument("--slots-layout", type=int, default=3000)
    args = parser.parse_args()

    folder = pathlib.Path(args.out)
    folder.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    write_build("full", folder, rng, args.slots_full)
    write_build("layout", folder, rng, args.slots_layout)


if __name__ == "__main__":
    main()
