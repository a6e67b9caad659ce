#!/usr/bin/env python3
"""Hold the estimator's mean and variance trajectories to a float64 EWMA."""

import argparse
import sys
from pathlib import Path

import numpy as np

K_MIN = 2
K_MAX = 16
MIN_SAMPLES = 1000
STATE_SCALE = 2.0 ** 24
# 2^-8 tick, in half ticks
MEAN_BOUND = 2.0 ** -7
VAR_BOUND = 0.01
FIELDS = ("pair", "k", "beta", "mid_a", "mid_b", "seed_var", "warm_len", "mu", "v")


def load(path):
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        parts = line.split()
        if len(parts) != len(FIELDS):
            sys.exit(f"{path}:{number}: expected {len(FIELDS)} fields, got {len(parts)}")
        try:
            rows.append([int(p) for p in parts])
        except ValueError:
            sys.exit(f"{path}:{number}: not an integer record")
    if not rows:
        sys.exit(f"{path}: no trajectory records")
    return np.array(rows, dtype=object)


def check_pair(records):
    k = int(records[0][1])
    beta = float(records[0][2]) / 4096.0
    # Exact in float64: mids are 33 bits and beta 16 bits
    spread = np.array([float(r[3]) - beta * float(r[4]) for r in records])
    mu_dut = np.array([float(r[7]) for r in records]) / STATE_SCALE
    var_dut = np.array([float(r[8]) for r in records]) / STATE_SCALE
    warm_len = int(records[0][6])

    mu = spread[0]
    var = float(records[0][5]) / 256.0
    mu_ref = np.empty(len(records))
    var_ref = np.empty(len(records))
    mu_ref[0] = mu
    var_ref[0] = var
    for i in range(1, len(records)):
        err = spread[i] - mu
        mu = mu + err / 2.0 ** k
        var = var + (err * err - var) / 2.0 ** k
        mu_ref[i] = mu
        var_ref[i] = var

    mean_err = np.abs(mu_dut - mu_ref)
    var_rel = np.abs(var_dut - var_ref) / var_ref
    after = slice(warm_len + 1, None)
    return {
        "k": k,
        "samples": len(records),
        "seed_exact": mu_dut[0] == spread[0],
        "mean_max": float(mean_err.max()),
        "var_max": float(var_rel[after].max()),
        "var_mean": float(var_ref[after].mean()),
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, type=Path)
    args = parser.parse_args()

    path = args.dir / "est_traj.txt"
    if not path.is_file():
        sys.exit(f"{path}: missing")
    rows = load(path)

    results = {}
    for pair in sorted(set(int(p) for p in rows[:, 0])):
        records = [r for r in rows if int(r[0]) == pair]
        if len(set(int(r[1]) for r in records)) != 1:
            sys.exit(f"pair {pair}: decay shift changed during the run")
        result = check_pair(records)
        if result["k"] in results:
            sys.exit(f"decay shift {result['k']} appears on two pairs")
        results[result["k"]] = result

    failed = 0
    passed = 0
    print(f"{'k':>3} {'samples':>8} {'mean err (half tick)':>22} {'var rel err':>12} {'mean var':>10}")
    for k in range(K_MIN, K_MAX + 1):
        if k not in results:
            print(f"{k:>3} missing")
            failed += 1
            continue
        r = results[k]
        ok = (r["samples"] >= MIN_SAMPLES and r["seed_exact"] and r["mean_max"] <= MEAN_BOUND
              and r["var_max"] <= VAR_BOUND)
        print(f"{k:>3} {r['samples']:>8} {r['mean_max']:>22.3e} {r['var_max']:>12.3e} "
              f"{r['var_mean']:>10.1f} {'ok' if ok else 'FAIL'}")
        if ok:
            passed += 1
        else:
            failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
