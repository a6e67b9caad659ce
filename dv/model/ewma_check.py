#!/usr/bin/env python3
"""Estimator samples for the model's self-test, and checks of estimator output.

usage:
  ewma_check.py gen --dir DIR     write DIR/est_in.txt for the model's replay
  ewma_check.py check --dir DIR   check DIR/est_out.txt and DIR/est_traj_weighted.bin
  ewma_check.py traj [--any-k] [--min-samples N] FILE...

gen and check belong to the model's self-test. In est_in.txt a run starts
with "R run k beta theta_in theta_out seed_var warm_len accuracy basket
beta_c weighted", and its updates follow as "U legs mid tradable" (a plain
mid in half ticks), "W legs bid ask bq aq tradable" (a BBO of a weighted
entry) or "C" (the entry's valid and seeded bits cleared).

est_traj_weighted.bin holds every sample of the weighted accuracy runs as
records of TRAJ_RECORD (run, update index, the model's leg mids, mu and v),
after one record of known words. check reads it one run at a time and holds
it to the same targets as traj below, with the quotes and the specified mids
taken from est_in.txt, so the file carries no quote and no configuration.

traj checks mean and variance trajectories of any estimator, weighted or
plain, against a float64 EWMA of the spread of the specified mids. Its first
line names the columns, in this order:

  entry legs weighted k beta beta_c seed_var warm_len
  bid_a ask_a bq_a aq_a bid_b ask_b bq_b aq_b bid_c ask_c bq_c aq_c
  mid_a mid_b mid_c mu v

and every other line is one sample of one entry, in the entry's sample
order, as decimal integers. entry labels one trajectory and its first row
must be that trajectory's seeding sample (a dumper that reseeds an entry
starts a new label). legs is 2 or 3, weighted 0 or 1, beta and beta_c the
Q4.12 hedge ratios (signed, or as 16-bit words), seed_var the SEED_VAR word
and warm_len WARM. Each leg gives the price and quantities of the BBO that
its mid came from, mid_x the leg's mid as the estimator used it (units of
2^-12 half tick), and mu and v the state after the sample (units of 2^-24
half tick and half tick squared). A pair's leg c columns are 0. Each mid
must equal the specified mid of its quote (the weighted mid's integer steps,
or (bid + ask) << 12 for a plain entry), the first row's mu and v must be
the exact seed, and after warm_len samples the mean must stay within 2^-8
tick and the variance within 1% of the float64 EWMA. An entry needs at least
--min-samples rows (1000 unless given), and weighted pairs and weighted
baskets each need an entry at every k from 2 to 16 unless --any-k is given,
in which case the missing ones are listed as not covered.
"""
import argparse
import math
import os
import sys

import numpy as np

from wmid_check import weight, wmid

SEED = 20261220
QTY_MAX = (1 << 32) - 1
K_MIN = 2
K_MAX = 16
W_MAX = 65535
D_MAX = (1 << 27) - 1
S_W = 50
WMID_W = 45
MID_FRAC = 12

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
        """Takes a leg mask and a mid in units of 2^-12 half tick; returns
        (sampled, seeding, sig, d, d2), sig 0 none, 1 long, 2 short, 3 exit."""
        for leg in range(self.legs):
            if legs >> leg & 1:
                self.mid[leg] = sext(mid, WMID_W)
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
        s = self.mid[0] - round_frac(self.beta * self.mid[1])
        if self.basket:
            s -= round_frac(self.beta_c * self.mid[2])
        assert -(1 << (S_W - 1)) <= s < (1 << (S_W - 1))
        return s


def round_frac(value):
    """r(x) = (x + 2^11) >>> 12"""
    return (value + (1 << 11)) >> 12


# ---------------------------------------------------------------------------
# Stimulus
# ---------------------------------------------------------------------------

def pick(rng, values):
    """One of values, drawn as rng.choice draws it but without its overhead."""
    return values[int(rng.integers(0, len(values)))]


def ar_noise(rng, samples):
    """AR(1) noise of the cointegrated leg, of random scale."""
    noise_scale = float(rng.uniform(4.0, 60.0))
    noise = np.zeros(samples)
    ar = rng.normal(0.0, noise_scale, samples)
    for i in range(1, samples):
        noise[i] = 0.9 * noise[i - 1] + ar[i]
    return noise


def hedge_legs(rng, samples):
    """Random walks of legs b and c in half ticks, and leg a's noise."""
    base = [int(rng.integers(2000, 200000)) * 2 for _ in range(2)]
    walk = np.cumsum(rng.normal(0.0, 3.0, (samples, 2)), axis=0).round().astype(np.int64)
    mid_b = base[0] + walk[:, 0]
    mid_c = base[1] + walk[:, 1]
    return mid_b, mid_c, ar_noise(rng, samples)


def accuracy_run(rng, k):
    """A cointegrated pair around realistic prices; both legs move every sample."""
    samples = max(20000, 8 << k)
    warm_len = min(4 << k, W_MAX)
    beta = int(rng.integers(2048, 12288))
    base_b = int(rng.integers(2000, 200000)) * 2
    walk = np.cumsum(rng.normal(0.0, 3.0, samples)).round().astype(np.int64)
    mid_b = base_b + walk
    noise = ar_noise(rng, samples)
    mid_a = np.round(mid_b * (beta / 4096.0) + noise).astype(np.int64)
    header = (k, beta, 40, 8, 4 * 256, warm_len, 1, 0, 0, 0)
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
    beta_c = pick(rng, [-4096, int(rng.integers(-8192, 8192))])
    mid_b, mid_c, noise = hedge_legs(rng, samples)
    mid_a = np.round(mid_b * (beta / 4096.0) + mid_c * (beta_c / 4096.0) + noise).astype(np.int64)
    header = (k, beta, 40, 8, 4 * 256, warm_len, 1, 1, beta_c & 0xFFFF, 0)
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
              beta_c & 0xFFFF, 0)
    updates = []
    mid = [int(rng.integers(-1000, 1000)) for _ in range(3)]
    for _ in range(3000):
        roll = rng.random()
        if roll < 0.01:
            updates.append(None)
            continue
        legs = pick(rng, [1, 2, 4, 1, 2, 4, 3, 5, 6, 7])
        leg = (legs & -legs).bit_length() - 1
        if roll < 0.05:
            value = int(rng.integers(-(1 << 32), 1 << 32))
        elif roll < 0.10:
            value = pick(rng, [-(1 << 32), (1 << 32) - 1, 0, -1, 1])
        else:
            value = max(-(1 << 32), min((1 << 32) - 1, mid[leg] + int(rng.integers(-50, 51))))
        for other in range(3):
            if legs >> other & 1:
                mid[other] = value
        updates.append((legs, value, int(rng.random() < 0.9)))
    return header, updates


def quantity(rng):
    """Mostly log-uniform book depth, with the extremes now and then."""
    roll = rng.random()
    if roll < 0.02:
        return pick(rng, [1, 2, QTY_MAX, QTY_MAX - 1, 1 << 31])
    return max(1, int(math.exp(rng.uniform(0.0, 14.0))))


def bbo(rng, center):
    """A BBO around a mid of center half ticks, spread 1 to 9 ticks."""
    spread = pick(rng, [1, 1, 1, 2, 2, 3, 4, 5, 9])
    bid = (int(center) - spread) // 2
    return bid, bid + spread, quantity(rng), quantity(rng)


def weighted_accuracy_run(rng, k, basket):
    """A cointegrated pair or basket of weighted entries, BBOs with random depth.

    Runs are shorter than the plain ones at large k, and still give at least
    2^k samples after warm-up."""
    samples = max(20000, 5 << k)
    warm_len = min(4 << k, W_MAX)
    beta = int(rng.integers(2048, 12288))
    beta_c = pick(rng, [-4096, int(rng.integers(-8192, 8192))]) if basket else 0
    mid_b, mid_c, noise = hedge_legs(rng, samples)
    mid_a = mid_b * (beta / 4096.0) + noise
    if basket:
        mid_a = mid_a + mid_c * (beta_c / 4096.0)
    mid_a = np.round(mid_a).astype(np.int64)
    header = (k, beta, 40, 8, 4 * 256, warm_len, 1, int(basket), beta_c & 0xFFFF, 1)
    updates = []
    if basket:
        updates.append(("W", 4, *bbo(rng, mid_c[0]), 1))
        updates.append(("W", 2, *bbo(rng, mid_b[0]), 1))
        for i in range(samples):
            leg = i % 3
            updates.append(("W", 1 << leg, *bbo(rng, (mid_a, mid_b, mid_c)[leg][i]), 1))
    else:
        for i in range(samples):
            updates.append(("W", 2, *bbo(rng, mid_b[i]), 1))
            updates.append(("W", 1, *bbo(rng, mid_a[i]), 1))
    return header, updates


def weighted_corner_run(rng, basket):
    """Bit-exact run of a weighted entry: extreme prices, depths and deviations."""
    header, plain = corner_run(rng, basket)
    header = header[:-1] + (1,)
    updates = []
    for update in plain:
        if update is None:
            updates.append(None)
            continue
        legs, _, tradable = update
        roll = rng.random()
        if roll < 0.05:
            bid = int(rng.integers(-(1 << 31), (1 << 31) - 1))
            ask = int(rng.integers(bid + 1, 1 << 31))
        elif roll < 0.08:
            bid, ask = -(1 << 31), (1 << 31) - 1
        else:
            bid, ask, _, _ = bbo(rng, int(rng.integers(-3000, 3000)))
        bid_qty, ask_qty = quantity(rng), quantity(rng)
        if rng.random() < 0.1:
            bid_qty, ask_qty = ((1 << int(rng.integers(0, 32))), 1)[::pick(rng, [1, -1])]
        updates.append(("W", legs, bid, ask, bid_qty, ask_qty, tradable))
    return header, updates


def all_runs():
    """Every run in file order, each drawn only when it is written."""
    rng = np.random.default_rng(SEED)
    yield from (accuracy_run(rng, k) for k in range(K_MIN, K_MAX + 1))
    yield from (corner_run(rng) for _ in range(40))
    yield from (basket_accuracy_run(rng, k) for k in range(K_MIN, K_MAX + 1))
    yield from (corner_run(rng, basket=True) for _ in range(30))
    weighted = np.random.default_rng(SEED + 1)
    yield from (weighted_accuracy_run(weighted, k, False) for k in range(K_MIN, K_MAX + 1))
    yield from (weighted_accuracy_run(weighted, k, True) for k in range(K_MIN, K_MAX + 1))
    yield from (weighted_corner_run(weighted, basket) for basket in [False] * 15 + [True] * 15)


def gen(out_dir):
    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, "est_in.txt"), "w") as out:
        for run, (header, updates) in enumerate(all_runs()):
            out.write("R %d %s\n" % (run, " ".join(str(x) for x in header)))
            for update in updates:
                if update is None:
                    out.write("C\n")
                elif update[0] == "W":
                    out.write("W %d %d %d %d %d %d\n" % update[1:])
                else:
                    out.write("U %d %d %d\n" % update)
        out.write("E\n")


# ---------------------------------------------------------------------------
# Checks
# ---------------------------------------------------------------------------

def read_input(path):
    """Runs of the replay's input one at a time, as (header, updates)."""
    header = None
    updates = []
    with open(path) as f:
        for number, line in enumerate(f, 1):
            word = line.split()
            if not word:
                raise ValueError("%s:%d: empty line" % (path, number))
            if word[0] == "R":
                if header is not None:
                    yield header, updates
                header, updates = [int(x) for x in word[2:]], []
            elif word[0] == "U":
                legs, mid, tradable = (int(x) for x in word[1:])
                updates.append((legs, mid << MID_FRAC, tradable))
            elif word[0] == "W":
                legs, bid, ask, bid_qty, ask_qty, tradable = (int(x) for x in word[1:])
                if not (bid < ask and 1 <= bid_qty <= QTY_MAX and 1 <= ask_qty <= QTY_MAX):
                    raise ValueError("%s:%d: quote bid %d ask %d bq %d aq %d issues no update"
                                     % (path, number, bid, ask, bid_qty, ask_qty))
                updates.append((legs, wmid(bid, ask, bid_qty, ask_qty), tradable))
            elif word[0] == "C":
                updates.append(None)
            elif word[0] == "E":
                break
            else:
                raise ValueError("%s:%d: unparsed line" % (path, number))
    if header is not None:
        yield header, updates


def read_output(path):
    """Model lines (run index sampled seeding sig d d2 mu v w), one run at a time."""
    held = np.empty((0, 10), dtype=np.int64)
    with open(path) as f:
        while True:
            lines = [line for line in f.readlines(1 << 24) if not line.isspace()]
            if not lines:
                break
            for line in lines:
                if len(line.split()) != 10:
                    raise ValueError("unparsed model line: %r" % line)
            block = np.fromstring("".join(lines), dtype=np.int64, sep=" ")
            if block.size != 10 * len(lines):
                raise ValueError("%s: model lines that are not integers" % path)
            held = np.concatenate([held, block.reshape(-1, 10)])

            # Hold back the last run, whose lines may go on in the next block
            ends = np.flatnonzero(np.diff(held[:, 0])) + 1
            for rows in np.split(held[:ends[-1]], ends[:-1]) if len(ends) else []:
                yield run_lines(rows)
            held = held[ends[-1]:] if len(ends) else held
    if len(held):
        yield run_lines(held)


def run_lines(rows):
    """(run, {index: the line's other values}) of one run's model lines."""
    return int(rows[0, 0]), dict(zip(rows[:, 1].tolist(), map(tuple, rows[:, 2:].tolist())))


def check(run_dir):
    traj_path = os.path.join(run_dir, "est_traj_weighted.bin")
    traj = open_traj(traj_path)
    model = read_output(os.path.join(run_dir, "est_out.txt"))
    pending = next(model, None)
    covered = {kind: set() for kind in KIND_NAMES}
    passed = 0
    failed = 0
    compared = 0
    for run, (header, updates) in enumerate(read_input(os.path.join(run_dir, "est_in.txt"))):
        if pending is not None and pending[0] < run:
            raise ValueError("model lines of run %d out of order" % pending[0])
        dumped = {}
        if pending is not None and pending[0] == run:
            dumped = pending[1]
            pending = next(model, None)

        k, beta, theta_in, theta_out, seed_var, warm_len, accuracy, basket, beta_c, weighted = header
        pair = Entry(k, beta, theta_in, theta_out, seed_var, warm_len, basket, beta_c)
        mismatches = 0
        first_bad = None
        compared_before = compared
        trace = []
        for index, update in enumerate(updates):
            if update is None:
                pair.clear()
                continue
            sampled, seeding, sig, d, d2 = pair.update(*update)
            expect = (sampled, seeding, sig, d, d2, pair.mu, pair.v, pair.w)
            if sampled:
                trace.append((index, pair.mid[0], pair.mid[1], pair.mid[2]))
            got = dumped.get(index)
            if got is None:
                continue
            compared += 1
            if got != expect:
                mismatches += 1
                if first_bad is None:
                    first_bad = (index, got, expect)
        unmatched = len(dumped) - (compared - compared_before)
        if mismatches:
            failed += 1
            print("FAIL run %d: %d dumped updates differ from the Python estimator, first at "
                  "update %d: model %s, python %s" % (run, mismatches, *first_bad))
        elif unmatched:
            failed += 1
            print("FAIL run %d: %d model lines name no update of the run" % (run, unmatched))
        else:
            passed += 1
        if not accuracy:
            continue
        trace = np.array(trace, dtype=np.int64).reshape(-1, 4)
        ok = float_check(run, header, trace, dumped)
        passed += ok
        failed += not ok

        # Every sample of a weighted accuracy run again, from the trajectory file
        if weighted:
            ok, kind, text = traj_run(traj, traj_path, run, header, trace)
            print(text)
            passed += ok
            failed += not ok
            if ok:
                covered[kind].add(k)
    if pending is not None:
        raise ValueError("model lines of run %d, past the last run" % pending[0])
    if traj.read(1):
        print("FAIL %s: records past the last weighted accuracy run" % traj_path)
        failed += 1
    traj.close()
    failed += k_coverage(covered, False)
    if compared == 0:
        print("FAIL no model output compared")
        failed += 1
    print("ewma_check: %d model lines compared" % compared)
    print("%d passed, %d failed" % (passed, failed))
    return failed == 0


def float_ewma(spread, k, seed_var):
    """Float64 EWMA of spreads in ticks, seeded by the first; mean and variance after each sample."""
    alpha = 2.0 ** -k
    mean = spread[0]
    var = seed_var * 2.0 ** -8 / 4.0
    means = [mean]
    variances = [var]
    for value in spread[1:].tolist():
        dev = value - mean
        mean += dev * alpha
        var += (dev * dev - var) * alpha
        means.append(mean)
        variances.append(var)
    return np.array(means), np.array(variances)


def spread_ticks(mids, beta, beta_c):
    """Exact float64 spread of the mids in ticks, without the hardware's rounding."""
    return (mids[:, 0] - beta / 4096.0 * mids[:, 1] - beta_c / 4096.0 * mids[:, 2]) / 8192.0


def float_check(run, header, trace, dumped):
    """Model mean and variance against a float64 EWMA of the same spreads."""
    k, beta, _, _, seed_var, warm_len, _, basket, beta_c, weighted = header
    beta = sext(beta, 16)
    beta_c = sext(beta_c, 16) if basket else 0
    mean_ref, var_ref = float_ewma(spread_ticks(trace[:, 1:], beta, beta_c), k, seed_var)
    at = [sample for sample, index in enumerate(trace[:, 0].tolist())
          if sample > warm_len and index in dumped]
    got = np.array([dumped[index][5:7] for index in trace[at, 0].tolist()],
                   dtype=np.int64).reshape(-1, 2)
    points = len(at)
    worst_mean, worst_var = worst_errors(got[:, 0], got[:, 1], mean_ref[at], var_ref[at])
    ok = points > 0 and worst_mean <= MEAN_TOL_TICKS and worst_var <= VAR_TOL_REL
    print("%s %-7s k=%2d: %6d points after %5d warm-up samples, worst mean error %.3e tick "
          "(limit %.3e), worst variance error %.3e%% (limit 1%%)"
          % ("ok  " if ok else "FAIL", ("w" if weighted else "") + ("basket" if basket else "pair"),
             k, points, warm_len,
             worst_mean, MEAN_TOL_TICKS, worst_var * 100.0))
    return ok


def worst_errors(mu, v, mean_ref, var_ref):
    """Worst mean error in ticks and worst relative variance error of the model's mu and v."""
    if len(mu) == 0:
        return 0.0, 0.0
    mean_error = np.abs(mu * 2.0 ** -25 - mean_ref)
    var_error = np.abs(v * 2.0 ** -26 - var_ref) / var_ref
    return float(mean_error.max()), float(var_error.max())


# ---------------------------------------------------------------------------
# Trajectories
# ---------------------------------------------------------------------------

TRAJ_FIELDS = ("entry legs weighted k beta beta_c seed_var warm_len "
               "bid_a ask_a bq_a aq_a bid_b ask_b bq_b aq_b bid_c ask_c bq_c aq_c "
               "mid_a mid_b mid_c mu v").split()
TRAJ = {name: index for index, name in enumerate(TRAJ_FIELDS)}
TRAJ_FIXED = ("legs", "weighted", "k", "beta", "beta_c", "seed_var", "warm_len")
MIN_SAMPLES = 1000
KIND_NAMES = {(2, 1): "weighted pairs", (3, 1): "weighted baskets", (2, 0): "plain pairs",
              (3, 0): "plain baskets"}


def read_traj(path):
    """Rows by entry label, in file order; raises ValueError on anything unparsed."""
    entries = {}
    header = None
    with open(path) as source:
        for number, line in enumerate(source, 1):
            words = line.split()
            if not words:
                continue
            if header is None:
                if words != TRAJ_FIELDS:
                    raise ValueError("%s:%d: header must be: %s" % (path, number, " ".join(TRAJ_FIELDS)))
                header = words
                continue
            if len(words) != len(TRAJ_FIELDS):
                raise ValueError("%s:%d: %d fields, expected %d" % (path, number, len(words),
                                                                    len(TRAJ_FIELDS)))
            try:
                row = [int(word) for word in words]
            except ValueError:
                raise ValueError("%s:%d: not an integer row" % (path, number)) from None
            entries.setdefault((path, row[TRAJ["entry"]]), []).append((number, row))
    if header is None:
        raise ValueError("%s: no header line" % path)
    if not entries:
        raise ValueError("%s: no trajectory rows" % path)
    return entries


def specified_mid(row, leg, weighted):
    bid, ask, bid_qty, ask_qty = (row[TRAJ[name + "_" + leg]] for name in ("bid", "ask", "bq", "aq"))
    if not weighted:
        return (bid + ask) << MID_FRAC
    if not (bid < ask and 1 <= bid_qty <= QTY_MAX and 1 <= ask_qty <= QTY_MAX):
        raise ValueError("leg %s quote bid %d ask %d bq %d aq %d issues no update"
                         % (leg, bid, ask, bid_qty, ask_qty))
    return wmid(bid, ask, bid_qty, ask_qty)


def traj_entry(label, rows, min_samples):
    """Checks one trajectory; returns (ok, k, kind, text)."""
    first = rows[0][1]
    fixed = {name: first[TRAJ[name]] for name in TRAJ_FIXED}
    legs, weighted, k = fixed["legs"], fixed["weighted"], fixed["k"]
    name = "%s entry %d" % label
    if legs not in (2, 3) or weighted not in (0, 1) or not K_MIN <= k <= K_MAX:
        return False, k, None, "%s: legs %d, weighted %d, k %d out of range" % (name, legs, weighted, k)
    kind = (legs, weighted)
    beta = sext(fixed["beta"], 16)
    beta_c = sext(fixed["beta_c"], 16) if legs == 3 else 0
    seed_var = zext(fixed["seed_var"], 32)
    warm_len = fixed["warm_len"] & 0xFFFF

    mids = np.zeros((len(rows), 3), dtype=np.int64)
    state = np.empty((len(rows), 2), dtype=np.int64)
    for at, (number, row) in enumerate(rows):
        changed = [field for field in TRAJ_FIXED if row[TRAJ[field]] != fixed[field]]
        if changed:
            return False, k, kind, "%s line %d: %s changed" % (name, number, ", ".join(changed))
        for leg, letter in enumerate("abc"[:legs]):
            try:
                want = specified_mid(row, letter, weighted)
            except ValueError as err:
                return False, k, kind, "%s line %d: %s" % (name, number, err)
            if row[TRAJ["mid_" + letter]] != want:
                return False, k, kind, ("%s line %d: mid_%s %d, the specified mid is %d"
                                        % (name, number, letter, row[TRAJ["mid_" + letter]], want))
            mids[at, leg] = want
        if legs == 2 and any(row[TRAJ[field]] for field in TRAJ_FIELDS[16:20] + ["mid_c"]):
            return False, k, kind, "%s line %d: a pair with leg c columns set" % (name, number)
        state[at] = row[TRAJ["mu"]], row[TRAJ["v"]]
    ok, text = traj_verdict(name, k, beta, beta_c, seed_var, warm_len, mids, state[:, 0],
                            state[:, 1], min_samples)
    return ok, k, kind, text


def traj_verdict(name, k, beta, beta_c, seed_var, warm_len, mids, mu, v, min_samples):
    """Seed and accuracy of one trajectory from its specified mids; returns (ok, text)."""
    seed_mu = int(mids[0, 0]) - round_frac(beta * int(mids[0, 1])) - round_frac(beta_c * int(mids[0, 2]))
    seed_mu <<= 12
    seed_v = zext(seed_var << 16, 54)
    if mu[0] != seed_mu or v[0] != seed_v:
        return False, ("FAIL %s: first row is not the exact seed (mu %d, v %d; expected %d, %d)"
                       % (name, mu[0], v[0], seed_mu, seed_v))

    mean_ref, var_ref = float_ewma(spread_ticks(mids, beta, beta_c), k, seed_var)
    after = slice(warm_len + 1, None)
    points = len(mu[after])
    worst_mean, worst_var = worst_errors(mu[after], v[after], mean_ref[after], var_ref[after])
    ok = (len(mu) >= min_samples and points > 0 and worst_mean <= MEAN_TOL_TICKS
          and worst_var <= VAR_TOL_REL)
    text = ("%s %s k=%2d: %6d samples, %6d after warm-up, worst mean error %.3e tick (limit %.3e), "
            "worst variance error %.3e%% (limit 1%%)%s"
            % ("ok  " if ok else "FAIL", name, k, len(mu), points, worst_mean, MEAN_TOL_TICKS,
               worst_var * 100.0, "" if len(mu) >= min_samples else
               ", fewer than %d samples" % min_samples))
    return ok, text


def k_coverage(covered, any_k):
    """Reports the k coverage of the weighted kinds; returns the failures."""
    failed = 0
    for kind in ((2, 1), (3, 1)):
        missing = sorted(set(range(K_MIN, K_MAX + 1)) - covered[kind])
        if not missing:
            print("%s: every k from %d to %d passed" % (KIND_NAMES[kind], K_MIN, K_MAX))
        elif any_k:
            print("%s: not covered at k = %s (allowed by --any-k)"
                  % (KIND_NAMES[kind], " ".join(str(k) for k in missing)))
        else:
            print("FAIL %s: no passing entry at k = %s"
                  % (KIND_NAMES[kind], " ".join(str(k) for k in missing)))
            failed += 1
    return failed


def traj_check(paths, any_k, min_samples):
    """Returns (passed, failed) over entries and the k coverage of weighted kinds."""
    passed = failed = 0
    covered = {kind: set() for kind in KIND_NAMES}
    for path in paths:
        try:
            entries = read_traj(path)
        except (OSError, ValueError) as err:
            print("FAIL %s" % err)
            failed += 1
            continue
        for label, rows in entries.items():
            ok, k, kind, text = traj_entry(label, rows, min_samples)
            print(text if text.startswith(("ok", "FAIL")) else "FAIL " + text)
            if ok:
                passed += 1
                covered[kind].add(k)
            else:
                failed += 1
    failed += k_coverage(covered, any_k)
    return passed, failed


# Trajectory records of the model's replay, after a first record of known words
TRAJ_RECORD = np.dtype([("run", "<i4"), ("index", "<i4"), ("mid_a", "<i8"), ("mid_b", "<i8"),
                        ("mid_c", "<i8"), ("mu", "<i8"), ("v", "<i8")])
TRAJ_MARK = 0x0123456789ABCDEF


def open_traj(path):
    source = open(path, "rb")
    first = np.fromfile(source, TRAJ_RECORD, 1)
    if len(first) != 1 or first[0]["run"] != -1 or first[0]["index"] != TRAJ_RECORD.itemsize or \
            any(first[0][name] != TRAJ_MARK for name in TRAJ_RECORD.names[2:]):
        source.close()
        raise ValueError("%s: the first record is not the layout's mark" % path)
    return source


def traj_run(source, path, run, header, trace):
    """Checks the records of one weighted accuracy run against the Python samples of its input;
    returns (ok, kind, text)."""
    k, beta, _, _, seed_var, warm_len, _, basket, beta_c, _ = header
    kind = (3 if basket else 2, 1)
    name = "%s entry %d" % (path, run)
    rows = np.fromfile(source, TRAJ_RECORD, len(trace))
    if len(rows) != len(trace) or (rows["run"] != run).any():
        return False, kind, "FAIL %s: %d records for %d samples" % (name, np.sum(rows["run"] == run),
                                                                    len(trace))
    wrong = np.flatnonzero(rows["index"] != trace[:, 0])
    if len(wrong):
        return False, kind, ("FAIL %s: record %d is of update %d, the sample is update %d"
                             % (name, wrong[0], rows["index"][wrong[0]], trace[wrong[0], 0]))
    model_mids = np.stack([rows["mid_a"], rows["mid_b"], rows["mid_c"]], axis=1)
    wrong = np.argwhere(model_mids != trace[:, 1:])
    if len(wrong):
        at, leg = wrong[0]
        return False, kind, ("FAIL %s: update %d: mid_%s %d, the specified mid is %d"
                             % (name, trace[at, 0], "abc"[leg], model_mids[at, leg], trace[at, 1 + leg]))
    ok, text = traj_verdict(name, k, sext(beta, 16), sext(beta_c, 16) if basket else 0,
                            zext(seed_var, 32), warm_len & 0xFFFF, trace[:, 1:], rows["mu"],
                            rows["v"], MIN_SAMPLES)
    return ok, kind, text


def main():
    if len(sys.argv) > 1 and sys.argv[1] == "traj":
        parser = argparse.ArgumentParser(prog="ewma_check.py traj")
        parser.add_argument("--any-k", action="store_true")
        parser.add_argument("--min-samples", type=int, default=MIN_SAMPLES)
        parser.add_argument("files", nargs="+")
        args = parser.parse_args(sys.argv[2:])
        passed, failed = traj_check(args.files, args.any_k, args.min_samples)
        print("%d passed, %d failed" % (passed, failed))
        return 1 if failed or not passed else 0
    parser = argparse.ArgumentParser(usage=__doc__)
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
