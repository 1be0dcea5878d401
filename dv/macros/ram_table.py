#!/usr/bin/env python3
"""Print the memory table of a build (file list, optional LEF folder) from its elaborated RTL."""
import collections
import glob
import json
import os
import re
import subprocess
import sys
import tempfile

TOP = "gtm_top"
HALO_UM = 2.0
MODELS = sorted(glob.glob(os.path.join(os.path.dirname(os.path.abspath(__file__)), "*.sv")))
LEF_SIZE = re.compile(r"^\s*SIZE\s+([\d.]+)\s+BY\s+([\d.]+)\s*;", re.M)
CONST = re.compile(r"^\d+'s?h([0-9a-f]+)$")
INDEX = re.compile(r"\[\d+\]")

# What each RAM holds, by instance path with loop indices as [*]
NAMES = {
    "u_cell_buffer.g_bank[*].u_data": "Cell data, four banks",
    "u_csr.u_cmd.u_node_ram": "Command node map (single port)",
    "u_queue_manager.u_desc": "Descriptors",
    "u_queue_manager.u_link": "Descriptor links",
    "u_sched.u_queue_shaper.u_bucket.u_params_ram": "Queue shaper settings",
    "u_sched.u_queue_shaper.u_bucket.u_bucket_ram": "Queue shaper buckets",
    "u_sched.u_queue_shaper.u_bucket.u_reopen_ram": "Queue shaper levels at the open cycle",
    "u_sched.u_wheel.u_link1": "Wheel level-one links",
    "u_stats.u_tx.u_ram": "Transmit counters",
    "u_stats.u_drop_mark.u_ram": "Drop and mark counters",
    "u_cell_buffer.u_link": "Cell links",
    "u_cell_buffer.g_free[*].u_free.u_ram": "Free cell lists, four banks",
    "u_cell_buffer.g_free[*].u_engine_free.u_ram": "Engine free cell lists, four banks",
    "u_queue_manager.u_desc_free.u_ram": "Free descriptor list",
    "u_queue_manager.u_enq_state": "Enqueue state",
    "u_queue_manager.g_sub[*].u_first": "First descriptors, two halves",
    "u_queue_manager.g_sub[*].u_head": "Queue heads, two halves",
    "u_sched.u_wheel.u_expired": "Wheel expired lists",
    "u_egress.u_beats.u_beat_ram": "Egress beats",
    "u_cell_buffer.u_refs.g_left_bank[*].u_left_ram": "Cell reference counts, four banks",
    "u_sched.u_queue_sched.u_setting.u_setting_ram": "Queue settings",
    "u_sched.u_queue_sched.u_loop.u_deficit_ram": "Queue deficits",
    "u_sched.u_wheel.u_link0_insert": "Wheel level-zero links (insert)",
    "u_sched.u_wheel.u_link0_migrate": "Wheel level-zero links (migrate)",
    "u_egress.u_gate.u_pend_ram": "Egress pending dequeues",
    "u_admission.u_queues.u_rel_own_ram": "Admission release counts",
    "u_admission.u_queues.u_rel_dec_ram": "Admission release decrements",
    "u_admission.u_queues.u_adm_ram": "Admission counts",
    "u_queue_manager.u_deq_count_enq": "Dequeue counts (enqueue side)",
    "u_queue_manager.u_enq_count_peek": "Enqueue counts (peek side)",
    "u_queue_manager.u_deq_count_peek": "Dequeue counts (peek side)",
    "u_sched.u_queue_sched.u_loop.u_link_ram": "Queue list links",
    "u_sched.u_queue_sched.u_act.u_node_ram": "Queue nodes, activation lane",
    "u_sched.u_queue_sched.u_act.u_ret_node_ram": "Queue nodes, return lane",
    "u_shaper.u_cir.u_setting_ram": "Class CIR settings",
    "u_shaper.u_eir.u_setting_ram": "Class EIR settings",
    "u_shaper.u_cir.u_refill.u_level_ram": "Class CIR levels",
    "u_shaper.u_eir.u_refill.u_level_ram": "Class EIR levels",
    "g_mcast.u_mcast.u_group_ram": "Multicast groups",
    "u_admission.u_queues.u_qstate_ram": "Admission queue states",
}


def fail(message):
    sys.exit(f"ram_table.py: {message}")


def elaborate(file_list, folder):
    output = os.path.join(folder, "design.json")
    command = ["verilator", "--json-only", "--json-only-output", output, "--Mdir", folder,
               "-Wno-fatal", "-Wno-lint", "-Wno-style", "--top-module", TOP,
               "+define+GTM_MACROS", "-f", file_list] + MODELS
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        fail(f"elaboration failed:\n{result.stderr}")
    with open(output) as design:
        return json.load(design)


def constant(node):
    value = node.get("valuep")
    if not value:
        fail(f"parameter {node['name']} has no value")
    match = CONST.match(value[0].get("name", ""))
    if not match:
        fail(f"parameter {node['name']} is not a constant: {value[0].get('name')}")
    return int(match.group(1), 16)


def scan(node, scope, cells, params):
    # Cells and parameters of one module, with the generate scope of each
    if isinstance(node, list):
        for item in node:
            scan(item, scope, cells, params)
        return
    if not isinstance(node, dict):
        return
    kind = node.get("type")
    if kind == "CELL":
        cells.append((scope + (node["name"],), node["modp"]))
        return
    if kind == "VAR" and node.get("varType") in ("GPARAM", "LPARAM"):
        params[scope + (node["name"],)] = node
        return
    if kind in ("BEGIN", "GENBLOCK") and node.get("name"):
        scope = scope + (node["name"],)
    for key, value in node.items():
        if isinstance(value, (list, dict)):
            scan(value, scope, cells, params)


def module_contents(module):
    cells = []
    params = {}
    for key, value in module.items():
        if isinstance(value, (list, dict)):
            scan(value, (), cells, params)
    return cells, params


def wrappers(design):
    modules = {module["addr"]: module for module in design["modulesp"]}
    tops = [module for module in design["modulesp"] if module["name"] == TOP]
    if len(tops) != 1:
        fail(f"no single module {TOP} in the elaborated design")
    found = []

    def visit(module, path):
        cells, _ = module_contents(module)
        for scope, address in cells:
            child = modules[address]
            name = ".".join(path + scope)
            if child["name"].startswith("gtm_ram_"):
                found.append((name, child, modules))
            elif not child["name"].startswith(("fakeram", "fakeregfile")):
                visit(child, path + scope)

    visit(tops[0], ())
    if not found:
        fail("no RAM wrappers found")
    return found


def describe(wrapper, modules):
    # Depth, width and the macro columns of one wrapper instance
    cells, params = module_contents(wrapper)
    depth = constant(params[("DEPTH",)])
    width = constant(params[("WIDTH",)])
    columns = collections.OrderedDict()
    for scope, address in cells:
        macro = modules[address]["name"]
        if not macro.startswith(("fakeram", "fakeregfile")):
            fail(f"unexpected cell {macro} in {wrapper['name']}")
        column = None
        for depth_index in range(len(scope), 0, -1):
            if scope[:depth_index] + ("MACRO",) in params:
                column = scope[:depth_index]
                break
        if column is None:
            fail(f"no macro choice above {'.'.join(scope)} in {wrapper['name']}")
        entry = columns.setdefault(column, {"macro": macro, "count": 0})
        if entry["macro"] != macro:
            fail(f"two macro shapes in one column of {wrapper['name']}")
        entry["count"] += 1
    for column, entry in columns.items():
        entry["width"] = constant(params[column + ("COLUMN_W",)]) \
            if column + ("COLUMN_W",) in params else width
        entry["pack"] = constant(params[column + ("PACK",)]) \
            if column + ("PACK",) in params else 1
    return depth, width, list(columns.values())


def lef_area(lef_dir, macro, cache):
    if macro not in cache:
        path = os.path.join(lef_dir, f"{macro}.lef")
        try:
            with open(path) as lef:
                match = LEF_SIZE.search(lef.read())
        except OSError as error:
            fail(f"cannot read {path}: {error}")
        if not match:
            fail(f"no SIZE in {path}")
        size_x, size_y = float(match.group(1)), float(match.group(2))
        cache[macro] = (size_x + 2 * HALO_UM) * (size_y + 2 * HALO_UM)
    return cache[macro]


def column_text(column):
    bits = "1 bit" if column["width"] == 1 else f"{column['width']:,} bits"
    text = f"{bits} on {column['count']} x ``{column['macro']}``"
    if column["pack"] > 1:
        text += f" ({column['pack']} per word)"
    return text


def macro_bits(macro):
    match = re.match(r"fake(?:ram7|regfile)_(\d+)x(\d+)$", macro)
    if not match:
        fail(f"cannot read the shape of {macro}")
    return int(match.group(1)) * int(match.group(2))


def main(file_list, lef_dir):
    with tempfile.TemporaryDirectory() as folder:
        design = elaborate(file_list, folder)
    groups = collections.OrderedDict()
    for name, wrapper, modules in wrappers(design):
        depth, width, columns = describe(wrapper, modules)
        key = (INDEX.sub("[*]", name), wrapper["name"])
        group = groups.setdefault(key, {"copies": 0, "depth": depth, "width": width,
                                        "columns": columns})
        group["copies"] += 1

    areas = {}
    rows = []
    for (name, _), group in groups.items():
        columns = group["columns"]
        if not columns:
            continue
        copies = group["copies"]
        count = copies * sum(column["count"] for column in columns)
        area = copies * sum(column["count"] * lef_area(lef_dir, column["macro"], areas)
                            for column in columns)
        bits = copies * group["depth"] * group["width"]
        capacity = copies * sum(column["count"] * macro_bits(column["macro"])
                                for column in columns)
        rows.append((count, area, name, group, bits, capacity))
    rows.sort(key=lambda row: (-row[0], -row[1], row[2]))

    print(".. list-table::")
    print("   :header-rows: 1")
    print()
    print("   * - RAM")
    print("     - Entries x bits")
    print("     - Columns")
    print("     - Macros")
    print("     - Placed area (um2)")
    print("     - Bits used")
    total_count = 0
    total_area = 0.0
    for count, area, name, group, bits, capacity in rows:
        copies = group["copies"]
        label = NAMES.get(name)
        parts = name.split(".")
        leaf = parts[-2] if parts[-1] == "u_ram" and len(parts) > 1 else parts[-1]
        label = f"{label} (``{leaf}``)" if label else f"``{name}``"
        size = f"{group['depth']:,} x {group['width']:,}"
        if copies > 1:
            size = f"{copies} x {size}"
        columns = ", ".join(column_text(column) for column in group["columns"])
        print(f"   * - {label}")
        print(f"     - {size}")
        print(f"     - {columns}")
        print(f"     - {count:,}" + (f" ({copies} x {count // copies:,})" if copies > 1 else ""))
        print(f"     - {area:,.0f}")
        print(f"     - {round(100 * bits / capacity)} %")
        total_count += count
        total_area += area
    print("   * - All")
    print("     -")
    print("     -")
    print(f"     - {total_count:,}")
    print(f"     - {total_area:,.0f}")
    print("     -")
    print()
    print(f"TOTAL macros {total_count} placed_area_um2 {total_area:.0f}")


if __name__ == "__main__":
    if len(sys.argv) not in (2, 3):
        fail("usage: ram_table.py FILE_LIST [LEF_DIR]")
    default_lef = os.path.join(os.environ.get("FLOW_HOME", ""), "platforms", "asap7", "lef")
    main(sys.argv[1], sys.argv[2] if len(sys.argv) == 3 else default_lef)
