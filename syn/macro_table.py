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
CONFIG_HALO = re.compile(r"^\s*export\s+MACRO_ROWS_HALO_([XY])\s*\??=\s*([\d.]+)\s*$", re.MULTILINE)
PKG_HALO = re.compile(r"^\s*parameter\s+int\s+unsigned\s+HALO_([XY])_NM\s*=\s*(\d+)\s*;", re.MULTILINE)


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


def lef_size(lef_dir, macro, cache):
    if macro not in cache:
        path = lef_dir / f"{macro}.lef"
        if not path.is_file():
            fail(f"no LEF for {macro} in {lef_dir}")
        size = LEF_SIZE.search(path.read_text())
        if not size:
            fail(f"no SIZE in {path}")
        cache[macro] = (float(size.group(1)), float(size.group(2)))
    return cache[macro]


def read_halo(config, package):
    """Rows' halo of the layout config in um, which the tile package must carry too."""
    found = dict(CONFIG_HALO.findall(config.read_text())) if config.is_file() else {}
    if sorted(found) != ["X", "Y"]:
        fail(f"{config} does not set MACRO_ROWS_HALO_X and MACRO_ROWS_HALO_Y")
    halo = (float(found["X"]), float(found["Y"]))
    if package:
        in_package = dict(PKG_HALO.findall(package.read_text())) if package.is_file() else {}
        if sorted(in_package) != ["X", "Y"]:
            fail(f"{package} does not set HALO_X_NM and HALO_Y_NM")
        if (int(in_package["X"]), int(in_package["Y"])) != tuple(round(value * 1000) for value in halo):
            fail(f"{package} has a halo of {in_package['X']} x {in_package['Y']} nm, "
                 f"{config} one of {halo[0]} x {halo[1]} um")
    return halo


def macro_area(lef_dir, macro, cache, halo=(0.0, 0.0)):
    width, height = lef_size(lef_dir, macro, cache)
    return (width + 2 * halo[0]) * (height + 2 * halo[1])


def rst_cell(cell, literal):
    """A list-table cell: names as literals, an empty cell as a bare dash."""
    if not cell:
        return ""
    if literal and not re.match(r"^[\d.]", cell):
        return f" ``{cell}``"
    return f" {cell}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlists", nargs="+", metavar="LABEL=NETLIST")
    parser.add_argument("--lef-dir", type=pathlib.Path,
                        help="macro LEF folder, for the outline area of each row")
    parser.add_argument("--layout-config", type=pathlib.Path,
                        help="layout config whose rows' halo is added around each macro (needs --lef-dir)")
    parser.add_argument("--tile-pkg", type=pathlib.Path,
                        help="RAM tile package, whose halo must match the layout config's")
    parser.add_argument("--rst", action="store_true", help="print a list-table")
    args = parser.parse_args()

    if args.layout_config and not args.lef_dir:
        fail("--layout-config needs --lef-dir")
    halo = read_halo(args.layout_config, args.tile_pkg) if args.layout_config else None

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
        if halo:
            header.append(f"{label} um2 with halo")
    lines = []
    for array in sorted(set().union(*(rows for _, rows in runs))):
        line = [array]
        for _, rows in runs:
            if array not in rows:
                line += ["-", "-", "0"] + (["0.0"] if args.lef_dir else []) + (["0.0"] if halo else [])
                continue
            (macro, tile_rows, tile_cols, count), copies = rows[array]
            tiles = f"{tile_rows} x {tile_cols}" + (f", {copies} arrays" if copies > 1 else "")
            line += [macro, tiles, str(count * copies)]
            if args.lef_dir:
                line.append(f"{count * copies * macro_area(args.lef_dir, macro, sizes):.1f}")
            if halo:
                line.append(f"{count * copies * macro_area(args.lef_dir, macro, sizes, halo):.1f}")
        lines.append(line)

    total = ["total"]
    kinds = []
    for _, rows in runs:
        count = sum(tiling[3] * copies for tiling, copies in rows.values())
        total += ["", "", str(count)]
        for extent in ([(0.0, 0.0)] if args.lef_dir else []) + ([halo] if halo else []):
            area = sum(tiling[3] * copies * macro_area(args.lef_dir, tiling[0], sizes, extent)
                       for tiling, copies in rows.values())
            total.append(f"{area:.1f}")
        by_macro = collections.Counter()
        for (macro, _, _, count), copies in rows.values():
            by_macro[macro] += count * copies
        kinds.append(", ".join(f"{macro} {number}" for macro, number in sorted(by_macro.items())))
    lines.append(total)

    if args.rst:
        print(".. list-table::\n   :header-rows: 1\n")
        for index, line in enumerate([header] + lines):
            cells = [rst_cell(cell, index > 0 and cell not in ("total", "-")) for cell in line]
            print(f"   * -{cells[0]}")
            for cell in cells[1:]:
                print(f"     -{cell}")
    else:
        widths = [max(len(line[i]) for line in [header] + lines) for i in range(len(header))]
        for line in [header] + lines:
            print("  ".join(cell.ljust(width) for cell, width in zip(line, widths)).rstrip())
    for (label, _), kind in zip(runs, kinds):
        print(f"\n{label}: {kind}")
    if halo:
        print(f"\nhalo: {halo[0]:g} um across and {halo[1]:g} um up and down on each side ({args.layout_config})")


if __name__ == "__main__":
    main()
