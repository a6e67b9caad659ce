#!/usr/bin/env python3
"""Sign-off verdict of one unit's layout: routing, router DRC, timing at each corner, equivalence."""
import argparse
import pathlib
import re
import sys

problems = []


def fail(message):
    problems.append(message)


def read(path):
    if not path.is_file():
        fail(f"{path} is missing")
        return None
    return path.read_text(errors="replace")


def number(pattern, text, name):
    found = re.findall(pattern, text, re.MULTILINE)
    if not found:
        fail(f"no {name}")
        return None
    return float(found[-1])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--period", type=float, required=True)
    parser.add_argument("--corners", nargs="+", required=True)
    args = parser.parse_args()
    run = pathlib.Path(args.dir)
    flow = run / "flow"
    reports = flow / f"reports/asap7/{args.unit}/base"
    results = flow / f"results/asap7/{args.unit}/base"
    logs = flow / f"logs/asap7/{args.unit}/base"
    figures = {}

    # Synthesis that fed the layout
    summary = read(run / "synth/summary.txt")
    if summary is not None:
        figures["synthesis_cells"] = number(r"^cells (\d+)$", summary, "cell count in synth/summary.txt")
        figures["synthesis_estimate_slack_ps"] = number(r"^worst_setup_slack_ps (-?[\d.]+)$", summary,
                                                        "estimated slack in synth/summary.txt")

    # Routing and timing at each corner
    signoff = read(reports / "6_signoff.rpt")
    if signoff is not None:
        for name in ("cells", "macros", "core_area_um2", "utilization_pct"):
            figures[name] = number(rf"^{name} ([\d.]+)$", signoff, f"{name} in 6_signoff.rpt")
        figures["signal_nets"] = number(r"^signal_nets (\d+)$", signoff, "signal net count")
        figures["unrouted_nets"] = number(r"^unrouted_nets (\d+)$", signoff, "unrouted net count")
        for corner in args.corners:
            for check in ("setup", "hold"):
                figures[f"{corner}_{check}_worst_slack_ps"] = number(
                    rf"^corner {corner} {check}_worst_slack_ps (-?[\d.]+)$", signoff,
                    f"{check} slack at corner {corner}")
        for line in signoff.splitlines():
            if not re.match(r"^(cells|macros|signal_nets|unrouted_nets) \d+$|^(core_area_um2|utilization_pct) [\d.]+$"
                            r"|^corner \S+ (setup|hold)_worst_slack_ps -?[\d.]+$", line):
                fail(f"unparsed line in 6_signoff.rpt: {line!r}")

    # Router DRC: the report of what the detailed router left must be empty,
    # and anything in it that is not a violation entry fails as unparsed
    if not (results / "5_route.odb").is_file():
        fail(f"{results / '5_route.odb'} is missing")
    else:
        drc = read(reports / "5_route_drc.rpt")
        if drc is not None:
            entries = len(re.findall(r"^\s*violation type:", drc, re.MULTILINE))
            figures["router_drc_violations"] = entries
            if drc.strip() and not entries:
                fail("5_route_drc.rpt is not empty and lists no violation that can be read")
    route_log = (logs / "5_2_route.log")
    if route_log.is_file():
        counts = re.findall(r"Number of violations = (\d+)", route_log.read_text(errors="replace"))
        if counts:
            figures["router_last_count"] = int(counts[-1])

    # Equivalence of the routed netlist
    rc = read(run / "eqv/rc")
    if rc is not None:
        if not re.fullmatch(r"\d+\s*", rc):
            fail(f"unparsed equivalence exit code {rc!r}")
        else:
            figures["equivalence_exit"] = int(rc)

    # Registered unit boundary, from the check that follows the unit's synthesis
    boundary = read(run / "synth/inout_verdict.txt")
    if boundary is not None and not boundary.startswith("inout: PASS"):
        fail(f"unit boundary not registered ({boundary.strip()})")

    for name, value in figures.items():
        shown = "missing" if value is None else f"{value:g}"
        print(f"{name} {shown}")

    checks = [
        ("unrouted_nets", lambda v: v == 0, "nets left unrouted"),
        ("router_drc_violations", lambda v: v == 0, "router DRC violations"),
        ("router_last_count", lambda v: v == 0, "violations in the router's last count"),
        ("equivalence_exit", lambda v: v == 0, "equivalence not proved"),
    ]
    for corner in args.corners:
        for check in ("setup", "hold"):
            checks.append((f"{corner}_{check}_worst_slack_ps", lambda v: v >= 0,
                           f"negative {check} slack at corner {corner}"))
    for name, good, message in checks:
        value = figures.get(name)
        if value is not None and not good(value):
            fail(f"{message} ({name} {value:g})")

    for message in problems:
        print(f"pnr: {args.unit}: {message}")
    shown = " ".join(f"{name}={'-' if figures.get(name) is None else format(figures[name], 'g')}" for name in (
        "cells", "macros", *(f"{corner}_{check}_worst_slack_ps" for corner in args.corners for check in ("setup", "hold")),
        "router_drc_violations", "unrouted_nets", "equivalence_exit"))
    print(f"pnr: {args.unit} {'FAIL' if problems else 'PASS'} at {args.period:g} ps: {shown}")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
