#!/usr/bin/env python3
"""Print the synthesis figures of a build and of its units, and fail if any is missing."""
import argparse
import collections
import os
import re
import sys

PATHS = 10
TILE = re.compile(r"\.g_macro\..*\.u_macro/")
INDEX = re.compile(r"\[\d+\]")
CELL_TAG = re.compile(r"\$[^/]*")
SIZE = re.compile(r"^\s*SIZE\s+([\d.]+)\s+BY\s+([\d.]+)\s*;", re.MULTILINE)
HALO = re.compile(r"^\s*(?:export\s+)?MACRO_PLACE_HALO\s*\??=\s*([\d.]+)\s+([\d.]+)\s*$",
                  re.MULTILINE)

# A part of a unit is listed when it holds this share of the block's
# standard cells or of its placed macro area
PART_SHARE = 0.01


def fail(message):
    sys.exit(f"report.py: {message}")


def endpoint(name):
    # Every tile of a RAM and every bit or copy of a register or port ends the
    # same path, so name the RAM, register or port once
    name = TILE.sub(".", name)
    return INDEX.sub("[*]", CELL_TAG.sub("", name))


def ram_of(instance):
    # The macro's RAM is the instance path above the wrapper's tiling
    return instance.split(".g_macro.")[0] if ".g_macro." in instance else instance


def instance_of(cell):
    # As in the totals, trailing generate blocks count in the instance above
    names = cell.split(".")[:-1]
    while names and names[-1].startswith("g_"):
        names.pop()
    return ".".join(names) or "gtm_top"


def unit_and_part(path):
    # The unit is the first instance below the top, the part the next one
    names = path.split(".")
    levels = [index for index, name in enumerate(names) if not name.startswith("g_")]
    if path == "gtm_top" or not levels:
        return "gtm_top", None
    unit = ".".join(names[:levels[0] + 1])
    part = ".".join(names[:levels[1] + 1]) if len(levels) > 1 else None
    return unit, part


def macro_sizes(lef_dir, shapes):
    sizes = {}
    for shape in shapes:
        path = os.path.join(lef_dir, f"{shape}.lef")
        try:
            text = open(path).read()
        except OSError as error:
            fail(f"cannot read {path}: {error}")
        match = SIZE.search(text)
        if not match:
            fail(f"no SIZE in {path}")
        sizes[shape] = (float(match.group(1)), float(match.group(2)))
    return sizes


def macro_halo(config):
    try:
        text = open(config).read()
    except OSError as error:
        fail(f"cannot read {config}: {error}")
    match = HALO.search(text)
    if not match:
        fail(f"no MACRO_PLACE_HALO in {config}")
    return float(match.group(1)), float(match.group(2))


def number(text, kind, line):
    try:
        return kind(text)
    except ValueError:
        fail(f"unparsed line: {line}")


class Totals:
    def __init__(self):
        self.cells = 0
        self.flip_flops = 0
        self.area = 0.0
        self.macros = 0
        self.macro_area = 0.0

    def add(self, other):
        self.cells += other.cells
        self.flip_flops += other.flip_flops
        self.area += other.area
        self.macros += other.macros
        self.macro_area += other.macro_area

    def row(self, name):
        return (f"  {name:<44s} {self.cells:9d} {self.flip_flops:10d} {self.area:11.1f}"
                f" {self.macros:7d} {self.macro_area:11.1f}")


def read_lines(path):
    try:
        return [line for line in open(path).read().splitlines() if line.split()]
    except OSError as error:
        fail(f"cannot read {path}: {error}")


def main(arguments):
    path = arguments.summary
    figures = {}
    paths = []
    shapes = collections.Counter()
    rams = collections.defaultdict(collections.Counter)
    macros = []
    for line in read_lines(path):
        words = line.split()
        key = words[0]
        if key in ("worst_slack", "total_negative_slack", "cells", "area") and len(words) == 2:
            figures[key] = number(words[1], float, line)
        elif key == "macro" and len(words) == 3:
            shapes[words[1]] += 1
            rams[ram_of(words[2])][words[1]] += 1
            macros.append((words[1], words[2]))
        elif key == "path" and len(words) == 4:
            paths.append((number(words[1], float, line), words[2], words[3]))
        else:
            fail(f"unparsed line: {line}")

    instances = {}
    for line in read_lines(arguments.instances):
        words = line.split()
        if words[0] == "flip_flops" and len(words) == 2 and "flip_flops" not in figures:
            figures["flip_flops"] = number(words[1], int, line)
        elif words[0] == "instance" and len(words) == 5 and words[1] not in instances:
            totals = Totals()
            totals.cells = number(words[2], int, line)
            totals.flip_flops = number(words[3], int, line)
            totals.area = number(words[4], float, line)
            instances[words[1]] = totals
        else:
            fail(f"unparsed line: {line}")

    for key in ("worst_slack", "total_negative_slack", "cells", "area"):
        if key not in figures:
            fail(f"no {key} in {path}")
    if "flip_flops" not in figures:
        fail(f"no flip_flops in {arguments.instances}")
    if len(paths) < PATHS:
        fail(f"{len(paths)} worst paths in {path}, expected at least {PATHS}")
    if not shapes:
        fail(f"no macros in {path}")
    if not instances:
        fail(f"no instance totals in {arguments.instances}")
    standard_cells = sum(totals.cells for totals in instances.values())
    if standard_cells + len(macros) != int(figures["cells"]):
        fail(f"{standard_cells} standard cells by instance and {len(macros)} macros"
             f" are not the {int(figures['cells'])} cells of {path}")
    if sum(totals.flip_flops for totals in instances.values()) != figures["flip_flops"]:
        fail(f"the flip-flops by instance are not the {figures['flip_flops']} in all")

    sizes = macro_sizes(arguments.lef_dir, shapes)
    halo_x, halo_y = macro_halo(arguments.layout_config)
    placed = {shape: (width + 2 * halo_x) * (height + 2 * halo_y)
              for shape, (width, height) in sizes.items()}
    for shape, cell in macros:
        totals = Totals()
        totals.macros = 1
        totals.macro_area = placed[shape]
        instances.setdefault(instance_of(cell), Totals()).add(totals)

    block = Totals()
    units = collections.defaultdict(Totals)
    parts = collections.defaultdict(lambda: collections.defaultdict(Totals))
    for instance, totals in instances.items():
        block.add(totals)
        unit, part = unit_and_part(instance)
        units[unit].add(totals)
        if part:
            parts[unit][part].add(totals)

    print(f"{arguments.build.capitalize()} build at 425 MHz, slow corner, after synthesis")
    print()
    print(f"Worst setup slack      {figures['worst_slack']:10.1f} ps")
    print(f"Total negative slack   {figures['total_negative_slack']:10.1f} ps")
    print(f"Cells                  {int(figures['cells']):10d}")
    print(f"Area                   {figures['area']:10.1f} um2")
    print(f"Flip-flops             {figures['flip_flops']:10d}")
    print(f"Macros                 {block.macros:10d}")
    print(f"Placed macro area      {block.macro_area:10.1f} um2")
    print()
    failing = sum(1 for slack, _, _ in paths if slack < 0)
    listed = "" if failing < len(paths) else " or more"
    print(f"Failing endpoints      {failing:10d}{listed}")
    print()
    print("Ten worst paths by start and end point, per RAM, register and port")
    worst = {}
    for slack, start, end in paths:
        key = (endpoint(start), endpoint(end))
        worst[key] = min(slack, worst.get(key, slack))
    for (start, end), slack in sorted(worst.items(), key=lambda item: item[1])[:PATHS]:
        print(f"  {slack:9.1f}  {start}  ->  {end}")
    if len(worst) < PATHS:
        print(f"  (no more among the {len(paths)} worst endpoints of the summary)")
    print()
    print("Area by unit, with the parts that hold at least 1 % of the standard cells"
          " or of the placed macro area")
    print()
    print(f"  {'Instance':<44s} {'Cells':>9s} {'Flip-flops':>10s} {'Area (um2)':>11s}"
          f" {'Macros':>7s} {'Macro area':>11s}")
    for unit in sorted(units, key=lambda name: (name == "gtm_top", name)):
        print(units[unit].row(unit if unit != "gtm_top" else "gtm_top, shared by units"))
        for part in sorted(parts[unit]):
            totals = parts[unit][part]
            if (totals.cells >= PART_SHARE * block.cells
                    or totals.macro_area >= PART_SHARE * block.macro_area):
                print(totals.row("  " + part))
    print(block.row("in all"))
    print()
    print("Cells, flip-flops and area count standard cells. Gates have no instance in the")
    print("flat netlist, so each counts in that of the nearest registers and macros that")
    print("read it, or in the one that holds them all where several are as near. The")
    print(f"macro area is the LEF size with a halo of {halo_x:g} um by {halo_y:g} um on each side.")
    print()
    print("Macros by shape")
    for shape, count in sorted(shapes.items()):
        width, height = sizes[shape]
        print(f"  {count:5d}  {shape} ({width:g} um by {height:g} um)")
    print(f"  {sum(shapes.values()):5d}  in all")
    print()
    print("Macros by RAM")
    for ram, counts in sorted(rams.items()):
        tiles = ", ".join(f"{count} x {shape}" for shape, count in sorted(counts.items()))
        print(f"  {ram}: {tiles}")


class Parser(argparse.ArgumentParser):
    def error(self, message):
        fail(f"{message}; usage: report.py SUMMARY INSTANCES [BUILD]"
             " --lef-dir DIR --layout-config FILE")


if __name__ == "__main__":
    parser = Parser(add_help=False)
    parser.add_argument("summary")
    parser.add_argument("instances")
    parser.add_argument("build", nargs="?", default="full")
    parser.add_argument("--lef-dir", required=True)
    parser.add_argument("--layout-config", required=True)
    main(parser.parse_args())
