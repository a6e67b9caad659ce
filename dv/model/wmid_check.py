#!/usr/bin/env python3
"""Check weighted mids against the exact size-weighted mid and the weight's integer steps.

usage: wmid_check.py FILE...

Each FILE holds one line per weighted update. Its first line names the
columns, which are bid, ask, bq, aq and m_w in any order, and every other
line gives them as decimal integers separated by blanks. bid and ask are in
ticks, bq and aq are the BBO's quantities (1 to 2^32 - 1), and m_w is the
weighted mid in units of 2^-12 half tick. A blank line or one starting with
# is skipped.

Every row must give exactly the m_w of the weight's integer steps (computed
here independently), and m_w / 8192 must lie within 2^-8 tick of the exact
size-weighted mid (bid * aq + ask * bq) / (bq + aq) when ask - bid is at most
four ticks, and within (ask - bid) * 2^-10 tick beyond. A missing, empty or
unparsable file fails, as does a row with ask <= bid or a quantity out of
range.
"""
import functools
import sys
from fractions import Fraction

import numpy as np

COLUMNS = ("bid", "ask", "bq", "aq", "m_w")
QTY_MAX = (1 << 32) - 1
PRICE_MIN = -(1 << 31)
PRICE_MAX = (1 << 31) - 1
WEIGHT_ONE = 1 << 12
NARROW_SPREAD = 4
NARROW_BOUND = 2.0 ** -8
WIDE_BOUND = 2.0 ** -10


@functools.lru_cache(maxsize=None)
def recip(index):
    """Nearest integer to 2^24 / (2 index + 1); the quotient is never a half."""
    return round(Fraction(1 << 24, 2 * index + 1))


def weight(bq, aq):
    """u in units of 2^-12, by the steps of the weighted mid's definition."""
    total = bq + aq
    diff = bq - aq
    shift = (bq | aq).bit_length() - 1 - 12
    if shift >= 0:
        total_norm = total >> shift
        diff_norm = diff >> shift
    else:
        total_norm = total << -shift
        diff_norm = diff << -shift
    assert (1 << 12) <= total_norm < (1 << 14)
    u0 = (diff_norm * recip(total_norm >> 3) + (1 << 13)) >> 14
    return max(-WEIGHT_ONE, min(WEIGHT_ONE, u0))


def wmid(bid, ask, bq, aq):
    """m_w in units of 2^-12 half tick."""
    return ((bid + ask) << 12) + (ask - bid) * weight(bq, aq)


def read_rows(path):
    """Rows of (bid, ask, bq, aq, m_w); raises ValueError on any unparsed line."""
    rows = []
    order = None
    with open(path) as source:
        for number, line in enumerate(source, 1):
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            if order is None:
                if sorted(words) != sorted(COLUMNS):
                    raise ValueError("%s:%d: header must name %s" % (path, number, " ".join(COLUMNS)))
                order = [words.index(name) for name in COLUMNS]
                continue
            if len(words) != len(COLUMNS):
                raise ValueError("%s:%d: %d fields, expected %d" % (path, number, len(words), len(COLUMNS)))
            try:
                value = [int(words[i]) for i in order]
            except ValueError:
                raise ValueError("%s:%d: not an integer row: %r" % (path, number, line)) from None
            rows.append((number, *value))
    if order is None:
        raise ValueError("%s: no header line" % path)
    if not rows:
        raise ValueError("%s: no rows" % path)
    return rows


def check_file(path):
    """Returns (rows, failures, worst narrow error, worst wide error as a share of its bound)."""
    rows = read_rows(path)
    failures = 0
    spread = np.empty(len(rows))
    got = np.empty(len(rows))
    exact = np.empty(len(rows))
    for at, (number, bid, ask, bq, aq, m_w) in enumerate(rows):
        if not (PRICE_MIN <= bid < ask <= PRICE_MAX and 1 <= bq <= QTY_MAX and 1 <= aq <= QTY_MAX):
            print("FAIL %s:%d: not a valid weighted update (bid %d ask %d bq %d aq %d)"
                  % (path, number, bid, ask, bq, aq))
            failures += 1
        else:
            want = wmid(bid, ask, bq, aq)
            if m_w != want:
                print("FAIL %s:%d: m_w %d, the integer steps give %d (u %d)"
                      % (path, number, m_w, want, weight(bq, aq)))
                failures += 1
        spread[at] = ask - bid
        got[at] = m_w / 8192.0
        # int / int is rounded once, so this is the float64 nearest the exact mid
        exact[at] = (bid * aq + ask * bq) / (bq + aq)
    error = np.abs(got - exact)
    narrow = spread <= NARROW_SPREAD
    # The specified bound, which is NARROW_BOUND or tighter up to four ticks
    bound = spread * WIDE_BOUND
    over = np.flatnonzero(error > bound)
    for at in over[:10]:
        print("FAIL %s:%d: m_w %.9f tick, exact %.9f, error %.3e above %.3e"
              % (path, rows[at][0], got[at], exact[at], error[at], bound[at]))
    failures += len(over)
    worst_narrow = float(error[narrow].max()) if narrow.any() else None
    worst_wide = float((error[~narrow] / bound[~narrow]).max()) if (~narrow).any() else None
    return len(rows), int(narrow.sum()), failures, worst_narrow, worst_wide


def main(argv):
    if not argv or argv[0] in ("-h", "--help"):
        print(__doc__.strip())
        return 0 if argv else 1
    total_failures = 0
    for path in argv:
        try:
            count, narrow, failures, worst_narrow, worst_wide = check_file(path)
        except (OSError, ValueError) as err:
            print("FAIL %s" % err)
            total_failures += 1
            continue
        total_failures += failures
        narrow_text = ("worst error %.3e tick against %.3e" % (worst_narrow, NARROW_BOUND)
                       if worst_narrow is not None else "none")
        wide_text = ("worst error %.3f of its bound" % worst_wide if worst_wide is not None else "none")
        print("%s %s: %d rows; spread up to %d ticks: %d rows, %s; wider: %d rows, %s"
              % ("ok  " if failures == 0 else "FAIL", path, count, NARROW_SPREAD, narrow, narrow_text,
                 count - narrow, wide_text))
    print("wmid_check: %d failures" % total_failures)
    return 1 if total_failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
