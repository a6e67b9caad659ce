#!/usr/bin/env python3
"""Write collide.hex: instrument IDs that share both hashed entries."""
import argparse
import pathlib
import random
import re

SEED = 7
COUNT = 12
HASH_PKG = pathlib.Path(__file__).resolve().parents[3] / "rtl/lookup/ut_lookup_hash_pkg.sv"


def read_matrices():
    text = HASH_PKG.read_text(encoding="ascii")
    match = re.search(r"HASH_BITS\s*=\s*(\d+)\s*;", text)
    if not match:
        raise SystemExit(f"no HASH_BITS in {HASH_PKG}")
    bits = int(match.group(1))
    rows = [int(value, 16) for value in re.findall(r"32'h([0-9a-fA-F]{8})", text)]
    if len(rows) != 2 * bits:
        raise SystemExit(f"expected {2 * bits} matrix rows in {HASH_PKG}, found {len(rows)}")
    return rows


def kernel(rows, width=32):
    """Basis of the keys d with parity(d & row) == 0 for every row."""
    pivots = {}
    for row in rows:
        for bit, pivot in pivots.items():
            if row >> bit & 1:
                row ^= pivot
        if row:
            bit = row.bit_length() - 1
            for other in list(pivots):
                if pivots[other] >> bit & 1:
                    pivots[other] ^= row
            pivots[bit] = row
    free = [b for b in range(width) if b not in pivots]
    basis = []
    for f in free:
        vec = 1 << f
        for bit, pivot in pivots.items():
            if pivot >> f & 1:
                vec |= 1 << bit
        basis.append(vec)
    return basis


def parity(value):
    return bin(value).count("1") & 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rows = read_matrices()
    basis = kernel(rows)
    for vec in basis:
        if any(parity(vec & row) for row in rows):
            raise SystemExit("kernel vector fails a row")

    rng = random.Random(SEED)
    base = rng.getrandbits(32)
    keys = []
    while len(keys) < COUNT:
        delta = 0
        for vec in basis:
            if rng.getrandbits(1):
                delta ^= vec
        if base ^ delta not in keys:
            keys.append(base ^ delta)

    out = pathlib.Path(args.out) / "collide.hex"
    out.write_text("".join(f"{k:08x}\n" for k in keys), encoding="ascii")


if __name__ == "__main__":
    main()
