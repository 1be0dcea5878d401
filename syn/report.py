#!/usr/bin/env python3
"""Print the synthesis figures from a summary, and fail if any is missing."""
import collections
import re
import sys

PATHS = 10
TILE = re.compile(r"\.g_macro\..*\.u_macro/")
INDEX = re.compile(r"\[\d+\]")
CELL_TAG = re.compile(r"\$[^/]*")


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


def main(path, build):
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error}")

    figures = {}
    paths = []
    shapes = collections.Counter()
    rams = collections.defaultdict(collections.Counter)
    for line in lines:
        words = line.split()
        if not words:
            continue
        key = words[0]
        if key in ("worst_slack", "total_negative_slack", "cells", "area") and len(words) == 2:
            figures[key] = float(words[1])
        elif key == "macro" and len(words) == 3:
            shapes[words[1]] += 1
            rams[ram_of(words[2])][words[1]] += 1
        elif key == "path" and len(words) == 4:
            paths.append((float(words[1]), words[2], words[3]))
        else:
            fail(f"unparsed line: {line}")

    for key in ("worst_slack", "total_negative_slack", "cells", "area"):
        if key not in figures:
            fail(f"no {key} in {path}")
    if len(paths) < PATHS:
        fail(f"{len(paths)} worst paths in {path}, expected at least {PATHS}")
    if not shapes:
        fail(f"no macros in {path}")

    print(f"{build.capitalize()} build at 425 MHz, slow corner, after synthesis")
    print()
    print(f"Worst setup slack      {figures['worst_slack']:10.1f} ps")
    print(f"Total negative slack   {figures['total_negative_slack']:10.1f} ps")
    print(f"Cells                  {int(figures['cells']):10d}")
    print(f"Area                   {figures['area']:10.1f} um2")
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
    print()
    print("Macros by shape")
    for shape, count in sorted(shapes.items()):
        print(f"  {count:5d}  {shape}")
    print(f"  {sum(shapes.values()):5d}  in all")
    print()
    print("Macros by RAM")
    for ram, counts in sorted(rams.items()):
        tiles = ", ".join(f"{count} x {shape}" for shape, count in sorted(counts.items()))
        print(f"  {ram}: {tiles}")


if __name__ == "__main__":
    if len(sys.argv) not in (2, 3):
        fail("usage: report.py SUMMARY [BUILD]")
    main(sys.argv[1], sys.argv[2] if len(sys.argv) == 3 else "full")
