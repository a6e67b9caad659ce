#!/usr/bin/env python3
"""Estimator samples for the model's self-test, and checks of its output."""
import argparse
import os
import sys

import numpy as np

SEED = 20261220
K_MIN = 2
K_MAX = 16
W_MAX = 65535
D_MAX = (1 << 27) - 1
S_W = 50

# Accuracy targets: mean within 2^-8 tick, variance within 1%
MEAN_TOL_TICKS = 2.0 ** -8
VAR_TOL_REL = 0.01


def sext(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def zext(value, width):
    return value & ((1 << width) - 1)


class Entry:
    """Spread estimator of one pair or basket, written from the arithmetic's description."""

    def __init__(self, k, beta, theta_in, theta_out, seed_var, warm_len, basket=0, beta_c=0):
        self.k = k
        self.basket = bool(basket)
        self.beta = sext(beta, 16)
        self.beta_c = sext(beta_c, 16) if self.basket else 0
        self.theta_in2 = (theta_in & 0xFF) ** 2
        self.theta_out2 = (theta_out & 0xFF) ** 2
        self.seed_var = zext(seed_var, 32)
        self.warm_len = warm_len & 0xFFFF
        self.legs = 3 if self.basket else 2
        self.clear()
        self.mid = [0, 0, 0]
        self.mu = 0
        self.v = 0
        self.w = 0

    def clear(self):
        self.valid = [False, False, False]
        self.seeded = False

    def update(self, legs, mid, tradable):
        """Takes a leg mask; returns (sampled, seeding, sig, d, d2), sig 0 none, 1 long, 2 short, 3 exit."""
        for leg in range(self.legs):
            if legs >> leg & 1:
                self.mid[leg] = sext(mid, 33)
                self.valid[leg] = True
        if not all(self.valid[:self.legs]):
            return (0, 0, 0, 0, 0)
        s = self.spread()
        if not self.seeded:
            self.mu = s * 4096
            self.v = zext(self.seed_var * 65536, 54)
            self.w = 0
            self.seeded = True
            return (1, 1, 0, 0, 0)
        e = sext(s * 4096 - self.mu, 63)
        d = max(-D_MAX, min(D_MAX, e >> 12))
        d2 = d * d
        rhs_in = zext(self.theta_in2 * (self.v >> 8), 62)
        rhs_out = zext(self.theta_out2 * (self.v >> 8), 62)
        sig = 0
        if self.w >= self.warm_len and tradable:
            if d != 0 and d2 >= rhs_in:
                sig = 1 if d < 0 else 2
            elif d2 < rhs_out:
                sig = 3
        self.mu = sext(self.mu + (e >> self.k), 62)
        self.v = zext(self.v + (sext(d2 - self.v, 55) >> self.k), 54)
        self.w = min(self.w + 1, W_MAX)
        return (1, 0, sig, d, d2)

    def spread(self):
        s = self.mid[0] * 4096 - self.beta * self.mid[1]
        if self.basket:
            s -= self.beta_c * self.mid[2]
        assert -(1 << (S_W - 1)) <= s < (1 << (S_W - 1))
        return s


# ---------------------------------------------------------------------------
# Stimulus
# ---------------------------------------------------------------------------

def accuracy_run(rng, k):
    """A cointegrated pair around realistic prices; both legs move every sample."""
    samples = max(20000, 8 << k)
    warm_len = min(4 << k, W_MAX)
    beta = int(rng.integers(2048, 12288))
    base_b = int(rng.integers(2000, 200000)) * 2
    walk = np.cumsum(rng.normal(0.0, 3.0, samples)).round().astype(np.int64)
    mid_b = base_b + walk
    noise_scale = float(rng.uniform(4.0, 60.0))
    noise = np.zeros(samples)
    ar = rng.normal(0.0, noise_scale, samples)
    for i in range(1, samples):
        noise[i] = 0.9 * noise[i - 1] + ar[i]
    mid_a = np.round(mid_b * (beta / 4096.0) + noise).astype(np.int64)
    header = (k, beta, 40, 8, 4 * 256, warm_len, 1, 0, 0)
    updates = []
    for i in range(samples):
        updates.append((2, int(mid_b[i]), 1))
        updates.append((1, int(mid_a[i]), 1))
    return header, updates


def basket_accuracy_run(rng, k):
    """A cointegrated basket: leg a tracks beta_b * b + beta_c * c, one leg moving an update."""
    samples = max(20000, 8 << k)
    warm_len = min(4 << k, W_MAX)
    beta = int(rng.integers(2048, 12288))
    beta_c = int(rng.choice([-4096, int(rng.integers(-8192, 8192))]))
    base = [int(rng.integers(2000, 200000)) * 2 for _ in range(2)]
    walk = np.cumsum(rng.normal(0.0, 3.0, (samples, 2)), axis=0).round().astype(np.int64)
    mid_b = base[0] + walk[:, 0]
    mid_c = base[1] + walk[:, 1]
    noise_scale = float(rng.uniform(4.0, 60.0))
    noise = np.zeros(samples)
    ar = rng.normal(0.0, noise_scale, samples)
    for i in range(1, samples):
        noise[i] = 0.9 * noise[i - 1] + ar[i]
    mid_a = np.round(mid_b * (beta / 4096.0) + mid_c * (beta_c / 4096.0) + noise).astype(np.int64)
    header = (k, beta, 40, 8, 4 * 256, warm_len, 1, 1, beta_c & 0xFFFF)
    updates = [(4, int(mid_c[0]), 1), (2, int(mid_b[0]), 1)]
    for i in range(samples):
        leg = i % 3
        value = (mid_a, mid_b, mid_c)[leg][i]
        updates.append((1 << leg, int(value), 1))
    return header, updates


def corner_run(rng, basket=False):
    """Extreme prices, saturating deviations, clears and untradable updates.

    A basket's updates may carry two or three legs at once, as when its legs
    share an instrument; a pair's may carry leg c, which it ignores."""
    k = int(rng.integers(K_MIN, K_MAX + 1))
    beta = int(rng.integers(-32768, 32768))
    beta_c = int(rng.integers(-32768, 32768))
    theta_in = int(rng.integers(0, 256))
    theta_out = int(rng.integers(0, theta_in + 1))
    seed_var = int(rng.integers(0, 1 << 32))
    warm_len = int(rng.integers(0, 64))
    header = (k, beta & 0xFFFF, theta_in, theta_out, seed_var, warm_len, 0, int(basket),
              beta_c & 0xFFFF)
    updates = []
    mid = [int(rng.integers(-1000, 1000)) for _ in range(3)]
    for _ in range(3000):
        roll = rng.random()
        if roll < 0.01:
            updates.append(None)
            continue
        legs = int(rng.choice([1, 2, 4, 1, 2, 4, 3, 5, 6, 7]))
        leg = (legs & -legs).bit_length() - 1
        if roll < 0.05:
            value = int(rng.integers(-(1 << 32), 1 << 32))
        elif roll < 0.10:
            value = int(rng.choice([-(1 << 32), (1 << 32) - 1, 0, -1, 1]))
        else:
            value = max(-(1 << 32), min((1 << 32) - 1, mid[leg] + int(rng.integers(-50, 51))))
        for other in range(3):
            if legs >> other & 1:
                mid[other] = value
        updates.append((legs, value, int(rng.random() < 0.9)))
    return header, updates


def gen(out_dir):
    rng = np.random.default_rng(SEED)
    runs = [accuracy_run(rng, k) for k in range(K_MIN, K_MAX + 1)]
    runs += [corner_run(rng) for _ in range(40)]
    runs += [basket_accuracy_run(rng, k) for k in range(K_MIN, K_MAX + 1)]
    runs += [corner_run(rng, basket=True) for _ in range(30)]
    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, "est_in.txt"), "w") as out:
        for run, (header, updates) in enumerate(runs):
            out.write("R %d %s\n" % (run, " ".join(str(x) for x in header)))
            for update in updates:
                if update is None:
                    out.write("C\n")
                else:
                    out.write("U %d %d %d\n" % update)
        out.write("E\n")


# ---------------------------------------------------------------------------
# Checks
# ---------------------------------------------------------------------------

def read_input(path):
    runs = []
    with open(path) as f:
        for line in f:
            word = line.split()
            if word[0] == "R":
                runs.append(([int(x) for x in word[2:]], []))
            elif word[0] == "U":
                runs[-1][1].append(tuple(int(x) for x in word[1:]))
            elif word[0] == "C":
                runs[-1][1].append(None)
    return runs


def read_output(path):
    """Model lines: run index sampled seeding sig d d2 mu v w."""
    dumped = {}
    with open(path) as f:
        for line in f:
            word = line.split()
            if not word:
                continue
            if len(word) != 10:
                raise ValueError("unparsed model line: %r" % line)
            value = tuple(int(x) for x in word)
            dumped[(value[0], value[1])] = value[2:]
    return dumped


def check(run_dir):
    runs = read_input(os.path.join(run_dir, "est_in.txt"))
    dumped = read_output(os.path.join(run_dir, "est_out.txt"))
    passed = 0
    failed = 0
    compared = 0
    for run, (header, updates) in enumerate(runs):
        k, beta, theta_in, theta_out, seed_var, warm_len, accuracy, basket, beta_c = header
        pair = Entry(k, beta, theta_in, theta_out, seed_var, warm_len, basket, beta_c)
        mismatches = 0
        first_bad = None
        trace = []
        for index, update in enumerate(updates):
            if update is None:
                pair.clear()
                continue
            sampled, seeding, sig, d, d2 = pair.update(*update)
            expect = (sampled, seeding, sig, d, d2, pair.mu, pair.v, pair.w)
            if sampled:
                trace.append((index, pair.mid[0], pair.mid[1], pair.mid[2]))
            got = dumped.get((run, index))
            if got is None:
                continue
            compared += 1
            if got != expect:
                mismatches += 1
                if first_bad is None:
                    first_bad = (index, got, expect)
        if mismatches:
            failed += 1
            print("FAIL run %d: %d dumped updates differ from the Python estimator, first at "
                  "update %d: model %s, python %s" % (run, mismatches, *first_bad))
        else:
            passed += 1
        if accuracy:
            ok = float_check(run, header, trace, dumped)
            passed += ok
            failed += not ok
    if compared == 0:
        print("FAIL no model output compared")
        failed += 1
    print("ewma_check: %d model lines compared" % compared)
    print("%d passed, %d failed" % (passed, failed))
    return failed == 0


def float_check(run, header, trace, dumped):
    """Model mean and variance against a float64 EWMA of the same spreads."""
    k, beta, _, _, seed_var, warm_len, _, basket, beta_c = header
    alpha = 2.0 ** -k
    beta_f = sext(beta, 16) / 4096.0
    beta_c_f = sext(beta_c, 16) / 4096.0 if basket else 0.0
    mu_f = var_f = 0.0
    worst_mean = worst_var = 0.0
    points = 0
    for sample, (index, mid_a, mid_b, mid_c) in enumerate(trace):
        s_ticks = (mid_a - beta_f * mid_b - beta_c_f * mid_c) / 2.0
        if sample == 0:
            mu_f = s_ticks
            var_f = seed_var * 2.0 ** -8 / 4.0
            continue
        dev = s_ticks - mu_f
        mu_f += dev * alpha
        var_f += (dev * dev - var_f) * alpha
        got = dumped.get((run, index))
        if sample <= warm_len or got is None:
            continue
        points += 1
        mu_ticks = got[5] * 2.0 ** -25
        var_ticks = got[6] * 2.0 ** -26
        worst_mean = max(worst_mean, abs(mu_ticks - mu_f))
        worst_var = max(worst_var, abs(var_ticks - var_f) / var_f)
    ok = points > 0 and worst_mean <= MEAN_TOL_TICKS and worst_var <= VAR_TOL_REL
    print("%s %s k=%2d: %6d points after %5d warm-up samples, worst mean error %.3e tick "
          "(limit %.3e), worst variance error %.3e%% (limit 1%%)"
          % ("ok  " if ok else "FAIL", "basket" if basket else "pair  ", k, points, warm_len,
             worst_mean, MEAN_TOL_TICKS, worst_var * 100.0))
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["gen", "check"])
    parser.add_argument("--dir", "--out", dest="dir", required=True)
    args = parser.parse_args()
    if args.mode == "gen":
        gen(args.dir)
        return 0
    try:
        return 0 if check(args.dir) else 1
    except (OSError, ValueError) as err:
        print("FAIL %s" % err)
        return 1


if __name__ == "__main__":
    sys.exit(main())
