#!/usr/bin/env python3
# Netlist test bug

import argparse
import re
import sys


def fail(message):
    print(f"FAIL   {message}", flush=True)
    sys.exit(1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("copy")
    parser.add_argument("--module", required=True)
    parser.add_argument("--instance", required=True, help="pattern of the one instance to change")
    parser.add_argument("--pin", required=True)
    parser.add_argument("--value", required=True, help="net or constant that the pin takes")
    args = parser.parse_args()

    with open(args.netlist) as handle:
        lines = handle.read().split("\n")

    # Find the module
    start = next((index for index, line in enumerate(lines)
                  if re.match(rf"module\s+\\?{re.escape(args.module)}\s*\(", line)), None)
    if start is None:
        fail(f"no module {args.module} in {args.netlist}")
    end = next(index for index in range(start, len(lines)) if lines[index].startswith("endmodule"))

    # Find the one instance whose name matches
    header = re.compile(r"^\s+(\S+)\s+(\\\S+|[A-Za-z_]\w*)\s+\($")
    found = []
    for index in range(start, end):
        match = header.match(lines[index])
        if match and re.search(args.instance, match[2].lstrip("\\")):
            found.append((index, match[1], match[2]))
    if len(found) != 1:
        names = ", ".join(name for _, _, name in found[:5])
        fail(f"{len(found)} instances of {args.module} match {args.instance}, need exactly one ({names})")
    index, cell_type, name = found[0]

    # Reconnect its pin
    pin = re.compile(rf"^(\s+)\.{re.escape(args.pin)}\((.*)\)(,?)$")
    for line_index in range(index + 1, end):
        match = pin.match(lines[line_index])
        if match:
            print(f"{args.module}: {cell_type} {name} pin {args.pin} moved from {match[2]} to {args.value}")
            lines[line_index] = f"{match[1]}.{args.pin}({args.value}){match[3]}"
            break
        if lines[line_index].strip() == ");":
            fail(f"{name} has no pin {args.pin}")

    with open(args.copy, "w") as handle:
        handle.write("\n".join(lines))
    print(f"netlist with the test bug in {args.copy}")


if __name__ == "__main__":
    main()
