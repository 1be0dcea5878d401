#!/usr/bin/env python3
"""Draw mutant lines from the RTL of the units named and add them to mutants.tsv."""

import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
TABLE = HERE / "mutants.tsv"

# Fault operators in a fixed order. Binary operators need a space on each
# side, as the formatter writes them, which keeps unary and reduction forms out.
OPERATORS = [
    ("eq", r"(?<![=!<>])==(?!=)", "!="),
    ("ne", r"!=(?!=)", "=="),
    ("logic-and", r"&&", "||"),
    ("logic-or", r"\|\|", "&&"),
    ("and", r"(?<=\s)&(?=\s)", "|"),
    ("or", r"(?<=\s)\|(?=\s)", "&"),
    ("plus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus", r"(?<=\s)-(?=\s)", "+"),
    ("zero", r"1'b0", "1'b1"),
    ("one", r"1'b1", "1'b0"),
    ("less", r"(?<=\s)<(?=\s)", "<="),
    ("less-equal", r"(?<=\s)<=(?=\s)", "<"),
    ("greater", r"(?<=\s)>(?=\s)", ">="),
    ("greater-equal", r"(?<=\s)>=(?=\s)", ">"),
    ("not", r"!(?!=)", ""),
    ("invert", r"~(?![&|^])", ""),
    ("off-by-one", None, None),
]

# A line is control when it opens an if, case, for or while or is a case item
# in an always block, or when it assigns a signal whose name marks a state,
# enable, valid, ready, request, grant, push, pop, write enable, stall, busy or
# select. Every other line that can take a fault is data. The reset test itself
# is left out, because any test at all catches a fault there.
CONDITION = re.compile(
    r"^(end\s+)?(else\s+)?((unique0?|priority)\s+)?(if|case[zx]?|for|while)\b")
CASE_ITEM = re.compile(r"^(?!begin\b|end\b)(default|[\w'.:]+(\s*,\s*[\w'.:]+)*)\s*:(?!:)")
CONTROL_NAME = re.compile(
    r"(^|_)(state|en|enable|valid|ready|req|grant|push|pop|we|stall|busy|sel)(_|$)")
ALWAYS = re.compile(r"^always(_ff|_comb|_latch)?\b")
FUNCTION = re.compile(r"^function\b")
SKIP = re.compile(r"[\"$]|\b(assert|assume|cover|property)\b|^if \(!?\w*rst\w*\) begin$")


def depth_map(code):
    """Nesting depth of round, square and curly brackets before each character."""
    depth, depths = 0, []
    for char in code:
        if char in ")]}":
            depth -= 1
        depths.append(depth)
        if char in "([{":
            depth += 1
    return depths


def split(code):
    """Head, body and tail of a line, so that faults hit only its condition or right side."""
    if CONDITION.match(code) and "(" in code:
        start = code.index("(")
        depths = depth_map(code)
        close = next((index for index in range(start + 1, len(code))
                      if code[index] == ")" and depths[index] == depths[start]), len(code) - 1)
        return code[:start], code[start : close + 1], code[close + 1 :]
    item = CASE_ITEM.match(code)
    if item:
        return "", code[: item.end()], code[item.end() :]
    depths = depth_map(code)
    for index, char in enumerate(code):
        if depths[index] or char != "=":
            continue
        before = code[index - 1] if index else ""
        after = code[index + 1] if index + 1 < len(code) else ""
        if after == "=" or before in "=!>":
            continue
        return code[: index + 1], code[index + 1 :], ""
    return "", code, ""


def off_by_one(body):
    """Add one to the first decimal literal outside a bit select."""
    square = 0
    for index, char in enumerate(body):
        square += {"[": 1, "]": -1}.get(char, 0)
        match = re.match(r"(\d+)'d(\d+)|(?<![\w'.])(\d+)(?![\w'.])", body[index:])
        if square or not match or (index and re.match(r"[\w'.]", body[index - 1])):
            continue
        if match.group(1):
            width, value = int(match.group(1)), int(match.group(2))
            value = value + 1 if value + 1 < 2**width else value - 1
            new = f"{width}'d{value}"
        else:
            new = str(int(match.group(3)) + 1)
        return body[:index] + new + body[index + match.end() :]
    return None


def faults(body):
    """Every operator that applies to the text, with the text it gives."""
    found = []
    for name, pattern, replacement in OPERATORS:
        if pattern is None:
            new = off_by_one(body)
        else:
            match = re.search(pattern, body)
            new = body[: match.start()] + replacement + body[match.end() :] if match else None
        if new is not None and new != body:
            found.append((name, new))
    return found


def candidates(path, functions=False, continued=False):
    """Lines of one file that can take a fault, with their kind and faults."""
    found = []
    in_always, depth, in_comment, ifdefs = False, 0, False, 0
    in_function, in_header = False, False
    assign_target = None
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        code, comment = raw, ""
        if in_comment:
            if "*/" in code:
                in_comment = False
            continue
        if "/*" in code:
            in_comment = "*/" not in code
            continue
        gap = ""
        if "//" in code:
            code, comment = code[: code.index("//")], code[code.index("//") :]
            gap = code[len(code.rstrip()) :]
        indent = raw[: len(raw) - len(raw.lstrip())]
        code = code.strip()
        if re.match(r"`(ifn?def|elsif|else)\b", code):
            ifdefs += 1 if code.startswith("`if") else 0
            continue
        if code.startswith("`endif"):
            ifdefs -= 1
            continue

        # A function body is drawn from only when asked, so that the draws
        # without it still repeat by their seeds
        if FUNCTION.match(code):
            in_function, in_header = True, True
        if code.startswith("endfunction"):
            in_function = False
            continue
        if in_header:
            in_header = not code.endswith(";")
            continue
        in_body = functions and in_function

        # The lines after the first of a continuous assignment are drawn
        # from only when asked, for the same reason. Each is a fault target
        # as a whole, of the kind its assignment's target gives.
        if assign_target is not None:
            target_name, assign_target = assign_target, None if code.endswith(";") else assign_target
            if not continued or ifdefs or SKIP.search(code):
                continue
            options = faults(code)
            if options:
                control = bool(CONTROL_NAME.search(target_name))
                news = [indent + new + gap + comment for _, new in options]
                found.append((number, "control" if control else "data", raw.strip(), news))
            continue
        if code.startswith("assign ") and not code.endswith(";"):
            assign_target = re.match(r"assign\s+(\w+)", code).group(1)

        starts = bool(ALWAYS.match(code))
        if starts:
            in_always, depth = True, 0
        inside = in_always or in_body
        if in_always:
            depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
            if depth <= 0 and (code.endswith(";") or re.search(r"\bend\b", code)):
                in_always = False
        if starts or ifdefs or SKIP.search(code) or not (inside or code.startswith("assign ")):
            continue

        head, body, tail = split(code)
        options = faults(body)
        if not options:
            continue
        target = re.match(r"(?:assign\s+)?(\w+)", head)
        control = inside and bool(CONDITION.match(code) or CASE_ITEM.match(code))
        control = control or bool(target and CONTROL_NAME.search(target.group(1)))
        news = [indent + head + new + tail + gap + comment for _, new in options]
        found.append((number, "control" if control else "data", raw.strip(), news))
    return found


def random_stream(seed, size=1 << 20):
    """Fixed bytes for shuf, so that a draw is repeated exactly by its seed."""
    stream = tempfile.NamedTemporaryFile(prefix="draw-", delete=False)
    for block in range(size // 32):
        stream.write(hashlib.sha256(f"gunma-tm mutants {seed} {block}".encode()).digest())
    stream.close()
    return stream.name


def shuffle_pick(keys, count, stream):
    """Pick count keys with shuf."""
    if not keys or count <= 0:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={stream}"],
        input="\n".join(keys) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, required=True, help="rows to add, half control")
    parser.add_argument("--lines", metavar="FIRST-LAST",
                        help="draw only from these lines of each file")
    parser.add_argument("--exact", action="store_true",
                        help="leave out the files rtl/gtm_UNIT_*.sv")
    parser.add_argument("--functions", action="store_true",
                        help="draw from the bodies of functions too")
    parser.add_argument("--continued", action="store_true",
                        help="draw from the later lines of continuous assignments too")
    parser.add_argument("--unit", help="name the rows' unit so, for a draw from part of a unit")
    parser.add_argument("units", nargs="+", metavar="UNIT=TEST",
                        help="unit (files rtl/gtm_UNIT.sv, rtl/gtm_UNIT_*.sv or rtl/lib/gtm_UNIT.sv)"
                        " and its test")
    args = parser.parse_args()
    first, last = 1, float("inf")
    if args.lines:
        first, _, last = args.lines.partition("-")
        first, last = int(first), int(last)

    lines = TABLE.read_text().splitlines()
    rows = [line.split("\t") for line in lines if line and not line.startswith("#")][1:]
    taken = {(row[2], row[5]) for row in rows}
    next_id = 1 + max((int(row[0].lstrip("m")) for row in rows), default=0)

    pool = {"control": [], "data": []}
    details = {}
    for spec in args.units:
        unit, _, test = spec.partition("=")
        paths = {*ROOT.glob(f"rtl/gtm_{unit}.sv"), *ROOT.glob(f"rtl/lib/gtm_{unit}.sv")}
        if not args.exact:
            paths |= set(ROOT.glob(f"rtl/gtm_{unit}_*.sv"))
        paths = sorted(paths)
        if not test or not paths:
            sys.exit(f"draw.py: {spec}: expected UNIT=TEST with files rtl/gtm_{unit}*.sv")
        for path in paths:
            file = str(path.relative_to(ROOT))
            for number, kind, old, news in candidates(path, args.functions, args.continued):
                if (file, old) in taken or not first <= number <= last:
                    continue
                key = f"{file}:{number}"
                pool[kind].append(key)
                details[key] = (unit, file, number, kind, old, news, test)

    stream = random_stream(args.seed)
    control = (args.count + 1) // 2
    picked = shuffle_pick(pool["control"], control, stream)
    picked += shuffle_pick(pool["data"], args.count - len(picked), stream)
    Path(stream).unlink()
    if len(picked) < args.count:
        print(f"draw.py: only {len(picked)} lines could take a fault", file=sys.stderr)

    lines_option = f" --lines {args.lines}" if args.lines else ""
    lines_option += " --exact" if args.exact else ""
    lines_option += " --functions" if args.functions else ""
    lines_option += " --continued" if args.continued else ""
    lines_option += f" --unit {args.unit}" if args.unit else ""
    added = [f"# draw --seed {args.seed} --count {args.count}{lines_option} {' '.join(args.units)}"]
    for key in picked:
        unit, file, number, kind, old, news, test = details[key]
        digest = hashlib.sha256(f"{args.seed}:{key}".encode()).digest()
        new = news[int.from_bytes(digest[:4], "big") % len(news)].strip()
        added.append("\t".join([f"m{next_id:02d}", args.unit or unit, file, str(number), kind, old, new, test]))
        next_id += 1
    with TABLE.open("a") as table:
        table.write("\n".join(added) + "\n")
    print("\n".join(added))


if __name__ == "__main__":
    main()
