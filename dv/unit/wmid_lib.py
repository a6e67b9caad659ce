"""Row files and the weight steps that the checkers of the weighted mid share."""

import sys


def load(path, fields):
    """Every line of the file as a list of integers, fields of them."""
    if not path.is_file():
        sys.exit(f"{path}: missing")
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        parts = line.split()
        if len(parts) != fields:
            sys.exit(f"{path}:{number}: expected {fields} fields, got {len(parts)}")
        try:
            rows.append([int(p) for p in parts])
        except ValueError:
            sys.exit(f"{path}:{number}: not an integer row")
    if not rows:
        sys.exit(f"{path}: no rows")
    return rows


def weight(bid_qty, ask_qty):
    """u of the weighted mid, step by step as the specification gives it."""
    total = bid_qty + ask_qty
    diff = bid_qty - ask_qty
    shift = (bid_qty | ask_qty).bit_length() - 1 - 12
    if shift >= 0:
        total_n, diff_n = total >> shift, diff >> shift
    else:
        total_n, diff_n = total << -shift, diff << -shift
    index = total_n >> 3
    recip = (2 ** 25 + 2 * index + 1) // (2 * (2 * index + 1))
    return max(-4096, min(4096, (diff_n * recip + 2 ** 13) >> 14))
