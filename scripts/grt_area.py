#!/usr/bin/env python3
# Area by unit and structure

import argparse
import collections
import json
import os
import re
import subprocess
import sys

TOP = "grt_rename"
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


def unit_name(group):
    """Return the unit of a register in a flat netlist, its path up to the last u_ instance."""
    parts = group.split(".")
    units = [index for index, part in enumerate(parts) if part.startswith("u_")]
    if group.startswith(("output ", "to ")) or not units:
        return TOP
    return ".".join(parts[:units[-1] + 1])


def read_netlist(netlist, lib_files, json_path):
    """Return the modules of the netlist and the area of every Liberty cell, read by Yosys."""
    script = [f"read_liberty -lib {path}" for path in lib_files]
    script += [f"read_verilog -defer {netlist}", f"hierarchy -top {TOP}", f"write_json {json_path}"]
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("report")
    parser.add_argument("--libs", required=True)
    parser.add_argument("--min-area", type=float, default=20.0)
    args = parser.parse_args()
    if not os.path.exists(args.netlist):
        fail(f"no netlist {args.netlist}, run the hierarchical synthesis first")

    # Read the netlist and sum the instance tree
    os.makedirs(os.path.dirname(os.path.abspath(args.report)), exist_ok=True)
    print(f"reading {args.netlist}", flush=True)
    modules, areas = read_netlist(args.netlist, args.libs.split(),
                                  os.path.splitext(args.report)[0] + ".json")
    if TOP not in modules:
        fail(f"no module {TOP} in {args.netlist}")
    print("summing the instance tree", flush=True)
    instances = []
    walk(TOP, TOP, 0, modules, areas, instances)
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
            units[unit_name(group)] = [total + part for total, part in zip(units[unit_name(group)], row)]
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

    with open(args.report, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    print(f"report in {args.report}")


if __name__ == "__main__":
    main()
