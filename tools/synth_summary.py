#!/usr/bin/env python3
"""Figures of a make synth run; exits 1 on a negative slack or a missing figure."""
import argparse
import pathlib
import re
import sys


def fail(message):
    print(f"synth: FAIL: {message}")
    sys.exit(1)


def read(folder, name):
    path = folder / name
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--period", type=float, required=True)
    args = parser.parse_args()
    folder = pathlib.Path(args.dir)

    # Result note of the run: cells, registers, area and the estimated slack
    log = read(folder, "synth.log")
    note = re.findall(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
                      r"the clock of (\d+) ps is (met|missed)(?: by ([\d.]+) ps)?", log)
    if len(note) != 1:
        fail("no single FLOW-040 result note in synth.log")
    cells, registers, area, period, verdict, miss = note[0]
    if float(period) != args.period:
        fail(f"timed at {period} ps, not at {args.period:g} ps")

    # Estimated slack of every path kind; the least is the worst
    estimate = read(folder, "estimate.txt")
    slacks = [float(value) for value in
              re.findall(r"^Path from .* slack (-?[\d.]+)$", estimate, re.MULTILINE)]
    if not slacks:
        fail("no path slack in estimate.txt")
    worst = min(slacks)
    worst_line = next(line for line in estimate.splitlines()
                      if line.startswith("Path from") and line.endswith(f"slack {worst:.3f}"))
    if verdict == "missed" and worst >= 0:
        fail("the result note reports a miss that estimate.txt does not show")

    # Ideal-clock timing of the unbuffered netlist, for reference only
    results = read(folder, "results.txt")
    ideal = re.search(r"^worst slack (-?[\d.]+)$", results, re.MULTILINE)
    if not ideal:
        fail("no worst slack in results.txt")
    for name, value in (("cells", cells), ("registers", registers)):
        listed = re.search(rf"^{name} (\d+)$", results, re.MULTILINE)
        if not listed or listed.group(1) != value:
            fail(f"{name} of results.txt differ from the result note")

    summary = (f"period_ps {args.period:g}\n"
               f"worst_setup_slack_ps {worst:.1f}\n"
               f"worst_path {worst_line}\n"
               f"cells {cells}\n"
               f"registers {registers}\n"
               f"area_um2 {area}\n"
               f"ideal_clock_unbuffered_worst_slack_ps {float(ideal.group(1)):.1f}\n")
    (folder / "summary.txt").write_text(summary)

    status = "PASS" if worst >= 0 else "FAIL"
    print(f"synth: {status}: worst setup slack {worst:.1f} ps at {args.period:g} ps, "
          f"{cells} cells, {registers} registers, area {area} um2")
    sys.exit(0 if worst >= 0 else 1)


if __name__ == "__main__":
    main()
