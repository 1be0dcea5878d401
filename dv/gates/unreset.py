#!/usr/bin/env python3
"""List the registers of a netlist that a value dump shows unknown after reset.

Every register left unknown must match a pattern of the waiver list, which
names the registers that hold data only, with the reason. Any other unknown
register, or a waiver that matches none, fails the check.
"""
import collections
import fnmatch
import re
import sys

# Flip-flop cells of the library and their output pins
FLOP_CELL = re.compile(r"\s*(DFF\w+)\s+(\\\S+|\w+)\s*\(")
OUTPUT_PIN = re.compile(r"\s*\.(QN|Q)\((\\\S+ |[^()]+)\)")
BIT = re.compile(r"\[\d+\]")


def fail(message):
    sys.exit(f"unreset.py: {message}")


def register_name(instance):
    # The register of the RTL: the instance without its escape, bit and cell tag
    name = instance.lstrip("\\").split("$")[0]
    return BIT.sub("", name)


def flop_outputs(path):
    outputs = {}
    instance = None
    with open(path) as netlist:
        for line in netlist:
            match = FLOP_CELL.match(line)
            if match:
                instance = match.group(2)
                continue
            if instance is not None:
                match = OUTPUT_PIN.match(line)
                if match:
                    outputs[match.group(2).strip()] = instance
                elif line.strip().startswith(");"):
                    fail(f"no output pin found for {instance}")
                else:
                    continue
                instance = None
    if not outputs:
        fail(f"no flip-flops in {path}")
    return outputs


def dumped_values(path, scope):
    # Values of the first dump of the nets directly in the named scope
    codes = {}
    values = {}
    depth = []
    in_dump = False
    with open(path) as dump:
        for line in dump:
            words = line.split()
            if not words:
                continue
            if words[0] == "$scope":
                depth.append(words[2])
            elif words[0] == "$upscope":
                depth.pop()
            elif words[0] == "$var":
                if ".".join(depth) == scope:
                    name = words[4]
                    width = int(words[2])
                    select = words[5] if len(words) > 6 and words[5].startswith("[") else ""
                    codes.setdefault(words[3], []).append((name, width, select))
            elif words[0] == "$dumpvars":
                in_dump = True
            elif in_dump and words[0].startswith("#"):
                break
            elif in_dump and words[0] != "$end":
                if words[0][0] in "bB":
                    value, code = words[0][1:], words[1]
                else:
                    value, code = words[0][0], words[0][1:]
                for name, width, select in codes.get(code, []):
                    values[(name, select)] = value.rjust(width, "0" if value[0] in "01" else value[0])
    if not values:
        fail(f"no values of scope {scope} in {path}")
    return values


def net_value(values, net):
    # A net is a whole name or one bit of a vector
    match = re.fullmatch(r"(.*)\[(\d+)\]", net)
    if (net, "") in values:
        return values[(net, "")]
    if match:
        name, bit = match.group(1), int(match.group(2))
        for (vector, select), value in values.items():
            if vector != name:
                continue
            high, low = (int(part) for part in select.strip("[]").split(":"))
            if low <= bit <= high:
                return value[high - bit]
            if high <= bit <= low:
                return value[bit - high]
    return None


def waivers(path):
    patterns = []
    for line in open(path):
        line = line.split("#")[0].strip()
        if line:
            patterns.append(line.split()[0])
    return patterns


def main(netlist, dump, scope, waiver_path):
    outputs = flop_outputs(netlist)
    values = dumped_values(dump, scope)
    patterns = waivers(waiver_path)

    unknown = collections.Counter()
    total = collections.Counter()
    missing = 0
    for net, instance in outputs.items():
        value = net_value(values, net)
        register = register_name(instance)
        total[register] += 1
        if value is None:
            missing += 1
        elif value not in "01":
            unknown[register] += 1
    if missing:
        fail(f"{missing} flip-flop outputs not found in {dump}")

    used = set()
    failed = 0
    print(f"{sum(total.values())} register bits, {sum(unknown.values())} unknown after reset")
    for register, count in sorted(unknown.items()):
        match = next((pattern for pattern in patterns if fnmatch.fnmatchcase(register, pattern)), None)
        if match:
            used.add(match)
            print(f"  data     {count:6d} of {total[register]:6d}  {register}")
        else:
            failed += 1
            print(f"  UNRESET  {count:6d} of {total[register]:6d}  {register}")
    for pattern in patterns:
        if pattern not in used:
            failed += 1
            print(f"  waiver matches no unknown register: {pattern}")
    if failed:
        fail(f"{failed} registers unknown after reset or waivers unused")
    print("every unknown register holds data only")


if __name__ == "__main__":
    if len(sys.argv) != 5:
        fail("usage: unreset.py NETLIST DUMP SCOPE WAIVERS")
    main(*sys.argv[1:])
