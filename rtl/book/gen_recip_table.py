#!/usr/bin/env python3
"""Write ut_book_recip_pkg.sv, the reciprocal table of the book's weight.

The table and the weight steps follow the estimator specification, section
"Weighted mid". Before writing, the script checks the table's range, that no
entry is a tie, and the error bound of the weight over every book whose
quantities are below 2^13 and a structured sample of larger books. With
--check it writes nothing and compares the committed file with a fresh one.
"""
import argparse
import os
import sys

import numpy as np

INDEX_W = 11
RECIP_W = 14
INDEX_LO = 512
INDEX_HI = 2047
RECIP_LO = 4097
RECIP_HI = 16368
WEIGHT_ONE = 4096
QTY_W = 32
SEED = 20261217

HERE = os.path.dirname(os.path.abspath(__file__))
OUT = os.path.join(HERE, "ut_book_recip_pkg.sv")


def fail(message):
    print(f"gen_recip_table: FAIL: {message}")
    sys.exit(1)


def build_table():
    table = {}
    for index in range(INDEX_LO, INDEX_HI + 1):
        quotient, remainder = divmod(1 << 24, 2 * index + 1)
        twice = 2 * remainder
        if twice == 2 * index + 1:
            fail(f"recip({index}) is a tie")
        table[index] = quotient + (1 if twice > 2 * index + 1 else 0)
    values = list(table.values())
    if min(values) != RECIP_LO or max(values) != RECIP_HI:
        fail(f"recip spans {min(values)} to {max(values)}, not {RECIP_LO} to {RECIP_HI}")
    if max(values) >= 1 << RECIP_W:
        fail(f"recip does not fit {RECIP_W} bits")
    return table


def weight(bid_qty, ask_qty, recip):
    """The weight steps on int64 arrays, with the range checks of each step."""
    total = bid_qty + ask_qty
    diff = bid_qty - ask_qty
    position = np.floor(np.log2(np.bitwise_or(bid_qty, ask_qty).astype(np.float64))).astype(np.int64)
    # log2 of a float can land one off near a power of two; mend it exactly
    either = np.bitwise_or(bid_qty, ask_qty)
    position = np.where(np.left_shift(np.int64(1), position) > either, position - 1, position)
    position = np.where(np.left_shift(np.int64(1), position + 1) <= either, position + 1, position)
    shift = position - 12
    right = np.maximum(shift, 0)
    left = np.maximum(-shift, 0)
    norm_sum = np.left_shift(np.right_shift(total, right), left)
    norm_diff = np.left_shift(np.right_shift(diff, right), left)
    if norm_sum.min() < 1 << 12 or norm_sum.max() >= 1 << 14:
        fail("normalized sum outside [2^12, 2^14)")
    if norm_diff.min() < -(1 << 14) or norm_diff.max() >= 1 << 14:
        fail("normalized difference outside [-2^14, 2^14)")
    index = np.right_shift(norm_sum, 3)
    product = norm_diff * recip[index]
    if product.min() < -(1 << 28) or product.max() >= 1 << 28:
        fail("product does not fit 29 bits")
    rounded = np.right_shift(product + (1 << 13), 14)
    return np.clip(rounded, -WEIGHT_ONE, WEIGHT_ONE), total, diff


def check_bound(bid_qty, ask_qty, recip, worst):
    """|u / 4096 - D / S| <= 2^-9, as |u S - 4096 D| <= 8 S in integers."""
    u, total, diff = weight(bid_qty, ask_qty, recip)
    error = np.abs(u * total - WEIGHT_ONE * diff)
    if np.any(error > 8 * total):
        at = int(np.argmax(error - 8 * total))
        fail(f"bound broken at bq={int(bid_qty[at])}, aq={int(ask_qty[at])}, u={int(u[at])}")
    # Largest error in units of 2^-12, exact as a ratio of integers
    ratio = error.astype(np.float64) / total.astype(np.float64)
    return max(worst, float(ratio.max()))


def structured_sample(rng):
    """Every leading-one position, lopsided books and sums just below powers of two."""
    top = (1 << QTY_W) - 1
    for position in range(QTY_W):
        low = 1 << position
        high = min((1 << (position + 1)) - 1, top)
        count = 200_000
        lead = rng.integers(low, high + 1, count, dtype=np.int64)
        other = rng.integers(1, high + 1, count, dtype=np.int64)
        small = rng.integers(1, 64, count, dtype=np.int64)
        for bid_qty, ask_qty in ((lead, other), (other, lead), (lead, small), (small, lead)):
            yield bid_qty, ask_qty
        # Sums just below and at powers of two, with either side leading
        for power in range(position, position + 2):
            for gap in range(0, 4):
                total = (1 << power) - gap
                first = max(1, total - high)
                last = min(high, total - 1)
                if last - first >= 4096:
                    bid_qty = np.concatenate([np.arange(first, first + 2048, dtype=np.int64),
                                              np.arange(last - 2047, last + 1, dtype=np.int64)])
                else:
                    bid_qty = np.arange(first, last + 1, dtype=np.int64)
                ask_qty = total - bid_qty
                keep = (bid_qty > 0) & (ask_qty > 0) & (ask_qty <= top)
                if np.any(keep):
                    yield bid_qty[keep], ask_qty[keep]
        # Differences whose low bits are all ones, so that the shift floors
        # the most
        bid_qty = np.full(64, high, dtype=np.int64)
        ask_qty = np.arange(1, 65, dtype=np.int64)
        yield bid_qty, ask_qty
        yield ask_qty, bid_qty
        yield np.full(1, high, dtype=np.int64), np.full(1, high, dtype=np.int64)
        yield np.full(1, high, dtype=np.int64), np.full(1, top, dtype=np.int64)


def check(table):
    recip = np.zeros(1 << INDEX_W, dtype=np.int64)
    for index, value in table.items():
        recip[index] = value

    # Every book with both quantities below 2^13, where the shift is exact
    worst = 0.0
    span = 1 << 13
    row = np.arange(1, span, dtype=np.int64)
    step = 512
    for start in range(1, span, step):
        bid_qty = np.repeat(np.arange(start, min(start + step, span), dtype=np.int64), row.size)
        ask_qty = np.tile(row, min(step, span - start))
        worst = check_bound(bid_qty, ask_qty, recip, worst)
    exhaustive = worst

    rng = np.random.default_rng(SEED)
    for bid_qty, ask_qty in structured_sample(rng):
        worst = check_bound(bid_qty, ask_qty, recip, worst)

    # The specification's examples
    u, _, _ = weight(np.array([255]), np.array([1]), recip)
    if int(u[0]) != 4062:
        fail(f"bq 255, aq 1 gives u {int(u[0])}, not 4062")
    lopsided = np.array([1_048_574])
    u, _, _ = weight(lopsided, np.array([1]), recip)
    if int(u[0]) != WEIGHT_ONE:
        fail("bq 1,048,574, aq 1 does not saturate to 4096")
    total = lopsided + 1
    norm_sum = total >> (19 - 12)
    norm_diff = (lopsided - 1) >> (19 - 12)
    if int((norm_diff[0] * recip[norm_sum[0] >> 3] + (1 << 13)) >> 14) != 4097:
        fail("bq 1,048,574, aq 1 does not give u0 4097")

    print(f"gen_recip_table: bound holds, largest error {exhaustive:.3f} units of 2^-12 "
          f"below 2^13 and {worst:.3f} in all (limit 8)")


def render(table):
    lines = [
        "// Generated by rtl/book/gen_recip_table.py; do not edit",
        "package ut_book_recip_pkg;",
        "",
        f"  parameter int unsigned RECIP_INDEX_W = {INDEX_W};",
        f"  parameter int unsigned RECIP_W = {RECIP_W};",
        "",
        "  // Nearest integer to 2^24 / (2 index + 1), for index 512 to 2047",
        "  function automatic logic [RECIP_W-1:0] recip(input logic [RECIP_INDEX_W-1:0] index);",
        "    logic [RECIP_W-1:0] value;",
        "    case (index)",
    ]
    for index, value in table.items():
        label = f"{INDEX_W}'d{index}:"
        lines.append(f"      {label:<10}value = {RECIP_W}'d{value};")
    lines += [
        f"      {'default:':<10}value = '0;",
        "    endcase",
        "    return value;",
        "  endfunction",
        "",
        "endpackage",
        "",
    ]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=OUT)
    parser.add_argument("--check", action="store_true",
                        help="compare the committed file with a fresh one and write nothing")
    args = parser.parse_args()

    table = build_table()
    check(table)
    text = render(table)
    if args.check:
        try:
            with open(args.out, encoding="ascii") as handle:
                committed = handle.read()
        except OSError as error:
            fail(f"cannot read {args.out}: {error}")
        if committed != text:
            fail(f"{args.out} differs from a fresh generation")
        print(f"gen_recip_table: {os.path.basename(args.out)} matches")
        return
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write(text)


if __name__ == "__main__":
    main()
