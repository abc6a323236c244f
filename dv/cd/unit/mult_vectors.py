#!/usr/bin/env python3
"""Writes coefficient banks, slot sequences and expected products for tb_cpr_cd_mult."""
import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import cd_arith  # noqa: E402

COEF_WIDTH = 12
COEF_LIMIT = 1024
CHIRP_5000_FULL = 5378022  # 5,000 ps/nm at 1550 nm, 32 GS/s and N = 128

# Slot kinds, as the testbench reads them
BUBBLE = 0
BEAT = 1
RESET = 2


def spec_width(points):
    return cd_arith.WIDTHS[(points, False)][-1]


def product_width(points):
    return cd_arith.WIDTHS[(points, True)][0]


def pack_complex(re, im, width):
    """Packs {re, im} elements of 2 width bits, element 0 in the least significant position."""
    mask = (1 << width) - 1
    word = 0
    for index, (real, imag) in enumerate(zip(re, im)):
        word |= (((int(real) & mask) << width) | (int(imag) & mask)) << (2 * width * index)
    return word


def hex_of(word, bits):
    return format(word, "0{}x".format((bits + 3) // 4))


# Coefficient banks

def banks_for(build, rng):
    points = cd_arith.BUILDS[build]["points"]
    history = cd_arith.BUILDS[build]["history"]
    chirp = CHIRP_5000_FULL * (128 // points) ** 2
    edge = 36 if points == 128 else 9
    banks = [cd_arith.delay_bank(points)]
    banks.append(cd_arith.generate(chirp, edge, points, history))
    banks.append(cd_arith.generate(-chirp, edge + 3, points, history))
    corners = rng.choice([-COEF_LIMIT, COEF_LIMIT], size=(2, points))
    banks.append((corners[0], corners[1]))
    banks.append((rng.integers(-COEF_LIMIT, COEF_LIMIT + 1, points),
                  rng.integers(-COEF_LIMIT, COEF_LIMIT + 1, points)))
    banks.append((np.zeros(points, dtype=np.int64), np.zeros(points, dtype=np.int64)))
    banks.append((np.full(points, -COEF_LIMIT), np.full(points, COEF_LIMIT)))
    banks.append((rng.choice([-COEF_LIMIT, -1, 0, 1, COEF_LIMIT], points),
                  rng.choice([-COEF_LIMIT, -1, 0, 1, COEF_LIMIT], points)))
    for re, im in banks:
        assert np.all(np.abs(re) <= COEF_LIMIT) and np.all(np.abs(im) <= COEF_LIMIT)
    return [(np.asarray(re, dtype=np.int64), np.asarray(im, dtype=np.int64)) for re, im in banks]


# Spectra, each one the forward transform of some 8-bit block or a value within its bound

def draw_spectrum(rng, kind, points):
    if kind in ("block", "small", "tone", "full_scale"):
        if kind == "block":
            re = rng.integers(-128, 128, points)
            im = rng.integers(-128, 128, points)
        elif kind == "small":
            re = rng.integers(-6, 7, points)
            im = rng.integers(-6, 7, points)
        elif kind == "tone":
            # The largest bin the input can make, at a random bin and phase
            k = rng.integers(points)
            phase = 2.0 * np.pi * (k * np.arange(points) / points + rng.random())
            re = np.where(np.cos(phase) < 0, -128, 127)
            im = np.where(np.sin(phase) < 0, -128, 127)
        else:
            re = np.full(points, rng.choice([-128, 127]))
            im = np.full(points, rng.choice([-128, 127]))
        return cd_arith.fft(re, im, points, False)
    if kind == "disk":
        # |X(k)| <= N 128 sqrt(2) for any 8-bit block
        radius = points * 128 * np.sqrt(2.0) * np.sqrt(rng.random(points))
        angle = 2.0 * np.pi * rng.random(points)
        return (np.trunc(radius * np.cos(angle)).astype(np.int64),
                np.trunc(radius * np.sin(angle)).astype(np.int64))
    if kind == "corner":
        corner = points * 128
        return (rng.choice([-corner, corner], points), rng.choice([-corner, corner], points))
    return np.zeros(points, dtype=np.int64), np.zeros(points, dtype=np.int64)


SPECTRUM_KINDS = ["block", "block", "block", "small", "tone", "full_scale", "disk", "disk", "corner", "zero"]


# Slot sequence

def slot_plan(rng, count):
    """(kind, apply) per slot, mixing random traffic with the directed patterns around a tag."""
    plan = []
    while len(plan) < count:
        pattern = rng.choice(["random", "random", "bubbles_around", "tagged_bubble", "back_to_back", "burst",
                              "reset", "idle_tag"], p=[0.3, 0.15, 0.12, 0.1, 0.1, 0.1, 0.05, 0.08])
        if pattern == "random":
            for _ in range(rng.integers(4, 20)):
                plan.append((BEAT if rng.random() < 0.75 else BUBBLE, rng.random() < 0.04))
        elif pattern == "bubbles_around":
            plan += [(BEAT, False), (BUBBLE, False), (BUBBLE, False), (BEAT, True), (BUBBLE, False),
                     (BEAT, False)]
        elif pattern == "tagged_bubble":
            plan += [(BEAT, False), (BUBBLE, True), (BEAT, False), (BEAT, False)]
        elif pattern == "back_to_back":
            run = rng.integers(2, 5)
            plan.append((BEAT, False))
            for _ in range(run):
                plan.append((BEAT if rng.random() < 0.7 else BUBBLE, True))
            plan.append((BEAT, False))
        elif pattern == "burst":
            plan += [(BEAT, False)] * int(rng.integers(3, 8))
            plan.append((BEAT, True))
            plan += [(BEAT, False)] * int(rng.integers(1, 4))
        elif pattern == "idle_tag":
            plan += [(BUBBLE, False)] * int(rng.integers(1, 4))
            plan.append((BUBBLE, True))
            plan += [(BUBBLE, False)] * int(rng.integers(0, 3))
            plan.append((BEAT, False))
        else:
            # Reset with a tag just ahead of it and one in the first slot after it
            plan += [(BEAT, False), (BEAT, True), (RESET, False), (BEAT, rng.random() < 0.5), (BEAT, False)]
    return plan[:count]


def write_build(build, folder, rng, slots):
    points = cd_arith.BUILDS[build]["points"]
    spec_bits = spec_width(points)
    prod_bits = product_width(points)
    banks = banks_for(build, rng)

    with open(folder / f"{build}_banks.hex", "w") as out:
        for re, im in banks:
            out.write(hex_of(pack_complex(re, im, COEF_WIDTH), 2 * COEF_WIDTH * points) + "\n")

    active = 0
    lines = []
    for kind, apply in slot_plan(rng, slots):
        if kind == RESET:
            active = 0
            lines.append(" ".join(["2 0 0 0", hex_of(0, 2 * spec_bits * points), hex_of(0, 2 * spec_bits * points),
                                   hex_of(0, 2 * prod_bits * points), hex_of(0, 2 * prod_bits * points)]))
            continue
        load_bank = 0
        if apply:
            load_bank = int(rng.choice([b for b in range(len(banks)) if b != active]))
            active = load_bank
        fields = [str(kind), str(int(apply)), str(load_bank), str(active)]
        products = []
        for _ in ("x", "y"):
            spec_re, spec_im = draw_spectrum(rng, rng.choice(SPECTRUM_KINDS), points)
            cd_arith.check_width(spec_re, spec_im, spec_bits, "spectrum")
            prod_re, prod_im = cd_arith.multiply(spec_re, spec_im, banks[active][0], banks[active][1])
            cd_arith.check_width(prod_re, prod_im, prod_bits, "product")
            fields.append(hex_of(pack_complex(spec_re, spec_im, spec_bits), 2 * spec_bits * points))
            products.append(hex_of(pack_complex(prod_re, prod_im, prod_bits), 2 * prod_bits * points))
        lines.append(" ".join(fields + products))

    with open(folder / f"{build}_slots.hex", "w") as out:
        out.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="folder for the vector files")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--slots-full", type=int, default=600)
    parser.add_argument("--slots-layout", type=int, default=1200)
    args = parser.parse_args()

    folder = pathlib.Path(args.out)
    folder.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    write_build("full", folder, rng, args.slots_full)
    write_build("layout", folder, rng, args.slots_layout)


if __name__ == "__main__":
    main()
