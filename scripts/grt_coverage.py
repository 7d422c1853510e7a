#!/usr/bin/env python3
"""Coverage figures and verdicts of one build."""

import argparse
import os
import re
import sys
import traceback
from pathlib import Path

HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"C '(.*)' (\d+)")
SUMMARY = re.compile(r"\s*(line|branch)\s*:\s*[0-9.]+%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)\s*$")
# Cover properties sit in bound modules named u_grt_..._cover
COVER_PREFIX = re.compile(r".*\bu_grt_\w*cover\.")
KINDS = {"line": "lines", "branch": "branches"}


class InputError(Exception):
    pass


def parse_key(text, number):
    """Split a point key into its fields."""
    fields = {}
    for part in text.split("\x01")[1:]:
        name, mark, value = part.partition("\x02")
        if not mark:
            raise InputError(f"line {number}: field without a value: {part!r}")
        fields[name] = value
    return fields


def read_points(path):
    """Count line and branch points per unit and sum every cover point."""
    seen = {}
    raw = {kind: [0, 0] for kind in KINDS}
    covers = {}
    with open(path, encoding="utf-8") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if number == 1 and line == HEADER:
                continue
            match = POINT.fullmatch(line)
            if not match:
                raise InputError(f"{path} line {number}: not a coverage point: {line[:120]!r}")
            fields = parse_key(match.group(1), number)
            count = int(match.group(2))
            kind = fields.get("t")
            if kind in KINDS:
                missing = [name for name in ("f", "l", "n", "o") if name not in fields]
                if missing:
                    raise InputError(f"{path} line {number}: no field {', '.join(missing)}")
                raw[kind][0] += count > 0
                raw[kind][1] += 1

                # Count a point once per source position, hit when any instance is
                point = (fields["f"], fields["l"], fields["n"], kind, fields["o"])
                seen[point] = seen.get(point, False) or count > 0
            elif kind in ("user", "covergroup"):
                if "h" not in fields:
                    raise InputError(f"{path} line {number}: cover point without a hierarchy")
                name = COVER_PREFIX.sub("", fields["h"])
                covers[name] = covers.get(name, 0) + count
            elif kind is None:
                raise InputError(f"{path} line {number}: point without a type")
    if not seen and not covers:
        raise InputError(f"{path}: no coverage points")
    return seen, raw, covers


def read_summary(path):
    """Take the point counts that verilator_coverage printed for the merge."""
    counts = {}
    with open(path, encoding="utf-8", errors="replace") as log:
        for line in log:
            match = SUMMARY.match(line)
            if match:
                if match.group(1) in counts:
                    raise InputError(f"{path}: two summary lines for {match.group(1)}")
                counts[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    missing = [kind for kind in KINDS if kind not in counts]
    if missing:
        raise InputError(f"{path}: no verilator_coverage summary for {', '.join(missing)}")
    return counts


def figures(seen):
    """Sum hit and total points per unit and over all units."""
    units = {}
    for (unit, _, _, kind, _), hit in seen.items():
        for name in (unit, "total"):
            entry = units.setdefault(name, {kind: [0, 0] for kind in KINDS})
            entry[kind][0] += hit
            entry[kind][1] += 1
    return units


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("merged", help="merged data of verilator_coverage --write")
    parser.add_argument("--build", required=True, help="build name in the check names, such as scalar")
    parser.add_argument("--summary", required=True, help="log of the merge with the verilator_coverage summary")
    parser.add_argument("--min", type=int, default=90, help="lowest line and branch figure in percent")
    parser.add_argument("--verdicts", help="write one PASS or FAIL line per check to this file")
    args = parser.parse_args()

    seen, raw, covers = read_points(args.merged)
    summary = read_summary(args.summary)
    units = figures(seen)
    verdicts = []

    def judge(passed, name, detail):
        verdicts.append(f"{'PASS' if passed else 'FAIL'} coverage.{args.build}.{name} {detail}")

    # Match the point counts of verilator_coverage
    for kind in KINDS:
        tool = "{}/{}".format(*summary[kind])
        read = f"{raw[kind][0]}/{raw[kind][1]}"
        judge(tool == read, f"{kind}.summary", f"verilator_coverage {tool}, points read {read}")

    # Print and check the figures of every unit, a unit without branch points passing its branch check
    for unit in sorted(units, key=lambda name: (name == "total", name)):
        entry = units[unit]
        print(f"{unit:<28} lines {entry['line'][0]:4d}/{entry['line'][1]:<4d} {percent(*entry['line']):5.1f}%"
              f"   branches {entry['branch'][0]:4d}/{entry['branch'][1]:<4d} {percent(*entry['branch']):5.1f}%")
        for kind, label in KINDS.items():
            hit, total = entry[kind]
            passed = hit * 100 >= args.min * total if total else kind == "branch"
            judge(passed, f"{Path(unit).stem}.{label}", f"{unit} {hit}/{total} hit, at least {args.min}% needed")

    # Print and check every cover point
    for name in sorted(covers):
        print(f"cover {name} {covers[name]}")
        judge(covers[name] > 0, f"cover.{name}", f"{name} hit {covers[name]} times")
    if not covers:
        print("cover none 0")
        judge(False, "cover.none", "no cover point in the data")

    # Write the verdicts whole, so that a failed run leaves none behind
    if args.verdicts:
        part = f"{args.verdicts}.part"
        with open(part, "w", encoding="utf-8") as out:
            out.write("".join(line + "\n" for line in verdicts))
        os.replace(part, args.verdicts)
    failed = [line for line in verdicts if line.startswith("FAIL")]
    print(f"{len(verdicts) - len(failed)} checks met, {len(failed)} missed")
    return 1 if failed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (InputError, OSError, UnicodeDecodeError) as error:
        print(f"grt_coverage.py: {error}", file=sys.stderr)
        sys.exit(2)
    except Exception:  # pylint: disable=broad-except
        # Keep a crash apart from missed targets, which exit with 1
        traceback.print_exc()
        sys.exit(2)
