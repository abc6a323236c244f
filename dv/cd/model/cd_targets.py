#!/usr/bin/env python3
"""Checks the specification's accuracy targets on the beats the RTL delivered for one case folder."""
import argparse
import json
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import cd_channel as ch  # noqa: E402
import cd_metrics as mt  # noqa: E402

TARGET_KEYS = {"measure", "error_ratio_db_min", "penalty_db_max"}
META_KEYS = {"modulation", "dispersion_ps_nm", "rolloff", "rms", "build", "samples", "beats", "chirp", "edge",
             "sym_x", "sym_y"}


def unpack_beat(text, samples):
    """X and Y samples of one beat in hex, {y, x} with sample 0 in the least significant position."""
    digits = 2 * samples * 4
    if len(text) != digits:
        raise ValueError(f"a beat of {len(text)} hex digits, expected {digits}")
    raw = np.frombuffer(bytes.fromhex(text), dtype=np.uint8).astype(np.int64)
    raw = np.where(raw >= 128, raw - 256, raw).reshape(2, samples, 2)
    y = raw[0, ::-1]
    x = raw[1, ::-1]
    return x[:, 0] + 1j * x[:, 1], y[:, 0] + 1j * y[:, 1]


def pack_beat(x, y):
    """The hex of one beat, the inverse of unpack_beat."""
    parts = []
    for samples in (y, x):
        for value in np.asarray(samples)[::-1]:
            parts += [int(value.real) & 0xFF, int(value.imag) & 0xFF]
    return bytes(parts).hex()


def read_received(path, samples, beats):
    """The delivered beats as X and Y sample streams. A reset is allowed only ahead of the first beat."""
    if not path.exists():
        raise FileNotFoundError(f"{path.name} is missing, so the simulation did not run or wrote nothing")
    xs, ys = [], []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        if line == "X":
            if xs:
                raise ValueError(f"{path.name} line {number}: a reset after {len(xs)} beats")
            continue
        try:
            x, y = unpack_beat(line, samples)
        except ValueError as err:
            raise ValueError(f"{path.name} line {number}: {err}") from None
        xs.append(x)
        ys.append(y)
    if len(xs) != beats:
        raise ValueError(f"{path.name} holds {len(xs)} beats, the case plays {beats}")
    return np.concatenate(xs), np.concatenate(ys)


def read_targets(path):
    """(name, targets, setup) of targets.json, which holds either the targets or the whole definition."""
    if not path.exists():
        raise FileNotFoundError(f"{path.name} is missing")
    content = json.loads(path.read_text())
    if "targets" in content:
        name, targets, setup = content.get("name"), content["targets"], content.get("setup")
    else:
        name, targets, setup = None, content, None
    unknown = set(targets) - TARGET_KEYS
    if unknown:
        raise ValueError(f"unknown target keys {sorted(unknown)}")
    if "measure" not in targets or not set(targets) & (TARGET_KEYS - {"measure"}):
        raise ValueError("the targets give no measure range or no limit")
    return name, targets, setup


def read_case(folder):
    name, targets, setup = read_targets(folder / "targets.json")
    path = folder / "inputs.npz"
    if not path.exists():
        raise FileNotFoundError(f"{path.name} is missing")
    x, y, meta = ch.read_inputs(path)
    missing = META_KEYS - set(meta)
    if missing:
        raise ValueError(f"{path.name} lacks {sorted(missing)}")
    count = int(meta["beats"]) * int(meta["samples"])
    for samples in (x, y):
        if len(samples) != count:
            raise ValueError(f"{path.name} holds {len(samples)} samples a polarization, expected {count}")
        parts = np.concatenate([samples.real, samples.imag])
        if np.any(parts != np.rint(parts)) or parts.min() < -128 or parts.max() > 127:
            raise ValueError(f"{path.name} holds samples that are not 8-bit integers")
    if setup is not None:
        for key in ("chirp", "edge"):
            if int(setup[key]) & 0xFFFFFFFF != int(meta[key]) & 0xFFFFFFFF:
                raise ValueError(f"setup {key} {setup[key]} differs from the channel's {meta[key]}")
    return name or folder.name, targets, x, y, meta


ROW_HEADER = ["case", "output", "ps/nm", "roll-off", "rms", "error dB", "Q dB", "ideal Q dB", "penalty dB",
              "result"]


def row(name, label, meta, result):
    penalty = f"{result['penalty_db']:+.3f} ({result['penalty_se_db']:.3f})"
    return [name, label, f"{meta['dispersion_ps_nm']:+.0f}", f"{meta['rolloff']:.2f}", f"1/{1 / meta['rms']:.0f}",
            f"{result['error_ratio_db']:.2f}", f"{result['q_db']:.3f}", f"{result['q_ideal_db']:.3f}", penalty,
            "MISS" if result["misses"] else "ok"]


def show(rows, targets=None):
    widths = [max(len(str(r[i])) for r in [ROW_HEADER] + rows) for i in range(len(ROW_HEADER))]
    for values in [ROW_HEADER] + rows:
        print("  " + "  ".join(str(v).ljust(w) for v, w in zip(values, widths)))
    if targets:
        limits = []
        if "error_ratio_db_min" in targets:
            limits.append(f"error ratio at least {targets['error_ratio_db_min']} dB")
        if "penalty_db_max" in targets:
            limits.append(f"|penalty| at most {targets['penalty_db_max']} dB")
        print(f"  limits: {', '.join(limits)}; measured over output beats {targets['measure'][0]} to "
              f"{targets['measure'][1] - 1}, penalty standard error in parentheses")


def check(folder, with_model=False):
    name, targets, x, y, meta = read_case(folder)
    out_x, out_y = read_received(folder / "received.txt", int(meta["samples"]), int(meta["beats"]))
    result = mt.measure(out_x, out_y, x, y, meta, targets)
    rows = [row(name, "rtl", meta, result)]
    if with_model:
        model_x, _ = mt.model_output(x, meta["chirp"], meta["edge"], meta["build"])
        model_y, _ = mt.model_output(y, meta["chirp"], meta["edge"], meta["build"])
        rows.append(row(name, "model", meta, mt.measure(model_x, model_y, x, y, meta, targets)))
    show(rows, targets)
    return name, result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="case folder holding targets.json, inputs.npz and received.txt")
    parser.add_argument("--model", action="store_true", help="also show the bit-true model's figures")
    args = parser.parse_args()
    folder = pathlib.Path(args.case).resolve()
    try:
        name, result = check(folder, args.model)
    except (FileNotFoundError, ValueError, KeyError, TypeError) as err:
        print(f"{folder.name}: FAILED, {err}")
        return 1
    if result["misses"]:
        print(f"{name}: FAILED, {'; '.join(result['misses'])}")
        return 1
    if not all(math.isfinite(result[key]) for key in ("q_db", "q_ideal_db", "penalty_db")):
        print(f"{name}: FAILED, the bit error count gives no finite Q")
        return 1
    print(f"{name}: PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
