#!/usr/bin/env python3
"""Writes cycle-by-cycle stimulus and expected outputs for tb_cpr_eq_taps from the tap update rules."""
import argparse
import pathlib
import random

ACC_WIDTH = 24
GRAD_WIDTH = 32
TAP_WIDTH = 12
POWER_WIDTH = 32
INPUT_POWER_WIDTH = 20
ANGLE_WIDTH = 16
FILTERS = 4
XX, XY, YX, YY = 0, 1, 2, 3
K_UPDATE = 56
LATENCY_FORM = 10
# A window's result reaches the tap bank no sooner than ingress, FIR, error unit and correlator allow
RESULT_DELAY_MIN = 1 + 4 + 32 + 8
MOVED_DELAY = LATENCY_FORM
CENTRE_LIMIT_WIDTH = 6
CENTROID_WIDTH = 16
ACC_MAX = (1 << (ACC_WIDTH - 1)) - 1
ACC_MIN = -(1 << (ACC_WIDTH - 1))
UNITY = 1 << 22
# Step normalization: r for the four bits below the leading one of the window's input power
STEP_TABLE = tuple((2 * 1536 + 33 + 2 * f) // (2 * (33 + 2 * f)) for f in range(16))  # round(768 / (16.5 + f))


def sat(value, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, value))


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift if shift > 0 else value


def mask(value, bits):
    return value & ((1 << bits) - 1)


def hex_word(value, bits):
    return f"{mask(value, bits):0{(bits + 3) // 4}x}"


def pack_complex(values, width):
    word = 0
    for k, (re, im) in enumerate(values):
        word |= ((mask(re, width) << width) | mask(im, width)) << (2 * width * k)
    return word


# Model


def spike(taps):
    centre = (taps - 1) // 2
    bank = [[(0, 0) for _ in range(taps)] for _ in range(FILTERS)]
    bank[XX][centre] = (UNITY, 0)
    bank[YY][centre] = (UNITY, 0)
    return bank


def form_update(bank, grad, result, taps):
    """The design document's update of a window that is not frozen, from the taps after its last beat."""
    if result["los"]:
        return [list(row) for row in bank]
    if result["reload"]:
        return spike(taps)
    mu = result["mu_dd"] if result["dd"] else result["mu_cma"]
    lam = result["lambda"]
    power = max(result["input_power"], 1)
    n = power.bit_length() - 1
    reciprocal = STEP_TABLE[((power << 4) >> n) & 15]
    shift = max(n + mu + result["window_log"] - 17, 0)
    stepped = [[None] * taps for _ in range(FILTERS)]
    for f in range(FILTERS):
        for k in range(taps):
            parts = []
            for h, g in zip(bank[f][k], grad[f][k]):
                leak = 0 if lam == 0 else rnd(h, lam)
                parts.append(sat(h - rnd(reciprocal * g, shift) - rnd(leak, mu), ACC_WIDTH))
            stepped[f][k] = tuple(parts)
    if result["reinit"]:
        for k in range(taps):
            re, im = stepped[XX][taps - 1 - k]
            stepped[YY][k] = (re, sat(-im, ACC_WIDTH))
            re, im = stepped[XY][taps - 1 - k]
            stepped[YX][k] = (sat(-re, ACC_WIDTH), im)
    elif result["xy_align"]:
        shift = 15 + max(result["xy_shift"], 1)
        turn = result["dtheta"]
        for f in (YX, YY):
            for k in range(taps):
                re, im = stepped[f][k]
                stepped[f][k] = (sat(re - rnd(turn * im, shift), ACC_WIDTH),
                                 sat(im + rnd(turn * re, shift), ACC_WIDTH))
    return stepped


def fir_taps(bank):
    return [tuple(sat(rnd(part, ACC_WIDTH - TAP_WIDTH), TAP_WIDTH) for part in value)
            for row in bank for value in row]


KERNEL = (1, 4, 6, 4, 1)


def trunc_div(value, divisor):
    """value / divisor rounded towards zero."""
    magnitude = abs(value) // divisor
    return -magnitude if value < 0 else magnitude


def smoothed(fir, f, part, taps):
    """q(k) = trunc(g(k) / 256) of one part of one filter, with g the 1 4 6 4 1 sum and zeros past the ends."""
    values = [fir[f * taps + k][part] for k in range(taps)]
    quants = []
    for k in range(taps):
        g = sum(w * values[k + d - 2] for d, w in enumerate(KERNEL) if 0 <= k + d - 2 < taps)
        assert -(1 << 15) <= g < (1 << 15)
        q = trunc_div(g, 256)
        assert -128 <= q <= 127
        quants.append(q)
    return quants


def measure_rows(fir, taps):
    """Energy E and moment M of rows X (XX, XY) and Y (YX, YY) on the smoothed FIR taps."""
    centre = (taps - 1) // 2
    sums = []
    for first in (XX, YX):
        quants = [smoothed(fir, f, part, taps) for f in (first, first + 1) for part in (0, 1)]
        energy = 0
        moment = 0
        for k in range(taps):
            e = sum(q[k] ** 2 for q in quants)
            energy += e
            moment += (k - centre) * e
        assert 0 <= energy < (1 << 20) and -(1 << 23) <= moment < (1 << 23)
        sums.append((energy, moment))
    return sums


def centroid(energy, moment):
    """trunc(256 M / E), rounded towards zero, and 0 for a row without energy."""
    if energy == 0:
        return 0
    magnitude = (256 * abs(moment)) // energy
    return -magnitude if moment < 0 else magnitude


def centre_decision(sums, result):
    """The design document's row-centring rule: ("both" or "y" or None, towards k + 2, and why)."""
    (energy_x, moment_x), (energy_y, moment_y) = sums
    limit_x = max(result["centre_tc"], 4)
    limit_y = max(result["centre_td"], 4)
    diff = moment_y * energy_x - moment_x * energy_y
    assert -(1 << 41) <= diff < (1 << 41)
    allowed = (result["centre"] and not result["freeze"] and not result["los"] and not result["reload"]
               and not result["reinit"])
    if 4 * abs(moment_x) > limit_x * energy_x:
        rule = ("both", moment_x > 0, "rule 1")
    elif 4 * abs(diff) > limit_y * energy_x * energy_y:
        rule = ("y", diff > 0, "rule 2")
    else:
        tie = 4 * abs(moment_x) == limit_x * energy_x or 4 * abs(diff) == limit_y * energy_x * energy_y
        rule = (None, False, "tie" if tie else "inside")
    return rule if allowed else (None, False, "not allowed, " + rule[2])


def move_rows(bank, rows, earlier, taps):
    """Moves the filters of the given rows by two taps, zeros where the source lies outside the filter."""
    moved = [list(row) for row in bank]
    for f in rows:
        for k in range(taps):
            source = k + 2 if earlier else k - 2
            moved[f][k] = bank[f][source] if 0 <= source < taps else (0, 0)
    return moved


# Stimulus


def random_result(rng, frozen, taps):
    flags = rng.choice(["step", "step", "step", "los", "reload", "reinit", "reinit"])
    if frozen and flags in ("reload", "reinit"):
        flags = "step"
    bits = rng.choice([4, 12, 20, 26, 31, 32])
    grad = []
    for _ in range(FILTERS):
        row = []
        for _ in range(taps):
            if bits == 32 and rng.random() < 0.5:
                row.append((rng.choice([-(1 << 31), (1 << 31) - 1]), rng.choice([-(1 << 31), (1 << 31) - 1])))
            else:
                row.append((rng.randint(-(1 << (bits - 1)), (1 << (bits - 1)) - 1),
                            rng.randint(-(1 << (bits - 1)), (1 << (bits - 1)) - 1)))
        grad.append(row)
    return {
        "freeze": int(frozen),
        "dd": rng.randint(0, 1),
        "mu_cma": rng.choice([0, 1, rng.randint(0, 12), rng.randint(0, 31)]),
        "mu_dd": rng.choice([0, 2, rng.randint(0, 12), rng.randint(0, 31)]),
        "lambda": rng.choice([0, 0, 1, rng.randint(1, 31)]),
        "xy_shift": rng.choice([0, rng.randint(0, 15)]),
        "xy_align": int(rng.random() < 0.7),
        "centre": int(rng.random() < 0.8),
        "centre_tc": rng.choice([6, rng.randint(0, 8), rng.randint(0, 63)]),
        "centre_td": rng.choice([4, rng.randint(0, 8), rng.randint(0, 63)]),
        "los": int(flags == "los"),
        "reload": int(flags == "reload"),
        "reinit": int(flags == "reinit"),
        "dtheta": rng.choice([-(1 << 15), (1 << 15) - 1, rng.randint(-(1 << 15), (1 << 15) - 1),
                              rng.randint(-300, 300)]),
        "error_power": rng.getrandbits(POWER_WIDTH),
        "window_log": rng.randint(6, 10),
        "input_power": rng.choice([0, 1, rng.randint(2, 1 << 11), rng.randint(1 << 14, 1 << 19),
                                   rng.getrandbits(INPUT_POWER_WIDTH), (1 << INPUT_POWER_WIDTH) - 1]),
        "omega": rng.randint(-(1 << 15), (1 << 15) - 1),
        "grad": grad,
    }


def random_write_value(rng):
    return rng.choice([ACC_MIN, ACC_MAX, ACC_MIN + 1, 0, UNITY, -UNITY, rng.randint(ACC_MIN, ACC_MAX),
                       rng.randint(-4096, 4096)])


# Row-centring cases on written tap sets. Each profile lists (filter, tap offset from the centre, re, im)
# in FIR tap units, the rest of the set being zero. The window under test steps with a zero gradient and no
# turn, unless the case says otherwise, so its measurement sees the profile as written. "expect" is the
# decision that the case is there for, checked against the rule below so that a case cannot drift from its
# purpose.
ONE = 1 << TAP_WIDTH - 2
X_LATE = [(XX, 2, ONE, 0), (YY, 0, ONE, 0)]
X_EARLY = [(XX, -2, ONE, 0), (XY, -2, 0, ONE // 2), (YY, 0, ONE, 0)]
CENTRE_CASES = [
    {"name": "rule1_earlier", "profile": X_LATE, "expect": ("both", True)},
    {"name": "rule1_later", "profile": X_EARLY, "expect": ("both", False)},
    {"name": "rule2_earlier", "profile": [(XX, 0, ONE, 0), (YY, 2, ONE, 0), (YX, 2, -ONE // 2, ONE // 8)],
     "expect": ("y", True)},
    {"name": "rule2_later", "profile": [(XX, 0, ONE, 0), (XY, 0, ONE // 2, ONE // 4), (YY, -2, 0, -ONE)],
     "expect": ("y", False)},
    {"name": "rule1_tie", "profile": [(XX, 1, ONE, 0), (XX, 2, ONE, 0), (YY, 1, ONE, 0), (YY, 2, ONE, 0)],
     "expect": (None, "tie")},
    {"name": "rule2_tie", "profile": [(XX, 0, ONE, 0), (YY, 1, ONE, 0)], "expect": (None, "tie")},
    {"name": "limit_x_below_four", "profile": [(XX, 1, ONE, 0), (YY, 1, ONE, 0)], "tc": "below",
     "expect": (None, "tie")},
    {"name": "limit_y_below_four", "profile": [(XX, 0, ONE, 0), (YY, 1, ONE, 0)], "td": "below",
     "expect": (None, "tie")},
    {"name": "limit_x_five_tie",
     "profile": [(XX, 1, 512, 512), (XY, 1, 512, 0), (XY, 2, 0, 512), (YX, 1, 512, 512), (YY, 1, 512, 0),
                 (YY, 2, 0, 512)],
     "tc": 5, "expect": (None, "tie")},
    {"name": "limit_x_four_moves",
     "profile": [(XX, 1, 512, 512), (XY, 1, 512, 0), (XY, 2, 0, 512), (YX, 1, 512, 512), (YY, 1, 512, 0),
                 (YY, 2, 0, 512)],
     "tc": 4, "expect": ("both", True)},
    {"name": "zero_energy_x", "profile": [(XX, 0, 15, 15), (XY, -1, 8, 0), (YY, 2, ONE, 0)],
     "expect": (None, "tie")},
    {"name": "zero_energy_y_moves_with_x", "profile": [(XX, 2, ONE, 0), (YY, 0, 10, 3), (YX, 3, 15, 0)],
     "expect": ("both", True)},
    {"name": "small_negative_taps_tie", "profile": [(XX, 0, -1, -16), (YY, 1, -1, 0)], "expect": (None, "tie")},
    {"name": "negative_centroid",
     "profile": [(XX, -1, ONE, 0), (XX, -2, 512, 0), (YY, -1, -ONE, 512)],
     "expect": (None, "inside"), "centroids": (-337, -256)},
    {"name": "tap_reset_replaces_move", "profile": X_LATE, "tap_reset": True, "expect": ("both", True)},
    {"name": "frozen_no_move", "profile": X_LATE, "freeze": True, "expect": (None, "not allowed")},
    {"name": "los_no_move", "profile": X_EARLY, "flags": "los", "expect": (None, "not allowed")},
    {"name": "reload_no_move", "profile": X_LATE, "flags": "reload", "expect": (None, "not allowed")},
    {"name": "reinit_no_move", "profile": X_EARLY, "flags": "reinit", "expect": (None, "not allowed")},
    {"name": "centre_off", "profile": X_LATE, "centre": 0, "expect": (None, "not allowed")},
    {"name": "move_after_step_and_turn", "profile": [(XX, 0, ONE, 0), (YY, 2, ONE, ONE // 4)], "step": True,
     "expect": ("y", True)},
    # Taps below one q after smoothing, which a floor would read as -1
    {"name": "zero_energy_negative_taps", "profile": [(XX, 0, -40, 40), (XX, 1, -2, 0), (XY, -2, 0, -42),
                                                      (YY, 2, ONE, 0)],
     "expect": (None, "tie"), "centroids": (0, 512)},
]

# Row Y is row X negated, which must give equal sums because the division rounds towards zero
NEGATED_ROW = [(XX, 1, 700, -300), (XX, -3, -37, 90), (XX, 2, -129, 0), (XY, 0, -45, -20), (XY, -1, 333, -999)]
CENTRE_CASES.append({"name": "negated_rows", "expect": (None, "inside"), "equal_rows": True,
                     "profile": NEGATED_ROW + [(f + 2, offset, -re, -im) for f, offset, re, im in NEGATED_ROW]})


def spike_reading(position, taps):
    """Centroid of a row holding one unity spike, which smooths to q = 4, 16, 24, 16, 4 about it."""
    centre = (taps - 1) // 2
    reading = {position + d: q for d, q in zip(range(-2, 3), (4, 16, 24, 16, 4)) if 0 <= position + d < taps}
    energy = sum(q * q for q in reading.values())
    moment = sum((k - centre) * q * q for k, q in reading.items())
    return centroid(energy, moment)


def centre_cases(taps):
    """The fixed cases, a unity spike in both rows at every position, and rows at full scale."""
    centre = (taps - 1) // 2
    cases = list(CENTRE_CASES)
    for position in range(taps):
        offset = position - centre
        # A centroid more than 1.5 taps off centre moves both rows, and aligned rows never move alone
        expect = ("both", offset > 0) if abs(offset) > 1 else (None, "inside")
        cases.append({"name": f"spike_{position}", "profile": [(XX, offset, ONE, 0), (YY, offset, ONE, 0)],
                      "expect": expect, "centroids": (spike_reading(position, taps),) * 2})
    low = -(1 << (TAP_WIDTH - 1))
    high = (1 << (TAP_WIDTH - 1)) - 1
    full_x = [(f, k - centre, low, low) for f in (XX, XY) for k in range(taps)]
    full_y = [(f, k - centre, high, high) for f in (YX, YY) for k in range(taps)]
    cases.append({"name": "row_x_full_negative", "profile": full_x + [(YY, 2, ONE, 0)], "expect": ("y", True),
                  "centroids": (0, 512)})
    cases.append({"name": "row_y_full_positive", "profile": [(XX, 1, ONE, 0)] + full_y, "expect": (None, "tie"),
                  "centroids": (256, 0)})
    return cases


def profile_writes(profile, taps):
    """A tap reset, then the writes that turn the centre spike into the profile."""
    centre = (taps - 1) // 2
    values = {}
    for f, offset, re, im in profile:
        values[f * taps + centre + offset] = (re << (ACC_WIDTH - TAP_WIDTH), im << (ACC_WIDTH - TAP_WIDTH))
    operations = [("reset", None, None)]
    for f in (XX, YY):
        index = f * taps + centre
        if values.get(index, (0, 0))[0] != UNITY:
            operations.append(("re", index, values.get(index, (0, 0))[0]))
    for index, (re, im) in sorted(values.items()):
        if re != 0 and not (index in (XX * taps + centre, YY * taps + centre)):
            operations.append(("re", index, re))
        if im != 0:
            operations.append(("im", index, im))
    return operations


def centre_result(rng, case, taps):
    """The result of the window under test of a row-centring case."""
    if case.get("random"):
        result = random_result(rng, False, taps)
        result.update(centre=1, centre_tc=rng.randint(0, 8), centre_td=rng.randint(0, 8))
        return result
    flags = case.get("flags", "step")
    below = rng.randint(0, 3)
    step = case.get("step", False)
    grad = [[(rng.randint(-(1 << 20), 1 << 20), rng.randint(-(1 << 20), 1 << 20)) if step else (0, 0)
             for _ in range(taps)] for _ in range(FILTERS)]
    return {
        "freeze": int(case.get("freeze", False)),
        "dd": rng.randint(0, 1),
        "mu_cma": 12 if step else rng.randint(0, 31),
        "mu_dd": 12 if step else rng.randint(0, 31),
        "lambda": 0,
        "xy_shift": rng.randint(0, 15),
        "xy_align": int(step),
        "centre": case.get("centre", 1),
        "centre_tc": below if case.get("tc") == "below" else case.get("tc", 6),
        "centre_td": below if case.get("td") == "below" else case.get("td", 4),
        "los": int(flags == "los"),
        "reload": int(flags == "reload"),
        "reinit": int(flags == "reinit"),
        "dtheta": rng.randint(-3000, 3000) if step else 0,
        "error_power": rng.getrandbits(POWER_WIDTH),
        # A strong input keeps the step below a tap LSB, so that the profile stays as written
        "window_log": rng.randint(6, 10),
        "input_power": rng.randint(1 << 16, (1 << INPUT_POWER_WIDTH) - 1) if step else
        rng.getrandbits(INPUT_POWER_WIDTH),
        "omega": rng.randint(-(1 << 15), (1 << 15) - 1),
        "grad": grad,
    }


def random_profile(rng, taps):
    """A few taps off the centre in each row, for moves mixed with random steps."""
    centre = (taps - 1) // 2
    profile = []
    for f in range(FILTERS):
        for _ in range(rng.randint(0, 3)):
            profile.append((f, rng.randint(-centre, centre), rng.randint(-(1 << 11), (1 << 11) - 1),
                            rng.randint(-(1 << 11), (1 << 11) - 1)))
    # One entry a tap, the last one drawn
    return list({(f, offset): (f, offset, re, im) for f, offset, re, im in profile}.values())


def plan_windows(rng, window_count, taps, random_cases):
    """Window plans: the random windows, and a group of four windows for every row-centring case. A case's
    group has a frozen window, a frozen window that writes the profile, the window under test, and the window
    that holds its report beat."""
    plans = [{"length": rng.choice([64, 64, 64, 65 + rng.randint(0, 60), 128]),
              "frozen": int(rng.random() < 0.3)} for _ in range(window_count)]
    plans[0]["frozen"] = 1
    cases = centre_cases(taps) + [{"name": f"random_profile_{n}", "profile": random_profile(rng, taps),
                                   "random": True} for n in range(random_cases)]
    places = sorted(rng.sample(range(2, window_count), len(cases)), reverse=True)
    for place, case in zip(places, cases):
        group = [
            {"length": 64, "frozen": 1, "quiet": True},
            {"length": 64, "frozen": 1, "quiet": True, "setup": case},
            {"length": 64, "frozen": int(case.get("freeze", False)), "quiet": True, "case": case},
            {"length": 64, "frozen": rng.randint(0, 1), "quiet": True},
        ]
        plans[place:place] = group
    return plans


def schedule(rng, plans):
    """Accept pattern and window boundaries. One entry a cycle."""
    cycles = []
    # Before the first beat the window's settings follow the registers
    for _ in range(rng.randint(20, 60)):
        cycles.append({"accept": 0, "window": 0, "position": None})
    accept_percent = 100
    for w, plan in enumerate(plans):
        position = 0
        if w % 4 == 0:
            accept_percent = rng.choice([100, 90, 60, 30])
        while position < plan["length"]:
            accept = rng.randint(0, 99) < accept_percent
            cycles.append({"accept": int(accept), "window": w, "position": position if accept else None})
            if accept:
                position += 1
    return cycles


def build(rng, window_count, taps, random_cases):
    plans = plan_windows(rng, window_count, taps, random_cases)
    cycles = schedule(rng, plans)
    lengths = [plan["length"] for plan in plans]
    frozen = [plan["frozen"] for plan in plans]
    total = len(cycles)

    # Window shown by window_i in each cycle: the window of the last accepted beat, before the edge
    shown = 0
    last_cycle = {}
    report_cycle = {}
    for c, entry in enumerate(cycles):
        entry["shown"] = shown
        entry["last"] = int(entry["accept"] and entry["position"] == lengths[entry["window"]] - 1)
        entry["report"] = int(entry["accept"] and entry["position"] == K_UPDATE)
        if entry["last"]:
            last_cycle[entry["window"]] = c
        if entry["report"] and entry["window"] > 0:
            report_cycle[entry["window"] - 1] = c
        if entry["accept"] and entry["position"] == 0:
            shown = entry["window"]
        entry.update(result=None, tap_reset=0, write=None, index=rng.randrange(64))

    # Window results, between the earliest that the correlator gives and the report beat less the forming
    # time
    quiet = set()
    for w, c in last_cycle.items():
        if w not in report_cycle:
            continue
        low = c + RESULT_DELAY_MIN
        high = report_cycle[w] - LATENCY_FORM - 1
        assert low <= high
        r = rng.choice([low, high, rng.randint(low, high)])
        case = plans[w].get("case")
        cycles[r]["result"] = centre_result(rng, case, taps) if case else random_result(rng, frozen[w], taps)
        cycles[r]["case"] = case["name"] if case else None
        quiet.add(r)

    # Tap resets, at random and on the edges of the pending spans, but none in a row-centring case's group
    for c in range(total):
        edge = cycles[c]["last"] or cycles[c]["report"]
        if c in quiet or plans[cycles[c]["window"]].get("quiet"):
            continue
        if (edge and rng.random() < 0.2) or rng.random() < 0.004:
            cycles[c]["tap_reset"] = 1
    for w, c in last_cycle.items():
        if w in report_cycle and plans[w].get("quiet"):
            if plans[w].get("case", {}).get("tap_reset"):
                r = rng.choice([c + 1, report_cycle[w], rng.randint(c + 1, report_cycle[w])])
                while r in quiet:
                    r = rng.randint(c + 1, report_cycle[w])
                cycles[r]["tap_reset"] = 1
        elif w in report_cycle and rng.random() < 0.15:
            # two inside one span
            for _ in range(2):
                r = rng.randint(c + 1, report_cycle[w])
                if r not in quiet:
                    cycles[r]["tap_reset"] = 1

    return cycles, plans


def simulate(rng, cycles, plans, taps, write_percent):
    """Runs the tap bank's rules a cycle at a time and returns the expected outputs of every cycle."""
    bank = spike(taps)
    fir = fir_taps(bank)
    pending = False
    replaced = False
    pending_set = None
    after_last = None
    sums = None
    report = None
    moved_cycles = set()
    setups = {w: profile_writes(plan["setup"]["profile"], taps) for w, plan in enumerate(plans) if "setup" in plan}
    stats = {"writes": 0, "resets_inside": 0, "resets_outside": 0, "reports": 0, "loads": 0,
             "restarts": 0, "saturated": 0, "moves_both": 0, "moves_y": 0, "ties": 0, "moves_replaced": 0,
             "negative_centroids": 0}
    outcomes = {}
    expected = []
    for c, entry in enumerate(cycles):
        plan = plans[entry["shown"]]
        window_frozen = plan["frozen"]
        # Writes only where the registers accept them, and a case's profile first
        open_cycle = window_frozen and not pending and not entry["tap_reset"] and entry["result"] is None
        if open_cycle and setups.get(entry["shown"]):
            operation, index, value = setups[entry["shown"]].pop(0)
            if operation == "reset":
                entry["tap_reset"] = 1
            else:
                entry["write"] = (operation, value)
                entry["index"] = index
        elif open_cycle and "setup" not in plan and rng.randint(0, 99) < write_percent:
            index = rng.randrange(FILTERS * taps)
            entry["write"] = (rng.choice(["re", "im"]), random_write_value(rng))
            entry["index"] = index
        entry["freeze"] = window_frozen

        # Outputs of the cycle
        index = entry["index"]
        rdata = bank[index // taps][index % taps] if index < FILTERS * taps else None
        report_valid = bool(entry["report"] and report is not None)
        restart = int(entry["tap_reset"] or (report_valid and (report["los"] or report["reload"]
                                                                  or report["reinit"])))
        expected.append({
            "pending": int(pending),
            "report_valid": int(report_valid),
            "report": report if report_valid else None,
            "rdata": rdata,
            "fir": list(fir),
            "restart": restart,
            "moved": int(c in moved_cycles),
        })

        # Next state
        result = entry["result"]
        if result is not None:
            report = dict(result, shift=0, measured=int(not result["freeze"]), centroid_x=0, centroid_y=0)
            if not result["freeze"]:
                assert pending and after_last is not None
                pending_set = form_update(after_last, result["grad"], result, taps)
                rows, earlier, why = centre_decision(sums, result)
                if rows is not None:
                    pending_set = move_rows(pending_set, (XX, XY, YX, YY) if rows == "both" else (YX, YY),
                                            earlier, taps)
                    moved_cycles.add(c + MOVED_DELAY)
                    report["shift"] = 1
                    stats["moves_" + rows] += 1
                stats["ties"] += why == "tie"
                report["centroid_x"] = centroid(*sums[0])
                report["centroid_y"] = centroid(*sums[1])
                stats["negative_centroids"] += report["centroid_x"] < 0 or report["centroid_y"] < 0
            if entry["case"]:
                outcomes[entry["case"]] = (rows, earlier, why, report["centroid_x"], report["centroid_y"], sums) \
                    if not result["freeze"] else (None, False, "not allowed", 0, 0, None)
        if entry["tap_reset"]:
            if pending:
                replaced = True
                stats["resets_inside"] += 1
            else:
                bank = spike(taps)
                stats["resets_outside"] += 1
        if entry["write"] is not None:
            part, value = entry["write"]
            re, im = bank[entry["index"] // taps][entry["index"] % taps]
            bank[entry["index"] // taps][entry["index"] % taps] = (value, im) if part == "re" else (re, value)
            stats["writes"] += 1
        if entry["report"]:
            if pending:
                bank = spike(taps) if replaced else [list(row) for row in pending_set]
                stats["loads"] += 1
                stats["saturated"] += sum(part in (ACC_MIN, ACC_MAX) for row in bank for v in row for part in v)
                stats["moves_replaced"] += int(replaced and report is not None and report["shift"])
            if report_valid:
                stats["reports"] += 1
                stats["restarts"] += restart
            report = None
            pending = False
            replaced = False
            pending_set = None
        if entry["last"] and not window_frozen:
            pending = True
            after_last = [list(row) for row in bank]
        if entry["accept"]:
            fir = fir_taps(bank)
        if entry["last"] and not window_frozen:
            sums = measure_rows(fir, taps)
    check_cases(outcomes, setups, taps)
    return expected, stats


def check_cases(outcomes, setups, taps):
    """Each row-centring case reached the decision it is there for."""
    assert all(not operations for operations in setups.values()), "a profile was not written in full"
    for case in centre_cases(taps):
        rows, earlier, why, centroid_x, centroid_y, sums = outcomes[case["name"]]
        want_rows, want_detail = case["expect"]
        if want_rows is None:
            assert rows is None and why.startswith(want_detail), (case["name"], rows, why)
        else:
            assert rows == want_rows and earlier == want_detail, (case["name"], rows, earlier)
        if "centroids" in case:
            assert (centroid_x, centroid_y) == case["centroids"], (case["name"], centroid_x, centroid_y)
        if case.get("equal_rows"):
            assert sums[0] == sums[1], (case["name"], sums)


RESULT_FIELDS = (("freeze", 1), ("dd", 1), ("window_log", 4), ("mu_cma", 5), ("mu_dd", 5), ("lambda", 5), ("xy_shift", 4),
                 ("xy_align", 1), ("centre", 1), ("centre_tc", CENTRE_LIMIT_WIDTH),
                 ("centre_td", CENTRE_LIMIT_WIDTH), ("los", 1), ("reload", 1), ("reinit", 1),
                 ("dtheta", ANGLE_WIDTH), ("error_power", POWER_WIDTH), ("input_power", INPUT_POWER_WIDTH),
                 ("omega", ANGLE_WIDTH))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="folder for stimulus.txt and expected.txt")
    parser.add_argument("--taps", type=int, default=11)
    parser.add_argument("--windows", type=int, default=160)
    parser.add_argument("--random-cases", type=int, default=16, help="row-centring cases on random profiles")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    taps = args.taps
    if taps < 7 or taps % 4 != 3:
        parser.error("the row-centring cases need 7, 11 or 15 taps")
    cycles, plans = build(rng, args.windows, taps, args.random_cases)
    expected, stats = simulate(rng, cycles, plans, taps, write_percent=30)
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    with open(out / "stimulus.txt", "w") as f:
        for entry in cycles:
            r = entry["result"]
            if r is not None:
                grad = [tuple(v) for row in r["grad"] for v in row]
                f.write("R " + " ".join([hex_word(r[name], bits) for name, bits in RESULT_FIELDS] +
                                        [hex_word(pack_complex(grad, GRAD_WIDTH), 2 * GRAD_WIDTH * len(grad))])
                        + "\n")
            part, value = entry["write"] if entry["write"] is not None else ("none", 0)
            f.write("C " + " ".join([
                hex_word(entry["accept"], 1),
                hex_word(entry["last"], 1),
                hex_word(entry["report"], 1),
                hex_word(entry["freeze"], 1),
                hex_word(int(r is not None), 1),
                hex_word(entry["tap_reset"], 1),
                hex_word(int(part == "re"), 1),
                hex_word(int(part == "im"), 1),
                hex_word(entry["index"], 8),
                hex_word(value, ACC_WIDTH),
            ]) + "\n")

    with open(out / "expected.txt", "w") as f:
        for e in expected:
            report = e["report"] or {"los": 0, "reload": 0, "reinit": 0, "shift": 0, "measured": 0, "centroid_x": 0,
                                     "centroid_y": 0, "error_power": 0, "omega": 0}
            rdata = e["rdata"] or (0, 0)
            f.write(" ".join([
                hex_word(e["pending"], 1),
                hex_word(e["report_valid"], 1),
                hex_word(report["los"], 1),
                hex_word(report["reload"], 1),
                hex_word(report["reinit"], 1),
                hex_word(report["shift"], 1),
                hex_word(report["measured"], 1),
                hex_word(report["centroid_x"], CENTROID_WIDTH),
                hex_word(report["centroid_y"], CENTROID_WIDTH),
                hex_word(report["error_power"], POWER_WIDTH),
                hex_word(report["omega"], ANGLE_WIDTH),
                hex_word(int(e["rdata"] is not None), 1),
                hex_word(rdata[0], ACC_WIDTH),
                hex_word(rdata[1], ACC_WIDTH),
                hex_word(pack_complex(e["fir"], TAP_WIDTH), 2 * TAP_WIDTH * len(e["fir"])),
                hex_word(e["restart"], 1),
                hex_word(e["moved"], 1),
            ]) + "\n")
    print(f"{len(cycles)} cycles, {len(centre_cases(taps))} row-centring cases and {args.random_cases} on random profiles, "
          + ", ".join(f"{v} {k}" for k, v in stats.items()))


if __name__ == "__main__":
    main()
