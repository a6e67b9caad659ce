#!/usr/bin/env python3
"""Writes the estimator samples and the weight cases for the model's self-test."""
import argparse
import os
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
MODEL = os.path.join(HERE, "..", "..", "model")
sys.path.insert(0, MODEL)
from wmid_check import weight, wmid  # noqa: E402

QTY_MAX = (1 << 32) - 1
SEED = 20261221


def quantity_pairs(rng):
    """Quantity pairs at the extremes of the weight's steps, each in both orders."""
    pairs = [(1, 1), (4096, 4096), (12345, 12345), (1 << 31, 1 << 31), (QTY_MAX, QTY_MAX),
             (1, QTY_MAX), (1048574, 1), (255, 1), (3, 1), (2, 1)]
    # every leading-one position, alone and with a second quantity below it
    for position in range(32):
        top = 1 << position
        pairs += [(top, 1), (top, top), ((top << 1) - 1, 1), ((top << 1) - 1, (top << 1) - 1)]
        pairs.append((top, int(rng.integers(1, top + 1))))
        pairs.append((top | int(rng.integers(0, top)), int(rng.integers(1, top + 1))))
    # sums just below each power of two, split evenly and lopsided
    for power in range(2, 33):
        total = (1 << power) - 1
        half = total // 2
        pairs += [(half + 1, total - half - 1), (total - 1, 1)]
        if total - 2 >= 1:
            pairs.append((total - 2, 2))
        first = int(rng.integers(1, total))
        pairs.append((first, total - first))
    # books lopsided past 2,048 to 1, where saturation can act
    for ratio in (2047, 2048, 2049, 2500, 3000, 4095, 4096, 4097, 8191, 65535, 1 << 20):
        for small in (1, 2, 3, 7, 255, 1000):
            if small * ratio <= QTY_MAX:
                pairs.append((small * ratio, small))
                pairs.append((small * ratio - 1, small))
                pairs.append((small * ratio + 1, small))
    for _ in range(2000):
        pairs.append((int(rng.integers(1, 1 << int(rng.integers(1, 33)))),
                      int(rng.integers(1, 1 << int(rng.integers(1, 33))))))
    both = []
    for bid_qty, ask_qty in pairs:
        bid_qty = min(max(bid_qty, 1), QTY_MAX)
        ask_qty = min(max(ask_qty, 1), QTY_MAX)
        both += [(bid_qty, ask_qty), (ask_qty, bid_qty)]
    return both


def prices(rng):
    """Quotes of narrow and wide spreads, both signs and the price limits."""
    roll = rng.random()
    if roll < 0.05:
        return -(1 << 31), (1 << 31) - 1
    if roll < 0.15:
        bid = int(rng.integers(-(1 << 31), (1 << 31) - 1))
        return bid, int(rng.integers(bid + 1, 1 << 31))
    bid = int(rng.integers(-200000, 200000))
    return bid, bid + int(rng.choice([1, 2, 3, 4, 5, 8, 16, 1000]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    status = subprocess.call([sys.executable, os.path.join(MODEL, "ewma_check.py"), "gen",
                              "--out", args.out])
    if status:
        return status
    rng = np.random.default_rng(SEED)
    with open(os.path.join(args.out, "weight_in.txt"), "w") as out:
        for bid_qty, ask_qty in quantity_pairs(rng):
            bid, ask = prices(rng)
            out.write("%d %d %d %d %d %d\n" % (bid_qty, ask_qty, weight(bid_qty, ask_qty), bid, ask,
                                               wmid(bid, ask, bid_qty, ask_qty)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
