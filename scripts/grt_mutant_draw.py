#!/usr/bin/env python3
"""Draw deliberate test bugs from one RTL file."""

import argparse
import os
import random
import re
import subprocess
import sys
from pathlib import Path

HEADER = (
    "# Deliberate test bugs. Each row is applied alone to a copy of the RTL by "
    "scripts/grt_mutant_run.sh and must make its test fail.\n"
    "id\tfile\tline\tclass\told\tnew\ttest\tstatus\n"
)

# Fault operators in a fixed order: name, pattern, replacement
OPERATORS = [
    ("==", r"(?<![=!<>])==(?!=)", "!="),
    ("!=", r"!=(?!=)", "=="),
    ("&&", r"(?<!&)&&(?!&)", "||"),
    ("||", r"\|\|", "&&"),
    ("<", r"(?<![<])<(?![<=])", ">="),
    ("<=", r"(?<![<])<=", ">"),
    (">", r"(?<![-=>])>(?![>=])", "<="),
    (">=", r"(?<![>])>=", "<"),
    ("+", r"(?<![+])\+(?![+:=])", "-"),
    ("-", r"(?<![-])-(?![-:=>])", "+"),
    ("1'b1", r"\b1'b1\b", "1'b0"),
    ("1'b0", r"\b1'b0\b", "1'b1"),
    ("~", r"~", ""),
    ("!", r"!(?!=)", ""),
    ("|", r"(?<![|])\|(?![|=]|->)", "&"),
    ("&", r"(?<![&])&(?![&=])", "|"),
]

CONDITION_WORDS = re.compile(r"\b(if|case|casez|casex|while|for|assert|assume)\b")
CONTROL_NAMES = re.compile(
    r"valid|ready|ptr|pointer|head|tail|count|state|stall|full|empty|"
    r"take|kill|hold|flush|advance|commit|enable|done|load|push|pop|hit|select",
    re.IGNORECASE,
)
SKIPPED_LINE = re.compile(r"^\s*(`|import\b|module\b|endmodule\b|package\b)")


def strip_comments(lines):
    """Blank out comments, keeping every column in place."""
    code = []
    in_block = False
    for line in lines:
        out = []
        i = 0
        while i < len(line):
            if in_block:
                if line.startswith("*/", i):
                    in_block = False
                    out.append("  ")
                    i += 2
                else:
                    out.append(" ")
                    i += 1
            elif line.startswith("/*", i):
                in_block = True
                out.append("  ")
                i += 2
            elif line.startswith("//", i):
                out.append(" " * (len(line) - i))
                break
            else:
                out.append(line[i])
                i += 1
        code.append("".join(out))
    return code


def condition_lines(code):
    """Mark lines that sit inside the parentheses of a condition."""
    marks = []
    stack = []
    for text in code:
        inside = any(stack)
        for match in re.finditer(r"[()]", text):
            if match.group() == "(":
                before = text[: match.start()].rstrip()
                stack.append(bool(CONDITION_WORDS.search(before[-8:])))
                inside = inside or stack[-1]
            elif stack:
                stack.pop()
        marks.append(inside)
    return marks


def in_range_select(text, position):
    """Tell whether a position sits in a [msb:lsb] range."""
    start = text.rfind("[", 0, position)
    if start < 0 or "]" in text[start:position]:
        return False
    end = text.find("]", position)
    return ":" in text[start : end if end >= 0 else len(text)]


def paren_depth(text, position):
    return text[:position].count("(") - text[:position].count(")")


def candidates(text):
    """List every (name, start, end, replacement) that applies on a line."""
    found = []
    for name, pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, text):
            start, end = match.span()
            if name in ("+", "-") and in_range_select(text, start):
                continue
            if name == "<=" and paren_depth(text, start) <= 0:
                continue
            found.append((name, start, end, replacement))
    return found


def classify(text, in_condition):
    if in_condition or CONDITION_WORDS.search(text) or "?" in text:
        return "control"
    target = re.split(r"<=|(?<![=!<>])=(?!=)", text, maxsplit=1)[0]
    return "control" if CONTROL_NAMES.search(target) else "data"


def unique_snippet(line, start, end, replacement):
    """Grow the changed text by whole tokens until it occurs once on the line."""
    left, right = start, end
    if not replacement:
        while right < len(line) and re.match(r"[\w.\[\]'$]", line[right]):
            right += 1
    while line.find(line[left:right]) != left or line.find(line[left:right], left + 1) >= 0:
        while left > 0 and line[left - 1] == " ":
            left -= 1
        while left > 0 and line[left - 1] != " ":
            left -= 1
        while right < len(line) and line[right] == " ":
            right += 1
        while right < len(line) and line[right] != " ":
            right += 1
    return line[left:right], line[left:start] + replacement + line[end:right]


def shuffled_lines(path_name, count):
    """Shuffle line numbers with shuf, seeded by the file name."""
    seed = subprocess.Popen(["yes", path_name], stdout=subprocess.PIPE)
    result = subprocess.run(
        ["shuf", "-i", f"1-{count}", "--random-source=/dev/stdin"],
        stdin=seed.stdout,
        capture_output=True,
        text=True,
        check=True,
    )
    seed.stdout.close()
    seed.wait()
    return [int(value) for value in result.stdout.split()]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("file", help="RTL file, relative to the repository")
    parser.add_argument("count", type=int, help="rows to add")
    parser.add_argument("test", help="check name that must catch the faults, such as tb.random_int")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--lines", help="draw only from this range of lines, such as 250-330")
    args = parser.parse_args()
    args.file = os.path.normpath(args.file)

    # Read the table
    table = Path(args.table)
    if not table.exists():
        table.parent.mkdir(parents=True, exist_ok=True)
        table.write_text(HEADER)
    rows = [
        line.split("\t")
        for line in table.read_text().splitlines()
        if line and not line.startswith("#") and not line.startswith("id\t")
    ]
    taken = {(row[1], int(row[2])) for row in rows}
    next_id = max((int(row[0]) for row in rows), default=0) + 1

    # Find the faults that apply on each line
    lines = Path(args.file).read_text().splitlines()
    code = strip_comments(lines)
    conditions = condition_lines(code)
    quota = {"control": (args.count + 1) // 2, "data": args.count // 2}
    chosen = []
    deferred = []
    first, last = 1, len(lines)
    if args.lines:
        first, last = (int(value) for value in args.lines.split("-"))
    for number in shuffled_lines(args.file, len(lines)):
        if not first <= number <= last:
            continue
        text = code[number - 1]
        if (args.file, number) in taken or SKIPPED_LINE.match(text):
            continue
        if '"' in text or "\\" in text or "\t" in lines[number - 1]:
            continue
        faults = candidates(text)
        if not faults:
            continue
        kind = classify(text, conditions[number - 1])
        if quota[kind] > 0:
            quota[kind] -= 1
            chosen.append((number, kind, faults))
        else:
            deferred.append((number, kind, faults))
        if len(chosen) == args.count:
            break

    # Fill up from the other class when one runs short
    chosen += deferred[: args.count - len(chosen)]
    if len(chosen) < args.count:
        print(f"only {len(chosen)} lines of {args.file} take a fault", file=sys.stderr)

    # Append the rows
    with table.open("a") as out:
        for number, kind, faults in chosen:
            pick = random.Random(f"{args.file}:{number}").choice(faults)
            _, start, end, replacement = pick
            old, new = unique_snippet(lines[number - 1], start, end, replacement)
            row = [str(next_id), args.file, str(number), kind, old, new, args.test, "drawn"]
            out.write("\t".join(row) + "\n")
            print(f"drew {next_id}: {args.file}:{number} {kind} '{old}' -> '{new}' ({args.test})")
            next_id += 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
