#!/usr/bin/env python3
"""Writes the eqcheck job that proves a netlist against the RTL reference."""
import argparse
import pathlib


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--golden", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--clock", default="i_clk")
    parser.add_argument("--hints", nargs="*", default=[])
    parser.add_argument("--libs", nargs="+", required=True)
    parser.add_argument("--golden-x", default="free", choices=["free", "dont_care"])
    parser.add_argument("--wall", type=int, default=3600)
    parser.add_argument("--threads", type=int, default=1)
    args = parser.parse_args()

    boxes = args.golden + ".boxes"
    lines = [
        "input_paths:",
        f"  - {quoted([args.golden, boxes])}",
        f"  - {quoted([args.netlist, boxes])}",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quoted(args.libs)}",
        "mode: replace",
        f"golden_x: {args.golden_x}",
        "coarse_cells: true",
        f"clock: ['{args.clock}']",
        "report_json: 'report.json'",
        "log_file: 'eqcheck.log'",
        f"budget_wall_s: {args.wall}",
        f"threads: {args.threads}",
    ]
    if args.hints:
        lines.append(f"hints: {quoted(args.hints)}")
    pathlib.Path(args.out).write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
