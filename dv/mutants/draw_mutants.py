#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py : draw mutant lines of one unit and append them to the table
# =============================================================================
"""Draws COUNT lines of a unit with shuf, half of them in control logic, and
appends one row per line to the mutant table. The fault of each line is the
first operator of OPERATORS that applies to it. Rows already in the table are
kept; a line drawn twice is skipped."""

import argparse
import pathlib
import re
import subprocess
import sys

# Fixed operator list: (name, pattern, replacement), tried in this order
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("le-to-lt", r"<=", "<"),
    ("lt-to-le", r"(?<![<=!])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("gt-to-ge", r"(?<![>=-])>(?![>=])", ">="),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:>])", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~", ""),
    ("xor-to-or", r"\^", "|"),
    ("bitand-to-bitor", r"(?<!&)&(?!&)", "|"),
]

CONTROL_WORDS = re.compile(
    r"state|phase|valid|ready|busy|credit|done|start|abort|last|first|"
    r"end|en\b|_en|count|cnt|hold|stall|pending|full|empty|sel|err")

SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|"
                  r"localparam|typedef|logic\b|end\b|begin\b|case|endcase|"
                  r"default|always|assign\s+\w+\s*=\s*'0;|\.|\)|\(|function|"
                  r"endfunction|generate|endgenerate|for\s*\(|genvar|"
                  r"if\s*\(\s*!rst_ni\s*\))")


ASSIGNMENT = re.compile(r"^\s*(assign\s+)?[\w.\[\]:' ]+?\s*(<=|=)(?!=)")


def mutate(line):
    code = line.split("//", 1)[0]
    # Operators inside a range or index select change widths, not logic
    code_outside = re.sub(r"\[[^\]]*\]", lambda m: " " * len(m.group(0)), code)
    if "CM_ASSERT" in code or "CM_COVER" in code or "$" in code:
        return None
    target = ASSIGNMENT.match(code)
    offset = target.end() if target else 0
    for name, pattern, replacement in OPERATORS:
        match = re.search(pattern, code_outside[offset:])
        if match:
            start = offset + match.start()
            end = offset + match.end()
            return name, code[:start] + replacement + code[end:].rstrip()
    return None


def candidates(path):
    rows = []
    checker_depth = 0
    in_checker_block = False
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        # Simulation-only checkers are not design lines
        stripped = line.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_checker_block = True
        if in_checker_block:
            if stripped.startswith("`endif"):
                in_checker_block = False
            continue
        if checker_depth or "`CM_" in line:
            checker_depth += line.count("(") - line.count(")")
            checker_depth = max(checker_depth, 0)
            continue
        if not stripped or SKIP.match(line):
            continue
        result = mutate(line)
        if result:
            kind = "control" if CONTROL_WORDS.search(line) else "data"
            rows.append((number, line, result[0], result[1], kind))
    return rows


def shuf_pick(items, count, seed):
    if count <= 0 or not items:
        return []
    source = subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass",
                             f"pass:{seed}", "-nosalt"], input=b"\0" * 4096,
                            capture_output=True, check=True).stdout
    seed_file = pathlib.Path("/tmp") / f"cm_mutant_seed_{seed}"
    seed_file.write_bytes(source)
    text = "\n".join(str(index) for index in range(len(items))) + "\n"
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                         input=text, capture_output=True, text=True, check=True)
    return [items[int(value)] for value in out.stdout.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--unit", required=True, help="unit name, e.g. seq")
    parser.add_argument("--file", required=True, action="append")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--test", required=True, help="test that must catch it")
    parser.add_argument("--seed", default="cornelian")
    parser.add_argument("--control", type=int, help="control lines wanted (default half, rounded up)")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    existing = set()
    if table.exists():
        for row in table.read_text().splitlines()[1:]:
            fields = row.split("\t")
            existing.add((fields[2], fields[3]))

    pool = []
    for name in args.file:
        path = pathlib.Path(name)
        pool += [(path, *row) for row in candidates(path)]
    pool = [row for row in pool if (str(row[0]), str(row[1])) not in existing]
    control = [row for row in pool if row[5] == "control"]
    data = [row for row in pool if row[5] == "data"]
    want_control = (args.count + 1) // 2 if args.control is None else args.control
    picked = shuf_pick(control, want_control, args.seed + "-control")
    picked += shuf_pick(data, args.count - len(picked), args.seed + "-data")
    if len(picked) < args.count:
        sys.exit(f"draw: only {len(picked)} candidate lines for {args.unit}")

    if not table.exists():
        table.write_text("id\tunit\tfile\tline\tkind\toperator\told\tnew\ttest\twaiver\n")
    # Ids stay unique after rows whose line is gone have left the table
    rows = table.read_text().splitlines()[1:]
    next_id = max((int(row.split("\t", 1)[0][1:]) for row in rows if row.strip()), default=0) + 1
    with table.open("a") as out:
        for path, number, old, operator, new, kind in picked:
            out.write(f"M{next_id:02d}\t{args.unit}\t{path}\t{number}\t{kind}\t"
                      f"{operator}\t{old.strip()}\t{new.strip()}\t{args.test}\t\n")
            next_id += 1


if __name__ == "__main__":
    main()
