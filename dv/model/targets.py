#!/usr/bin/env python3
"""Writes the slip-recovery and single-polarization target cases, whose injection lists are built here."""
import argparse
import math
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import make_cases as mc  # noqa: E402

LANES = 48
Q_DB = 9
GAPS = [0] * 13 + [1]

# Common slips cycle through these amounts, in quarter turns
SLIP_QUARTERS = (1, 3, 2)

# Single-polarization offsets injected mid-stream, in this order
MID_ROTATIONS = (("x", 1), ("y", 2), ("x", 3), ("y", 1), ("x", 2), ("y", 3))
MID_FIRST_BEAT = 20
MID_EVERY_BEATS = 24


def slip_case(name, seed, spacing, lag, count):
    """Common slips every five pilot intervals. The offset step of 11 symbols is odd, so the slips land on
    every position relative to the pilots."""
    first = 8 * LANES
    every = 5 * spacing
    slips = [[first + i * every + (11 * i) % spacing, SLIP_QUARTERS[i % len(SLIP_QUARTERS)]]
             for i in range(count)]
    beats = math.ceil((first + count * every + 4 * spacing) / LANES)
    return {
        "name": name,
        "seed": seed,
        "cfg": {"sink": "always", "watchdog": 20000},
        "channel": {
            "beats": beats, "q_db": Q_DB, "linewidth_t": 4e-4, "phase0": 0.4, "delta": 12000,
            "frames": [{"start": [0, 5], "period": 0, "spacing": spacing, "pilot_seed": 8}],
            "slips": slips,
        },
        "script": [
            {"op": "program", "beta": {}, "lag": lag, "u_shift": 8, "delta": "channel", "spacing": spacing,
             "pilot_seed": 8},
            {"op": "beats", "count": "rest", "gaps": GAPS},
        ],
    }


def polarization_case(name, seed, rotations, beats):
    """The carrier starts within an eighth of a turn of zero, so the engine's first quadrant is the right one
    and only the injected rotations are left for the pilots to find."""
    return {
        "name": name,
        "seed": seed,
        "cfg": {"sink": "always"},
        "channel": {
            "beats": beats, "q_db": Q_DB, "linewidth_t": 1e-4, "phase0": 0.3, "delta": 0,
            "frames": [{"start": [0, 5], "period": 0, "spacing": 32, "pilot_seed": 9}],
            "pol_rotations": rotations,
        },
        "script": [
            {"op": "program", "beta": {}, "lag": 16, "u_shift": 8, "delta": "channel", "spacing": 32,
             "pilot_seed": 9},
            {"op": "beats", "count": "rest", "gaps": GAPS},
        ],
    }


def definitions():
    defs = [
        slip_case("target_slips_p32", 401, 32, 16, 200),
        slip_case("target_slips_p64", 402, 64, 8, 100),
    ]
    seed = 410
    for pol in ("x", "y"):
        for quarters in (1, 2, 3):
            seed += 1
            defs.append(polarization_case(f"target_pol_start_{pol}{quarters}", seed, [[0, pol, quarters]], 40))
    mid = [[(MID_FIRST_BEAT + i * MID_EVERY_BEATS) * LANES + 7 * i, pol, quarters]
           for i, (pol, quarters) in enumerate(MID_ROTATIONS)]
    beats = MID_FIRST_BEAT + len(MID_ROTATIONS) * MID_EVERY_BEATS
    defs.append(polarization_case("target_pol_mid", 420, mid, beats))
    return defs


def find(name):
    for definition in definitions():
        if definition["name"] == name:
            return definition
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", nargs="*", help="case names, all when empty")
    parser.add_argument("-o", "--out", default=str(mc.DEFAULT_OUT))
    args = parser.parse_args()
    defs = [d for d in definitions() if not args.cases or d["name"] in args.cases]
    if args.cases and len(defs) != len(args.cases):
        found = {d["name"] for d in defs}
        sys.exit(f"unknown case: {', '.join(c for c in args.cases if c not in found)}")
    for definition in defs:
        folder, out = mc.write_case(definition, args.out)
        print(f"{definition['name']}: {out['n']} beats -> {folder}")


if __name__ == "__main__":
    main()
