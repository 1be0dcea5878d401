#!/usr/bin/env python3
"""Print the layout figures from the flow's reports, and fail if any is missing."""
import math
import pathlib
import re
import sys

FIGURES = "6_figures.rpt"
DRC = "5_route_drc.rpt"
CORNERS = ("slow", "fast")
SLACKS = tuple(f"{check}_{corner}" for corner in CORNERS for check in
               ("setup_wns", "setup_tns", "hold_wns", "hold_tns"))
NAMES = SLACKS + ("core_area", "utilization", "instances", "macros", "hold_buffers",
                  "unrouted_nets")

# Time and memory line that the flow writes at the end of each step's log
STEP_TIME = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\. .*Peak memory: (\d+)KB\.")

# Lines of the router's violation list
VIOLATION = re.compile(r"violation type: \S.*")
DRC_DETAIL = re.compile(r"\s+(srcs:.*|congestion information:.*|bbox = .*|comment:.*)")


def fail(message):
    sys.exit(f"report.py: {message}")


def read(path):
    try:
        return path.read_text().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error}")


def figures(path):
    values = {}
    for line in read(path):
        words = line.split()
        if len(words) != 2 or words[0] not in NAMES:
            fail(f"unparsed line in {path}: {line}")
        try:
            value = float(words[1])
        except ValueError:
            fail(f"unparsed line in {path}: {line}")
        # A corner without constrained paths reports an infinite slack
        if not math.isfinite(value):
            fail(f"no finite {words[0]} in {path}: {line}")
        if words[0] in values:
            fail(f"{words[0]} given twice in {path}")
        values[words[0]] = value
    for name in NAMES:
        if name not in values:
            fail(f"no {name} in {path}")
    return values


def violations(path):
    count = 0
    for line in read(path):
        if VIOLATION.fullmatch(line):
            count += 1
        elif line.strip() and not DRC_DETAIL.fullmatch(line):
            fail(f"unparsed line in {path}: {line}")
    return count


def steps(logs):
    wall = 0.0
    peak = 0
    count = 0
    for path in sorted(logs.glob("[0-9]_*.log")):
        for line in read(path):
            match = STEP_TIME.search(line)
            if match:
                hours, minutes, seconds, memory = match.groups()
                wall += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
                peak = max(peak, int(memory))
                count += 1
    if count == 0:
        fail(f"no step times in {logs}")
    return wall, peak


def main(reports, logs):
    reports = pathlib.Path(reports)
    values = figures(reports / FIGURES)
    drc = violations(reports / DRC)
    wall, peak = steps(pathlib.Path(logs))

    rows = []
    for corner in CORNERS:
        rows += [(f"Worst setup slack ({corner})", f"{values['setup_wns_' + corner]:.1f}", "ps"),
                 (f"Total setup violation ({corner})", f"{values['setup_tns_' + corner]:.1f}", "ps"),
                 (f"Worst hold slack ({corner})", f"{values['hold_wns_' + corner]:.1f}", "ps"),
                 (f"Total hold violation ({corner})", f"{values['hold_tns_' + corner]:.1f}", "ps")]
    rows += [("Core area", f"{values['core_area']:.1f}", "um2"),
             ("Utilization", f"{values['utilization']:.1f}", "%"),
             ("Instances", f"{int(values['instances'])}", ""),
             ("Macros", f"{int(values['macros'])}", ""),
             ("Hold buffers", f"{int(values['hold_buffers'])}", ""),
             ("Wall time of the steps", f"{wall / 60:.1f}", "min"),
             ("Peak memory of a step", f"{peak / 1048576:.1f}", "GB"),
             ("Unrouted nets", f"{int(values['unrouted_nets'])}", ""),
             ("DRC violations", f"{drc}", "")]

    print("Reduced build at 425 MHz after routing, as printed by make pnr")
    print()
    for label, value, unit in rows:
        print(f"{label:32s} {value:>12s} {unit}".rstrip())

    met = (all(values[f"{check}_wns_{corner}"] >= 0 for check in ("setup", "hold") for corner in CORNERS)
           and values["unrouted_nets"] == 0 and drc == 0)
    print()
    print("Targets (no negative setup or hold slack at the slow and fast corners, every net routed,")
    print("no DRC violation):", "met" if met else "missed")


if __name__ == "__main__":
    if len(sys.argv) != 3:
        fail("usage: report.py REPORTS_FOLDER LOGS_FOLDER")
    main(sys.argv[1], sys.argv[2])
