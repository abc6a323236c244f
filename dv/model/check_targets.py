#!/usr/bin/env python3
"""Measures the targets on the beats the RTL delivered."""
import argparse
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import channel as ch  # noqa: E402
import cpr_model as cm  # noqa: E402
import make_cases as mc  # noqa: E402
import metrics as mt  # noqa: E402
import targets  # noqa: E402

LANES = cm.LANES

# Accuracy
Q_LIMIT_DB = 0.3
SKIP_BEATS = 4  # the first pilot settles the quadrant
MIN_ERRORS = 1000  # fewer errors than this give no meaningful Q

# A pilot interval counts as being in the right quadrant when at least this share of its symbols are
# rotated by zero against the transmitted ones. A whole interval in the wrong quadrant scores near 0, and
# noise at Q = 9 dB rotates about 1 symbol in 200.
RIGHT_SHARE = 0.75


class Delivered:
    """The beats of received.txt, each mapped to its index in the stimulus."""

    def __init__(self, folder):
        stim = (folder / "stim.txt").read_text().splitlines()
        self.expected = sum(1 for line in stim if line.startswith("B "))
        if any(line.startswith("X") for line in stim):
            raise ValueError("target cases have no reset")
        path = folder / "received.txt"
        if not path.exists():
            raise FileNotFoundError(f"{path} is missing, so the simulation did not run")
        lines = path.read_text().split()
        if len(lines) > self.expected:
            raise ValueError("received.txt holds more beats than the stimulus")
        beats = [cm.unpack_out_beat(line) for line in lines]
        self.n = len(beats)
        self.hard_x = np.array([b["hard_x"] for b in beats]).reshape(self.n, LANES)
        self.hard_y = np.array([b["hard_y"] for b in beats]).reshape(self.n, LANES)
        self.slip = np.array([b["slip"] for b in beats], dtype=bool)

    @property
    def complete(self):
        return self.n == self.expected


def load_definition(name):
    definition = targets.find(name)
    if definition is None:
        found = mc.load_definitions([name])
        if not found:
            raise ValueError(f"no definition for case {name}")
        definition = found[0]
    return definition


def qpsk_bits(bits):
    """Transmitted sign bits as (beats, LANES, 2), whatever other bit columns the channel keeps."""
    bits = np.asarray(bits)
    return bits.reshape(-1, LANES, bits.shape[-1])[..., :2]


def quadrant_of_bits(bits):
    """Quadrant number of (in-phase sign, quadrature sign) bit pairs, as the interface numbers them."""
    b0 = bits[..., 0].astype(np.int64)
    b1 = bits[..., 1].astype(np.int64)
    return (b1 << 1) | (b0 ^ b1)


def rotation(hard, bits):
    """Quarter turns by which each delivered symbol is rotated against the transmitted one."""
    return (quadrant_of_bits(mt.hard_bits(hard)) - quadrant_of_bits(bits.reshape(-1, 2))) & 3


def print_table(header, rows):
    widths = [max(len(str(r[i])) for r in [header] + rows) for i in range(len(header))]
    for row in [header] + rows:
        print("  " + "  ".join(str(v).rjust(w) for v, w in zip(row, widths)))


# Target 1: QPSK accuracy

def check_accuracy(folder, definition, delivered):
    spec = definition["channel"]
    program = definition["script"][0]
    q_db = spec["q_db"]
    linewidth = spec.get("linewidth_t", 0.0)
    beta = min(ch.beta_from(linewidth, q_db), 255.0 / 256.0)
    tx = np.load(folder / "tx.npz")
    bits_x = qpsk_bits(tx["bits_x"])
    bits_y = qpsk_bits(tx["bits_y"])
    pilot = tx["pilot"]

    # The float64 model runs the same stimulus with the unquantized pole of the same setting
    engine, bittrue, _, _ = cm.run_stim((folder / "stim.txt").read_text().splitlines())
    floating = cm.run_float(engine.records, beta=beta)

    # Every source is judged on the data symbols the RTL delivered
    index = np.arange(delivered.n)
    keep = mt.keep_mask(index, pilot, SKIP_BEATS, data_only=True)
    results = {}
    for source, hx, hy in (("rtl", delivered.hard_x, delivered.hard_y),
                           ("bit-true", bittrue["hard_x"][:delivered.n], bittrue["hard_y"][:delivered.n]),
                           ("float64", floating["hard_x"][:delivered.n], floating["hard_y"][:delivered.n])):
        result = mt.measure(hx, hy, bits_x[index], bits_y[index], keep)
        result["q"] = mt.q_from_ber(result["ber"]) if result["bits"] else math.nan
        results[source] = result

    print(f"QPSK accuracy: Q {q_db} dB, linewidth x T {linewidth:g}, beta {beta:.6f}, D {program['lag']}, "
          f"P {program['spacing']}, beats {delivered.n} of {delivered.expected}, first {SKIP_BEATS} left out")
    flags = {"rtl": int(np.sum(delivered.slip)), "bit-true": int(np.sum(bittrue["slip"][:delivered.n])),
             "float64": int(np.sum(floating["slip"][:delivered.n]))}
    rows = [[name, r["bits"], r["errors"], f"{r['ber']:.4e}", f"{r['q']:.3f}", r["bursts"], flags[name]]
            for name, r in results.items()]
    print_table(["source", "bits", "errors", "BER", "Q dB", "bursts>=11", "slip beats"], rows)
    difference = results["rtl"]["q"] - results["float64"]["q"]
    print(f"  Q rtl - Q float64: {difference:+.3f} dB (limit {Q_LIMIT_DB} dB)")
    print(f"  bursts of {mt.BURST_BITS} or more bit errors: rtl {results['rtl']['bursts']}, "
          f"bit-true {results['bit-true']['bursts']}")

    failures = []
    if not delivered.complete:
        failures.append("the RTL delivered only part of the stimulus")
    if results["float64"]["errors"] < MIN_ERRORS:
        failures.append(f"fewer than {MIN_ERRORS} errors in the float64 model")
    if not abs(difference) <= Q_LIMIT_DB:
        failures.append(f"Q differs by {difference:+.3f} dB")
    if results["rtl"]["bursts"] != results["bit-true"]["bursts"]:
        failures.append("burst counts differ")
    return failures


# Pilot intervals and their quadrant

class Intervals:
    """The symbols from one known pilot up to the next, and whether each polarization is in the right
    quadrant there. Quadrants change only at pilots, so one verdict holds for a whole interval."""

    def __init__(self, delivered, folder):
        tx = np.load(folder / "tx.npz")
        symbols = delivered.n * LANES
        self.pilots = np.flatnonzero(tx["pilot"][:symbols])
        self.starts = np.r_[0, self.pilots] if self.pilots[0] > 0 else self.pilots
        self.ends = np.r_[self.starts[1:], symbols]
        self.right = {}
        for pol, hard in (("x", delivered.hard_x), ("y", delivered.hard_y)):
            rot = rotation(hard, qpsk_bits(tx[f"bits_{pol}"])[:delivered.n])
            zero = np.r_[0, np.cumsum(rot == 0)]
            share = (zero[self.ends] - zero[self.starts]) / (self.ends - self.starts)
            self.right[pol] = share >= RIGHT_SHARE

    def nth_pilot(self, position, n):
        """The n-th known pilot (1 for the first) at or after a symbol position."""
        k = np.searchsorted(self.pilots, position) + n - 1
        return int(self.pilots[k]) if k < len(self.pilots) else None

    def corrected_from(self, start, end, pols):
        """The first pilot at or after start from which every interval that ends by end is in the right
        quadrant for the given polarizations, or None."""
        inside = np.flatnonzero((self.starts >= start) & (self.ends <= end) & np.isin(self.starts, self.pilots))
        if inside.size == 0:
            return None
        right = np.ones(inside.size, dtype=bool)
        for pol in pols:
            right &= self.right[pol][inside]
        if not right[-1]:
            return None
        wrong = np.flatnonzero(~right)
        first = inside[wrong[-1] + 1] if wrong.size else inside[0]
        return int(self.starts[first])

    def wrong_between(self, start, end, pol):
        """Intervals in the wrong quadrant for one polarization among those that end after start and by
        end. The interval that holds the next injection is left to that injection."""
        window = (self.ends > start) & (self.ends <= end)
        return int(np.sum(window & ~self.right[pol]))


# Target 2: common slips

def check_slips(folder, definition, delivered):
    # Each injected slip at symbol s must be corrected within P + D symbols. There must be a known pilot c
    # with c - s <= P + D such that every pilot interval from c up to the next slip is in the right quadrant
    # on both polarizations, and the slip flag is set on the output beat that holds pilot c. Quadrants change
    # only at pilots, so this is the same as every output symbol from s + P + D on being in the right
    # quadrant. The delay reported is c - s. Half-turn slips also leave bursts of bit errors, which the RTL
    # and the bit-true model must count alike.
    program = definition["script"][0]
    spacing = program["spacing"]
    lag = program["lag"]
    limit = spacing + lag
    slips = definition["channel"]["slips"]
    symbols = delivered.n * LANES
    intervals = Intervals(delivered, folder)

    delays = []
    late = []
    unflagged = []
    first_pilot = 0
    for i, (position, quarters) in enumerate(slips):
        end = slips[i + 1][0] if i + 1 < len(slips) else symbols
        corrected = intervals.corrected_from(position, end, ("x", "y"))
        delay = corrected - position if corrected is not None else math.inf
        delays.append(delay)
        if delay > limit:
            late.append((position, quarters, delay))
            continue
        if corrected == intervals.nth_pilot(position, 1):
            first_pilot += 1
        if not delivered.slip[corrected // LANES]:
            unflagged.append((position, quarters, corrected))

    # Bursts against the bit-true model
    tx = np.load(folder / "tx.npz")
    _, bittrue, _, _ = cm.run_stim((folder / "stim.txt").read_text().splitlines())
    index = np.arange(delivered.n)
    keep = mt.keep_mask(index, tx["pilot"], SKIP_BEATS, data_only=True)
    bits_x = qpsk_bits(tx["bits_x"])[index]
    bits_y = qpsk_bits(tx["bits_y"])[index]
    bursts_rtl = mt.measure(delivered.hard_x, delivered.hard_y, bits_x, bits_y, keep)["bursts"]
    bursts_model = mt.measure(bittrue["hard_x"][:delivered.n], bittrue["hard_y"][:delivered.n], bits_x, bits_y,
                              keep)["bursts"]

    # Before the first slip the output must already be right, from the second pilot on
    settle = intervals.nth_pilot(0, 2)
    wrong_before = sum(intervals.wrong_between(settle, slips[0][0], pol) for pol in ("x", "y"))

    in_time = len(slips) - len(late)
    finite = [d for d in delays if d != math.inf]
    print(f"Common slips: Q {definition['channel']['q_db']} dB, linewidth x T "
          f"{definition['channel']['linewidth_t']:g}, P {spacing}, D {lag}, limit P + D = {limit} symbols, "
          f"beats {delivered.n} of {delivered.expected}")
    counts = ", ".join(f"{sum(1 for _, q in slips if q == k)} of {k}" for k in (1, 2, 3))
    rows = [
        ["slips injected", f"{len(slips)} ({counts} quarter turns)"],
        ["corrected in time", in_time],
        ["corrected at the first pilot", first_pilot],
        ["slip flag set at the correcting pilot", in_time - len(unflagged)],
        ["worst delay, symbols", max(delays) if delays else "none"],
        ["mean delay, symbols", f"{np.mean(finite):.1f}" if finite else "none"],
        ["wrong intervals before the first slip", wrong_before],
        [f"bursts of {mt.BURST_BITS} or more bit errors, rtl", bursts_rtl],
        [f"bursts of {mt.BURST_BITS} or more bit errors, bit-true", bursts_model],
    ]
    print_table(["measure", "value"], rows)
    for position, quarters, delay in late[:10]:
        print(f"  late: slip of {quarters} at symbol {position}, delay {delay}")
    for position, quarters, corrected in unflagged[:10]:
        print(f"  no slip flag: slip of {quarters} at symbol {position}, corrected at pilot {corrected}")

    failures = []
    if not delivered.complete:
        failures.append("the RTL delivered only part of the stimulus")
    if late:
        failures.append(f"{len(late)} slips not corrected within {limit} symbols")
    if unflagged:
        failures.append(f"{len(unflagged)} corrections without the slip flag")
    if wrong_before:
        failures.append("output in the wrong quadrant before the first slip")
    if bursts_rtl != bursts_model:
        failures.append("burst counts differ")
    return failures


# Target 3: single-polarization offsets

def check_polarizations(folder, definition, delivered):
    # An offset injected on one polarization at symbol s must be corrected exactly at the second known pilot
    # at or after s. Every pilot interval of that polarization from that pilot up to the next injection is
    # in the right quadrant and the one before it is not, and the slip flag is set on the beat that holds
    # the pilot. The other polarization must be in the right quadrant in every interval from s up to the
    # next injection (every interval that ends after s and by the interval holding the next injection).
    rotations = definition["channel"]["pol_rotations"]
    symbols = delivered.n * LANES
    intervals = Intervals(delivered, folder)

    rows = []
    failures = []
    for i, (position, pol, quarters) in enumerate(rotations):
        other = "y" if pol == "x" else "x"
        end = rotations[i + 1][0] if i + 1 < len(rotations) else symbols
        expected = intervals.nth_pilot(position, 2)
        corrected = intervals.corrected_from(position, end, (pol,))
        disturbed = intervals.wrong_between(position, end, other)
        flagged = corrected is not None and bool(delivered.slip[corrected // LANES])
        at = "never"
        if corrected is not None:
            count = np.searchsorted(intervals.pilots, corrected) - np.searchsorted(intervals.pilots, position)
            at = f"pilot {int(count) + 1}"
        ok = corrected == expected and flagged and disturbed == 0
        rows.append([pol.upper(), quarters, position, expected, corrected if corrected is not None else "-", at,
                     "yes" if flagged else "no", disturbed, "met" if ok else "MISSED"])
        if not ok:
            failures.append(f"offset of {quarters} on {pol.upper()} at symbol {position}")

    print(f"Single-polarization offsets: Q {definition['channel']['q_db']} dB, linewidth x T "
          f"{definition['channel']['linewidth_t']:g}, P {definition['script'][0]['spacing']}, "
          f"D {definition['script'][0]['lag']}, beats {delivered.n} of {delivered.expected}")
    print_table(["pol", "quarters", "symbol", "second pilot", "corrected at", "counted", "slip flag",
                 "other pol wrong intervals", "result"], rows)
    if not delivered.complete:
        failures.insert(0, "the RTL delivered only part of the stimulus")
    return failures


# Target 3b: groups of single-polarization offsets

# Over the whole group, at least BY_SECOND_SHARE of the offsets must be corrected by the second known pilot
# at or after the offset, and at most DISTURBED_SHARE of them may put the other polarization into the wrong
# quadrant for any pilot interval. Every offset must be corrected, by the fourth pilot at the latest, and
# flagged by the slip flag of the beat that holds the correcting pilot.
BY_SECOND_SHARE = 0.95
LATEST_PILOT = 4
DISTURBED_SHARE = 0.02
OFFSET_REPORT_CASE = f"{targets.OFFSET_GROUP}_mid_p64"


def measure_offsets(folder, definition, delivered):
    """One row per offset: pol, quarters, symbol, pilot count at correction (None if never), slip flag and
    the other polarization's wrong intervals."""
    rotations = definition["channel"]["pol_rotations"]
    symbols = delivered.n * LANES
    intervals = Intervals(delivered, folder)
    rows = []
    for i, (position, pol, quarters) in enumerate(rotations):
        other = "y" if pol == "x" else "x"
        end = rotations[i + 1][0] if i + 1 < len(rotations) else symbols
        corrected = intervals.corrected_from(position, end, (pol,))
        count = None
        flagged = False
        if corrected is not None:
            count = int(np.searchsorted(intervals.pilots, corrected) - np.searchsorted(intervals.pilots, position)) + 1
            flagged = bool(delivered.slip[corrected // LANES])
        rows.append({"pol": pol.upper(), "quarters": quarters, "symbol": position, "pilot": count,
                     "flagged": flagged, "disturbed": intervals.wrong_between(position, end, other)})
    return rows


def offset_failures(rows):
    failures = []
    for row in rows:
        what = f"offset of {row['quarters']} on {row['pol']} at symbol {row['symbol']}"
        if row["pilot"] is None or row["pilot"] > LATEST_PILOT:
            failures.append(f"{what} corrected at pilot {row['pilot'] or 'never'}, later than {LATEST_PILOT}")
        elif not row["flagged"]:
            failures.append(f"{what} corrected without the slip flag")
    return failures


def check_offsets(folder, definition, delivered):
    program = definition["script"][0]
    rows = measure_offsets(folder, definition, delivered)
    print(f"Single-polarization offsets: Q {definition['channel']['q_db']} dB, linewidth x T "
          f"{definition['channel']['linewidth_t']:g}, P {program['spacing']}, D {program['lag']}, "
          f"beats {delivered.n} of {delivered.expected}")
    print_table(["pol", "quarters", "symbol", "corrected at pilot", "slip flag", "other pol wrong intervals"],
                [[r["pol"], r["quarters"], r["symbol"], r["pilot"] or "never", "yes" if r["flagged"] else "no",
                  r["disturbed"]] for r in rows])
    failures = offset_failures(rows)
    if not delivered.complete:
        failures.insert(0, "the RTL delivered only part of the stimulus")
    if folder.name == OFFSET_REPORT_CASE:
        failures += check_offset_group(folder.parent)
    return failures


def check_offset_group(cases):
    """Shares over every case of the group, each measured on its own received.txt."""
    table = []
    every = []
    for definition in targets.offset_definitions():
        folder = cases / definition["name"]
        delivered = Delivered(folder)
        if not delivered.complete:
            raise ValueError(f"{definition['name']}: the RTL delivered only part of the stimulus")
        rows = measure_offsets(folder, definition, delivered)
        every += rows
        program = definition["script"][0]
        for pol in ("X", "Y"):
            for quarters in (1, 2, 3):
                mine = [r for r in rows if r["pol"] == pol and r["quarters"] == quarters]
                if mine:
                    table.append((definition["name"], program["spacing"], pol, quarters, mine))
    total = len(every)
    late = [r for r in every if r["pilot"] is None or r["pilot"] > 2]
    disturbed = [r for r in every if r["disturbed"]]
    by_second = 1 - len(late) / total
    share = len(disturbed) / total

    def counts(rows):
        pilots = [r["pilot"] for r in rows]
        return [sum(1 for p in pilots if p == n) for n in (1, 2, 3, 4)] + \
            [sum(1 for p in pilots if p is None or p > 4), sum(1 for r in rows if r["disturbed"])]

    print(f"Group {targets.OFFSET_GROUP}: {total} offsets in {len(targets.offset_definitions())} cases")
    print_table(["case", "P", "pol", "quarters", "offsets", "at pilot 1", "2", "3", "4", "later", "disturbing"],
                [[name, spacing, pol, quarters, len(rows), *counts(rows)] for name, spacing, pol, quarters, rows
                 in table])
    print(f"  corrected by the second pilot: {total - len(late)} of {total} ({by_second:.1%}, goal "
          f"{BY_SECOND_SHARE:.0%})")
    print(f"  other polarization disturbed: {len(disturbed)} of {total} ({share:.1%}, limit {DISTURBED_SHARE:.0%})")
    failures = []
    if total < 60:
        failures.append(f"only {total} offsets in the group")
    if by_second < BY_SECOND_SHARE:
        failures.append(f"group: {by_second:.1%} corrected by the second pilot")
    if share > DISTURBED_SHARE:
        failures.append(f"group: {share:.1%} disturbed the other polarization")
    return failures


# Target 4: 16QAM accuracy, and differential 16QAM against the model

def qam16_results(folder, definition, delivered):
    """BER, Q and bursts of the RTL, the bit-true model and the float64 model on every bit of the delivered
    data symbols, with the float64 model on the unquantized pole of the same setting."""
    spec = definition["channel"]
    program = definition["script"][0]
    beta = min(mc.resolve_beta(program["beta"], spec), 255.0 / 256.0)
    tx = np.load(folder / "tx.npz")
    nbits = tx["bits_x"].shape[-1]
    bits_x = np.asarray(tx["bits_x"]).reshape(-1, LANES, nbits)
    bits_y = np.asarray(tx["bits_y"]).reshape(-1, LANES, nbits)
    per_symbol = np.where(tx["qam"], 4, 2).reshape(-1, LANES)

    engine, bittrue, _, _ = cm.run_stim((folder / "stim.txt").read_text().splitlines())
    floating = cm.run_float(engine.records, beta=beta)

    index = np.arange(delivered.n)
    keep = mt.keep_mask(index, tx["pilot"], SKIP_BEATS, data_only=True)
    results = {}
    for source, hx, hy, slip in (
            ("rtl", delivered.hard_x, delivered.hard_y, delivered.slip),
            ("bit-true", bittrue["hard_x"][:delivered.n], bittrue["hard_y"][:delivered.n], bittrue["slip"]),
            ("float64", floating["hard_x"][:delivered.n], floating["hard_y"][:delivered.n], floating["slip"])):
        result = mt.measure(hx, hy, bits_x[index], bits_y[index], keep, per_symbol[index])
        result["q"] = mt.q_from_ber(result["ber"]) if result["bits"] else math.nan
        result["slips"] = int(np.sum(slip[:delivered.n]))
        results[source] = result
    return beta, results


def print_results(results):
    rows = [[name, r["bits"], r["errors"], f"{r['ber']:.4e}", f"{r['q']:.3f}", r["bursts"], r["slips"]]
            for name, r in results.items()]
    print_table(["source", "bits", "errors", "BER", "Q dB", "bursts>=11", "slip beats"], rows)


def model_failures(delivered, results):
    difference = results["rtl"]["q"] - results["float64"]["q"]
    print(f"  Q rtl - Q float64: {difference:+.3f} dB (limit {Q_LIMIT_DB} dB)")
    print(f"  bursts of {mt.BURST_BITS} or more bit errors: rtl {results['rtl']['bursts']}, "
          f"bit-true {results['bit-true']['bursts']}")
    failures = []
    if not delivered.complete:
        failures.append("the RTL delivered only part of the stimulus")
    if results["float64"]["errors"] < MIN_ERRORS:
        failures.append(f"fewer than {MIN_ERRORS} errors in the float64 model")
    if not abs(difference) <= Q_LIMIT_DB:
        failures.append(f"Q differs by {difference:+.3f} dB")
    if results["rtl"]["bursts"] != results["bit-true"]["bursts"]:
        failures.append("burst counts differ")
    return failures


def check_qam16_accuracy(folder, definition, delivered):
    # The same rule as for QPSK, on all four bits of every 16QAM data symbol. The channel's Q is the one at
    # which 16QAM has a bit error rate of 2e-2 with a known phase, so every linewidth runs at that SNR.
    spec = definition["channel"]
    program = definition["script"][0]
    beta, results = qam16_results(folder, definition, delivered)
    print(f"16QAM accuracy: Q {spec['q_db']} dB (BER {targets.qam16_ber(spec['q_db']):.3e} with a known phase), "
          f"linewidth x T {spec.get('linewidth_t', 0.0):g}, beta {beta:.6f}, D {program['lag']}, "
          f"U shift {program['u_shift']}, P {program['spacing']}, beats {delivered.n} of {delivered.expected}, "
          f"first {SKIP_BEATS} left out")
    print_results(results)
    return model_failures(delivered, results)


# Differential 16QAM is judged against the model, and its bit error rate must lie within a factor of
# DIFF_SANITY of the known-phase figure (sign errors doubled by the decoder), which a decoder or precoder
# that loses the quadrant reference misses by far.
DIFF_SANITY = 2.0


def check_qam16_diff(folder, definition, delivered):
    spec = definition["channel"]
    program = definition["script"][0]
    beta, results = qam16_results(folder, definition, delivered)
    theory = targets.qam16_diff_ber(spec["q_db"])
    print(f"Differential 16QAM: Q {spec['q_db']} dB, linewidth x T {spec.get('linewidth_t', 0.0):g}, "
          f"beta {beta:.6f}, D {program['lag']}, U shift {program['u_shift']}, P {program['spacing']}, "
          f"beats {delivered.n} of {delivered.expected}, first {SKIP_BEATS} left out")
    print_results(results)
    ratio = results["rtl"]["ber"] / theory
    print(f"  known-phase BER: coherent {targets.qam16_ber(spec['q_db']):.4e}, differential {theory:.4e}; "
          f"rtl / differential {ratio:.3f} (limits {1 / DIFF_SANITY:.2f} to {DIFF_SANITY:.2f})")
    failures = model_failures(delivered, results)
    if not 1 / DIFF_SANITY <= ratio <= DIFF_SANITY:
        failures.append(f"BER {results['rtl']['ber']:.3e} is {ratio:.2f} times the known-phase figure")
    return failures


# Target 5: differential QPSK at zero linewidth

DIFF_RATIO = 2.0
RATIO_SIGMAS = 4
COHERENT_CASE = "target_diff_qpsk_coherent"


def check_diff_ratio(folder, definition, delivered):
    # The coherent case carries the same bits and noise without precoding. Both are counted on the data
    # symbols the RTL delivered. The spread of the ratio is taken from the error counts as if they were
    # independent Poisson counts, which overstates it, because the two share their noise.
    other = folder.parent / COHERENT_CASE
    coherent = Delivered(other)
    spec = definition["channel"]
    counts = {}
    for name, case, run in (("coherent", other, coherent), ("differential", folder, delivered)):
        if not run.complete:
            raise ValueError(f"{case.name}: the RTL delivered only part of the stimulus")
        tx = np.load(case / "tx.npz")
        index = np.arange(run.n)
        keep = mt.keep_mask(index, tx["pilot"], SKIP_BEATS, data_only=True)
        result = mt.measure(run.hard_x, run.hard_y, qpsk_bits(tx["bits_x"])[index], qpsk_bits(tx["bits_y"])[index],
                            keep)
        result["q"] = mt.q_from_ber(result["ber"])
        counts[name] = result
    coh, dif = counts["coherent"], counts["differential"]
    ratio = dif["ber"] / coh["ber"]
    sigma = ratio * math.sqrt(1 / coh["errors"] + 1 / dif["errors"])
    tolerance = RATIO_SIGMAS * sigma

    print(f"Differential QPSK: Q {spec['q_db']} dB (known-phase BER {ch.ber_from_q(spec['q_db']):.4e}), "
          f"linewidth x T {spec.get('linewidth_t', 0.0):g}, D {definition['script'][0]['lag']}, "
          f"beats {delivered.n}, first {SKIP_BEATS} left out, coherent run from {COHERENT_CASE}")
    print_table(["run", "bits", "errors", "BER", "Q dB"],
                [[name, r["bits"], r["errors"], f"{r['ber']:.4e}", f"{r['q']:.3f}"] for name, r in counts.items()])
    print(f"  BER ratio differential / coherent: {ratio:.3f}, limit {DIFF_RATIO} +- {tolerance:.3f} "
          f"({RATIO_SIGMAS} sigma of {sigma:.3f})")
    print(f"  BER-derived Q penalty: {coh['q'] - dif['q']:.3f} dB")

    failures = []
    if coh["errors"] < MIN_ERRORS:
        failures.append(f"fewer than {MIN_ERRORS} coherent errors")
    if not abs(ratio - DIFF_RATIO) <= tolerance:
        failures.append(f"ratio {ratio:.3f} outside {DIFF_RATIO} +- {tolerance:.3f}")
    return failures


# Target 6: frequency loop acquisition

# From the bound on, the output must be in the right quadrant from one pilot interval after the first pilot
# past the bound, and its bit error rate at most LOOP_BER_FACTOR times the known-phase figure, which leaves
# about 0.6 dB of Q for the estimator and the loop's own jitter at BER 1e-3.
LOOP_BER_FACTOR = 2.0


def check_freq_acquire(folder, definition, delivered):
    spec = definition["channel"]
    program = definition["script"][0]
    spacing = program["spacing"]
    gain = program["gain"]
    symbols = delivered.n * LANES
    if not delivered.complete:
        raise ValueError("the RTL delivered only part of the stimulus")

    # The bound counts from the first beat that runs the loop
    engine, bittrue, _, _ = cm.run_stim((folder / "stim.txt").read_text().splitlines())
    loop_on = np.flatnonzero([r.est.loop for r in engine.records])
    if loop_on.size == 0:
        raise ValueError("the loop is never on")
    start = int(loop_on[0])
    bound = start + targets.loop_bound(gain)
    intervals = Intervals(delivered, folder)
    first = intervals.nth_pilot(bound * LANES, 1)
    second = intervals.nth_pilot(bound * LANES, 2)
    if second is None:
        raise ValueError("no two pilots after the bound")

    # Quadrant errors are allowed only in intervals that start before the second pilot past the bound
    late = (intervals.starts >= second) & (intervals.ends <= symbols)
    wrong_late = {pol: int(np.sum(late & ~intervals.right[pol])) for pol in ("x", "y")}
    allowed = np.zeros(symbols, dtype=bool)
    for i, (begin, end) in enumerate(zip(intervals.starts, intervals.ends)):
        if begin < second and not (intervals.right["x"][i] and intervals.right["y"][i]):
            allowed[begin:end] = True

    # Bit errors from the bound on, leaving out those allowed intervals
    tx = np.load(folder / "tx.npz")
    index = np.arange(delivered.n)
    keep = mt.keep_mask(index, tx["pilot"], bound, data_only=True) & ~allowed
    result = mt.measure(delivered.hard_x, delivered.hard_y, qpsk_bits(tx["bits_x"])[index],
                        qpsk_bits(tx["bits_y"])[index], keep)
    theory = ch.ber_from_q(spec["q_db"])
    limit = LOOP_BER_FACTOR * theory

    # First pilot from which the RTL output stays right to the end, for the report
    acquired = intervals.corrected_from(0, symbols, ("x", "y"))
    acquired_beat = acquired // LANES if acquired is not None else None
    offset = spec["freq_rs8"]
    loaded = program.get("delta_rs8", 0.0)
    model_delta = bittrue["delta"][bound] / float(1 << 21)

    print(f"Frequency loop acquisition: offset {offset:+g} Rs/8 from a loaded delta of {loaded:+g} Rs/8, GAIN {gain} "
          f"(mu 2^-{5 + gain}), Q {spec['q_db']} dB, linewidth x T {spec['linewidth_t']:g}, D {program['lag']}, "
          f"P {spacing}, beats {delivered.n} of {delivered.expected}")
    rows = [
        ["loop on from beat", start],
        ["bound 40/mu, beat", bound],
        ["first pilot past the bound, symbol", first],
        ["right quadrant required from symbol", second],
        ["RTL right to the end from beat", acquired_beat if acquired_beat is not None else "never"],
        ["wrong intervals after that, X", wrong_late["x"]],
        ["wrong intervals after that, Y", wrong_late["y"]],
        ["bits judged from the bound", result["bits"]],
        ["bit errors", result["errors"]],
        ["BER", f"{result['ber']:.4e}"],
        ["BER limit", f"{limit:.4e} ({LOOP_BER_FACTOR:g} x known-phase {theory:.4e})"],
        ["model delta at the bound, Rs/8 (information)", f"{model_delta:+.4f}"],
    ]
    print_table(["measure", "value"], rows)

    failures = []
    if wrong_late["x"] or wrong_late["y"]:
        failures.append(f"wrong quadrant after symbol {second}: X {wrong_late['x']}, Y {wrong_late['y']} intervals")
    if not result["ber"] <= limit:
        failures.append(f"BER {result['ber']:.3e} above {limit:.3e} after the bound")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="case folder holding stim.txt, tx.npz and the RTL's received.txt")
    args = parser.parse_args()
    folder = pathlib.Path(args.case)
    name = folder.name
    try:
        definition = load_definition(name)
        delivered = Delivered(folder)
        if delivered.n == 0:
            raise ValueError("the RTL delivered no beat")
        if name.startswith("target_accuracy"):
            failures = check_accuracy(folder, definition, delivered)
        elif name.startswith("target_slips"):
            failures = check_slips(folder, definition, delivered)
        elif name.startswith(targets.OFFSET_GROUP):
            failures = check_offsets(folder, definition, delivered)
        elif name.startswith("target_pol"):
            failures = check_polarizations(folder, definition, delivered)
        elif name.startswith("target_qam16_accuracy"):
            failures = check_qam16_accuracy(folder, definition, delivered)
        elif name.startswith("target_qam16_diff"):
            failures = check_qam16_diff(folder, definition, delivered)
        elif name == COHERENT_CASE:
            failures = check_accuracy(folder, definition, delivered)
        elif name.startswith("target_diff_qpsk_ratio"):
            failures = check_diff_ratio(folder, definition, delivered)
        elif name.startswith("target_freq_acquire"):
            failures = check_freq_acquire(folder, definition, delivered)
        else:
            raise ValueError(f"{name} is not a target case")
    except (OSError, ValueError, KeyError, IndexError) as error:
        print(f"TARGET NOT MEASURED {name}: {error}")
        return 1
    for failure in failures:
        print(f"  missed: {failure}")
    print(f"TARGET {'MISSED' if failures else 'MET'} {name}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
