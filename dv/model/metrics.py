#!/usr/bin/env python3
"""Bit error rate, BER-derived Q and slip bursts of delivered beats against the transmitted bits."""
import argparse
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import cpr_model as cm  # noqa: E402

BURST_BITS = 11


def q_from_ber(ber):
    """Q in dB with BER = erfc(Q / sqrt(2)) / 2. SciPy is imported here so the model runs without it."""
    if ber <= 0:
        return math.inf
    if ber >= 0.5:
        return -math.inf
    from scipy.special import erfcinv
    return 20 * math.log10(math.sqrt(2) * float(erfcinv(2 * ber)))


def bursts(errors):
    """Counts runs of BURST_BITS or more consecutive bit errors in a 1-D boolean array."""
    errors = np.asarray(errors, dtype=np.int8)
    edges = np.diff(np.r_[0, errors, 0])
    starts = np.flatnonzero(edges == 1)
    ends = np.flatnonzero(edges == -1)
    return int(np.sum(ends - starts >= BURST_BITS))


def hard_bits(hard, nbits=2):
    """(beats, LANES) hard decisions to (beats * LANES, nbits) bits, bit 0 (in-phase sign) first."""
    hard = np.asarray(hard).reshape(-1)
    return np.stack([(hard >> b) & 1 for b in range(nbits)], axis=-1)


def measure(hard_x, hard_y, bits_x, bits_y, keep=None, bits_per_symbol=None):
    """Counts errors over the symbols where keep is true. Bursts are counted per polarization in symbol
    order, bit 0 first, over the kept symbols only. The transmitted bits have 2 columns (QPSK) or 4
    (16QAM, with zero outer-level bits on QPSK symbols); bits_per_symbol then gives the bits each symbol
    really carries, for the total."""
    nbits = np.asarray(bits_x).shape[-1]
    rx = [hard_bits(hard_x, nbits), hard_bits(hard_y, nbits)]
    tx = [np.asarray(bits_x).reshape(-1, nbits), np.asarray(bits_y).reshape(-1, nbits)]
    if keep is None:
        keep = np.ones(len(rx[0]), dtype=bool)
    errors = 0
    burst_count = 0
    for r, t in zip(rx, tx):
        wrong = (r != t)[keep]
        errors += int(wrong.sum())
        burst_count += bursts(wrong.reshape(-1))
    if bits_per_symbol is None:
        total = 2 * nbits * int(keep.sum())
    else:
        total = 2 * int(np.asarray(bits_per_symbol).reshape(-1)[keep].sum())
    ber = errors / total if total else math.nan
    return {"bits": total, "errors": errors, "ber": ber, "bursts": burst_count}


def read_received(path, stim_path):
    """Maps every beat of received.txt to its index in the stimulus. Returns (indices, hard_x, hard_y)."""
    sizes = [0]
    for line in pathlib.Path(stim_path).read_text().splitlines():
        if line.startswith("B "):
            sizes[-1] += 1
        elif line.startswith("X"):
            sizes.append(0)
    offsets = np.cumsum([0] + sizes)
    indices, hx, hy = [], [], []
    segment = 0
    count = 0
    for line in pathlib.Path(path).read_text().split():
        if line == "X":
            segment += 1
            count = 0
            continue
        if segment >= len(sizes) or count >= sizes[segment]:
            raise ValueError("received.txt holds more beats than the stimulus")
        beat = cm.unpack_out_beat(line)
        indices.append(offsets[segment] + count)
        hx.append(beat["hard_x"])
        hy.append(beat["hard_y"])
        count += 1
    return np.array(indices, dtype=np.int64), np.array(hx), np.array(hy)


def keep_mask(indices, pilot, skip=0, data_only=False):
    lanes = cm.LANES
    keep = np.ones((len(indices), lanes), dtype=bool)
    if skip:
        keep[indices < skip] = False
    if data_only:
        keep &= ~pilot.reshape(-1, lanes)[indices]
    return keep.reshape(-1)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="case folder holding stim.txt and tx.npz")
    parser.add_argument("--received", help="received.txt of the testbench (default: the model's output)")
    parser.add_argument("--skip", type=int, default=0, help="leave out the first beats of the stimulus")
    parser.add_argument("--data-only", action="store_true", help="leave out pilot symbols")
    parser.add_argument("--float", action="store_true", help="also run the double-precision model")
    args = parser.parse_args()
    folder = pathlib.Path(args.case)
    tx = np.load(folder / "tx.npz")
    nbits = tx["bits_x"].shape[-1]
    bits_x = tx["bits_x"].reshape(-1, cm.LANES, nbits)
    bits_y = tx["bits_y"].reshape(-1, cm.LANES, nbits)
    pilot = tx["pilot"]
    per_symbol = np.where(tx["qam"], 4, 2).reshape(-1, cm.LANES) if "qam" in tx else None
    if "diff" in tx and bool(tx["diff"]):
        # Decoded pilot lanes carry no data
        args.data_only = True

    engine, out, _, _ = cm.run_stim((folder / "stim.txt").read_text().splitlines())
    rows = []
    if args.received:
        idx, hx, hy = read_received(args.received, folder / "stim.txt")
        rows.append(("rtl", idx, hx, hy))
    idx = np.arange(out["n"])
    rows.append(("model", idx, out["hard_x"], out["hard_y"]))
    if args.float:
        fo = cm.run_float(engine.records)
        rows.append(("float", idx, fo["hard_x"], fo["hard_y"]))
    for name, idx, hx, hy in rows:
        keep = keep_mask(idx, pilot, args.skip, args.data_only)
        result = measure(hx, hy, bits_x[idx], bits_y[idx], keep,
                         None if per_symbol is None else per_symbol[idx])
        q = q_from_ber(result["ber"]) if result["bits"] else math.nan
        print(f"{name}: beats {len(idx)} bits {result['bits']} errors {result['errors']} "
              f"ber {result['ber']:.3e} q {q:.2f} dB bursts {result['bursts']}")


if __name__ == "__main__":
    main()
