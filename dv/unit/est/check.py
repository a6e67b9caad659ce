#!/usr/bin/env python3
"""Hold the estimator's mean and variance trajectories, pairs and baskets, to a float64 EWMA."""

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
FIELDS = ("pair", "legs", "k", "beta", "beta_c", "mid_a", "mid_b", "mid_c", "seed_var", "warm_len",
          "mu", "v")
COL = {name: index for index, name in enumerate(FIELDS)}
KINDS = {2: "pairs", 3: "baskets"}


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


def check_entry(records):
    k = int(records[0][COL["k"]])
    # s in units of 2^-12 half tick is an integer below 2^50, so the float64
    # spread is exact
    spread = np.array([
        float((int(r[COL["mid_a"]]) << 12) - int(r[COL["beta"]]) * int(r[COL["mid_b"]]) -
              int(r[COL["beta_c"]]) * int(r[COL["mid_c"]])) / 4096.0 for r in records
    ])
    mu_dut = np.array([float(r[COL["mu"]]) for r in records]) / STATE_SCALE
    var_dut = np.array([float(r[COL["v"]]) for r in records]) / STATE_SCALE
    warm_len = int(records[0][COL["warm_len"]])

    mu = spread[0]
    var = float(records[0][COL["seed_var"]]) / 256.0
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

    results = {legs: {} for legs in KINDS}
    for pair in sorted(set(int(p) for p in rows[:, COL["pair"]])):
        records = [r for r in rows if int(r[COL["pair"]]) == pair]
        if len(set((int(r[COL["legs"]]), int(r[COL["k"]])) for r in records)) != 1:
            sys.exit(f"entry {pair}: leg count or decay shift changed during the run")
        legs = int(records[0][COL["legs"]])
        if legs not in KINDS:
            sys.exit(f"entry {pair}: leg count {legs}")
        result = check_entry(records)
        if result["k"] in results[legs]:
            sys.exit(f"decay shift {result['k']} appears on two {KINDS[legs]}")
        results[legs][result["k"]] = result

    failed = 0
    passed = 0
    for legs, kind in KINDS.items():
        print(f"{kind}:")
        print(f"{'k':>3} {'samples':>8} {'mean err (half tick)':>22} {'var rel err':>12} "
              f"{'mean var':>10}")
        worst_mean = (0.0, None)
        worst_var = (0.0, None)
        for k in range(K_MIN, K_MAX + 1):
            if k not in results[legs]:
                print(f"{k:>3} missing")
                failed += 1
                continue
            r = results[legs][k]
            ok = (r["samples"] >= MIN_SAMPLES and r["seed_exact"] and r["mean_max"] <= MEAN_BOUND
                  and r["var_max"] <= VAR_BOUND)
            print(f"{k:>3} {r['samples']:>8} {r['mean_max']:>22.3e} {r['var_max']:>12.3e} "
                  f"{r['var_mean']:>10.1f} {'ok' if ok else 'FAIL'}")
            worst_mean = max(worst_mean, (r["mean_max"], k), key=lambda x: x[0])
            worst_var = max(worst_var, (r["var_max"], k), key=lambda x: x[0])
            if ok:
                passed += 1
            else:
                failed += 1
        print(f"{kind}: worst mean error {worst_mean[0]:.3e} half tick at k = {worst_mean[1]} "
              f"(bound {MEAN_BOUND:.3e}), worst variance error {worst_var[0]:.3e} at "
              f"k = {worst_var[1]} (bound {VAR_BOUND})")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
