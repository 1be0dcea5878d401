#!/usr/bin/env python3
"""Print the layout figures from the flow's reports, and fail if any is missing."""
import pathlib
import re
import sys

FIGURES = "6_figures.rpt"
DRC = "5_route_drc.rpt"
NAMES = ("setup_wns", "setup_tns", "hold_wns", "hold_tns", "core_area", "utilization",
         "instances", "macros", "hold_buffers")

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
            values[words[0]] = float(words[1])
        except ValueError:
            fail(f"unparsed line in {path}: {line}")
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

    print("Reduced build at 425 MHz after routing, as printed by make pnr")
    print()
    print(f"Worst setup slack (slow)     {values['setup_wns']:12.1f} ps")
    print(f"Total negative slack (slow)  {values['setup_tns']:12.1f} ps")
    print(f"Worst hold slack (fast)      {values['hold_wns']:12.1f} ps")
    print(f"Total hold violation (fast)  {values['hold_tns']:12.1f} ps")
    print(f"Core area                    {values['core_area']:12.1f} um2")
    print(f"Utilization                  {values['utilization']:12.1f} %")
    print(f"Instances                    {int(values['instances']):12d}")
    print(f"Macros                       {int(values['macros']):12d}")
    print(f"Hold buffers                 {int(values['hold_buffers']):12d}")
    print(f"Wall time of the steps       {wall / 60:12.1f} min")
    print(f"Peak memory of a step        {peak / 1048576:12.1f} GB")
    print(f"DRC violations               {drc:12d}")

    met = values["setup_wns"] >= 0 and values["hold_wns"] >= 0 and drc == 0
    print()
    print("Targets (setup and hold met, no DRC violation):", "met" if met else "missed")


if __name__ == "__main__":
    if len(sys.argv) != 3:
        fail("usage: report.py REPORTS_FOLDER LOGS_FOLDER")
    main(sys.argv[1], sys.argv[2])
