#!/usr/bin/env python3
"""Writes cycle-by-cycle stimulus and expected outputs for tb_cpr_eq_taps from the tap update rules."""
import argparse
import pathlib
import random

ACC_WIDTH = 24
GRAD_WIDTH = 32
TAP_WIDTH = 12
POWER_WIDTH = 32
ANGLE_WIDTH = 16
FILTERS = 4
XX, XY, YX, YY = 0, 1, 2, 3
K_UPDATE = 56
LATENCY_FORM = 8
ACC_MAX = (1 << (ACC_WIDTH - 1)) - 1
ACC_MIN = -(1 << (ACC_WIDTH - 1))
UNITY = 1 << 22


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
    stepped = [[None] * taps for _ in range(FILTERS)]
    for f in range(FILTERS):
        for k in range(taps):
            parts = []
            for h, g in zip(bank[f][k], grad[f][k]):
                leak = 0 if lam == 0 else rnd(h, lam)
                parts.append(sat(h - rnd(g + leak, mu), ACC_WIDTH))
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
        "los": int(flags == "los"),
        "reload": int(flags == "reload"),
        "reinit": int(flags == "reinit"),
        "dtheta": rng.choice([-(1 << 15), (1 << 15) - 1, rng.randint(-(1 << 15), (1 << 15) - 1),
                              rng.randint(-300, 300)]),
        "error_power": rng.getrandbits(POWER_WIDTH),
        "omega": rng.randint(-(1 << 15), (1 << 15) - 1),
        "grad": grad,
    }


def random_write_value(rng):
    return rng.choice([ACC_MIN, ACC_MAX, ACC_MIN + 1, 0, UNITY, -UNITY, rng.randint(ACC_MIN, ACC_MAX),
                       rng.randint(-4096, 4096)])


def schedule(rng, window_count):
    """Accept pattern, window boundaries and each window's freeze. One entry a cycle."""
    cycles = []
    window_lengths = [rng.choice([64, 64, 64, 65 + rng.randint(0, 60), 128]) for _ in range(window_count)]
    frozen = [int(rng.random() < 0.3) for _ in range(window_count)]
    frozen[0] = 1
    # Before the first beat the window's settings follow the registers
    for _ in range(rng.randint(20, 60)):
        cycles.append({"accept": 0, "window": 0, "position": None})
    accept_percent = 100
    for w, length in enumerate(window_lengths):
        position = 0
        if w % 4 == 0:
            accept_percent = rng.choice([100, 90, 60, 30])
        while position < length:
            accept = rng.randint(0, 99) < accept_percent
            cycles.append({"accept": int(accept), "window": w, "position": position if accept else None})
            if accept:
                position += 1
    return cycles, window_lengths, frozen


def build(rng, window_count, taps):
    cycles, lengths, frozen = schedule(rng, window_count)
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

    # Window results, between the last beat and the report beat less the forming time
    quiet = set()
    for w, c in last_cycle.items():
        if w not in report_cycle:
            continue
        low = c + 1
        high = report_cycle[w] - LATENCY_FORM - 1
        r = rng.choice([low, high, rng.randint(low, high)])
        cycles[r]["result"] = random_result(rng, frozen[w], taps)
        quiet.add(r)

    # Tap resets, at random and on the edges of the pending spans
    for c in range(total):
        edge = cycles[c]["last"] or cycles[c]["report"]
        if c in quiet:
            continue
        if (edge and rng.random() < 0.2) or rng.random() < 0.004:
            cycles[c]["tap_reset"] = 1
    for w, c in last_cycle.items():
        if w in report_cycle and rng.random() < 0.15:
            # two inside one span
            for _ in range(2):
                r = rng.randint(c + 1, report_cycle[w])
                if r not in quiet:
                    cycles[r]["tap_reset"] = 1

    return cycles, frozen


def simulate(rng, cycles, frozen, taps, write_percent):
    """Runs the tap bank's rules a cycle at a time and returns the expected outputs of every cycle."""
    bank = spike(taps)
    fir = fir_taps(bank)
    pending = False
    replaced = False
    pending_set = None
    after_last = None
    report = None
    stats = {"writes": 0, "resets_inside": 0, "resets_outside": 0, "reports": 0, "loads": 0,
             "restarts": 0, "saturated": 0}
    expected = []
    for c, entry in enumerate(cycles):
        window_frozen = frozen[entry["shown"]]
        # Writes only where the registers accept them
        if (window_frozen and not pending and not entry["tap_reset"] and entry["result"] is None
                and rng.randint(0, 99) < write_percent):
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
        })

        # Next state
        result = entry["result"]
        if result is not None:
            report = result
            if not result["freeze"]:
                assert pending and after_last is not None
                pending_set = form_update(after_last, result["grad"], result, taps)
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
    return expected, stats


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="folder for stimulus.txt and expected.txt")
    parser.add_argument("--taps", type=int, default=11)
    parser.add_argument("--windows", type=int, default=160)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    taps = args.taps
    cycles, frozen = build(rng, args.windows, taps)
    expected, stats = simulate(rng, cycles, frozen, taps, write_percent=30)
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    with open(out / "stimulus.txt", "w") as f:
        for entry in cycles:
            r = entry["result"]
            if r is not None:
                grad = [tuple(v) for row in r["grad"] for v in row]
                f.write("R " + " ".join([
                    hex_word(r[name], bits) for name, bits in (
                        ("freeze", 1), ("dd", 1), ("mu_cma", 5), ("mu_dd", 5), ("lambda", 5), ("xy_shift", 4),
                        ("xy_align", 1), ("los", 1), ("reload", 1), ("reinit", 1), ("dtheta", ANGLE_WIDTH),
                        ("error_power", POWER_WIDTH), ("omega", ANGLE_WIDTH))
                ] + [hex_word(pack_complex(grad, GRAD_WIDTH), 2 * GRAD_WIDTH * len(grad))]) + "\n")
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
            report = e["report"] or {"los": 0, "reload": 0, "reinit": 0, "error_power": 0, "omega": 0}
            rdata = e["rdata"] or (0, 0)
            f.write(" ".join([
                hex_word(e["pending"], 1),
                hex_word(e["report_valid"], 1),
                hex_word(report["los"], 1),
                hex_word(report["reload"], 1),
                hex_word(report["reinit"], 1),
                hex_word(report["error_power"], POWER_WIDTH),
                hex_word(report["omega"], ANGLE_WIDTH),
                hex_word(int(e["rdata"] is not None), 1),
                hex_word(rdata[0], ACC_WIDTH),
                hex_word(rdata[1], ACC_WIDTH),
                hex_word(pack_complex(e["fir"], TAP_WIDTH), 2 * TAP_WIDTH * len(e["fir"])),
                hex_word(e["restart"], 1),
            ]) + "\n")
    print(f"{len(cycles)} cycles, " + ", ".join(f"{v} {k}" for k, v in stats.items()))


if __name__ == "__main__":
    main()
