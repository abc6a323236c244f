#!/usr/bin/env python3
"""Writes the chirp generator's expected banks for tb_cpr_cd_coef, one file per build."""
import argparse
import pathlib
import random
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import cd_arith  # noqa: E402

# CHIRP for 5,000 ps/nm at 1550 nm and 32 GS/s with N = 128, and the same dispersion with N = 32
CHIRP_FULL = 5378022
CHIRP_LAYOUT = 16 * CHIRP_FULL
RANDOM_CHIRPS = 6
RANDOM_EDGES = 3


def chirps(rng):
    values = [0, 1, -1, CHIRP_FULL, -CHIRP_FULL, CHIRP_LAYOUT, -CHIRP_LAYOUT, 0x7FFF_FFFF, 0x8000_0000,
              0x4000_0000, 0xC000_0000]
    values += [rng.getrandbits(32) for _ in range(RANDOM_CHIRPS)]
    return [value & 0xFFFF_FFFF for value in values]


def edges(rng, points):
    half = points // 2
    values = [0, 1, 36, 39, half - 4, half - 3, half - 1, half, half + 1, 65, 130, 200, 255, points // 8 + 1]
    values += [rng.randrange(0, half + 4) for _ in range(RANDOM_EDGES)]
    return sorted(set(values))


def bank_lines(re, im):
    return [f"{k} {int(r)} {int(i)}\n" for k, (r, i) in enumerate(zip(re, im))]


def write_build(path, name, rng):
    build = cd_arith.BUILDS[name]
    points, history = build["points"], build["history"]
    cases = 0
    with open(path, "w") as f:
        f.write(f"# {name} build, N = {points}: the reset bank, then one bank per CHIRP and EDGE\n")
        f.write("reset\n")
        f.writelines(bank_lines(*cd_arith.delay_bank(points)))
        for chirp in chirps(rng):
            for edge in edges(rng, points):
                f.write(f"case {chirp:08x} {edge}\n")
                f.writelines(bank_lines(*cd_arith.generate(chirp, edge, points, history)))
                cases += 1
        f.write(f"end {cases}\n")
    return cases


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(args.seed)
    for name in ("full", "layout"):
        cases = write_build(args.out / f"coef_{name}.txt", name, rng)
        print(f"{name}: {cases} generator cases")


if __name__ == "__main__":
    main()
