#!/usr/bin/env python3
"""Prove a row of the planted-fault table equivalent to the original with eqy."""

import argparse
import os
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "scripts"))
import mutants  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("row", help="row ID in dv/mutants/mutants.tsv")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()

    rows = {row["id"]: row for row in mutants.read_table()}
    if args.row not in rows:
        sys.exit(f"row {args.row} is not in the table")
    row = rows[args.row]
    template = os.path.join(HERE, f"m{args.row}.eqy")
    if not os.path.exists(template):
        sys.exit(f"no proof script for row {args.row}")

    # Mutated copy of the row's file, next to the original
    work = os.path.join(ROOT, "build", "eqy", f"m{args.row}")
    shutil.rmtree(work, ignore_errors=True)
    gate_file = os.path.join(work, "gate", row["file"])
    os.makedirs(os.path.dirname(gate_file))
    shutil.copy(os.path.join(ROOT, row["file"]), gate_file)
    if not mutants.apply(os.path.join(work, "gate"), row):
        sys.exit(f"row {args.row}: line {row['line']} no longer holds the old text")

    with open(template) as handle:
        text = handle.read().format(rtl=os.path.join(ROOT, "rtl"), here=HERE,
                                    gold_file=os.path.join(ROOT, row["file"]),
                                    gate_file=gate_file)
    config = os.path.join(work, f"m{args.row}.eqy")
    with open(config, "w") as handle:
        handle.write(text)

    result = subprocess.run(["eqy", "-j", str(args.jobs), "-f", config, "-d",
                             os.path.join(work, "eqy")], cwd=work)
    # Anything short of a full pass (a failed, unknown or timed-out partition) is no proof
    passed = result.returncode == 0 and os.path.exists(os.path.join(work, "eqy", "PASS"))
    print(f"row {args.row}: {'proved equivalent' if passed else 'not proved'}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
