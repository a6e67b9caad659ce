#!/usr/bin/env python3
"""RAM macros of synthesized netlists, by RAM wrapper instance."""
import argparse
import collections
import pathlib
import re
import sys

MACRO_TYPE = re.compile(r"fake(ram|regfile)\w*")
INSTANCE = re.compile(r"^\s*(fake(?:ram|regfile)\w*)\s+(\\\S+|\w+)\s*\(")
TILE_PATH = re.compile(r"^(?P<array>.+)\.g_macro\.u_tiles\.g_row\[(?P<row>\d+)\]"
                       r"\.g_col\[(?P<col>\d+)\]\.u_macro\.g_(?P<kind>\w+)\.u_macro$")
LEF_SIZE = re.compile(r"^\s*SIZE\s+([\d.]+)\s+BY\s+([\d.]+)\s*;", re.MULTILINE)


def fail(message):
    print(f"macro_table: FAIL: {message}", file=sys.stderr)
    sys.exit(1)


def read_macros(path):
    """Tile grid of every RAM wrapper: array path -> (macro, rows, columns, count)."""
    if not path.is_file():
        fail(f"{path} is missing")
    tiles = collections.defaultdict(list)
    with path.open() as netlist:
        for number, line in enumerate(netlist, 1):
            if "fakeram" not in line and "fakeregfile" not in line:
                continue
            if line.lstrip().startswith("module"):
                fail(f"{path}:{number}: the netlist defines a macro module")
            match = INSTANCE.match(line)
            if not match:
                # Only instance lines name a macro; anything else is not understood
                fail(f"{path}:{number}: unparsed line naming a macro: {line.strip()[:120]}")
            macro, name = match.groups()
            tile = TILE_PATH.match(name.lstrip("\\"))
            if not tile:
                fail(f"{path}:{number}: macro {name} is not inside a RAM wrapper's tiles")
            if tile["kind"] != macro:
                fail(f"{path}:{number}: {name} is of type {macro}")
            tiles[tile["array"]].append((macro, int(tile["row"]), int(tile["col"])))
    if not tiles:
        fail(f"{path} holds no RAM macro")

    arrays = {}
    for array, placed in tiles.items():
        macros = {macro for macro, _, _ in placed}
        if len(macros) != 1:
            fail(f"{array} mixes macros {sorted(macros)}")
        rows = 1 + max(row for _, row, _ in placed)
        cols = 1 + max(col for _, _, col in placed)
        if len(set(placed)) != len(placed) or len(placed) != rows * cols:
            fail(f"{array}: {len(placed)} macros do not fill a {rows} x {cols} grid")
        arrays[array] = (macros.pop(), rows, cols, len(placed))
    return arrays


def collapse(arrays):
    """Merge generate copies with the same tiles into one row, path with [*]."""
    groups = collections.defaultdict(list)
    for array, tiling in arrays.items():
        groups[(re.sub(r"\[\d+\]", "[*]", array), tiling)].append(array)
    paths = collections.Counter(path for path, _ in groups)
    rows = {}
    for (path, tiling), members in groups.items():
        if paths[path] > 1:
            # Copies that were tiled differently keep their own rows
            for member in members:
                rows[member] = (tiling, 1)
        else:
            rows[path] = (tiling, len(members))
    return rows


def lef_area(lef_dir, macro, cache):
    if macro not in cache:
        path = lef_dir / f"{macro}.lef"
        if not path.is_file():
            fail(f"no LEF for {macro} in {lef_dir}")
        size = LEF_SIZE.search(path.read_text())
        if not size:
            fail(f"no SIZE in {path}")
        cache[macro] = float(size.group(1)) * float(size.group(2))
    return cache[macro]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlists", nargs="+", metavar="LABEL=NETLIST")
    parser.add_argument("--lef-dir", type=pathlib.Path,
                        help="macro LEF folder, for the outline area of each row")
    parser.add_argument("--rst", action="store_true", help="print a list-table")
    args = parser.parse_args()

    runs = []
    for item in args.netlists:
        label, _, path = item.partition("=")
        if not path:
            fail(f"{item}: give LABEL=NETLIST")
        runs.append((label, collapse(read_macros(pathlib.Path(path)))))

    # One line per array, then the totals and the count of each macro
    sizes = {}
    header = ["instance"]
    for label, _ in runs:
        header += [f"{label} macro", f"{label} tiles", f"{label} count"]
        if args.lef_dir:
            header.append(f"{label} um2")
    lines = []
    for array in sorted(set().union(*(rows for _, rows in runs))):
        line = [array]
        for _, rows in runs:
            if array not in rows:
                line += ["-", "-", "0"] + (["0.0"] if args.lef_dir else [])
                continue
            (macro, tile_rows, tile_cols, count), copies = rows[array]
            tiles = f"{tile_rows} x {tile_cols}" + (f", {copies} arrays" if copies > 1 else "")
            line += [macro, tiles, str(count * copies)]
            if args.lef_dir:
                line.append(f"{count * copies * lef_area(args.lef_dir, macro, sizes):.1f}")
        lines.append(line)

    total = ["total"]
    kinds = []
    for _, rows in runs:
        count = sum(tiling[3] * copies for tiling, copies in rows.values())
        total += ["", "", str(count)]
        if args.lef_dir:
            area = sum(tiling[3] * copies * lef_area(args.lef_dir, tiling[0], sizes)
                       for tiling, copies in rows.values())
            total.append(f"{area:.1f}")
        by_macro = collections.Counter()
        for (macro, _, _, count), copies in rows.values():
            by_macro[macro] += count * copies
        kinds.append(", ".join(f"{macro} {number}" for macro, number in sorted(by_macro.items())))
    lines.append(total)

    if args.rst:
        print(".. list-table::\n   :header-rows: 1\n")
        for line in [header] + lines:
            print(f"   * - {line[0]}")
            for cell in line[1:]:
                print(f"     - {cell}")
    else:
        widths = [max(len(line[i]) for line in [header] + lines) for i in range(len(header))]
        for line in [header] + lines:
            print("  ".join(cell.ljust(width) for cell, width in zip(line, widths)).rstrip())
    for (label, _), kind in zip(runs, kinds):
        print(f"\n{label}: {kind}")


if __name__ == "__main__":
    main()
