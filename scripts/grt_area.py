#!/usr/bin/env python3
# Area by unit and structure

import argparse
import collections
import gzip
import json
import os
import re
import subprocess
import sys

FLOP_TYPE = re.compile(r"^(DFF|ASYNC_DFF|SDF)")
MULTI_BIT_HV = re.compile(r"H(\d+)V(\d+)X")
MULTI_BIT_V = re.compile(r"V(\d+)X")
TOP = "grt_rename"


def log(message):
    print(message, flush=True)


def fail(message):
    print(f"FAIL   {message}", flush=True)
    sys.exit(1)


# Read cell areas from the Liberty files
def read_areas(lib_files):
    areas = {}
    for path in lib_files:
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rt") as lib:
            cell = None
            for line in lib:
                match = re.match(r"\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", line)
                if match:
                    cell = match.group(1)
                    continue
                match = re.match(r"\s*area\s*:\s*([0-9.eE+-]+)", line)
                if match and cell is not None and cell not in areas:
                    areas[cell] = float(match.group(1))
    if not areas:
        fail("no cell area found in the Liberty files")
    return areas


# Count the bits of a flip-flop cell, a multi-bit cell by its bits
def flop_bits(cell_type):
    if not FLOP_TYPE.match(cell_type):
        return 0
    match = MULTI_BIT_HV.search(cell_type)
    if match:
        return int(match.group(1)) * int(match.group(2))
    match = MULTI_BIT_V.search(cell_type)
    if match:
        return int(match.group(1))
    return 1


# Name the register a flip-flop cell belongs to
def register_name(cell_name):
    name = cell_name.lstrip("\\")
    name = name.split("$")[0]
    name = re.sub(r"(\[[0-9:]+\])+$", "", name)
    return name or cell_name


# Name the unit of a register in a flat netlist, the instance path up to its last u_ name
def unit_name(group):
    if group.startswith("output ") or group.startswith("to "):
        return TOP
    parts = group.split(".")
    units = [i for i, part in enumerate(parts) if part.startswith("u_")]
    if not units:
        return TOP
    return ".".join(parts[:units[-1] + 1])


# Short name of a uniquified module
def module_short(name):
    return name.lstrip("\\").split("$")[0]


# Convert the netlist to JSON with Yosys
def netlist_json(netlist, lib_files, json_path):
    commands = [f"read_liberty -lib {path}" for path in lib_files]
    commands += [f"read_verilog -defer {netlist}", f"hierarchy -top {TOP}", f"write_json {json_path}"]
    env = dict(os.environ, TMPDIR="/tmp")
    result = subprocess.run(["yosys", "-q", "-p", "; ".join(commands)], env=env,
                            capture_output=True, text=True)
    if result.returncode != 0 or not os.path.exists(json_path):
        sys.stderr.write(result.stdout[-4000:] + result.stderr[-4000:])
        fail(f"yosys could not read {netlist}")


# Attribute the cells of one module to the structures they feed
# Each combinational cell goes to the registers, output ports and instance inputs that it
# reaches without passing a flip-flop. A cell that reaches several of them is split evenly.
def attribute(module, areas, modules):
    driver = {}
    cell_info = {}
    group_seeds = collections.defaultdict(list)
    groups = collections.defaultdict(lambda: {"flop_area": 0.0, "bits": 0, "own": 0.0,
                                              "shared": 0.0})
    for name, cell in module["cells"].items():
        cell_type = cell["type"]
        directions = cell.get("port_directions", {})
        if cell_type in modules:
            directions = {port: info["direction"]
                          for port, info in modules[cell_type]["ports"].items()}
        for port, bits in cell["connections"].items():
            direction = directions.get(port)
            if direction is None:
                fail(f"no direction for {cell_type}.{port}")
            for bit in bits:
                if isinstance(bit, str):
                    continue
                if direction == "output":
                    driver[bit] = name
        cell_info[name] = (cell_type, directions)

    # Seed structures at flip-flops, output ports and instance inputs
    for name, (cell_type, directions) in cell_info.items():
        if cell_type in modules:
            continue
        bits = flop_bits(cell_type)
        if bits:
            group = register_name(name)
            groups[group]["flop_area"] += areas[cell_type]
            groups[group]["bits"] += bits
            for port, direction in directions.items():
                if direction == "input":
                    group_seeds[group] += [b for b in module["cells"][name]["connections"][port]
                                           if not isinstance(b, str)]
    for port, info in module["ports"].items():
        if info["direction"] == "output":
            group_seeds[f"output {port}"] += [b for b in info["bits"] if not isinstance(b, str)]
    for name, cell in module["cells"].items():
        if cell["type"] in modules:
            for port, direction in cell_info[name][1].items():
                if direction == "input":
                    group_seeds[f"to {name}"] += [b for b in cell["connections"][port]
                                                  if not isinstance(b, str)]

    # Walk back from each structure through combinational cells
    reached = collections.defaultdict(set)
    for group, seeds in group_seeds.items():
        stack = list(seeds)
        seen_bits = set()
        while stack:
            bit = stack.pop()
            if bit in seen_bits:
                continue
            seen_bits.add(bit)
            name = driver.get(bit)
            if name is None or group in reached[name]:
                continue
            cell_type, directions = cell_info[name]
            if cell_type in modules or flop_bits(cell_type):
                continue
            reached[name].add(group)
            for port, direction in directions.items():
                if direction == "input":
                    stack += [b for b in module["cells"][name]["connections"][port]
                              if not isinstance(b, str)]

    # Share out the combinational area
    unreached = 0.0
    for name, (cell_type, directions) in cell_info.items():
        if cell_type in modules or flop_bits(cell_type):
            continue
        area = areas[cell_type]
        targets = reached.get(name)
        if not targets:
            unreached += area
            continue
        for group in targets:
            if len(targets) == 1:
                groups[group]["own"] += area
            else:
                groups[group]["shared"] += area / len(targets)
    return groups, unreached


# Sum the cells of one module, without its instances
def module_totals(module, areas, modules):
    area = 0.0
    cells = 0
    bits = 0
    for cell in module["cells"].values():
        cell_type = cell["type"]
        if cell_type in modules:
            continue
        if cell_type not in areas:
            fail(f"no area for cell {cell_type}")
        area += areas[cell_type]
        cells += 1
        bits += flop_bits(cell_type)
    return area, cells, bits


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("report")
    parser.add_argument("--libs", required=True)
    parser.add_argument("--min-area", type=float, default=20.0)
    args = parser.parse_args()

    if not os.path.exists(args.netlist):
        fail(f"no netlist {args.netlist}, run the hierarchical synthesis first")
    lib_files = args.libs.split()

    # Read the netlist and the cell areas
    json_path = os.path.splitext(args.report)[0] + ".json"
    os.makedirs(os.path.dirname(os.path.abspath(args.report)), exist_ok=True)
    log(f"reading {args.netlist}")
    netlist_json(args.netlist, lib_files, json_path)
    with open(json_path) as handle:
        modules = json.load(handle)["modules"]
    areas = read_areas(lib_files)
    modules = {name: module for name, module in modules.items()
               if not module.get("attributes", {}).get("blackbox")}
    if TOP not in modules:
        fail(f"no module {TOP} in {args.netlist}")

    # Walk the instance tree
    instances = []

    def walk(module_name, path, depth):
        module = modules[module_name]
        area, cells, bits = module_totals(module, areas, modules)
        entry = {"path": path, "module": module_short(module_name), "name": module_name,
                 "depth": depth, "own_area": area, "own_cells": cells, "own_bits": bits}
        instances.append(entry)
        total = [area, cells, bits]
        for cell_name, cell in sorted(module["cells"].items()):
            if cell["type"] in modules:
                child = walk(cell["type"], f"{path}/{cell_name.lstrip(chr(92))}", depth + 1)
                total = [t + c for t, c in zip(total, child)]
        entry["area"], entry["cells"], entry["bits"] = total
        return total

    log("summing the instance tree")
    walk(TOP, TOP, 0)
    total_area = instances[0]["area"]

    lines = []
    lines.append(f"netlist {args.netlist}")
    lines.append(f"total area {total_area:.1f} um2, {instances[0]['cells']} cells, "
                 f"{instances[0]['bits']} flip-flop bits")
    lines.append("")
    lines.append("== units")
    lines.append(f"{'instance':<64} {'area um2':>10} {'share':>7} {'cells':>8} {'bits':>6} "
                 f"{'own um2':>10}")
    for entry in instances:
        lines.append(f"{'  ' * entry['depth'] + entry['path'].split('/')[-1]:<64} "
                     f"{entry['area']:>10.1f} {100 * entry['area'] / total_area:>6.1f}% "
                     f"{entry['cells']:>8} {entry['bits']:>6} {entry['own_area']:>10.1f}")

    # Attribute each module's own cells
    lines.append("")
    lines.append("== structures")
    lines.append("Each group is a register or an output port of the module with the logic that")
    lines.append("feeds it. Logic that feeds several groups is split evenly (shared).")
    for entry in instances:
        if entry["own_area"] < args.min_area:
            continue
        log(f"attributing {entry['path']}")
        groups, unreached = attribute(modules[entry["name"]], areas, modules)
        lines.append("")
        lines.append(f"-- {entry['path']} ({entry['module']}), own area {entry['own_area']:.1f} um2")
        lines.append(f"{'group':<48} {'total um2':>10} {'flops um2':>10} {'logic um2':>10} "
                     f"{'shared um2':>10} {'bits':>6}")
        ranked = sorted(groups.items(), key=lambda item: -(item[1]["flop_area"] + item[1]["own"]
                                                          + item[1]["shared"]))
        for group, value in ranked:
            group_total = value["flop_area"] + value["own"] + value["shared"]
            if group_total < 0.05:
                continue
            lines.append(f"{group:<48} {group_total:>10.1f} {value['flop_area']:>10.1f} "
                         f"{value['own']:>10.1f} {value['shared']:>10.1f} {value['bits']:>6}")
        if unreached > 0.05:
            lines.append(f"{'(drives nothing)':<48} {unreached:>10.1f}")

        # Roll registers of a flat netlist up to their units
        units = collections.defaultdict(lambda: [0.0, 0.0, 0.0, 0.0, 0])
        for group, value in groups.items():
            unit = units[unit_name(group)]
            unit[0] += value["flop_area"] + value["own"] + value["shared"]
            unit[1] += value["flop_area"]
            unit[2] += value["own"]
            unit[3] += value["shared"]
            unit[4] += value["bits"]
        if len(units) > 1:
            lines.append("")
            lines.append(f"-- {entry['path']} by unit")
            lines.append(f"{'unit':<48} {'total um2':>10} {'flops um2':>10} {'logic um2':>10} "
                         f"{'shared um2':>10} {'bits':>6}")
            for unit, value in sorted(units.items(), key=lambda item: -item[1][0]):
                lines.append(f"{unit:<48} {value[0]:>10.1f} {value[1]:>10.1f} {value[2]:>10.1f} "
                             f"{value[3]:>10.1f} {value[4]:>6}")

    with open(args.report, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    log(f"report in {args.report}")


if __name__ == "__main__":
    main()
