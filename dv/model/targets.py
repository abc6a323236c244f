#!/usr/bin/env python3
"""Writes the target cases that are built in code."""
import argparse
import math
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import make_cases as mc  # noqa: E402

LANES = mc.cm.LANES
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


# Single-polarization offset groups, at both pilot spacings, each with its lag
OFFSET_GROUP = "target_offsets"
OFFSET_SPACINGS = ((32, 16), (64, 8))
OFFSET_START_BEATS = {32: 20, 64: 28}
OFFSET_MID_COUNT = 36
OFFSET_MID_FIRST_BEAT = 20
OFFSET_MID_EVERY_BEATS = {32: 8, 64: 12}  # at least nine pilot intervals between offsets


def offset_case(name, seed, spacing, lag, rotations, beats):
    """Like polarization_case, at either spacing and with its own pilot table."""
    return {
        "name": name,
        "seed": seed,
        "cfg": {"sink": "always"},
        "channel": {
            "beats": beats, "q_db": Q_DB, "linewidth_t": 1e-4, "phase0": -0.25, "delta": 0,
            "frames": [{"start": [0, 5], "period": 0, "spacing": spacing, "pilot_seed": 10}],
            "pol_rotations": rotations,
        },
        "script": [
            {"op": "program", "beta": {}, "lag": lag, "u_shift": 8, "delta": "channel", "spacing": spacing,
             "pilot_seed": 10},
            {"op": "beats", "count": "rest", "gaps": GAPS},
        ],
    }


def offset_definitions():
    """One case per offset from the first symbol, and one mid-stream case per spacing. Mid-stream offsets
    cycle through MID_ROTATIONS, and a step of 13 symbols, odd and prime to both spacings, moves them across
    every position relative to the pilots."""
    defs = []
    seed = 470
    for spacing, lag in OFFSET_SPACINGS:
        for pol in ("x", "y"):
            for quarters in (1, 2, 3):
                seed += 1
                defs.append(offset_case(f"{OFFSET_GROUP}_start_p{spacing}_{pol}{quarters}", seed, spacing, lag,
                                        [[0, pol, quarters]], OFFSET_START_BEATS[spacing]))
    for spacing, lag in OFFSET_SPACINGS:
        every = OFFSET_MID_EVERY_BEATS[spacing]
        mid = [[(OFFSET_MID_FIRST_BEAT + i * every) * LANES + (13 * i) % (2 * spacing), *MID_ROTATIONS[i % 6]]
               for i in range(OFFSET_MID_COUNT)]
        beats = OFFSET_MID_FIRST_BEAT + OFFSET_MID_COUNT * every
        seed += 1
        defs.append(offset_case(f"{OFFSET_GROUP}_mid_p{spacing}", seed, spacing, lag, mid, beats))
    return defs


# 16QAM accuracy. The channel Q is the one at which 16QAM with Gray mapping per axis has a bit error rate of
# 2e-2 without phase noise (see qam16_ber). beta comes from eq. (12) with the channel's linewidth and Q, which
# is the per-axis SNR of the inner ring, the noisier of the two rings the estimator uses.
QAM16_Q_DB = 5.72
QAM16_U_SHIFT = 2  # puts the joint term of outer-ring symbols at the scale of QPSK with U shift 8
QAM16_LINEWIDTHS = (("lw0", 0.0), ("lw4", 4e-4), ("lw8", 8e-4), ("lw12", 1.2e-3), ("lw16", 1.6e-3))
QAM16_BEATS = 4000

# Differential QPSK against coherent QPSK on the same noise
DIFF_Q_DB = 9
DIFF_BEATS = 8000

# Frequency loop acquisition
LOOP_Q_DB = 10
LOOP_LINEWIDTH = 1e-4
LOOP_BEATS_AFTER = 800  # beats judged after the acquisition bound


def qam16_bit_errors(q_db):
    """Error rates of a sign bit and of a level bit of 16QAM, Gray per axis, at the channel's Q and a known
    phase."""
    q = 10.0 ** (q_db / 20.0)

    def tail(v):
        return 0.5 * math.erfc(v / math.sqrt(2.0))

    sign = (tail(q) + tail(3 * q)) / 2
    level = tail(q) + (tail(3 * q) - tail(5 * q)) / 2
    return sign, level


def qam16_ber(q_db):
    sign, level = qam16_bit_errors(q_db)
    return (sign + level) / 2


def qam16_diff_ber(q_db):
    """The same with differential decoding, in which a sign error spoils two quadrant differences."""
    sign, level = qam16_bit_errors(q_db)
    return (2 * sign + level) / 2


def qam16_case(name, seed, linewidth, beats=QAM16_BEATS, diff=False):
    program = {"op": "program", "beta": {}, "lag": 16, "u_shift": QAM16_U_SHIFT, "delta": "channel",
               "spacing": 32, "pilot_seed": 5, "mod": "16qam"}
    if diff:
        program["diff"] = 1
    return {
        "name": name,
        "seed": seed,
        "cfg": {"sink": "always", "watchdog": 20000},
        "channel": {
            "beats": beats, "q_db": QAM16_Q_DB, "linewidth_t": linewidth, "phase0": -0.6, "delta": 21000,
            "mods": [[0, "16qam"]], "diff": diff,
            "frames": [{"start": [0, 5], "period": 0, "spacing": 32, "pilot_seed": 5}],
        },
        "script": [program, {"op": "beats", "count": "rest", "gaps": GAPS}],
    }


def diff_qpsk_case(name, diff):
    """Both cases draw the same bits and noise from one seed. Only the precoding differs."""
    return {
        "name": name,
        "seed": 430,
        "cfg": {"sink": "always", "watchdog": 20000},
        "channel": {
            "beats": DIFF_BEATS, "q_db": DIFF_Q_DB, "linewidth_t": 0.0, "phase0": 1.1, "delta": -27000,
            "diff": diff, "frames": [{"start": [0, 5], "period": 0, "spacing": 32, "pilot_seed": 6}],
        },
        "script": [
            {"op": "program", "beta": {}, "lag": 16, "u_shift": 8, "delta": "channel", "spacing": 32,
             "pilot_seed": 6, "diff": int(diff)},
            {"op": "beats", "count": "rest", "gaps": GAPS},
        ],
    }


def loop_bound(gain):
    """Beats within which the loop pulls in, about 40 / mu with mu = 2^-(5 + GAIN)."""
    return 40 * 2 ** (5 + gain)


def loop_case(name, seed, freq_rs8, gain=0, delta_rs8=0.0):
    return {
        "name": name,
        "seed": seed,
        "cfg": {"sink": "always", "watchdog": 20000},
        "channel": {
            "beats": loop_bound(gain) + LOOP_BEATS_AFTER, "q_db": LOOP_Q_DB, "linewidth_t": LOOP_LINEWIDTH,
            "phase0": 0.5, "freq_rs8": freq_rs8,
            "frames": [{"start": [0, 9], "period": 2048, "spacing": 32, "pilot_seed": 7}],
        },
        "script": [
            {"op": "program", "beta": {}, "lag": 8, "u_shift": 8, "delta_rs8": delta_rs8, "spacing": 32,
             "pilot_seed": 7, "loop": 1, "gain": gain},
            {"op": "beats", "count": "rest", "gaps": GAPS},
        ],
    }


LOOP_OFFSETS = (("p03", 0.3), ("m03", -0.3), ("p06", 0.6), ("m06", -0.6), ("p09", 0.9), ("m09", -0.9),
                ("p098", 0.98), ("m098", -0.98))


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
    defs.extend(offset_definitions())
    for i, (suffix, linewidth) in enumerate(QAM16_LINEWIDTHS):
        defs.append(qam16_case(f"target_qam16_accuracy_{suffix}", 440 + i, linewidth))
    defs.append(qam16_case("target_qam16_diff", 446, 1e-4, beats=3000, diff=True))
    defs.append(diff_qpsk_case("target_diff_qpsk_coherent", False))
    defs.append(diff_qpsk_case("target_diff_qpsk_ratio", True))
    for i, (suffix, freq_rs8) in enumerate(LOOP_OFFSETS):
        defs.append(loop_case(f"target_freq_acquire_{suffix}", 450 + i, freq_rs8))
    # Loaded near the far edge, so the loop walks across the wrap of the range
    defs.append(loop_case("target_freq_acquire_far_p06", 460, 0.6, delta_rs8=-0.98))
    defs.append(loop_case("target_freq_acquire_far_m06", 461, -0.6, delta_rs8=0.98))
    defs.append(loop_case("target_freq_acquire_gain2_m09", 462, -0.9, gain=2))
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
