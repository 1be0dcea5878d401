#!/usr/bin/env python3
"""Line and branch coverage of the RTL, and the testbench's cover points, from a
merged Verilator coverage file."""

import argparse
import fnmatch
import glob
import re
import sys
from collections import defaultdict


def fail(message):
    print(f"coverage: {message}", file=sys.stderr)
    sys.exit(1)


def read_points(path):
    """Points of the merged file as {(file, line, column, type, kind): [count, lines]}."""
    points = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as data:
        header = data.readline()
        if not header.startswith("# SystemC::Coverage"):
            fail(f"{path} is not a coverage file")
        for number, text in enumerate(data, 2):
            text = text.rstrip("\n")
            match = pattern.match(text)
            if not match:
                fail(f"{path}:{number}: unparsed line")
            fields = dict(
                field.split("\x02", 1) for field in match.group(1).split("\x01") if field
            )
            for name in ("f", "l", "t"):
                if name not in fields:
                    fail(f"{path}:{number}: point without field {name}")
            # The bins of one covergroup line share its column, so they are
            # told apart by their full name
            key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"],
                   fields.get("h", "") if fields["t"] == "covergroup" else fields.get("o", ""))
            point = points.setdefault(key, [0, fields.get("S", fields["l"])])
            point[0] += int(match.group(2))
    return points


def span(text):
    """Source lines of a point's line list, such as 106-116,120."""
    lines = set()
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def simulation_only(path):
    """Lines of a source file that synthesis never reads."""
    lines = set()
    stack = []
    with open(path, encoding="utf-8") as source:
        for number, text in enumerate(source, 1):
            word = text.strip().split()
            if word and word[0] in ("`ifdef", "`ifndef"):
                skip = word[0] == "`ifndef" and len(word) > 1 and word[1] == "SYNTHESIS"
                stack.append(["SYNTHESIS" in word[1:2], skip])
            elif word and word[0] == "`else" and stack:
                stack[-1][1] = stack[-1][0] and not stack[-1][1]
            elif word and word[0] == "`endif" and stack:
                stack.pop()
            elif any(skip for _, skip in stack):
                lines.add(number)
    return lines


def function_lines(text, name):
    """Lines of the body of function name in a source file."""
    lines = set()
    inside = False
    for number, line in enumerate(text, 1):
        if not inside and re.search(rf"\bfunction\b.*\b{re.escape(name)}\s*\(", line):
            inside = True
        if inside:
            lines.add(number)
            if re.search(r"\bendfunction\b", line):
                break
    return lines


def read_exclusions(path):
    """Rules as (file pattern, source text, a function or None for simulation-only
    code, reason)."""
    rules = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split("|")]
            if len(parts) != 3 or not all(parts):
                fail(f"{path}:{number}: want 'files | source text | reason'")
            files, match, reason = parts
            rules.append((files, None if match == "simulation only" else match, reason, number))
    return rules


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--goal", type=float, required=True)
    parser.add_argument("--uncovered", required=True)
    parser.add_argument("--known-unhit", default="",
                        help="covergroups or bins that may stay unhit, separated by spaces")
    args = parser.parse_args()

    points = read_points(args.merged)
    rules = read_exclusions(args.exclusions)
    sources = {}
    used = set()

    def source(path):
        if path not in sources:
            try:
                with open(path, encoding="utf-8") as text:
                    sources[path] = (text.read().split("\n"), simulation_only(path))
            except OSError:
                fail(f"source {path} of a coverage point cannot be read")
        return sources[path]

    def excluded(path, lines):
        text, skipped = source(path)
        for files, match, _, number in rules:
            if not fnmatch.fnmatch(path, files):
                continue
            if match is None and lines <= skipped:
                used.add(number)
                return True
            if match is not None and match.startswith("function "):
                if lines <= function_lines(text, match.split()[1]):
                    used.add(number)
                    return True
                continue
            if match is not None and any(match in text[line - 1] for line in lines
                                         if line <= len(text)):
                used.add(number)
                return True
        return False

    # Lines of a block count once, covered when any block holding them is
    lines = defaultdict(bool)
    branches = defaultdict(lambda: [0, 0])
    uncovered = defaultdict(list)
    covers = {}
    bins = {}
    for (path, line, _, kind, what), (count, listed) in sorted(points.items()):
        if kind == "covergroup":
            bins[what] = bins.get(what, 0) + count
            continue
        if not path.startswith("rtl/"):
            continue
        covered = count > 0
        if kind == "line":
            for number in span(listed):
                if not excluded(path, {number}):
                    lines[(path, number)] |= covered
        elif kind == "branch":
            if excluded(path, {line}):
                continue
            branches[path][0] += covered
            branches[path][1] += 1
            if not covered:
                uncovered[path].append(f"{line} {what}")
        else:
            covers[f"{path}:{line} {what}"] = covered

    for (path, number), covered in sorted(lines.items()):
        if not covered:
            uncovered[path].append(f"{number} line")

    stale = [number for _, _, _, number in rules if number not in used]
    if stale:
        fail(f"exclusions on lines {stale} of {args.exclusions} match no point")

    line_total = len(lines)
    line_hit = sum(lines.values())
    branch_hit = sum(hit for hit, _ in branches.values())
    branch_total = sum(total for _, total in branches.values())
    if line_total == 0 or branch_total == 0:
        fail("no line or branch point of rtl/ in the coverage data")

    # Per file, then the uncovered points
    per_file = defaultdict(lambda: [0, 0])
    for (path, _), covered in lines.items():
        per_file[path][0] += covered
        per_file[path][1] += 1
    with open(args.uncovered, "w", encoding="utf-8") as report:
        for path in sorted(per_file):
            hit, total = per_file[path]
            branch_part = branches[path]
            report.write(f"{path}: lines {hit}/{total}, branches "
                         f"{branch_part[0]}/{branch_part[1]}\n")
            for entry in uncovered[path]:
                report.write(f"    {entry}\n")
    for path in sorted(per_file):
        hit, total = per_file[path]
        branch_part = branches[path]
        print(f"  {path:32} lines {100.0 * hit / total:5.1f} % of {total:5}, branches "
              f"{100.0 * branch_part[0] / max(branch_part[1], 1):5.1f} % of {branch_part[1]:5}")

    # Sources that no chosen test elaborated have no point, so they are listed
    present = {path for path, *_ in points}
    absent = [path for path in sorted(glob.glob("rtl/**/*.sv", recursive=True))
              if path not in present and not path.endswith("_pkg.sv")]
    if absent:
        print(f"  without a point, so not in the figures: {' '.join(absent)}")

    line_figure = 100.0 * line_hit / line_total
    branch_figure = 100.0 * branch_hit / branch_total
    print(f"MEASURED coverage of rtl/: lines {line_figure:.1f} % ({line_hit} of {line_total}), "
          f"goal {args.goal:g} %")
    print(f"MEASURED coverage of rtl/: branches {branch_figure:.1f} % ({branch_hit} of "
          f"{branch_total}), goal {args.goal:g} %")
    if covers:
        print(f"MEASURED cover points of rtl/: {sum(covers.values())} of {len(covers)} hit")
        for name, covered in sorted(covers.items()):
            if not covered:
                print(f"  not hit: {name}")

    # Cover points of the testbench, every bin of which must be hit
    if not bins:
        fail("no cover point of the testbench in the coverage data")
    for name, count in sorted(bins.items()):
        print(f"COVER {name}: {'hit ' + str(count) + ' times' if count else 'not hit'}")
    unhit = [name for name, count in bins.items() if not count]
    print(f"MEASURED cover points of the testbench: {len(bins) - len(unhit)} of {len(bins)} hit")

    missed = [name for name, figure in (("lines", line_figure), ("branches", branch_figure))
              if figure < args.goal]
    known = set(args.known_unhit.split())
    unknown = [name for name in unhit
               if name not in known and name.split(".")[0] not in known]
    if unhit:
        print(f"cover points not hit: {' '.join(sorted(unhit))}")
    if unknown:
        sys.exit(4)
    if missed:
        print(f"coverage below the goal of {args.goal:g} %: {' and '.join(missed)}")
        sys.exit(3)
    if unhit:
        sys.exit(5)


if __name__ == "__main__":
    main()
