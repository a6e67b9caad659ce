#!/usr/bin/env python3
"""Prove a row of the planted-fault table equivalent to the original with eqy."""

import argparse
import os
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "scripts"))
import mutants  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("row", help="row ID in dv/mutants/mutants.tsv")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "eqy"),
                        help="folder for the mutated copy and eqy's run")
    args = parser.parse_args()

    rows = {row["id"]: row for row in mutants.read_table()}
    if args.row not in rows:
        sys.exit(f"row {args.row} is not in the table")
    row = rows[args.row]
    template = os.path.join(HERE, f"m{args.row}.eqy")
    if not os.path.exists(template):
        sys.exit(f"no proof script for row {args.row}")

    # Mutated copy of the row's file, next to the original
    work = os.path.join(os.path.abspath(args.work), f"m{args.row}")
    shutil.rmtree(work, ignore_errors=True)
    gate_file = os.path.join(work, "gate", row["file"])
    os.makedirs(os.path.dirname(gate_file))
    shutil.copy(os.path.join(ROOT, row["file"]), gate_file)
    row["at"] = mutants.follow(row)
    if not mutants.apply(os.path.join(work, "gate"), row):
        sys.exit(f"row {args.row}: line {row['line']} no longer holds the old text")

    with open(template) as handle:
        text = handle.read().format(rtl=os.path.join(ROOT, "rtl"), here=HERE,
                                    gold_file=os.path.join(ROOT, row["file"]),
                                    gate_file=gate_file)
    config = os.path.join(work, f"m{args.row}.eqy")
    with open(config, "w") as handle:
        handle.write(text)

    # The files and commit are taken before the run, so an edit made during it leaves the record stale
    digest = mutants.proof_digest(row)
    commit = subprocess.run(["git", "rev-parse", "--short", "HEAD"], cwd=ROOT,
                            capture_output=True, text=True).stdout.strip()
    dirty = subprocess.run(["git", "status", "--porcelain", "--"] + mutants.proof_files(row), cwd=ROOT,
                           capture_output=True, text=True).stdout.strip()
    start = time.monotonic()
    env = dict(os.environ, TMPDIR="/tmp")
    result = subprocess.run(["eqy", "-j", str(args.jobs), "-f", config, "-d",
                             os.path.join(work, "eqy")], cwd=work, env=env)
    seconds = round(time.monotonic() - start)

    # Anything short of a full pass (a failed, unknown or timed-out partition) is no proof
    passed = result.returncode == 0 and os.path.exists(os.path.join(work, "eqy", "PASS"))
    print(f"row {args.row}: {'proved equivalent' if passed else 'not proved'} in {seconds} s")
    if not passed:
        return 1

    with open(os.path.join(work, "eqy", "partition.list")) as handle:
        partitions = sum(1 for line in handle if line.strip())
    mutants.write_proof({"id": args.row, "digest": digest, "commit": commit + ("+edits" if dirty else ""),
                         "partitions": partitions, "strategy": strategy(text), "seconds": seconds,
                         "jobs": args.jobs})
    return 0


def strategy(text):
    """The strategy and engine lines of a configuration, in one word list."""
    words = []
    for line in text.splitlines():
        if line.startswith(("use ", "engine ", "depth ")):
            words.append(line.strip())
    return ", ".join(words)


if __name__ == "__main__":
    sys.exit(main())
