#!/usr/bin/env python3
"""Move mutant rows to where their lines went after RTL edits."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

HUNK = re.compile(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@")


def hunks(base, path):
    """List (old start, old count, new start, new count, old lines, new lines) per hunk."""
    diff = subprocess.run(
        ["git", "diff", "-U0", base, "--", path], capture_output=True, text=True, check=True
    ).stdout.splitlines()
    found = []
    for line in diff:
        match = HUNK.match(line)
        if match:
            old_start, old_count, new_start, new_count = match.groups()
            found.append([int(old_start), int(old_count or 1), int(new_start),
                          int(new_count or 1), [], []])
        elif found and line.startswith("-") and not line.startswith("---"):
            found[-1][4].append(line[1:])
        elif found and line.startswith("+") and not line.startswith("+++"):
            found[-1][5].append(line[1:])
    return found


def follow(number, base_text, changes):
    """Give the new number of an old line, or None when the line is gone."""
    shift = 0
    for old_start, old_count, new_start, new_count, old_lines, new_lines in changes:
        if old_count and old_start <= number < old_start + old_count:
            # Keep a line that a hunk only moved, if its text is unchanged and unique there
            same = [index for index, text in enumerate(new_lines) if text == base_text]
            return new_start + same[0] if len(same) == 1 else None
        if (old_start + old_count <= number) if old_count else (old_start < number):
            shift += new_count - old_count
    return number + shift


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("base", help="revision the line numbers of the table refer to")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    args = parser.parse_args()

    table = Path(args.table)
    output = []
    for line in table.read_text().splitlines():
        fields = line.split("\t")
        if line.startswith("#") or fields[0] == "id":
            output.append(line)
            continue
        path, number = fields[1], int(fields[2])
        base_lines = subprocess.run(
            ["git", "show", f"{args.base}:{path}"], capture_output=True, text=True, check=True
        ).stdout.splitlines()
        moved = follow(number, base_lines[number - 1], hunks(args.base, path))
        if moved is None:
            print(f"row {fields[0]}: {path}:{number} is gone")
        elif moved != number:
            print(f"row {fields[0]}: {path}:{number} moved to {moved}")
            fields[2] = str(moved)
        output.append("\t".join(fields))
    table.write_text("\n".join(output) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
