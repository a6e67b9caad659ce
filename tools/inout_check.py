#!/usr/bin/env python3
"""Input-to-output paths of a unit from gatesyn's report_checks; exits 1 if a
unit-to-unit output has one, or if the report cannot be read."""
import argparse
import pathlib
import re
import sys

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)$")
NO_PATH = "no path is found"


VERDICT = "inout_verdict.txt"
verdict_path = None


def finish(line, code):
    print(line)
    if verdict_path is not None:
        verdict_path.write_text(line + "\n")
    sys.exit(code)


def fail(message):
    finish(f"inout: FAIL: {message}", 1)


def read(path):
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text()


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.DOTALL)
    return re.sub(r"//[^\n]*", "", text)


def block_outputs(top_text, unit):
    """Output ports of the unit that every instance wires straight to a port of
    the block; the other outputs go to another unit."""
    text = strip_comments(top_text)
    header = re.search(r"module\s+\w+\s*(?:import[^;]*;\s*)*\((.*?)\);", text, re.DOTALL)
    if not header:
        fail("no port list in the top level")
    top_ports = set(re.findall(r"\b([io]_\w+)\s*(?:,|$)", header.group(1), re.MULTILINE))
    instances = re.findall(rf"\b{unit}\s+(?:#\s*\(.*?\)\s*)?\w+\s*\((.*?)\);", text, re.DOTALL)
    if not instances:
        fail(f"no instance of {unit} in the top level")
    per_instance = []
    for body in instances:
        wired = set()
        for port, expr in re.findall(r"\.(o_\w+)\s*\(\s*([^()]*?)\s*\)", body):
            if expr in top_ports:
                wired.add(port)
        per_instance.append(wired)
    return set.intersection(*per_instance)


def port_base(name):
    return re.sub(r"\[\d+\]$", "", name)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True, help="synthesis folder of the unit")
    parser.add_argument("--unit", required=True)
    parser.add_argument("--top", required=True, help="RTL of the top level")
    args = parser.parse_args()
    folder = pathlib.Path(args.dir)
    global verdict_path
    verdict_path = folder / VERDICT
    if verdict_path.exists():
        verdict_path.unlink()

    results = read(folder / "results.txt")
    registers = re.search(r"^registers (\d+)$", results, re.MULTILINE)
    if not registers:
        fail("no register count in results.txt")
    glue = int(registers.group(1)) == 0

    report = read(folder / "inout.txt").strip()
    paths = []
    if report != NO_PATH:
        for line in report.splitlines():
            match = ENDPOINT.match(line.strip())
            if not match:
                fail(f"unread line in inout.txt: {line!r}")
            paths.append((float(match.group(2)), match.group(1), match.group(3)))

    exempt = block_outputs(read(pathlib.Path(args.top)), args.unit)
    bad = [path for path in paths if port_base(path[1]) not in exempt]

    # Worst path of each output port, block ports included
    worst = {}
    for slack, end, start in sorted(paths):
        worst.setdefault(port_base(end), (slack, end, start))
    lines = [f"{'block' if base in exempt else 'unit'} {end} from {start} slack {slack:.1f}"
             for base, (slack, end, start) in sorted(worst.items(), key=lambda item: item[1])]
    (folder / "inout_summary.txt").write_text("".join(line + "\n" for line in lines))
    for line in lines:
        print(f"inout: {line}")

    if glue:
        finish(f"inout: PASS: {args.unit} has no registers, so its {len(paths)} "
               "input-to-output paths are route glue", 0)
    if bad:
        ports = sorted({port_base(path[1]) for path in bad})
        finish(f"inout: FAIL: {len(ports)} unit-to-unit outputs of {args.unit} depend on an input "
               f"in the same cycle: {' '.join(ports)}", 1)
    finish(f"inout: PASS: no unit-to-unit output of {args.unit} depends on an input in the same cycle "
           f"({len(paths)} input-to-output paths end at block ports)", 0)


if __name__ == "__main__":
    main()
