#!/usr/bin/env python3
"""Hold the estimator's trajectories to a float64 EWMA, and the testbench's weighted mids to the exact ones."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from wmid_lib import load, weight  # noqa: E402

K_MIN = 2
K_MAX = 16
MIN_SAMPLES = 1000
STATE_SCALE = 2.0 ** 24
# 2^-8 tick, in half ticks
MEAN_BOUND = 2.0 ** -7
VAR_BOUND = 0.01
FIELDS = ("pair", "legs", "weighted", "k", "beta", "beta_c", "mid_a", "mid_b", "mid_c", "seed_var",
          "warm_len",
          "mu", "v")
COL = {name: index for index, name in enumerate(FIELDS)}
KINDS = {(2, 0): "pairs", (3, 0): "baskets", (2, 1): "weighted pairs", (3, 1): "weighted baskets"}
WMID_FIELDS = ("bid", "ask", "bq", "aq", "u", "m")
WMID_COL = {name: index for index, name in enumerate(WMID_FIELDS)}
MID_FRAC = 12
# |u - exact ratio| in units of 2^-12
WEIGHT_BOUND = 2 ** (MID_FRAC - 9)


def check_wmids(rows):
    """Every weighted mid that the testbench sent, against this file's own
    weight and the exact size-weighted mid."""
    bad = []
    worst_narrow = 0.0
    worst_relative = 0.0
    for r in rows:
        bid, ask, bq, aq, u, m = (int(r[WMID_COL[name]]) for name in WMID_FIELDS)
        if not (0 < bq < 2 ** 32 and 0 < aq < 2 ** 32 and bid <= ask):
            bad.append(f"bid {bid} ask {ask} bq {bq} aq {aq}: not a valid BBO")
            continue
        total = bq + aq
        if u != weight(bq, aq):
            bad.append(f"bq {bq} aq {aq}: u {u}, expected {weight(bq, aq)}")
        if m != ((bid + ask) << MID_FRAC) + (ask - bid) * u:
            bad.append(f"bid {bid} ask {ask} u {u}: m {m}")
        # |u/4096 - (bq - aq)/S| <= 2^-9, in integers
        if abs(u * total - 4096 * (bq - aq)) > WEIGHT_BOUND * total:
            bad.append(f"bq {bq} aq {aq}: u {u} off the exact ratio by more than 2^-9")
        # m / 8192 ticks against (bid aq + ask bq) / S ticks, bound (ask - bid) 2^-10 tick
        err = abs(m * total - 8192 * (bid * aq + ask * bq))
        if err * 1024 > (ask - bid) * 8192 * total:
            bad.append(f"bid {bid} ask {ask} bq {bq} aq {aq}: m {m} off the exact mid")
        if ask - bid <= 4 and err * 256 > 8192 * total:
            bad.append(f"bid {bid} ask {ask} bq {bq} aq {aq}: m {m} off by more than 2^-8 tick")
        if ask - bid <= 4:
            worst_narrow = max(worst_narrow, err / (8192 * total))
        if ask > bid:
            worst_relative = max(worst_relative, err / (8192 * total * (ask - bid)))
    return bad, worst_narrow, worst_relative


def spread_of(record):
    """s of the specification, hedge products rounded half up, in 2^-12 half tick."""
    s = int(record[COL["mid_a"]])
    for beta, mid in (("beta", "mid_b"), ("beta_c", "mid_c")):
        s -= (int(record[COL[beta]]) * int(record[COL[mid]]) + 2 ** 11) >> 12
    return s


def check_entry(records):
    k = int(records[0][COL["k"]])
    # Mids in units of 2^-12 half tick, ratios in 2^-12, and no rounding of
    # the products: the spread of the mids themselves, in half ticks. For a
    # plain entry the integer is below 2^62 with twelve zero low bits, so the
    # float64 spread is exact.
    spread = np.array([
        float((int(r[COL["mid_a"]]) << 12) - int(r[COL["beta"]]) * int(r[COL["mid_b"]]) -
              int(r[COL["beta_c"]]) * int(r[COL["mid_c"]])) / 2.0 ** 24 for r in records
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
        "seed_exact": int(records[0][COL["mu"]]) == spread_of(records[0]) << 12,
        "mean_max": float(mean_err.max()),
        "var_max": float(var_rel[after].max()),
        "var_mean": float(var_ref[after].mean()),
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, type=Path)
    args = parser.parse_args()

    rows = np.array(load(args.dir / "est_traj.txt", len(FIELDS)), dtype=object)
    wmids = np.array(load(args.dir / "est_wmid.txt", len(WMID_FIELDS)), dtype=object)

    results = {kind: {} for kind in KINDS}
    entries = {}
    for r in rows:
        entries.setdefault(int(r[COL["pair"]]), []).append(r)
    for pair, records in sorted(entries.items()):
        kinds = set((int(r[COL["legs"]]), int(r[COL["weighted"]])) for r in records)
        if len(kinds) != 1 or len(set(int(r[COL["k"]]) for r in records)) != 1:
            sys.exit(f"entry {pair}: kind, leg count or decay shift changed during the run")
        kind = kinds.pop()
        if kind not in KINDS:
            sys.exit(f"entry {pair}: leg count {kind[0]}, weighted {kind[1]}")
        result = check_entry(records)
        if result["k"] in results[kind]:
            sys.exit(f"decay shift {result['k']} appears on two {KINDS[kind]}")
        results[kind][result["k"]] = result

    failed = 0
    passed = 0
    for kind_key, kind in KINDS.items():
        print(f"{kind}:")
        print(f"{'k':>3} {'samples':>8} {'mean err (half tick)':>22} {'var rel err':>12} "
              f"{'mean var':>10}")
        worst_mean = (0.0, None)
        worst_var = (0.0, None)
        for k in range(K_MIN, K_MAX + 1):
            if k not in results[kind_key]:
                print(f"{k:>3} missing")
                failed += 1
                continue
            r = results[kind_key][k]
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

    bad, worst_narrow, worst_relative = check_wmids(wmids)
    for line in bad[:20]:
        print(f"weighted mid: {line}")
    print(f"weighted mids: {len(wmids)} checked, {len(bad)} wrong, worst error {worst_narrow:.3e} "
          f"tick for quotes up to four ticks wide, {worst_relative:.3e} of the quoted spread in all")
    if bad:
        failed += 1
    else:
        passed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
