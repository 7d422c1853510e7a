#!/usr/bin/env python3
# Area by unit and structure

import argparse
import collections
import json
import os
import re
import subprocess
import sys

ROW = "{:<48} {:>10} {:>10} {:>10} {:>10} {:>6}"


def fail(message):
    print(f"FAIL   {message}", flush=True)
    sys.exit(1)


def flop_bits(cell_type):
    """Return the bits of a flip-flop cell, a multi-bit cell (H2V2, V2) by its bits, or 0."""
    if not re.match(r"DFF|ASYNC_DFF|SDF", cell_type):
        return 0
    grid = re.search(r"H(\d+)V(\d+)X", cell_type)
    if grid:
        return int(grid[1]) * int(grid[2])
    column = re.search(r"V(\d+)X", cell_type)
    return int(column[1]) if column else 1


def register_name(cell_name):
    name = re.sub(r"(\[[0-9:]+\])+$", "", cell_name.lstrip("\\").split("$")[0])
    return name or cell_name


def unit_name(group, top):
    """Return the unit of a register in a flat netlist, its path up to the last u_ instance."""
    parts = group.split(".")
    units = [index for index, part in enumerate(parts) if part.startswith("u_")]
    if group.startswith(("output ", "to ")) or not units:
        return top
    return ".".join(parts[:units[-1] + 1])


def read_netlist(netlist, top, lib_files, json_path):
    """Return the modules of the netlist and the area of every Liberty cell, read by Yosys."""
    script = [f"read_liberty -lib {path}" for path in lib_files]
    script += [f"read_verilog -defer {netlist}", f"hierarchy -top {top}", f"write_json {json_path}"]
    result = subprocess.run(["yosys", "-q", "-p", "; ".join(script)], capture_output=True,
                            text=True, env=dict(os.environ, TMPDIR="/tmp"))
    if result.returncode != 0 or not os.path.exists(json_path):
        sys.stderr.write(result.stdout[-4000:] + result.stderr[-4000:])
        fail(f"yosys could not read {netlist}")
    with open(json_path) as handle:
        everything = json.load(handle)["modules"]
    areas = {name: float(module["attributes"]["area"]) for name, module in everything.items()
             if "area" in module.get("attributes", {})}
    if not areas:
        fail("no cell area found in the Liberty files")
    modules = {name: module for name, module in everything.items()
               if not module.get("attributes", {}).get("blackbox")}
    return modules, areas


def pins(cell, modules):
    """Yield (direction, net bit) of every connected pin of a cell or instance."""
    directions = cell.get("port_directions", {})
    if cell["type"] in modules:
        directions = {port: info["direction"] for port, info in modules[cell["type"]]["ports"].items()}
    for port, bits in cell["connections"].items():
        if port not in directions:
            fail(f"no direction for {cell['type']}.{port}")
        yield from ((directions[port], bit) for bit in bits if not isinstance(bit, str))


def attribute(module, areas, modules):
    """Share the cells of one module out to the registers, output ports and instance inputs.

    A combinational cell goes to every one of them that it reaches without passing a
    flip-flop, split evenly when it reaches several."""
    cells = module["cells"]
    inputs = {name: [bit for direction, bit in pins(cell, modules) if direction == "input"]
              for name, cell in cells.items()}
    driver = {bit: name for name, cell in cells.items()
              for direction, bit in pins(cell, modules) if direction == "output"}
    groups = collections.defaultdict(lambda: {"flop_area": 0.0, "bits": 0, "own": 0.0, "shared": 0.0})
    seeds = collections.defaultdict(list)

    # Seed structures at flip-flops, output ports and instance inputs
    for name, cell in cells.items():
        if cell["type"] in modules:
            seeds[f"to {name}"] += inputs[name]
        elif flop_bits(cell["type"]):
            group = register_name(name)
            groups[group]["flop_area"] += areas[cell["type"]]
            groups[group]["bits"] += flop_bits(cell["type"])
            seeds[group] += inputs[name]
    for port, info in module["ports"].items():
        if info["direction"] == "output":
            seeds[f"output {port}"] += [bit for bit in info["bits"] if not isinstance(bit, str)]

    # Walk back from each structure through combinational cells
    reached = collections.defaultdict(set)
    for group, stack in seeds.items():
        while stack:
            name = driver.get(stack.pop())
            if name is None or group in reached[name]:
                continue
            if cells[name]["type"] in modules or flop_bits(cells[name]["type"]):
                continue
            reached[name].add(group)
            stack += inputs[name]

    # Share out the combinational area
    unreached = 0.0
    for name, cell in cells.items():
        if cell["type"] in modules or flop_bits(cell["type"]):
            continue
        targets = reached.get(name)
        if not targets:
            unreached += areas[cell["type"]]
        for group in targets or ():
            groups[group]["own" if len(targets) == 1 else "shared"] += areas[cell["type"]] / len(targets)
    return groups, unreached


# Scheduler structures
# Each field list runs from the most significant field down, as in the packed structs of
# grt_sched_pkg, and every layout is checked against the width of its port or register.
BCAST = [("valid", 1), ("tag", 8), ("spec", 12), ("rob", 9)]
IQ_SOURCE = [("valid", 1), ("tag", 8), ("ready", 1), ("spec", 12)]
ENTRY_SOURCE = [("valid", 1), ("domain", 2), ("tag", 8), ("ready", 1), ("spec", 12)]
ENTRY = [("rob", 9), ("op_class", 4), ("dest", 11)] + [(f"src{k}.{field}", width)
                                                        for k in (2, 1, 0)
                                                        for field, width in ENTRY_SOURCE]
UOP = [("valid", 1), ("rob", 9), ("op_class", 4), ("dest", 11)] + [
    (f"src{k}.{field}", width) for k in (2, 1, 0)
    for field, width in [("valid", 1), ("domain", 2), ("tag", 8), ("ready", 1)]]
MATCH = {"valid", "tag"}
HELD = {"valid", "domain", "tag", "ready"}


def field(layout, index):
    """Return the field of a layout that holds bit index of an array of that layout."""
    offset = index % sum(width for _, width in layout)
    for name, width in reversed(layout):
        if offset < width:
            return name
        offset -= width
    return None


def is_source(name, fields):
    return name is not None and name.startswith("src") and name.split(".")[1] in fields


# Rules of each module, first match wins. A support rule takes the cells whose inputs trace back
# only to the given bits and to at least one of the required bits. A group rule takes the
# registers and output ports whose names match, with the logic that feeds them.
SCHED_RULES = {
    "grt_iq": [
        ("support", "wakeup compares, queue entries",
         lambda kind, name, index: (kind == "port" and name == "wake_iq_bcast_bc"
                                    and field(BCAST, index) in MATCH)
         or (kind == "reg" and name == "entry_source_q" and field(IQ_SOURCE, index) != "spec")
         or (kind == "reg" and name in ("entry_domain_bit_q", "entry_data_fp_q")),
         lambda kind, name, index: kind == "port" and name == "wake_iq_bcast_bc"),
        ("group", "select and issue register",
         r"iq_exec_issue_is|issue_valid_q|issue_payload_q|output iq_wake_select_sl"),
        ("group", "entry valid, issued, allocation and free count",
         r"entry_valid_q|entry_issued_q|free_count_q|iq_dispatch_free_qw|to u_grt_iq_age"),
        ("group", "age matrices", r"age_iq_older_qw|pair_older_q"),
        ("group", "queue entries, sources", r"entry_source_q"),
        ("group", "queue entries, payload", r"entry_fixed_q|entry_domain_bit_q|entry_data_fp_q"),
        ("group", "load shadow and fill records",
         r"entry_track_q|entry_status_wait_q|entry_fill_wait_q"),
    ],
    "grt_iq_age": [("group", "age matrices", r".")],
    "grt_sched_dispatch": [
        ("support", "wakeup compares, skid buffer",
         lambda kind, name, index: (kind == "port" and name == "wake_dispatch_bcast_bc"
                                    and field(BCAST, index) in MATCH)
         or (kind == "reg" and name == "skid_entry_q" and is_source(field(ENTRY, index), HELD)),
         lambda kind, name, index: kind == "port" and name == "wake_dispatch_bcast_bc"),
        ("support", "wakeup compares, arrival check",
         lambda kind, name, index: (kind == "port"
                                    and name in ("wake_dispatch_bcast_bc", "wake_dispatch_delay_dl")
                                    and field(BCAST, index) in MATCH)
         or (kind == "port" and name == "dispatch_sched_uop_dp"
             and is_source(field(UOP, index), HELD)),
         lambda kind, name, index: kind == "port"
         and name in ("wake_dispatch_bcast_bc", "wake_dispatch_delay_dl")),
        ("support", "queue choice and queue writes",
         lambda kind, name, index: (kind == "port" and name == "iq_dispatch_free_qw")
         or (kind == "reg" and name.endswith("_prefer_q"))
         or (kind == "reg" and name == "skid_valid_q")
         or (kind == "reg" and name == "skid_entry_q" and field(ENTRY, index) == "op_class"),
         lambda kind, name, index: (kind == "port" and name == "iq_dispatch_free_qw")
         or (kind == "reg" and name.endswith("_prefer_q"))
         or (kind == "reg" and name == "skid_entry_q" and field(ENTRY, index) == "op_class")),
        ("group", "skid buffer",
         r"skid_entry_q|skid_valid_q|skid_count_q|dispatch_ready_q|reset_done_q"
         r"|output sched_dispatch_ready_dp|unnamed registers"),
        ("group", "queue choice and queue writes", r"_prefer_q|output dispatch_iq_write_qw"),
    ],
    "grt_sched_wake": [
        ("group", "reservation vectors and divider records",
         r"reserve_q|divide_|vload_|output wake_iq_class_ready_sl"),
        ("group", "latency pipelines and broadcast buses",
         r"pending|load_valid_q|load_q|load_d|load_source_q|wake_all_bcast_bc"),
        ("group", "delay line",
         r"delay_|wake_dispatch_delay_dl|sched_rename_wakeup_dl"),
    ],
    "grt_sched_load": [("group", "load shadow and fill records", r".")],
}
WIDTHS = {"wake_iq_bcast_bc": BCAST, "wake_dispatch_bcast_bc": BCAST,
          "wake_dispatch_delay_dl": BCAST, "dispatch_sched_uop_dp": UOP,
          "entry_source_q": IQ_SOURCE, "skid_entry_q": ENTRY}
REST = "rest"


def bit_index(cell_name):
    """Return the bit of a register that a flip-flop holds, from its name."""
    found = re.findall(r"\[(\d+)\]", cell_name.lstrip("\\").split("$")[0])
    return int(found[-1]) if found else 0


def classify(module, areas, modules, rules):
    """Return the area, flip-flop area and bits of each structure of one module.

    A combinational cell goes to the first rule that takes it, so logic that feeds several
    structures is counted once, in the structure listed first."""
    cells = module["cells"]
    inputs = {name: [bit for direction, bit in pins(cell, modules) if direction == "input"]
              for name, cell in cells.items()}
    driver = {bit: name for name, cell in cells.items()
              for direction, bit in pins(cell, modules) if direction == "output"}
    combinational = {name for name, cell in cells.items()
                     if cell["type"] not in modules and not flop_bits(cell["type"])}

    # Name the bits that start a path: input ports, flip-flop outputs and instance outputs
    origin = {}
    for port, info in module["ports"].items():
        if info["direction"] == "input":
            for index, bit in enumerate(info["bits"]):
                origin[bit] = ("port", port, index)
    groups = {}
    for name, cell in cells.items():
        if cell["type"] in modules:
            for direction, bit in pins(cell, modules):
                if direction == "output":
                    origin[bit] = ("instance", name.lstrip("\\"), 0)
        elif flop_bits(cell["type"]):
            group = register_name(name)
            if re.fullmatch(r"_\d+_", group):
                group = "(unnamed registers)"
            groups[name] = group
            for direction, bit in pins(cell, modules):
                if direction == "output":
                    origin[bit] = ("reg", group, bit_index(name))

    # Check the layouts against the widths in the netlist
    widths = {port: len(info["bits"]) for port, info in module["ports"].items()}
    for name, group in groups.items():
        widths[group] = max(widths.get(group, 0), bit_index(name) + 1)
    for name, layout in WIDTHS.items():
        width = sum(part for _, part in layout)
        if name in widths and widths[name] % width:
            fail(f"{name} has {widths[name]} bits, not a multiple of its layout's {width}")

    # Order the combinational cells from their inputs
    order = []
    state = {}
    for start in combinational:
        stack = [(start, False)]
        while stack:
            name, done = stack.pop()
            if done:
                state[name] = 2
                order.append(name)
                continue
            if name in state:
                continue
            state[name] = 1
            stack.append((name, True))
            for bit in inputs[name]:
                source = driver.get(bit)
                if source in combinational and source not in state:
                    stack.append((source, False))

    # Walk back from each register and output port
    seeds = collections.defaultdict(list)
    for name, cell in cells.items():
        if cell["type"] in modules:
            seeds[f"to {name.lstrip(chr(92))}"] += inputs[name]
        elif name in groups:
            seeds[groups[name]] += inputs[name]
    for port, info in module["ports"].items():
        if info["direction"] == "output":
            seeds[f"output {port}"] += [bit for bit in info["bits"] if not isinstance(bit, str)]
    reached = collections.defaultdict(set)
    for group, stack in seeds.items():
        while stack:
            name = driver.get(stack.pop())
            if name not in combinational or group in reached[name]:
                continue
            reached[name].add(group)
            stack += inputs[name]

    # Take cells by support, then by the groups they feed
    owner = {}
    for rule in rules:
        if rule[0] != "support":
            continue
        _, structure, allowed, required = rule
        inside, touches = {}, {}
        for name in order:
            ok, hit = True, False
            for bit in inputs[name]:
                if bit in origin:
                    label = origin[bit]
                    ok = ok and allowed(*label)
                    hit = hit or required(*label)
                elif driver.get(bit) in inside:
                    ok = ok and inside[driver[bit]]
                    hit = hit or touches[driver[bit]]
                else:
                    ok = False
            inside[name], touches[name] = ok, hit
            if ok and hit and name not in owner:
                owner[name] = structure
    group_rules = [(structure, re.compile(pattern)) for kind, structure, pattern in
                   [(rule[0], rule[1], rule[2]) for rule in rules] if kind == "group"]

    def structure_of(group):
        for structure, pattern in group_rules:
            if pattern.search(group):
                return structure
        return REST

    totals = collections.defaultdict(lambda: [0.0, 0.0, 0])
    rest_groups = collections.Counter()
    for name, cell in cells.items():
        if cell["type"] in modules:
            continue
        area = areas[cell["type"]]
        if name in groups:
            structure = structure_of(groups[name])
            totals[structure][1] += area
            totals[structure][2] += flop_bits(cell["type"])
            if structure == REST:
                rest_groups[groups[name]] += area
        elif name in owner:
            structure = owner[name]
        else:
            ranks = [structure for structure, _ in group_rules] + [REST]
            targets = sorted({structure_of(group) for group in reached.get(name, ())},
                             key=ranks.index)
            structure = targets[0] if targets else REST
            if structure == REST:
                for group in reached.get(name, ()) or ["(drives nothing)"]:
                    rest_groups[group] += area / max(1, len(reached.get(name, ())))
        totals[structure][0] += area
    return totals, rest_groups


def walk(name, path, depth, modules, areas, instances):
    """List the instance tree below a module and return its area, cells and bits."""
    own = [0.0, 0, 0]
    for cell in modules[name]["cells"].values():
        if cell["type"] in modules:
            continue
        if cell["type"] not in areas:
            fail(f"no area for cell {cell['type']}")
        own = [own[0] + areas[cell["type"]], own[1] + 1, own[2] + flop_bits(cell["type"])]
    entry = {"path": path, "module": name.lstrip("\\").split("$")[0], "name": name, "depth": depth,
             "own_area": own[0]}
    instances.append(entry)
    total = own
    for cell_name, cell in sorted(modules[name]["cells"].items()):
        if cell["type"] in modules:
            child = walk(cell["type"], f"{path}/{cell_name.lstrip(chr(92))}", depth + 1, modules,
                         areas, instances)
            total = [mine + theirs for mine, theirs in zip(total, child)]
    entry["area"], entry["cells"], entry["bits"] = total
    return total


def structure_tables(instances, modules, areas, total_area):
    """Return the structure table of the scheduler and the structures of each instance."""
    heading = f"{'structure':<52} {'area um2':>10} {'share':>7} {'flops um2':>10} {'bits':>6}"
    totals = collections.defaultdict(lambda: [0.0, 0.0, 0])
    lines = []
    for entry in instances:
        rules = SCHED_RULES.get(entry["module"])
        print(f"sorting {entry['path']} into structures", flush=True)
        if rules is None:
            parts = {REST: [entry["own_area"], 0.0, 0]}
            rest = collections.Counter({"(logic between the units)": entry["own_area"]})
        else:
            parts, rest = classify(modules[entry["name"]], areas, modules, rules)
        lines += ["", f"-- {entry['path']} by structure", heading]
        for structure, (area, flops, bits) in sorted(parts.items(), key=lambda item: -item[1][0]):
            lines.append(f"{structure:<52} {area:>10.1f} {100 * area / total_area:>6.1f}% "
                         f"{flops:>10.1f} {bits:>6}")
            totals[structure] = [sum(pair) for pair in zip(totals[structure], (area, flops, bits))]
        for group, area in rest.most_common():
            if area >= 0.05:
                lines.append(f"  rest: {group:<44} {area:>10.1f}")
    summary = ["", "== scheduler structures",
               "Logic that feeds several structures is counted once, in the first structure that",
               "its module's rules name. Wakeup compares are the cells whose inputs are only",
               "broadcast valid and tag bits and the held sources' valid, domain, tag and ready bits.",
               heading]
    for structure, (area, flops, bits) in sorted(totals.items(), key=lambda item: -item[1][0]):
        summary.append(f"{structure:<52} {area:>10.1f} {100 * area / total_area:>6.1f}% "
                       f"{flops:>10.1f} {bits:>6}")
    counted = sum(row[0] for row in totals.values())
    summary.append(f"{'total':<52} {counted:>10.1f}")

    # Check that every cell went to exactly one structure
    if abs(counted - total_area) > 0.01 * max(1.0, total_area) / 100:
        fail(f"structures sum to {counted:.1f} um2, the block has {total_area:.1f} um2")
    return summary + [""] + lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("report")
    parser.add_argument("--libs", required=True)
    parser.add_argument("--top", default="grt_rename")
    parser.add_argument("--structures", choices=["sched"])
    parser.add_argument("--min-area", type=float, default=20.0)
    args = parser.parse_args()
    if not os.path.exists(args.netlist):
        fail(f"no netlist {args.netlist}, run the hierarchical synthesis first")

    # Read the netlist and sum the instance tree
    os.makedirs(os.path.dirname(os.path.abspath(args.report)), exist_ok=True)
    print(f"reading {args.netlist}", flush=True)
    modules, areas = read_netlist(args.netlist, args.top, args.libs.split(),
                                  os.path.splitext(args.report)[0] + ".json")
    if args.top not in modules:
        fail(f"no module {args.top} in {args.netlist}")
    print("summing the instance tree", flush=True)
    instances = []
    walk(args.top, args.top, 0, modules, areas, instances)
    top = instances[0]
    lines = [f"netlist {args.netlist}",
             f"total area {top['area']:.1f} um2, {top['cells']} cells, {top['bits']} flip-flop bits",
             "", "== units",
             f"{'instance':<64} {'area um2':>10} {'share':>7} {'cells':>8} {'bits':>6} {'own um2':>10}"]
    for entry in instances:
        lines.append(f"{'  ' * entry['depth'] + entry['path'].split('/')[-1]:<64} "
                     f"{entry['area']:>10.1f} {100 * entry['area'] / top['area']:>6.1f}% "
                     f"{entry['cells']:>8} {entry['bits']:>6} {entry['own_area']:>10.1f}")

    # Share out each module's own cells
    lines += ["", "== structures",
              "Each group is a register or an output port of the module with the logic that",
              "feeds it. Logic that feeds several groups is split evenly (shared)."]
    heading = ["total um2", "flops um2", "logic um2", "shared um2", "bits"]
    for entry in instances:
        if entry["own_area"] < args.min_area:
            continue
        print(f"attributing {entry['path']}", flush=True)
        groups, unreached = attribute(modules[entry["name"]], areas, modules)
        lines += ["", f"-- {entry['path']} ({entry['module']}), own area {entry['own_area']:.1f} um2",
                  ROW.format("group", *heading)]
        units = collections.defaultdict(lambda: [0.0, 0.0, 0.0, 0.0, 0])
        for group, value in groups.items():
            row = [value["flop_area"] + value["own"] + value["shared"], value["flop_area"],
                   value["own"], value["shared"], value["bits"]]
            unit = unit_name(group, args.top)
            units[unit] = [total + part for total, part in zip(units[unit], row)]
            groups[group] = row
        for group, row in sorted(groups.items(), key=lambda item: -item[1][0]):
            if row[0] >= 0.05:
                lines.append(ROW.format(group, *(f"{part:.1f}" for part in row[:4]), row[4]))
        if unreached > 0.05:
            lines.append(f"{'(drives nothing)':<48} {unreached:>10.1f}")

        # Roll the registers of a flat netlist up to their units
        if len(units) > 1:
            lines += ["", f"-- {entry['path']} by unit", ROW.format("unit", *heading)]
            for unit, row in sorted(units.items(), key=lambda item: -item[1][0]):
                lines.append(ROW.format(unit, *(f"{part:.1f}" for part in row[:4]), row[4]))

    # Sum the scheduler's structures over every instance
    if args.structures == "sched":
        lines += structure_tables(instances, modules, areas, top["area"])

    with open(args.report, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    print(f"report in {args.report}")


if __name__ == "__main__":
    main()
