#!/usr/bin/env python3
"""Print the layout figures from the flow's reports, and fail if any is missing."""
import pathlib
import re
import sys

FIGURES = "6_figures.rpt"
DRC = "5_route_drc.rpt"
NAMES = ("setup_wns_WC", "setup_tns_WC", "hold_wns_BC", "setup_wns_BC", "setup_tns_BC",
         "hold_wns_WC", "core_area", "utilization", "instances", "macros")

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


def main(reports):
    reports = pathlib.Path(reports)
    values = figures(reports / FIGURES)
    drc = violations(reports / DRC)

    print("Reduced build at 425 MHz after routing, as printed by make pnr")
    print()
    print(f"Worst setup slack (WC)       {values['setup_wns_WC']:12.1f} ps")
    print(f"Total negative slack (WC)    {values['setup_tns_WC']:12.1f} ps")
    print(f"Worst hold slack (BC)        {values['hold_wns_BC']:12.1f} ps")
    print(f"Worst setup slack (BC)       {values['setup_wns_BC']:12.1f} ps")
    print(f"Worst hold slack (WC)        {values['hold_wns_WC']:12.1f} ps")
    print(f"Core area                    {values['core_area']:12.1f} um2")
    print(f"Utilization                  {values['utilization']:12.1f} %")
    print(f"Instances                    {int(values['instances']):12d}")
    print(f"Macros                       {int(values['macros']):12d}")
    print(f"DRC violations               {drc:12d}")

    met = values["setup_wns_WC"] >= 0 and values["hold_wns_BC"] >= 0 and drc == 0
    print()
    print("Targets (setup and hold met, no DRC violation):", "met" if met else "missed")


if __name__ == "__main__":
    if len(sys.argv) != 2:
        fail("usage: report.py REPORTS_FOLDER")
    main(sys.argv[1])
