#!/usr/bin/env python3
"""Groups the near-critical setup paths of a timing report by unit and register."""
import argparse
import re
import sys
from collections import defaultdict

BUFFER = re.compile(r"^(BUF|INV|HB)")


def register(pin):
    name = pin.split("/")[0]
    name = re.sub(r"\$_\w+$", "", name)
    return re.sub(r"\[\d+\]", "[*]", name)


def unit(name):
    return name.split(".")[0] if name.startswith("u_") else "ports"


def paths(text):
    for block in text.split("Startpoint: ")[1:]:
        start = block.split()[0]
        end = re.search(r"^Endpoint: (\S+)", block, re.M)
        slack = re.search(r"^\s+(-?[\d.]+)\s+slack", block, re.M)
        if not end or not slack:
            sys.exit("near_summary: a path without endpoint or slack")
        cells = re.findall(r"^\s+\d+\s+[\d.]+\s+[\d.]+ [v^] \S+/\S+ \((\S+)\)$", block, re.M)
        logic = [cell for cell in cells[1:] if not BUFFER.match(cell)]
        yield start, end.group(1), float(slack.group(1)), len(cells) - 1, len(logic)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("report")
    args = parser.parse_args()
    groups = defaultdict(list)
    for start, end, slack, stages, logic in paths(open(args.report).read()):
        groups[(register(start), register(end))].append((slack, stages, logic))
    rows = []
    for (start, end), items in groups.items():
        worst = min(items)
        rows.append((unit(end), worst[0], start, end, len(items), worst[1], worst[2]))
    rows.sort(key=lambda row: (row[0], row[1]))
    print("unit\tslack_ps\tendpoints\tstages\tlogic_stages\tstart\tend")
    for row in rows:
        print(f"{row[0]}\t{row[1]:.1f}\t{row[4]}\t{row[5]}\t{row[6]}\t{row[2]}\t{row[3]}")


if __name__ == "__main__":
    main()
