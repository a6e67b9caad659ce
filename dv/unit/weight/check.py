#!/usr/bin/env python3
"""Hold the book's weights and weighted mids to the exact size-weighted mid in float64."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from wmid_lib import load, weight as weight_steps  # noqa: E402

WEIGHT_FRAC = 12
WMID_W = 45
# Bounds of the estimator's weighted-mid arithmetic, in ticks and in units of u
NARROW_SPREAD = 4
NARROW_BOUND = 2.0 ** -8
WIDE_FACTOR = 2.0 ** -10
WEIGHT_BOUND = 2.0 ** -9
MIN_WEIGHT_ROWS = 10000
MIN_MID_ROWS = 10000


def wrap(value):
    value &= (1 << WMID_W) - 1
    return value - (1 << WMID_W) if value >> (WMID_W - 1) else value


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, type=Path)
    parser.add_argument("--mids-only", action="store_true",
                        help="check only wmid_rows.txt, as the book testbench writes it")
    parser.add_argument("--min-mid-rows", type=int, default=MIN_MID_ROWS)
    args = parser.parse_args()
    failures = 0
    if not args.mids_only:
        failures += check_weights(args.dir)
    failures += check_mids(args.dir, args.min_mid_rows)
    if failures:
        sys.exit(f"weighted mid check: {failures} failures")
    print("weighted mid check passed")


def check_weights(directory):
    failures = 0
    weights = load(directory / "weight_rows.txt", 3)
    if len(weights) < MIN_WEIGHT_ROWS:
        sys.exit(f"only {len(weights)} weight rows, at least {MIN_WEIGHT_ROWS} expected")
    table = np.array(weights, dtype=np.int64)
    bid_qty, ask_qty, weight = table[:, 0], table[:, 1], table[:, 2]
    exact = (bid_qty - ask_qty).astype(np.float64) / (bid_qty + ask_qty).astype(np.float64)
    error = np.abs(weight / 2.0 ** WEIGHT_FRAC - exact)
    worst = int(np.argmax(error))
    print(f"weights: {len(weights)} rows, worst |u - exact| {error[worst] / 2.0 ** -12:.4f} "
          f"units of 2^-12 at bq {bid_qty[worst]} aq {ask_qty[worst]} (bound 8)")
    over = np.flatnonzero(error > WEIGHT_BOUND)
    for row in over[:5]:
        print(f"  weight over the bound: bq {bid_qty[row]} aq {ask_qty[row]} u {weight[row]}")
    failures += len(over)
    steps = [weight_steps(b, a) for b, a, _ in weights]
    mismatch = [i for i, w in enumerate(steps) if w != weights[i][2]]
    for row in mismatch[:5]:
        print(f"  weight not by the steps: bq {weights[row][0]} aq {weights[row][1]} "
              f"u {weights[row][2]}, steps give {steps[row]}")
    return failures + len(mismatch)


def check_mids(directory, min_rows):
    failures = 0
    mids = load(directory / "wmid_rows.txt", 5)
    if len(mids) < min_rows:
        sys.exit(f"only {len(mids)} weighted-mid rows, at least {min_rows} expected")
    table = np.array(mids, dtype=np.int64)
    bid, ask, bid_qty, ask_qty, mid = (table[:, c] for c in range(5))
    spread = (ask - bid).astype(np.float64)
    if np.any(spread <= 0):
        sys.exit("a weighted-mid row with ask not above bid")
    # Distance from the bid, so that large prices cancel exactly in int64
    share = bid_qty.astype(np.float64) / (bid_qty + ask_qty).astype(np.float64)
    error = np.abs((mid - 8192 * bid).astype(np.float64) / 8192.0 - spread * share)
    narrow = spread <= NARROW_SPREAD
    # The specified bound, which is NARROW_BOUND or tighter up to four ticks
    bound = spread * WIDE_FACTOR
    if not narrow.any() or narrow.all():
        sys.exit("weighted-mid rows need both narrow and wide quoted spreads")
    worst_narrow = int(np.argmax(np.where(narrow, error, -1.0)))
    ratio = np.where(narrow, 0.0, error / (spread * WIDE_FACTOR))
    worst_wide = int(np.argmax(ratio))
    print(f"weighted mids: {len(mids)} rows ({int(narrow.sum())} with spread up to "
          f"{NARROW_SPREAD} ticks)")
    print(f"  worst error up to {NARROW_SPREAD} ticks: {error[worst_narrow]:.6g} tick "
          f"(bound {NARROW_BOUND:g}) at bid {bid[worst_narrow]} ask {ask[worst_narrow]} "
          f"bq {bid_qty[worst_narrow]} aq {ask_qty[worst_narrow]}")
    print(f"  worst error beyond: {ratio[worst_wide]:.4f} of (ask - bid) * 2^-10 at bid "
          f"{bid[worst_wide]} ask {ask[worst_wide]} bq {bid_qty[worst_wide]} "
          f"aq {ask_qty[worst_wide]}")
    over = np.flatnonzero(error > bound)
    for row in over[:5]:
        print(f"  mid over the bound: bid {bid[row]} ask {ask[row]} bq {bid_qty[row]} "
              f"aq {ask_qty[row]} m_w {mid[row]}")
    failures += len(over)
    mismatch = 0
    for b, a, bq, aq, m in mids:
        want = wrap(((b + a) << 12) + (a - b) * weight_steps(bq, aq))
        if want != m:
            mismatch += 1
            if mismatch <= 5:
                print(f"  mid not by the steps: bid {b} ask {a} bq {bq} aq {aq} m_w {m}, "
                      f"steps give {want}")
    return failures + mismatch


if __name__ == "__main__":
    main()
